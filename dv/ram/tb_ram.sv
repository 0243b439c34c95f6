// Testbench of bz_ram_1r1w: flop and macro builds, with and without RegisterWrite
module tb_ram;

  localparam int unsigned Cycles = 20_000;
  localparam int unsigned WatchdogCycles = 100_000;

  string       test_name;
  int unsigned seed;
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  bit          fill = 1'b1;
  int          percent_forward = 40;
  longint      cycle = 0;

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Flops, 64 x 32
  tb_ram_env #(
      .DataBits(32),
      .Depth(64),
      .RegisterWrite(1'b0),
      .Name("flops")
  ) u_flops (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fill_i(fill),
      .percent_forward_i(percent_forward)
  );

  tb_ram_env #(
      .DataBits(32),
      .Depth(64),
      .RegisterWrite(1'b1),
      .Name("flops registered")
  ) u_flops_registered (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fill_i(fill),
      .percent_forward_i(percent_forward)
  );

  // Three rows of fakeregfile_128x64, as the host shadows at a smaller depth
  tb_ram_env #(
      .DataBits(32),
      .Depth(384),
      .RegisterWrite(1'b0),
      .Name("rows")
  ) u_rows (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fill_i(fill),
      .percent_forward_i(percent_forward)
  );

  tb_ram_env #(
      .DataBits(32),
      .Depth(384),
      .RegisterWrite(1'b1),
      .Name("rows registered")
  ) u_rows_registered (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fill_i(fill),
      .percent_forward_i(percent_forward)
  );

  // Two rows and two columns of fakeregfile_64x64, the last column padded
  tb_ram_env #(
      .DataBits(100),
      .Depth(100),
      .RegisterWrite(1'b1),
      .Name("columns registered")
  ) u_columns_registered (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fill_i(fill),
      .percent_forward_i(percent_forward)
  );

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (test_name != "random") $fatal(1, "unknown test %s", test_name);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (400) @(posedge clk);
    fill = 1'b0;

    repeat (Cycles) @(posedge clk);
    percent_forward = 90;
    repeat (Cycles) @(posedge clk);

    // a reset in mid-traffic, after which the contents still hold
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    percent_forward = 40;
    repeat (Cycles) @(posedge clk);
    finish();
  end

  task automatic finish();
    int unsigned errors;
    errors = u_flops.errors + u_flops_registered.errors + u_rows.errors + u_rows_registered.errors
        + u_columns_registered.errors;
    $display("flops: %0d reads checked, %0d right after a write of the word, %0d in its cycle",
             u_flops.checked, u_flops.forwarded, u_flops.same_cycle);
    $display("flops registered: %0d checked, %0d forwarded, %0d in the write cycle",
             u_flops_registered.checked, u_flops_registered.forwarded,
             u_flops_registered.same_cycle);
    $display("rows registered: %0d checked, %0d forwarded, %0d in the write cycle",
             u_rows_registered.checked, u_rows_registered.forwarded, u_rows_registered.same_cycle);
    $display("columns registered: %0d checked, %0d forwarded, %0d in the write cycle",
             u_columns_registered.checked, u_columns_registered.forwarded,
             u_columns_registered.same_cycle);
    if (u_rows_registered.forwarded < 1000 || u_columns_registered.forwarded < 1000)
      $display("ERROR: too few reads right after a write of the same word");
    else if (errors == 0) $display("TEST PASSED ram %s seed=%0d", test_name, seed);
    $finish;
  endtask

  initial begin
    wait (cycle == WatchdogCycles);
    $display("ERROR: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule

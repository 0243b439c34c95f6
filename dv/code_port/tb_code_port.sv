// Testbench of the code RAM read port and bz_acq_code_port

module tb_code_port;
  import bz_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  // Two slices of three channels, so that the slice is not a power-of-two split
  localparam bz_cfg_t CfgTwoSlices = '{
      num_slices: 2,
      chans_per_slice: 3,
      samples_per_block: 64,
      slot_cycles: 32,
      ring_blocks: 4,
      sample_fifo_depth: 4,
      code_ram_chips: 1024,
      fft_points: 256,
      capture_periods: 1
  };

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  string           test_name;
  int unsigned     seed;
  longint unsigned cycle = 0;

  bit              done_default;
  bit              done_two;
  bit              done_small;
  bit              done_slices;
  int unsigned     errors_default;
  int unsigned     errors_two;
  int unsigned     errors_small;
  int unsigned     errors_slices;

  tb_code_port_env #(
      .Cfg  (BZ_CFG_DEFAULT),
      .Label("default")
  ) u_default (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done_default),
      .errors_o(errors_default)
  );

  tb_code_port_env #(
      .Cfg  (CfgTwoSlices),
      .Label("two_slices")
  ) u_two (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done_two),
      .errors_o(errors_two)
  );

  tb_code_port_env #(
      .Cfg  (BZ_CFG_SMALL),
      .Label("small")
  ) u_small (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done_small),
      .errors_o(errors_small)
  );

  // Whole slices with idle jobs, for the wiring of their read ports
  tb_code_port_env #(
      .Cfg         (CfgTwoSlices),
      .Label       ("slices"),
      .ThroughSlice(1'b1)
  ) u_slices (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done_slices),
      .errors_o(errors_slices)
  );

  // Clock and watchdog
  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $fatal(1, "ERROR: watchdog expired after %0d cycles in %s", cycle, test_name);
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    wait (done_default && done_two && done_small && done_slices);
    if (errors_default + errors_two + errors_small + errors_slices == 0) begin
      $display("TEST PASSED code_port %s seed=%0d", test_name, seed);
    end else begin
      $display("ERROR: %0d errors", errors_default + errors_two + errors_small + errors_slices);
    end
    $finish;
  end

endmodule

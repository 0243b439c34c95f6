// One RAM wrapper against its own scoreboard
module tb_ram_env #(
    parameter int unsigned DataBits      = 32,
    parameter int unsigned Depth         = 64,
    parameter bit          RegisterWrite = 1'b0,
    parameter string       Name          = "ram"
) (
    input logic clk_i,
    input logic rst_ni,
    input bit   fill_i,
    input int   percent_forward_i
);

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic                we;
  logic [AddrBits-1:0] waddr;
  logic [DataBits-1:0] wdata;
  logic                re;
  logic [AddrBits-1:0] raddr;
  logic [DataBits-1:0] rdata;

  bz_ram_1r1w #(
      .T            (logic [DataBits-1:0]),
      .Depth        (Depth),
      .RegisterWrite(RegisterWrite)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // Scoreboard
  logic [DataBits-1:0] model[Depth];
  bit                  known[Depth];
  logic [DataBits-1:0] expected;
  bit                  expected_known;
  int unsigned         fill_index;
  int unsigned         reads;
  int unsigned         checked;
  int unsigned         forwarded;
  int unsigned         same_cycle;
  int unsigned         errors;
  logic                last_we;
  logic [AddrBits-1:0] last_waddr;

  function automatic logic [DataBits-1:0] random_data();
    logic [DataBits-1:0] value;
    for (int b = 0; b < DataBits; b += 32) value[b+:32] = 32'($urandom);
    return value;
  endfunction

  function automatic logic [AddrBits-1:0] random_addr();
    return AddrBits'($urandom_range(Depth - 1));
  endfunction

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    fill_index = 0;
    expected_known = 1'b0;
    last_we = 1'b0;
    last_waddr = '0;
    foreach (known[k]) known[k] = 1'b0;
  end

  // Stimulus, away from the clock edge
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      we <= 1'b0;
      re <= 1'b0;
    end else if (fill_i) begin
      we <= fill_index < Depth;
      waddr <= AddrBits'(fill_index);
      wdata <= random_data();
      re <= 1'b0;
      if (fill_index < Depth) fill_index++;
    end else begin
      int unsigned pick = $urandom_range(99);
      logic [AddrBits-1:0] next_waddr = ($urandom_range(3) == 0) ? last_waddr : random_addr();
      we <= $urandom_range(99) < 60;
      waddr <= next_waddr;
      wdata <= random_data();
      re <= $urandom_range(99) < 70;
      // Reads of the word written one cycle earlier are what the forward
      // must cover, so they get a large share
      if (pick < percent_forward_i && last_we) raddr <= last_waddr;
      else if (pick < percent_forward_i + 15) raddr <= next_waddr;
      else raddr <= random_addr();
    end
  end

  // A reset drops the write held in the wrapper's register and the forward
  // of a read in flight
  always @(negedge rst_ni) begin
    if (last_we) known[last_waddr] = 1'b0;
    expected_known = 1'b0;
  end

  // The read data of the read at the previous edge is seen here before this
  // edge updates it
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (expected_known) begin
        checked++;
        if (rdata !== expected) begin
          errors++;
          $display("ERROR: %s read data 0x%0h, expected 0x%0h (t=%0t)", Name, rdata, expected,
                   $time);
        end
      end

      if (re) begin
        reads++;
        expected_known = known[raddr];
        expected = model[raddr];
        if (last_we && raddr == last_waddr) forwarded++;
        if (we && raddr == waddr) same_cycle++;
      end

      if (we) begin
        model[waddr] = wdata;
        known[waddr] = 1'b1;
      end
      last_we = we;
      last_waddr = waddr;
    end
  end

endmodule

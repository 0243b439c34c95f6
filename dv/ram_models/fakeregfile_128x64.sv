// Simulation model of the ASAP7 fakeregfile_128x64 macro

module fakeregfile_128x64 (
    output logic [63:0] rdata_out,
    input  logic [ 6:0] raddr_in,
    input  logic        ren_in,
    input  logic        rclk,
    input  logic [ 6:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        wclk
);

  logic [63:0] storage[128];

  // Masked write, a set mask bit writes the bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // A read of the address being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage[raddr_in];
    end
  end

`ifdef BZ_GATES
  // Gate-level run: both enables must be known at every edge the testbench
  // watches
  always @(posedge wclk) begin
    if (tb_gates.macro_watch) tb_gates.macro_edge($sformatf("%m write"), $isunknown(wen_in));
  end

  always @(posedge rclk) begin
    if (tb_gates.macro_watch) tb_gates.macro_edge($sformatf("%m read"), $isunknown(ren_in));
  end
`endif

endmodule

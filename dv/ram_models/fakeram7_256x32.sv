// Simulation model of the ASAP7 fakeram7_256x32 macro

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [31:0] storage[256];

  // The vendor model ORs new data into the old word, so we model a plain write
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        storage[addr_in] <= wd_in;
      end
      rd_out <= storage[addr_in];
    end
  end

`ifdef BZ_GATES
  // Gate-level run: the enable must be known at every edge the testbench
  // watches, and the write enable whenever the macro is enabled
  always @(posedge clk) begin
    if (tb_gates.macro_watch) begin
      tb_gates.macro_edge($sformatf("%m"), $isunknown(ce_in) || (ce_in === 1'b1 && $isunknown(we_in)));
    end
  end
`endif

endmodule

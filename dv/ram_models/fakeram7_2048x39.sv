// Simulation model of the ASAP7 fakeram7_2048x39 macro

module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [38:0] storage[2048];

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

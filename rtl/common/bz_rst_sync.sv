// Reset synchronizer, asynchronous assertion and synchronous release

module bz_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The released reset drives asynchronous resets and also disables
  // assertions downstream, which Verilator counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] chain_q;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q <= {chain_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = chain_q[Stages-1];

  if (Stages < 2) begin : gen_stages_check
    $error("bz_rst_sync: Stages must be at least 2");
  end

endmodule

// Synchronizer model for the proofs, whose first flop can settle the wrong way
//
// A bit that changed since the last edge may keep the first flop's old value,
// as a metastable flop can. The handshake levels (two stages) take this bit
// by bit. The Gray pointers (three stages) take it only when one bit changed
// since the last edge and the first flop took the value of that edge, so
// they always show a value they really had.
module bz_cdc_sync #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Stages = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] chain_q;
  logic [ Width-1:0]            d_last_q;
  logic [ Width-1:0]            changed;
  logic [ Width-1:0]            late_mask;
  logic                         single_step;
  logic [ Width-1:0]            late;

  // late_mask has no driver, and the proof's script makes it a free input
  assign changed = d_i ^ d_last_q;
  assign single_step = ($countones(changed) == 1) && (chain_q[0] == d_last_q);
  assign late = (Stages == 2 || single_step) ? (changed & late_mask) : '0;

  always_ff @(posedge clk_i) d_last_q <= d_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q[0] <= (d_i & ~late) | (chain_q[0] & late);
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        chain_q[stage] <= chain_q[stage-1];
      end
    end
  end

  assign q_o = chain_q[Stages-1];

endmodule

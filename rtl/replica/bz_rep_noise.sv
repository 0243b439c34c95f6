// Noise tap sequence, x^31 + x^28 + 1, two samples per cycle
module bz_rep_noise (
    input logic clk_i,
    input logic rst_ni,

    input logic        valid_i,
    input logic        first_i,
    input logic [30:0] seed_i,

    output logic [1:0] chips_o
);

  logic [30:0] state_q;
  logic [30:0] state_cur;

  assign state_cur = first_i ? seed_i : state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= 31'd1;
    end else if (valid_i) begin
      state_q <= {state_cur[28:0], state_cur[30] ^ state_cur[27], state_cur[29] ^ state_cur[26]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      chips_o <= {state_cur[29], state_cur[30]};
    end
  end

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_seed_not_zero :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_i && first_i |-> seed_i != '0)
  else $error("bz_rep_noise: all-zero seed");

  a_state_not_zero :
  assert property (@(posedge clk_i) disable iff (in_reset) state_q != '0)
  else $error("bz_rep_noise: register reached all zeros");
`endif

endmodule

// Carrier NCO, two samples per cycle.
// Stage 1 adds the phase, stage 2 counts whole cycles from the carries of
// stage 1, and stage 3 only registers, so the outputs line up with the code
// NCO. A word with first_i set starts from the initial state instead of the
// state the previous word left.
module bz_rep_carrier_nco
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                        valid_i,
    input logic                        first_i,
    input logic        [PhaseBits-1:0] phase_i,
    input logic        [         31:0] cycles_i,
    // Rate of the even sample, and the sum of both rates of the word
    input logic signed [PhaseBits-1:0] rate_i,
    input logic signed [  PhaseBits:0] step_i,

    output logic                 valid_o,
    output logic [PhaseBits-1:0] phase_o      [2],
    output logic [         31:0] cycles_o     [2],
    // State after the odd sample
    output logic [PhaseBits-1:0] phase_next_o,
    output logic [         31:0] cycles_next_o
);

  typedef logic [PhaseBits-1:0] phase_t;
  typedef logic signed [1:0] wraps_t;

  // Stage 1
  phase_t phase_q;
  phase_t phase_cur;
  phase_t phase_odd;
  phase_t phase_next;
  logic   carry_odd;
  logic   carry_next;

  always_comb begin
    phase_cur = first_i ? phase_i : phase_q;
    {carry_odd, phase_odd} = {1'b0, phase_cur} + {1'b0, rate_i};
    {carry_next, phase_next} = {1'b0, phase_cur} + {1'b0, step_i[PhaseBits-1:0]};
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      phase_q <= phase_next;
    end
  end

  logic valid_s2_q;
  logic first_s2_q;
  logic [31:0] cycles_init_s2_q;
  phase_t phase_even_s2_q;
  phase_t phase_odd_s2_q;
  phase_t phase_next_s2_q;
  wraps_t wraps_odd_s2_q;
  wraps_t wraps_next_s2_q;

  // A negative rate borrows a whole cycle through the sign bit
  always_ff @(posedge clk_i) begin
    first_s2_q       <= first_i;
    cycles_init_s2_q <= cycles_i;
    phase_even_s2_q  <= phase_cur;
    phase_odd_s2_q   <= phase_odd;
    phase_next_s2_q  <= phase_next;
    wraps_odd_s2_q   <= $signed({1'b0, carry_odd}) - $signed({1'b0, rate_i[PhaseBits-1]});
    wraps_next_s2_q  <= $signed({1'b0, carry_next}) - $signed({1'b0, step_i[PhaseBits]});
  end

  // Stage 2
  logic [31:0] cycles_q;
  logic [31:0] cycles_cur;
  logic [31:0] cycles_odd;
  logic [31:0] cycles_next;

  always_comb begin
    cycles_cur  = first_s2_q ? cycles_init_s2_q : cycles_q;
    cycles_odd  = cycles_cur + 32'(wraps_odd_s2_q);
    cycles_next = cycles_cur + 32'(wraps_next_s2_q);
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      cycles_q <= cycles_next;
    end
  end

  logic valid_s3_q;
  phase_t phase_s3_q[2];
  phase_t phase_next_s3_q;
  logic [31:0] cycles_s3_q[2];
  logic [31:0] cycles_next_s3_q;

  always_ff @(posedge clk_i) begin
    phase_s3_q       <= '{phase_even_s2_q, phase_odd_s2_q};
    phase_next_s3_q  <= phase_next_s2_q;
    cycles_s3_q      <= '{cycles_cur, cycles_odd};
    cycles_next_s3_q <= cycles_next;
  end

  // Alignment stage
  logic valid_out_q;

  always_ff @(posedge clk_i) begin
    phase_o       <= phase_s3_q;
    phase_next_o  <= phase_next_s3_q;
    cycles_o      <= cycles_s3_q;
    cycles_next_o <= cycles_next_s3_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q  <= 1'b0;
      valid_s3_q  <= 1'b0;
      valid_out_q <= 1'b0;
    end else begin
      valid_s2_q  <= valid_i;
      valid_s3_q  <= valid_s2_q;
      valid_out_q <= valid_s3_q;
    end
  end

  assign valid_o = valid_out_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_first_starts_run :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_i && !first_i |-> valid_s2_q)
  else $error("bz_rep_carrier_nco: word without first follows a gap");
`endif

endmodule

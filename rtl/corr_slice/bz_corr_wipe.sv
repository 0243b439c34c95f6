// Carrier wipe-off of two samples per cycle. The sample side runs ahead of
// the replica, so we register Iw and Qw for the four carrier phases with a
// positive sine, and the replica's cos and sin then only pick one of them and
// say whether to negate it. The negation is left to the tap adders, where it
// merges with the code sign.
module bz_corr_wipe
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    localparam int unsigned WordBits = $clog2(Cfg.samples_per_block / 2),
    localparam int unsigned TrigBits = 3,
    localparam int unsigned WipedBits = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       valid_i,
    input logic        [WordBits-1:0] word_i,
    input bz_iq_pair_t                pair_i,
    input logic                       active_i,

    output logic                valid_o,
    output logic [WordBits-1:0] word_o,
    output logic                active_o,

    input logic signed [TrigBits-1:0] cos_i[2],
    input logic signed [TrigBits-1:0] sin_i[2],

    output logic signed [WipedBits-1:0] wiped_i_o[2],
    output logic signed [WipedBits-1:0] wiped_q_o[2],
    output logic                        negate_o [2]
);

  localparam int unsigned Phases = 4;

  typedef logic signed [WipedBits-1:0] wiped_t;
  typedef logic [$clog2(Phases)-1:0] phase_t;

  bz_iq_t sample[2];
  wiped_t candidate_i_q[2][Phases];
  wiped_t candidate_q_q[2][Phases];

  localparam wiped_t Three = 7'sd3;

  function automatic wiped_t widen(logic signed [SampleBits-1:0] value);
    return WipedBits'(value);
  endfunction

  // Carrier phases 0 to 3 as (cos, sin): (3, 1), (1, 3), (-1, 3), (-3, 1).
  // Phases 4 to 7 are the same with both signs flipped.
  function automatic phase_t phase_of(logic signed [TrigBits-1:0] cos_value,
                                      logic signed [TrigBits-1:0] sin_value);
    logic signed [TrigBits-1:0] cos_upper;
    cos_upper = sin_value[TrigBits-1] ? -cos_value : cos_value;
    case (cos_upper)
      3'sd3:   return phase_t'(0);
      3'sd1:   return phase_t'(1);
      -3'sd1:  return phase_t'(2);
      default: return phase_t'(3);
    endcase
  endfunction

  assign sample[0] = pair_i.even;
  assign sample[1] = pair_i.odd;

  // Candidates, one cycle ahead of the replica
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < 2; s++) begin
      candidate_i_q[s][0] <= Three * widen(sample[s].i) + widen(sample[s].q);
      candidate_i_q[s][1] <= widen(sample[s].i) + Three * widen(sample[s].q);
      candidate_i_q[s][2] <= Three * widen(sample[s].q) - widen(sample[s].i);
      candidate_i_q[s][3] <= widen(sample[s].q) - Three * widen(sample[s].i);
      candidate_q_q[s][0] <= Three * widen(sample[s].q) - widen(sample[s].i);
      candidate_q_q[s][1] <= widen(sample[s].q) - Three * widen(sample[s].i);
      candidate_q_q[s][2] <= -widen(sample[s].q) - Three * widen(sample[s].i);
      candidate_q_q[s][3] <= -(Three * widen(sample[s].q)) - widen(sample[s].i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      word_o   <= '0;
      active_o <= 1'b0;
    end else begin
      valid_o  <= valid_i;
      word_o   <= word_i;
      active_o <= active_i;
    end
  end

  // Phase select
  for (genvar s = 0; s < 2; s++) begin : gen_select
    phase_t phase;

    assign phase = phase_of(cos_i[s], sin_i[s]);
    assign wiped_i_o[s] = candidate_i_q[s][phase];
    assign wiped_q_o[s] = candidate_q_q[s][phase];
    assign negate_o[s] = sin_i[s][TrigBits-1];
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  function automatic logic trig_legal(logic signed [TrigBits-1:0] value);
    return (value == 3'sd3) || (value == 3'sd1) || (value == -3'sd1) || (value == -3'sd3);
  endfunction

  // The pair must be one of the eight rows of the carrier table.
  function automatic logic pair_legal(logic signed [TrigBits-1:0] cos_value,
                                      logic signed [TrigBits-1:0] sin_value);
    return trig_legal(cos_value) && trig_legal(sin_value) &&
        ((cos_value == 3'sd3) || (cos_value == -3'sd3) || (sin_value == 3'sd3) ||
         (sin_value == -3'sd3)) && !((cos_value == 3'sd3 || cos_value == -3'sd3) &&
                                     (sin_value == 3'sd3 || sin_value == -3'sd3));
  endfunction

  bz_iq_t sample_q [2];
  logic   table_ok;
  logic   wipe_ok;

  always_ff @(posedge clk_i) begin
    sample_q <= sample;
  end

  always_comb begin
    table_ok = 1'b1;
    wipe_ok  = 1'b1;
    for (int unsigned s = 0; s < 2; s++) begin
      wiped_t i_wide, q_wide, cos_wide, sin_wide, seen_i, seen_q;
      i_wide   = widen(sample_q[s].i);
      q_wide   = widen(sample_q[s].q);
      cos_wide = WipedBits'(cos_i[s]);
      sin_wide = WipedBits'(sin_i[s]);
      seen_i   = negate_o[s] ? -wiped_i_o[s] : wiped_i_o[s];
      seen_q   = negate_o[s] ? -wiped_q_o[s] : wiped_q_o[s];
      table_ok &= pair_legal(cos_i[s], sin_i[s]);
      wipe_ok &= (seen_i == i_wide * cos_wide + q_wide * sin_wide);
      wipe_ok &= (seen_q == q_wide * cos_wide - i_wide * sin_wide);
    end
  end

  a_carrier_table :
  assert property (@(posedge clk_i) disable iff (in_reset) active_o |-> table_ok)
  else $error("word %0d: carrier values outside the table", word_o);

  a_wipe :
  assert property (@(posedge clk_i) disable iff (in_reset) active_o |-> wipe_ok)
  else $error("word %0d: Iw or Qw differs from the carrier rotation", word_o);
`endif

endmodule

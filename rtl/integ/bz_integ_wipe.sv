// Secondary code wipe-off of one record's partial sums. Each sum becomes a
// 17-bit term, negated where its period's chip is -1 and zero where its
// period is not integrated. The noise tap is never wiped.
module bz_integ_wipe
  import bz_pkg::*;
  import bz_integ_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                         load_i,
    input bz_partial_iq_t [NumTaps-1:0] current_sums_i,
    input bz_partial_iq_t [NumTaps-1:0] next_sums_i,
    input logic                         use_current_i,
    input logic                         use_next_i,
    input bz_chip_flags_t               chip_bits_i,
    input bz_chip_flags_t               chip_enable_i,
    input bz_chip_flags_t               chip_polarity_i,

    output bz_term_iq_t current_terms_o[NumTaps],
    output bz_term_iq_t next_terms_o   [NumTaps]
);

  bz_chip_flags_t negate;
  bz_term_iq_t    current_terms_q[NumTaps];
  bz_term_iq_t    next_terms_q   [NumTaps];

  assign negate = chip_enable_i & (chip_bits_i ^ chip_polarity_i);

  function automatic logic is_pilot(int unsigned tap);
    return (tap >= TAP_PILOT_VERY_EARLY) && (tap <= TAP_PILOT_VERY_LATE);
  endfunction

  function automatic bz_term_iq_t wipe(bz_partial_iq_t sum, logic use_sum, logic flip);
    bz_term_iq_t term;
    term.i = TermBits'(sum.i);
    term.q = TermBits'(sum.q);
    if (!use_sum) begin
      term = '0;
    end else if (flip) begin
      term.i = -term.i;
      term.q = -term.q;
    end
    return term;
  endfunction

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int unsigned tap = 0; tap < NumTaps; tap++) begin
        if (is_pilot(tap)) begin
          current_terms_q[tap] <= wipe(current_sums_i[tap], use_current_i, negate.pilot_current);
          next_terms_q[tap] <= wipe(next_sums_i[tap], use_next_i, negate.pilot_next);
        end else if (tap == int'(TAP_NOISE)) begin
          current_terms_q[tap] <= wipe(current_sums_i[tap], use_current_i, 1'b0);
          next_terms_q[tap] <= wipe(next_sums_i[tap], use_next_i, 1'b0);
        end else begin
          current_terms_q[tap] <= wipe(current_sums_i[tap], use_current_i, negate.data_current);
          next_terms_q[tap] <= wipe(next_sums_i[tap], use_next_i, negate.data_next);
        end
      end
    end
  end

  assign current_terms_o = current_terms_q;
  assign next_terms_o = next_terms_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  for (genvar gap = 1; gap < 8; gap++) begin : gen_load_spacing
    a_one_load_per_turn :
    assert property (@(posedge clk_i) disable iff (in_reset) load_i |-> !$past(load_i, gap))
    else $error("bz_integ_wipe: two records within %0d cycles", gap);
  end
`endif

endmodule

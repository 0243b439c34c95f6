// Nine complex tap accumulators for two samples per cycle, split by code
// period. Each sample's wiped value is flipped by the carrier sign and by its
// code chip, and counted in the current or the next period's sums. We write
// the flip as an inversion with a carry-in, so that the two samples and the
// running sum go through one three-input adder.
module bz_corr_taps
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    localparam int unsigned WordBits = $clog2(Cfg.samples_per_block / 2),
    localparam int unsigned WipedBits = 7
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        valid_i,
    input logic        [ WordBits-1:0] word_i,
    input logic signed [WipedBits-1:0] wiped_i_i     [2],
    input logic signed [WipedBits-1:0] wiped_q_i     [2],
    input logic                        negate_i      [2],
    input logic        [  NumTaps-1:0] taps_i        [2],
    input logic                        take_current_i[2],
    input logic                        take_next_i   [2],

    output bz_partial_iq_t [NumTaps-1:0] current_sums_o,
    output bz_partial_iq_t [NumTaps-1:0] next_sums_o
);

  typedef logic signed [PartialBits-1:0] partial_t;

  logic first_word;

  function automatic partial_t flipped(logic signed [WipedBits-1:0] value, logic flip, logic take);
    partial_t wide;
    wide = PartialBits'(value);
    return take ? (wide ^ {PartialBits{flip}}) : '0;
  endfunction

  function automatic partial_t carry(logic flip, logic take);
    return partial_t'(flip && take);
  endfunction

  function automatic partial_t accumulate(partial_t sum, logic restart,
                                          logic signed [WipedBits-1:0] even,
                                          logic signed [WipedBits-1:0] odd, logic flip_even,
                                          logic flip_odd, logic take_even, logic take_odd);
    return (restart ? '0 : sum) + flipped(even, flip_even, take_even) +
        flipped(odd, flip_odd, take_odd) + carry(flip_even, take_even) + carry(flip_odd, take_odd);
  endfunction

  assign first_word = (word_i == '0);

  for (genvar t = 0; t < NumTaps; t++) begin : gen_tap
    logic flip[2];

    assign flip[0] = negate_i[0] ^ taps_i[0][t];
    assign flip[1] = negate_i[1] ^ taps_i[1][t];

    // The first word of a slot restarts the sums, so they need no reset.
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        current_sums_o[t].i <= accumulate(
            current_sums_o[t].i,
            first_word,
            wiped_i_i[0],
            wiped_i_i[1],
            flip[0],
            flip[1],
            take_current_i[0],
            take_current_i[1]
        );
        current_sums_o[t].q <= accumulate(
            current_sums_o[t].q,
            first_word,
            wiped_q_i[0],
            wiped_q_i[1],
            flip[0],
            flip[1],
            take_current_i[0],
            take_current_i[1]
        );
        next_sums_o[t].i <= accumulate(
            next_sums_o[t].i,
            first_word,
            wiped_i_i[0],
            wiped_i_i[1],
            flip[0],
            flip[1],
            take_next_i[0],
            take_next_i[1]
        );
        next_sums_o[t].q <= accumulate(
            next_sums_o[t].q,
            first_word,
            wiped_q_i[0],
            wiped_q_i[1],
            flip[0],
            flip[1],
            take_next_i[0],
            take_next_i[1]
        );
      end
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_one_period_per_sample :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_i |-> (take_current_i[0] != take_next_i[0]) && (take_current_i[1] != take_next_i[1]))
  else $error("word %0d: a sample is not in exactly one period", word_i);

  a_no_take_without_valid :
  assert property (@(posedge clk_i) disable iff (in_reset)
    !valid_i |-> !take_current_i[0] && !take_current_i[1] && !take_next_i[0] && !take_next_i[1]);
`endif

endmodule

// Current and next period masks, and the code epoch of the block
module bz_corr_split
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    localparam int unsigned WordBits = $clog2(Cfg.samples_per_block / 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                valid_i,
    input logic [WordBits-1:0] word_i,
    input logic                active_i,
    input logic                next_period_i[2],

    output logic take_current_o[2],
    output logic take_next_o   [2],

    output logic                       code_epoch_o,
    output logic [BlockOffsetBits-1:0] code_epoch_offset_o
);

  logic                       next_period   [2];
  logic                       epoch_in_word;
  logic [BlockOffsetBits-1:0] epoch_offset;
  logic                       first_word;

  // The replica values of an idle slot mean nothing, so an idle slot keeps
  // every sample in the current period and never reports an epoch.
  for (genvar s = 0; s < 2; s++) begin : gen_mask
    assign next_period[s]    = active_i && next_period_i[s];
    assign take_current_o[s] = valid_i && !next_period[s];
    assign take_next_o[s]    = valid_i && next_period[s];
  end

  // Code epoch
  assign first_word = (word_i == '0);
  assign epoch_in_word = next_period[0] || next_period[1];
  assign epoch_offset = {word_i, !next_period[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_epoch_o <= 1'b0;
      code_epoch_offset_o <= '0;
    end else if (valid_i && (first_word || !code_epoch_o)) begin
      code_epoch_o <= epoch_in_word;
      code_epoch_offset_o <= epoch_in_word ? epoch_offset : '0;
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  if (BlockOffsetBits != WordBits + 1) begin : gen_size_check
    $error("a block must hold two samples per word");
  end

  a_first_sample_current :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_i && first_word) |-> !next_period[0])
  else $error("the first sample of a block is marked as the next period");

  a_next_within_word :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_i |-> !(next_period[0] && !next_period[1]))
  else $error("word %0d goes back from the next period to the current one", word_i);

  a_next_stays :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_i && !first_word && code_epoch_o) |-> next_period[0])
  else $error("word %0d goes back to the current period after the epoch", word_i);
`endif

endmodule

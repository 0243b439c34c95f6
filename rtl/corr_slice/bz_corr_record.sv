// Partial-sum record of one slot
module bz_corr_record
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    localparam int unsigned WordBits = $clog2(Cfg.samples_per_block / 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    valid_i,
    input logic     [WordBits-1:0] word_i,
    input bz_psum_t                header_i,
    input logic                    round_end_i,

    input logic                                 code_epoch_i,
    input logic           [BlockOffsetBits-1:0] code_epoch_offset_i,
    input bz_partial_iq_t [        NumTaps-1:0] current_sums_i,
    input bz_partial_iq_t [        NumTaps-1:0] next_sums_i,

    output logic     psum_valid_o,
    output bz_psum_t psum_o,
    output logic     psum_round_end_o
);

  localparam logic [WordBits-1:0] LastWord = '1;

  bz_psum_t header_q;
  logic     round_end_q;

  // The header is taken as the slot's first word enters the accumulators and
  // is held until the next slot's first word, one cycle after the record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
      round_end_q <= 1'b0;
    end else if (valid_i && (word_i == '0)) begin
      header_q <= header_i;
      round_end_q <= round_end_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      psum_valid_o <= 1'b0;
    end else begin
      psum_valid_o <= valid_i && (word_i == LastWord);
    end
  end

  // Sums and epoch come straight from the accumulators, which are final in
  // the cycle of psum_valid_o only.
  always_comb begin
    psum_o = header_q;
    psum_o.code_epoch = code_epoch_i;
    psum_o.code_epoch_offset = code_epoch_offset_i;
    psum_o.current_sums = current_sums_i;
    psum_o.next_sums = next_sums_i;
  end

  assign psum_round_end_o = psum_valid_o && round_end_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_record_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset)
    psum_valid_o |=> !psum_valid_o [* (Cfg.slot_cycles - 1)])
  else $error("records of channel %0d closer than one slot", psum_o.channel);

  a_idle_sums_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (psum_valid_o && (!psum_o.active || psum_o.coasted)) |->
      (psum_o.current_sums == '0) && (psum_o.next_sums == '0))
  else $error("channel %0d: idle or coasted record with nonzero sums", psum_o.channel);

  a_idle_no_epoch :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (psum_valid_o && !psum_o.active) |-> !psum_o.code_epoch)
  else $error("channel %0d: idle record with a code epoch", psum_o.channel);

  a_epoch_splits_sums :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (psum_valid_o && !psum_o.code_epoch) |-> (psum_o.next_sums == '0))
  else $error("channel %0d: next-period sums without a code epoch", psum_o.channel);
`endif

endmodule

// Sample input register and the delay that lines samples up with the replica
module bz_corr_samples
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter int unsigned Delay = 1,
    localparam int unsigned WordBits = $clog2(Cfg.samples_per_block / 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       sample_valid_i,
    input logic        [WordBits-1:0] sample_word_i,
    input bz_iq_pair_t                sample_pair_i,
    input logic                       correlate_i,
    input logic                       active_i,

    output logic                       valid_o,
    output logic        [WordBits-1:0] word_o,
    output bz_iq_pair_t                pair_o,
    output logic                       active_o
);

  logic                       valid_q;
  logic        [WordBits-1:0] word_q;
  bz_iq_pair_t                pair_q;
  logic                       active_q;

  // Input register
  // Coast and idle slots see zero samples from here on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      word_q   <= '0;
      active_q <= 1'b0;
    end else begin
      valid_q  <= sample_valid_i;
      word_q   <= sample_word_i;
      active_q <= sample_valid_i && active_i;
    end
  end

  always_ff @(posedge clk_i) begin
    pair_q <= (sample_valid_i && correlate_i) ? sample_pair_i : '0;
  end

  // Alignment with the replica output
  if (Delay == 0) begin : gen_no_delay

    assign valid_o  = valid_q;
    assign word_o   = word_q;
    assign pair_o   = pair_q;
    assign active_o = active_q;

  end else begin : gen_delay

    logic        [Delay-1:0]               valid_line_q;
    logic        [Delay-1:0][WordBits-1:0] word_line_q;
    bz_iq_pair_t [Delay-1:0]               pair_line_q;
    logic        [Delay-1:0]               active_line_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_line_q  <= '0;
        word_line_q   <= '0;
        active_line_q <= '0;
      end else begin
        valid_line_q[0]  <= valid_q;
        word_line_q[0]   <= word_q;
        active_line_q[0] <= active_q;
        for (int unsigned stage = 1; stage < Delay; stage++) begin
          valid_line_q[stage]  <= valid_line_q[stage-1];
          word_line_q[stage]   <= word_line_q[stage-1];
          active_line_q[stage] <= active_line_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      pair_line_q[0] <= pair_q;
      for (int unsigned stage = 1; stage < Delay; stage++) begin
        pair_line_q[stage] <= pair_line_q[stage-1];
      end
    end

    assign valid_o  = valid_line_q[Delay-1];
    assign word_o   = word_line_q[Delay-1];
    assign pair_o   = pair_line_q[Delay-1];
    assign active_o = active_line_q[Delay-1];

  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_words_in_order :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (sample_valid_i && (sample_word_i != '1)) |=>
      (sample_valid_i && (sample_word_i == $past(
      sample_word_i
  ) + 1'b1)))
  else $error("sample word %0d does not follow word %0d", sample_word_i, $past(sample_word_i));

  a_slot_starts_at_word_zero :
  assert property (@(posedge clk_i) disable iff (in_reset) (sample_valid_i && !$past(
      sample_valid_i
  )) |-> (sample_word_i == '0))
  else $error("sample stream starts at word %0d", sample_word_i);

  a_active_needs_valid :
  assert property (@(posedge clk_i) disable iff (in_reset) active_o |-> valid_o);
`endif

endmodule

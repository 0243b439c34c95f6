// NCO state at the epoch sample, labelled with its slot
module bz_corr_capture
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            load_i,
    input logic      [       ChanBits-1:0] channel_i,
    input logic      [        GenBits-1:0] generation_i,
    input logic                            active_i,
    input bz_index_t                       block_i,
    input logic                            epoch_i,
    input logic      [BlockOffsetBits-1:0] epoch_offset_i,

    input logic    capture_valid_i,
    input bz_nco_t capture_nco_i,

    output logic      latch_valid_o,
    output bz_latch_t latch_o
);

  logic      [       ChanBits-1:0] channel_q;
  logic      [        GenBits-1:0] generation_q;
  logic                            active_q;
  bz_index_t                       block_q;
  logic                            epoch_q;
  logic      [BlockOffsetBits-1:0] epoch_offset_q;

  // The replica reports the capture after the slot's last sample, while the
  // labels taken at its first word are still held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_q <= '0;
      generation_q <= '0;
      active_q <= 1'b0;
      block_q <= '0;
      epoch_q <= 1'b0;
      epoch_offset_q <= '0;
    end else if (load_i) begin
      channel_q <= channel_i;
      generation_q <= generation_i;
      active_q <= active_i;
      block_q <= block_i;
      epoch_q <= epoch_i;
      epoch_offset_q <= epoch_offset_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_valid_o <= 1'b0;
    end else begin
      latch_valid_o <= capture_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_i) begin
      latch_o <= '{
          channel: channel_q,
          generation: generation_q,
          active: active_q,
          block: block_q,
          offset: epoch_offset_q,
          nco: capture_nco_i
      };
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_capture_needs_epoch :
  assert property (@(posedge clk_i) disable iff (in_reset) capture_valid_i |-> epoch_q)
  else $error("capture for channel %0d, whose block carries no epoch", channel_q);

  logic captured_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
    end else if (load_i || capture_valid_i) begin
      captured_q <= capture_valid_i;
    end
  end

  a_one_capture_per_slot :
  assert property (@(posedge clk_i) disable iff (in_reset) capture_valid_i |-> !captured_q)
  else $error("second capture for channel %0d", channel_q);

  // A capture that came after the next slot took the labels would be
  // reported against the wrong channel.
  a_capture_before_next_slot :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (load_i && epoch_q) |-> (captured_q || capture_valid_i))
  else $error("channel %0d: no capture before the next slot", channel_q);
`endif

endmodule

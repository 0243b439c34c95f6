// The capture against its m13 copy, with the same inputs. The only
// assumption is the capture's own a_capture_needs_epoch: the slice reports a
// capture only for a slot whose labels carry an epoch, which every track
// run checks.
module m13_miter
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
    input logic                            capture_valid_i,
    input bz_nco_t                         capture_nco_i
);

  logic      original_valid;
  logic      mutant_valid;
  bz_latch_t original_latch;
  bz_latch_t mutant_latch;

  bz_corr_capture u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (load_i),
      .channel_i      (channel_i),
      .generation_i   (generation_i),
      .active_i       (active_i),
      .block_i        (block_i),
      .epoch_i        (epoch_i),
      .epoch_offset_i (epoch_offset_i),
      .capture_valid_i(capture_valid_i),
      .capture_nco_i  (capture_nco_i),
      .latch_valid_o  (original_valid),
      .latch_o        (original_latch)
  );

  bz_corr_capture_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (load_i),
      .channel_i      (channel_i),
      .generation_i   (generation_i),
      .active_i       (active_i),
      .block_i        (block_i),
      .epoch_i        (epoch_i),
      .epoch_offset_i (epoch_offset_i),
      .capture_valid_i(capture_valid_i),
      .capture_nco_i  (capture_nco_i),
      .latch_valid_o  (mutant_valid),
      .latch_o        (mutant_latch)
  );

  // Epoch label as the capture holds it
  logic epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 1'b0;
    end else if (load_i) begin
      epoch_q <= epoch_i;
    end
  end

  // Both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) assume (!capture_valid_i || epoch_q);
  end

  // The latch data has no reset and counts only with its valid
  always_comb begin
    if (started_q) begin
      assert (original_valid == mutant_valid);
      assert (!original_valid || (original_latch == mutant_latch));
    end
  end

endmodule

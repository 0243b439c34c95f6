// The capture against its m46 copy, with the same inputs, at the small
// configuration. Neither copy's banks can be reset, so the miter leaves
// read_sample_o out and asserts instead that both copies drive the same bank
// writes. The read path takes only the shared read inputs and the bank
// contents, so equal writes give equal samples.
module m46_miter
  import bz_pkg::*;
  import bz_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             start_i,
    input logic             stop_i,
    input logic             at_index_i,
    input bz_index_t        capture_index_i,
    input logic      [ 3:0] req_shift_i,
    input logic      [31:0] mix_rate_i,
    input logic      [31:0] dec_rate_i,

    input logic     beat_valid_i,
    input bz_beat_t beat_i,
    input logic     time_lost_i,

    input logic                              read_valid_i,
    input bz_acq_lane_index_t                read_index_i,
    input logic               [         1:0] read_period_i
);

  localparam bz_cfg_t Cfg = BZ_CFG_SMALL;
  localparam logic [1:0] CapIdle = 2'd0;

  logic      original_started;
  bz_index_t original_start_index;
  logic      original_done;
  logic      original_gap;
  logic      mutant_started;
  bz_index_t mutant_start_index;
  logic      mutant_done;
  logic      mutant_gap;

  bz_iq_t [AcqLanes-1:0] original_samples;
  bz_iq_t [AcqLanes-1:0] mutant_samples;

  bz_acq_capture #(
      .Cfg(Cfg)
  ) u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .stop_i         (stop_i),
      .at_index_i     (at_index_i),
      .capture_index_i(capture_index_i),
      .req_shift_i    (req_shift_i),
      .mix_rate_i     (mix_rate_i),
      .dec_rate_i     (dec_rate_i),
      .started_o      (original_started),
      .start_index_o  (original_start_index),
      .done_o         (original_done),
      .gap_o          (original_gap),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .time_lost_i    (time_lost_i),
      .read_valid_i   (read_valid_i),
      .read_index_i   (read_index_i),
      .read_period_i  (read_period_i),
      .read_sample_o  (original_samples)
  );

  bz_acq_capture_mutant #(
      .Cfg(Cfg)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .stop_i         (stop_i),
      .at_index_i     (at_index_i),
      .capture_index_i(capture_index_i),
      .req_shift_i    (req_shift_i),
      .mix_rate_i     (mix_rate_i),
      .dec_rate_i     (dec_rate_i),
      .started_o      (mutant_started),
      .start_index_o  (mutant_start_index),
      .done_o         (mutant_done),
      .gap_o          (mutant_gap),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .time_lost_i    (time_lost_i),
      .read_valid_i   (read_valid_i),
      .read_index_i   (read_index_i),
      .read_period_i  (read_period_i),
      .read_sample_o  (mutant_samples)
  );

  // Both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Every flop outside the read path matches its copy, except the time-lost
  // flag while the capture is idle. The flops without a reset power up alike
  // in both copies.
  logic unreset_same;
  logic reset_same;
  logic [AcqLanes-1:0] bank_same;

  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_bank_same
    assign bank_same[lane] = (u_original.g_bank[lane].word_q == u_mutant.g_bank[lane].word_q)
        && (u_original.g_bank[lane].write_addr_q == u_mutant.g_bank[lane].write_addr_q);
  end

  always_comb begin
    unreset_same = (u_original.beat_q == u_mutant.beat_q)
                && (u_original.at_index_q == u_mutant.at_index_q)
                && (u_original.capture_index_q == u_mutant.capture_index_q)
                && (u_original.expected_low_q == u_mutant.expected_low_q)
                && (u_original.expected_high_q == u_mutant.expected_high_q)
                && (original_start_index == mutant_start_index)
                && (u_original.sum_out_i_q == u_mutant.sum_out_i_q)
                && (u_original.sum_out_q_q == u_mutant.sum_out_q_q)
                && (u_original.sum_count_q == u_mutant.sum_count_q)
                && (u_original.sample_q == u_mutant.sample_q)
                && (u_original.sample_index_q == u_mutant.sample_index_q)
                && (u_original.mix_rate_q == u_mutant.mix_rate_q)
                && (u_original.dec_rate_q == u_mutant.dec_rate_q)
                && (u_original.req_shift_q == u_mutant.req_shift_q)
                && (&bank_same);

    reset_same = (u_original.beat_valid_q == u_mutant.beat_valid_q)
              && (u_original.state_q == u_mutant.state_q)
              && (original_started == mutant_started) && (original_gap == mutant_gap)
              && (u_original.theta_q == u_mutant.theta_q)
              && (u_original.decimation_q == u_mutant.decimation_q)
              && (u_original.unit_ratio_q == u_mutant.unit_ratio_q)
              && (u_original.sum_i_q == u_mutant.sum_i_q)
              && (u_original.sum_q_q == u_mutant.sum_q_q)
              && (u_original.sample_count_q == u_mutant.sample_count_q)
              && (u_original.sum_valid_q == u_mutant.sum_valid_q)
              && (u_original.sample_valid_q == u_mutant.sample_valid_q)
              && (u_original.write_q == u_mutant.write_q)
              && (original_done == mutant_done)
              && ((u_original.time_lost_q == u_mutant.time_lost_q)
                  || (u_original.state_q == CapIdle));
  end

  always_comb begin
    if (!started_q) assume (unreset_same);
  end

  always_comb begin
    if (started_q) begin
      assert (unreset_same && reset_same);
    end
  end

endmodule

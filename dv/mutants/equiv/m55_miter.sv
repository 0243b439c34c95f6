// The peak scan against its m55 copy, with the same inputs. The only
// assumption is that the flops without a reset power up alike in both
// copies. The lane sums of the two copies differ only until the first start,
// which clears them, and until then the unit stays idle and adds nothing.
module m55_miter
  import bz_pkg::*;
  import bz_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input logic                    stop_i,
    input logic                    search_done_i,
    input logic [AcqIndexBits-1:0] exclusion_code_i,
    input logic [  AcqBinBits-1:0] exclusion_bins_i,
    input logic [  AcqBinBits-1:0] bin_count_i,
    input logic [            15:0] peak_ratio_i,
    input logic [            15:0] mean_ratio_i,

    input logic          [  AcqLanes-1:0]                        scan_valid_i,
    input bz_acq_index_t [  AcqLanes-1:0]                        scan_tau_i,
    input logic          [  AcqLanes-1:0][1:0][AcqValueBits-1:0] scan_value_i,
    input logic          [AcqBinBits-1:0]                        scan_bin_i
);

  localparam logic [2:0] PeakIdle = 3'd0;

  logic                            original_done;
  bz_acq_peak_t [ AcqNumPeaks-1:0] original_peaks;
  logic         [            63:0] original_sum;
  logic         [AcqValueBits-1:0] original_mean;
  logic                            original_pass;

  logic                            mutant_done;
  bz_acq_peak_t [ AcqNumPeaks-1:0] mutant_peaks;
  logic         [            63:0] mutant_sum;
  logic         [AcqValueBits-1:0] mutant_mean;
  logic                            mutant_pass;

  bz_acq_peak u_original (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .stop_i          (stop_i),
      .search_done_i   (search_done_i),
      .exclusion_code_i(exclusion_code_i),
      .exclusion_bins_i(exclusion_bins_i),
      .bin_count_i     (bin_count_i),
      .peak_ratio_i    (peak_ratio_i),
      .mean_ratio_i    (mean_ratio_i),
      .scan_valid_i    (scan_valid_i),
      .scan_tau_i      (scan_tau_i),
      .scan_value_i    (scan_value_i),
      .scan_bin_i      (scan_bin_i),
      .done_o          (original_done),
      .peaks_o         (original_peaks),
      .sum_o           (original_sum),
      .mean_o          (original_mean),
      .pass_o          (original_pass)
  );

  bz_acq_peak_mutant u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .stop_i          (stop_i),
      .search_done_i   (search_done_i),
      .exclusion_code_i(exclusion_code_i),
      .exclusion_bins_i(exclusion_bins_i),
      .bin_count_i     (bin_count_i),
      .peak_ratio_i    (peak_ratio_i),
      .mean_ratio_i    (mean_ratio_i),
      .scan_valid_i    (scan_valid_i),
      .scan_tau_i      (scan_tau_i),
      .scan_value_i    (scan_value_i),
      .scan_bin_i      (scan_bin_i),
      .done_o          (mutant_done),
      .peaks_o         (mutant_peaks),
      .sum_o           (mutant_sum),
      .mean_o          (mutant_mean),
      .pass_o          (mutant_pass)
  );

  // Both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Set by the first start after a reset
  logic searched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      searched_q <= 1'b0;
    end else if (start_i) begin
      searched_q <= 1'b1;
    end
  end

  // Lists, sequencers and lanes
  logic [AcqLanes-1:0] lane_unreset_same;
  logic [AcqLanes-1:0] lane_reset_same;
  logic [AcqLanes-1:0] lane_quiet;

  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_lane
    assign lane_unreset_same[lane] =
        (u_original.g_lane[lane].odd_tau_q == u_mutant.g_lane[lane].odd_tau_q)
        && (u_original.g_lane[lane].odd_value_q == u_mutant.g_lane[lane].odd_value_q)
        && (u_original.g_lane[lane].sum_value_q == u_mutant.g_lane[lane].sum_value_q)
        && (u_original.g_lane[lane].u_list.point_q == u_mutant.g_lane[lane].u_list.point_q);
    assign lane_reset_same[lane] =
        (u_original.g_lane[lane].sum_valid_q == u_mutant.g_lane[lane].sum_valid_q)
        && (u_original.g_lane[lane].u_list.insert_q == u_mutant.g_lane[lane].u_list.insert_q)
        && (u_original.g_lane[lane].u_list.list_q == u_mutant.g_lane[lane].u_list.list_q);
    assign lane_quiet[lane] = !u_original.g_lane[lane].sum_valid_q;
  end

  logic unreset_same;
  logic reset_same;
  logic lanes_same;

  always_comb begin
    unreset_same = (&lane_unreset_same)
                && (u_original.odd_bin_q == u_mutant.odd_bin_q)
                && (u_original.u_result_list.point_q == u_mutant.u_result_list.point_q)
                && (u_original.peak_left_q == u_mutant.peak_left_q)
                && (u_original.peak_right_q == u_mutant.peak_right_q)
                && (u_original.mean_left_q == u_mutant.mean_left_q)
                && (u_original.mean_right_q == u_mutant.mean_right_q)
                && (u_original.peak_greater_q == u_mutant.peak_greater_q)
                && (u_original.mean_greater_q == u_mutant.mean_greater_q)
                && (original_mean == mutant_mean)
                && (u_original.u_mean.divisor_q == u_mutant.u_mean.divisor_q)
                && (u_original.u_mean.remainder_q == u_mutant.u_mean.remainder_q)
                && (u_original.u_mean.quotient_q == u_mutant.u_mean.quotient_q)
                && (u_original.u_peak_product.a_q == u_mutant.u_peak_product.a_q)
                && (u_original.u_peak_product.high_q == u_mutant.u_peak_product.high_q)
                && (u_original.u_peak_product.low_q == u_mutant.u_peak_product.low_q)
                && (u_original.u_scale_product.a_q == u_mutant.u_scale_product.a_q)
                && (u_original.u_scale_product.high_q == u_mutant.u_scale_product.high_q)
                && (u_original.u_scale_product.low_q == u_mutant.u_scale_product.low_q)
                && (u_original.u_grid_product.a_q == u_mutant.u_grid_product.a_q)
                && (u_original.u_grid_product.high_q == u_mutant.u_grid_product.high_q)
                && (u_original.u_grid_product.low_q == u_mutant.u_grid_product.low_q);

    reset_same = (&lane_reset_same)
              && (u_original.state_q == u_mutant.state_q)
              && (u_original.step_q == u_mutant.step_q)
              && (u_original.sum_active_q == u_mutant.sum_active_q)
              && (u_original.sum_step_q == u_mutant.sum_step_q)
              && (u_original.chunk_q == u_mutant.chunk_q)
              && (u_original.arith_start == u_mutant.arith_start)
              && (original_done == mutant_done)
              && (u_original.lane_high_q == u_mutant.lane_high_q)
              && (u_original.lane_carry_q == u_mutant.lane_carry_q)
              && (u_original.odd_pending_q == u_mutant.odd_pending_q)
              && (u_original.sum_low_q == u_mutant.sum_low_q)
              && (u_original.sum_high_q == u_mutant.sum_high_q)
              && (u_original.sum_carry_q == u_mutant.sum_carry_q)
              && (u_original.u_result_list.insert_q == u_mutant.u_result_list.insert_q)
              && (u_original.u_result_list.list_q == u_mutant.u_result_list.list_q)
              && (u_original.u_mean.count_q == u_mutant.u_mean.count_q)
              && (u_original.u_mean.done_o == u_mutant.u_mean.done_o)
              && (u_original.u_peak_product.count_q == u_mutant.u_peak_product.count_q)
              && (u_original.u_peak_product.done_o == u_mutant.u_peak_product.done_o)
              && (u_original.u_scale_product.count_q == u_mutant.u_scale_product.count_q)
              && (u_original.u_scale_product.done_o == u_mutant.u_scale_product.done_o)
              && (u_original.u_grid_product.count_q == u_mutant.u_grid_product.count_q)
              && (u_original.u_grid_product.done_o == u_mutant.u_grid_product.done_o);

    // Before the first start the unit is idle, adds nothing and holds its
    // lane sums at their reset values
    if (searched_q) begin
      lanes_same = u_original.lane_low_q == u_mutant.lane_low_q;
    end else begin
      lanes_same = (u_original.state_q == PeakIdle) && (&lane_quiet)
                && (u_original.lane_carry_q == '0) && (u_original.lane_high_q == '0)
                && (u_original.lane_low_q == '0) && (u_mutant.lane_low_q == '1);
    end
  end

  always_comb begin
    if (!started_q) assume (unreset_same);
  end

  always_comb begin
    if (started_q) begin
      assert (unreset_same && reset_same && lanes_same);
      assert ((original_peaks == mutant_peaks) && (original_sum == mutant_sum)
              && (original_pass == mutant_pass));
    end
  end

endmodule

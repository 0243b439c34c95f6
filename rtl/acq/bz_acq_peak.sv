// Peak scan and result. Each lane inserts the final values of a bin into its
// own list, the even point of a pair first and the odd one a cycle later,
// and adds them to its share of the grid sum. After the last bin the lane
// lists are merged into one, and the mean and both pass tests are formed
// with sequential multipliers, a divider and compares of 16 bits a cycle.
module bz_acq_peak
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // job control
    input logic                    start_i,
    input logic                    stop_i,
    input logic                    search_done_i,
    input logic [AcqIndexBits-1:0] exclusion_code_i,
    input logic [  AcqBinBits-1:0] exclusion_bins_i,
    input logic [  AcqBinBits-1:0] bin_count_i,
    input logic [            15:0] peak_ratio_i,
    input logic [            15:0] mean_ratio_i,

    // final values of a bin
    input logic          [  AcqLanes-1:0]                        scan_valid_i,
    input bz_acq_index_t [  AcqLanes-1:0]                        scan_tau_i,
    input logic          [  AcqLanes-1:0][1:0][AcqValueBits-1:0] scan_value_i,
    input logic          [AcqBinBits-1:0]                        scan_bin_i,

    // result
    output logic                            done_o,
    output bz_acq_peak_t [ AcqNumPeaks-1:0] peaks_o,
    output logic         [            63:0] sum_o,
    output logic         [AcqValueBits-1:0] mean_o,
    output logic                            pass_o
);

  localparam int unsigned PointBits = $clog2(Cfg.fft_points);
  localparam int unsigned HalfBits = 32;
  localparam int unsigned MeanDividendBits = 64 - PointBits;
  localparam int unsigned WideBits = 80;
  localparam int unsigned ChunkBits = 16;
  localparam int unsigned RatioBits = 16;
  localparam int unsigned RatioUnitBits = 8;
  localparam int unsigned SumSteps = 2 * AcqLanes;
  localparam int unsigned SumStepBits = $clog2(SumSteps);
  localparam int unsigned Chunks = WideBits / ChunkBits;
  localparam int unsigned MergeSteps = AcqLanes * AcqNumPeaks;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [WideBits-1:0] wide_t;

  typedef enum logic [2:0] {
    PEAK_IDLE,
    PEAK_SCAN,
    PEAK_MERGE,
    PEAK_ARITH,
    PEAK_COMPARE
  } state_e;

  state_e state_q;

  // Lane lists and sums
  bz_acq_peak_t [AcqLanes-1:0][AcqNumPeaks-1:0] lane_list;
  half_t [AcqLanes-1:0] lane_low_q;
  half_t [AcqLanes-1:0] lane_high_q;
  logic [AcqLanes-1:0] lane_carry_q;
  logic odd_pending_q;
  logic [AcqBinBits-1:0] odd_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_pending_q <= 1'b0;
    end else begin
      odd_pending_q <= scan_valid_i[0] && state_q == PEAK_SCAN;
    end
  end

  always_ff @(posedge clk_i) begin
    odd_bin_q <= scan_bin_i;
  end

  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_lane
    bz_acq_peak_t point;
    bz_acq_index_t odd_tau_q;
    logic [AcqValueBits-1:0] odd_value_q;
    logic [AcqValueBits-1:0] value;
    logic insert;
    logic [HalfBits:0] low_sum;

    always_ff @(posedge clk_i) begin
      if (scan_valid_i[lane]) begin
        odd_tau_q   <= scan_tau_i[lane] | bz_acq_index_t'(1);
        odd_value_q <= scan_value_i[lane][1];
      end
    end

    assign insert = (scan_valid_i[lane] || odd_pending_q) && state_q == PEAK_SCAN;
    assign value = odd_pending_q ? odd_value_q : scan_value_i[lane][0];
    assign point = '{
            valid: 1'b1,
            value: value,
            tau: odd_pending_q ? odd_tau_q : scan_tau_i[lane],
            bin: odd_pending_q ? odd_bin_q : scan_bin_i
        };
    // The sum takes the point a cycle after its insert, from a flop
    logic                    sum_valid_q;
    logic [AcqValueBits-1:0] sum_value_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum_valid_q <= 1'b0;
      end else begin
        sum_valid_q <= insert && !start_i;
      end
    end

    always_ff @(posedge clk_i) begin
      sum_value_q <= value;
    end

    assign low_sum = {1'b0, lane_low_q[lane]} + {1'b0, sum_value_q};

    bz_acq_peak_list #(
        .Cfg(Cfg)
    ) u_list (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clear_i         (start_i),
        .insert_i        (insert),
        .point_i         (point),
        .exclusion_code_i(exclusion_code_i),
        .exclusion_bins_i(exclusion_bins_i),
        .list_o          (lane_list[lane])
    );

    // The carry of the low word reaches the high word a cycle later
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_low_q[lane]   <= '0;
        lane_high_q[lane]  <= '0;
        lane_carry_q[lane] <= 1'b0;
      end else if (start_i) begin
        lane_low_q[lane]   <= '0;
        lane_high_q[lane]  <= '0;
        lane_carry_q[lane] <= 1'b0;
      end else begin
        lane_carry_q[lane] <= sum_valid_q && low_sum[HalfBits];
        lane_high_q[lane]  <= lane_high_q[lane] + half_t'(lane_carry_q[lane]);
        if (sum_valid_q) begin
          lane_low_q[lane] <= low_sum[HalfBits-1:0];
        end
      end
    end
  end

  // Merge, lane 0 first, each lane from its best entry
  logic [$clog2(MergeSteps+1)-1:0] step_q;
  logic [2:0] merge_lane;
  logic [1:0] merge_entry;
  bz_acq_peak_t merge_point;
  logic merge_insert;
  bz_acq_peak_t [AcqNumPeaks-1:0] result_list;

  assign merge_lane   = step_q[4:2];
  assign merge_entry  = step_q[1:0];
  assign merge_point  = lane_list[merge_lane][merge_entry];
  assign merge_insert = state_q == PEAK_MERGE && int'(step_q) < MergeSteps && merge_point.valid;

  bz_acq_peak_list #(
      .Cfg(Cfg)
  ) u_result_list (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (start_i),
      .insert_i        (merge_insert),
      .point_i         (merge_point),
      .exclusion_code_i(exclusion_code_i),
      .exclusion_bins_i(exclusion_bins_i),
      .list_o          (result_list)
  );

  // Grid sum, one lane every two cycles: low words, then high words
  half_t sum_low_q;
  half_t sum_high_q;
  logic sum_carry_q;
  logic [HalfBits:0] sum_low_next;
  logic [2:0] sum_lane;

  // The sum keeps its own copy of the first 16 merge steps, so that its
  // lane select and enable do not share the step count's nets with the
  // merge of the lane lists.
  logic sum_active_q;
  logic [SumStepBits-1:0] sum_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_active_q <= 1'b0;
      sum_step_q   <= '0;
    end else if (stop_i) begin
      sum_active_q <= 1'b0;
    end else if (state_q == PEAK_SCAN && search_done_i) begin
      sum_active_q <= 1'b1;
      sum_step_q   <= '0;
    end else if (sum_active_q) begin
      sum_active_q <= sum_step_q != '1;
      sum_step_q   <= sum_step_q + 1'b1;
    end
  end

  assign sum_lane = sum_step_q[3:1];
  assign sum_low_next = {1'b0, sum_low_q} + {1'b0, lane_low_q[sum_lane]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_low_q   <= '0;
      sum_high_q  <= '0;
      sum_carry_q <= 1'b0;
    end else if (start_i) begin
      sum_low_q   <= '0;
      sum_high_q  <= '0;
      sum_carry_q <= 1'b0;
    end else if (sum_active_q) begin
      if (!sum_step_q[0]) begin
        sum_low_q   <= sum_low_next[HalfBits-1:0];
        sum_carry_q <= sum_low_next[HalfBits];
      end else begin
        sum_high_q <= sum_high_q + lane_high_q[sum_lane] + half_t'(sum_carry_q);
      end
    end
  end

  assign sum_o = {sum_high_q, sum_low_q};

  // Mean and pass-test products
  logic arith_start;
  logic mean_busy, mean_done;
  logic [MeanDividendBits-1:0] mean_quotient;
  logic [AcqBinBits-1:0] mean_remainder;
  logic peak_busy, peak_done;
  logic [47:0] peak_product;
  logic scale_busy, scale_done;
  logic [AcqValueBits+AcqBinBits-1:0] scale_product;
  logic grid_busy, grid_done;
  logic [WideBits-1:0] grid_product;
  logic [AcqValueBits-1:0] first_value;
  logic [AcqValueBits-1:0] second_value;

  assign first_value  = result_list[0].valid ? result_list[0].value : '0;
  assign second_value = result_list[1].valid ? result_list[1].value : '0;

  bz_acq_div_seq #(
      .DividendBits(MeanDividendBits),
      .DivisorBits (AcqBinBits)
  ) u_mean (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (arith_start),
      .dividend_i (sum_o[63:PointBits]),
      .divisor_i  (bin_count_i),
      .busy_o     (mean_busy),
      .done_o     (mean_done),
      .quotient_o (mean_quotient),
      .remainder_o(mean_remainder)
  );

  bz_acq_mul_seq #(
      .ABits(RatioBits),
      .BBits(AcqValueBits)
  ) u_peak_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (arith_start),
      .a_i      (peak_ratio_i),
      .b_i      (second_value),
      .busy_o   (peak_busy),
      .done_o   (peak_done),
      .product_o(peak_product)
  );

  bz_acq_mul_seq #(
      .ABits(AcqBinBits),
      .BBits(AcqValueBits)
  ) u_scale_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (arith_start),
      .a_i      (bin_count_i),
      .b_i      (first_value),
      .busy_o   (scale_busy),
      .done_o   (scale_done),
      .product_o(scale_product)
  );

  bz_acq_mul_seq #(
      .ABits(RatioBits),
      .BBits(64)
  ) u_grid_product (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (arith_start),
      .a_i      (mean_ratio_i),
      .b_i      (sum_o),
      .busy_o   (grid_busy),
      .done_o   (grid_done),
      .product_o(grid_product)
  );

  // Compares from the low chunk up
  wide_t peak_left_q, peak_right_q;
  wide_t mean_left_q, mean_right_q;
  logic peak_greater_q;
  logic mean_greater_q;
  logic [2:0] chunk_q;

  function automatic logic chunk_greater(logic [ChunkBits-1:0] left, logic [ChunkBits-1:0] right,
                                         logic below);
    return (left > right) || (left == right && below);
  endfunction

  always_ff @(posedge clk_i) begin
    if (state_q == PEAK_ARITH) begin
      peak_left_q <= wide_t'(first_value) << RatioUnitBits;
      peak_right_q <= wide_t'(peak_product);
      mean_left_q <= wide_t'(scale_product) << (RatioUnitBits + PointBits);
      mean_right_q <= grid_product;
      peak_greater_q <= 1'b0;
      mean_greater_q <= 1'b0;
    end else if (state_q == PEAK_COMPARE) begin
      peak_left_q <= peak_left_q >> ChunkBits;
      peak_right_q <= peak_right_q >> ChunkBits;
      mean_left_q <= mean_left_q >> ChunkBits;
      mean_right_q <= mean_right_q >> ChunkBits;
      peak_greater_q <= chunk_greater(
          peak_left_q[ChunkBits-1:0], peak_right_q[ChunkBits-1:0], peak_greater_q
      );
      mean_greater_q <= chunk_greater(
          mean_left_q[ChunkBits-1:0], mean_right_q[ChunkBits-1:0], mean_greater_q
      );
    end
  end

  // Sequence
  logic arith_busy;

  assign arith_busy = mean_busy || peak_busy || scale_busy || grid_busy || arith_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PEAK_IDLE;
      step_q <= '0;
      chunk_q <= '0;
      arith_start <= 1'b0;
      done_o <= 1'b0;
    end else begin
      arith_start <= 1'b0;
      done_o <= 1'b0;
      if (stop_i) begin
        state_q <= PEAK_IDLE;
      end else begin
        case (state_q)
          PEAK_IDLE: begin
            if (start_i) begin
              state_q <= PEAK_SCAN;
            end
          end
          PEAK_SCAN: begin
            if (search_done_i) begin
              step_q  <= '0;
              state_q <= PEAK_MERGE;
            end
          end
          PEAK_MERGE: begin
            step_q <= step_q + 1'b1;
            // One more cycle for the insert stage of the result list
            if (int'(step_q) == MergeSteps) begin
              arith_start <= 1'b1;
              state_q <= PEAK_ARITH;
            end
          end
          PEAK_ARITH: begin
            if (!arith_busy) begin
              chunk_q <= 3'(Chunks);
              state_q <= PEAK_COMPARE;
            end
          end
          default: begin
            chunk_q <= chunk_q - 1'b1;
            if (chunk_q == 3'd1) begin
              done_o  <= 1'b1;
              state_q <= PEAK_IDLE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mean_done) begin
      mean_o <= mean_quotient[AcqValueBits-1:0];
    end
  end

  assign peaks_o = result_list;
  assign pass_o  = peak_greater_q && mean_greater_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{mean_remainder, mean_quotient, peak_done, scale_done, grid_done,
                    sum_o[PointBits-1:0]};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_lanes_in_step :
  assert property (@(posedge clk_i) disable iff (in_reset) scan_valid_i[0] |-> &scan_valid_i)
  else $error("bz_acq_peak: lanes out of step");

  a_pairs_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) scan_valid_i[0] |=> !scan_valid_i[0])
  else $error("bz_acq_peak: two pairs in consecutive cycles");

  a_scan_in_scan :
  assert property (@(posedge clk_i) disable iff (in_reset)
    scan_valid_i[0] |-> state_q == PEAK_SCAN || stop_i)
  else $error("bz_acq_peak: final values outside the scan");

  a_sum_step_copy :
  assert property (@(posedge clk_i) disable iff (in_reset)
    sum_active_q == (state_q == PEAK_MERGE && int'(step_q) < SumSteps)
        && (!sum_active_q || sum_step_q == step_q[SumStepBits-1:0]))
  else $error("bz_acq_peak: grid sum step %0d differs from merge step %0d", sum_step_q, step_q);

  a_mean_fits :
  assert property (@(posedge clk_i) disable iff (in_reset)
    mean_done |-> mean_quotient[MeanDividendBits-1:AcqValueBits] == '0)
  else $error("bz_acq_peak: grid mean beyond 32 bits");
`endif

endmodule

// Search over the Doppler bins. For every period of a bin the sequencer runs
// a forward job, whose load port pre-rotates the captured samples and whose
// post port multiplies the spectrum by the shifted code spectrum, and then an
// inverse job, whose outputs are squared and added into the accumulator. The
// accumulator keeps the pair tau, tau + 1 of a lane in one word, read one
// cycle after the even point and written five cycles after that, so reads and
// writes of a bank always fall on alternate cycles.
module bz_acq_search
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t     Cfg         = BZ_CFG_DEFAULT,
    parameter int unsigned LoadLatency = 4,
    parameter int unsigned PostLatency = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // job control
    input  logic                  start_i,
    input  logic                  stop_i,
    input  logic [          31:0] bin_center_i,
    input  logic [          31:0] bin_step_i,
    input  logic [AcqBinBits-1:0] bin_count_i,
    input  logic [           4:0] prod_shift_i,
    input  logic [           3:0] power_shift_i,
    output logic                  done_o,

    // engine
    output logic               fft_valid_o,
    output bz_acq_fft_job_t    fft_job_o,
    input  logic               fft_ready_i,
    input  logic               fft_done_i,
    input  logic               load_valid_i,
    input  bz_acq_lane_index_t load_index_i,
    output bz_acq_lanes_t      load_data_o,
    input  logic               post_valid_i,
    input  bz_acq_lane_index_t post_index_i,
    input  bz_acq_lanes_t      post_data_i,
    output bz_acq_lanes_t      post_data_o,

    // capture reads, samples two cycles later
    output logic                              capture_valid_o,
    output bz_acq_lane_index_t                capture_index_o,
    output logic               [         1:0] capture_period_o,
    input  bz_iq_t             [AcqLanes-1:0] capture_sample_i,

    // code spectrum reads by bank, data one cycle later
    output logic          [AcqLanes-1:0] cache_valid_o,
    output bz_acq_index_t [AcqLanes-1:0] cache_addr_o,
    input  bz_acq_lanes_t                cache_data_i,

    // final values of a bin, the pair tau, tau + 1 of each lane
    output logic          [  AcqLanes-1:0]                        scan_valid_o,
    output bz_acq_index_t [  AcqLanes-1:0]                        scan_tau_o,
    output logic          [  AcqLanes-1:0][1:0][AcqValueBits-1:0] scan_value_o,
    output logic          [AcqBinBits-1:0]                        scan_bin_o
);

  localparam int unsigned Points = Cfg.fft_points;
  localparam int unsigned PointBits = $clog2(Points);
  localparam int unsigned Periods = Cfg.capture_periods;
  localparam int unsigned ResidualBits = 32 - PointBits;
  localparam int unsigned IndexLowBits = PointBits / 2;
  localparam int unsigned IndexHighBits = PointBits - IndexLowBits;
  localparam int unsigned AccDepth = Points / 16;
  localparam int unsigned QuarterSteps = 16;
  localparam int unsigned AccAddrBits = PointBits - 4;
  localparam int unsigned DrainCycles = 4;
  localparam int unsigned LowBits = 9;
  localparam int unsigned HighBits = AcqPointBits - LowBits;
  localparam int unsigned HighProductBits = AcqPointBits + HighBits;
  localparam int unsigned LowProductBits = AcqPointBits + LowBits + 1;
  localparam int unsigned PartBits = 6;
  localparam int unsigned CodeHighBits = AcqPointBits - 2 * PartBits;
  localparam int unsigned CodeHighProductBits = AcqPointBits + CodeHighBits;
  localparam int unsigned PartProductBits = AcqPointBits + PartBits + 1;
  localparam int unsigned CodeHighSumBits = CodeHighProductBits + 1;
  localparam int unsigned PartSumBits = PartProductBits + 1;
  localparam int unsigned LowSumBits = 33;
  localparam int unsigned WideBits = 2 * AcqPointBits + 2;
  localparam int unsigned UpperBits = WideBits - PartBits;
  localparam int unsigned SquareBits = 2 * AcqPointBits;
  localparam int unsigned PowerBits = SquareBits + 1;
  localparam logic signed [WideBits-1:0] ProductMax = WideBits'(65536);

  typedef logic [PointBits-1:0] index_t;
  typedef logic signed [HighProductBits-1:0] high_product_t;
  typedef logic signed [LowProductBits-1:0] low_product_t;
  typedef logic signed [CodeHighProductBits-1:0] code_high_product_t;
  typedef logic signed [PartProductBits-1:0] part_product_t;
  typedef logic signed [CodeHighSumBits-1:0] code_high_sum_t;
  typedef logic signed [PartSumBits-1:0] part_sum_t;
  typedef logic signed [LowSumBits-1:0] low_sum_t;
  typedef logic signed [WideBits-1:0] wide_t;
  typedef logic signed [UpperBits-1:0] upper_t;
  typedef logic [AcqValueBits-1:0] value_t;
  typedef logic [1:0] period_t;

  typedef enum logic [2:0] {
    SEARCH_IDLE,
    SEARCH_SETUP,
    SEARCH_FORWARD,
    SEARCH_FORWARD_RUN,
    SEARCH_INVERSE,
    SEARCH_INVERSE_RUN,
    SEARCH_DRAIN
  } state_e;

  // Quarter wave of round(4096 cos(2 pi r / 64))
  function automatic logic [12:0] quarter_cos(logic [4:0] step);
    case (step)
      5'd0: return 13'd4096;
      5'd1: return 13'd4076;
      5'd2: return 13'd4017;
      5'd3: return 13'd3920;
      5'd4: return 13'd3784;
      5'd5: return 13'd3612;
      5'd6: return 13'd3406;
      5'd7: return 13'd3166;
      5'd8: return 13'd2896;
      5'd9: return 13'd2598;
      5'd10: return 13'd2276;
      5'd11: return 13'd1931;
      5'd12: return 13'd1567;
      5'd13: return 13'd1189;
      5'd14: return 13'd799;
      5'd15: return 13'd401;
      default: return 13'd0;
    endcase
  endfunction

  // Magnitude and sign of the table cosine, from the quadrant
  function automatic logic [12:0] rotation_magnitude(logic [4:0] phase);
    logic [4:0] step;
    step = {1'b0, phase[3:0]};
    return quarter_cos(phase[4] ? 5'(QuarterSteps) - step : step);
  endfunction

  function automatic logic rotation_negative(logic [1:0] quadrant);
    return quadrant[1] ^ quadrant[0];
  endfunction

  // The sign goes onto the sample, which never takes -8
  function automatic logic signed [17:0] rotate(logic signed [SampleBits-1:0] sample,
                                                logic [5:0] phase);
    logic signed [SampleBits-1:0] signed_sample;
    signed_sample = rotation_negative(phase[5:4]) ? -sample : sample;
    return 18'(signed_sample * $signed({1'b0, rotation_magnitude(phase[4:0])}));
  endfunction

  // Sequencer
  state_e state_q;
  logic [31:0] rate_q;
  logic [AcqBinBits-1:0] bin_q;
  logic [AcqBinBits-1:0] setup_count_q;
  period_t period_q;
  logic [2:0] drain_q;
  logic last_period;
  logic last_bin;
  index_t rotation;
  logic [ResidualBits-1:0] residual;

  assign last_period = period_q == period_t'(Periods - 1);
  assign last_bin = bin_q == bin_count_i - 1'b1;
  assign rotation = rate_q[31-:PointBits];
  assign residual = rate_q[ResidualBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SEARCH_IDLE;
      rate_q <= '0;
      bin_q <= '0;
      setup_count_q <= '0;
      period_q <= '0;
      drain_q <= '0;
    end else if (stop_i) begin
      state_q <= SEARCH_IDLE;
    end else begin
      case (state_q)
        SEARCH_IDLE: begin
          if (start_i) begin
            rate_q <= bin_center_i;
            bin_q <= '0;
            period_q <= '0;
            setup_count_q <= bin_count_i >> 1;
            state_q <= SEARCH_SETUP;
          end
        end
        SEARCH_SETUP: begin
          if (setup_count_q == '0) begin
            state_q <= SEARCH_FORWARD;
          end else begin
            rate_q <= rate_q - bin_step_i;
            setup_count_q <= setup_count_q - 1'b1;
          end
        end
        SEARCH_FORWARD: begin
          if (fft_ready_i) begin
            state_q <= SEARCH_FORWARD_RUN;
          end
        end
        SEARCH_FORWARD_RUN: begin
          if (fft_done_i) begin
            state_q <= SEARCH_INVERSE;
          end
        end
        SEARCH_INVERSE: begin
          if (fft_ready_i) begin
            state_q <= SEARCH_INVERSE_RUN;
          end
        end
        SEARCH_INVERSE_RUN: begin
          if (fft_done_i) begin
            if (!last_period) begin
              period_q <= period_q + 1'b1;
              state_q  <= SEARCH_FORWARD;
            end else if (!last_bin) begin
              period_q <= '0;
              bin_q <= bin_q + 1'b1;
              rate_q <= rate_q + bin_step_i;
              state_q <= SEARCH_FORWARD;
            end else begin
              drain_q <= 3'(DrainCycles);
              state_q <= SEARCH_DRAIN;
            end
          end
        end
        default: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == 3'd1) begin
            state_q <= SEARCH_IDLE;
          end
        end
      endcase
    end
  end

  assign done_o = state_q == SEARCH_DRAIN && drain_q == 3'd1 && !stop_i;
  assign fft_valid_o = state_q == SEARCH_FORWARD || state_q == SEARCH_INVERSE;
  assign fft_job_o = '{
          inverse: state_q == SEARCH_INVERSE,
          load: state_q == SEARCH_FORWARD,
          writeback: state_q == SEARCH_FORWARD
      };

  logic forward_run;
  logic inverse_run;

  assign forward_run = state_q == SEARCH_FORWARD_RUN;
  assign inverse_run = state_q == SEARCH_INVERSE_RUN;

  // Pre-rotation on the load port
  logic [AcqLanes-1:0][ResidualBits+IndexHighBits-1:0] phase_high_q;
  logic [AcqLanes-1:0][ResidualBits+IndexLowBits-1:0] phase_low_q;
  logic [AcqLanes-1:0][31:0] phase_q;
  logic [AcqLanes-1:0][1:0][17:0] rotated_q;
  logic [AcqLanes-1:0][1:0][17:0] rotated_minus_q;

  assign capture_valid_o  = load_valid_i && forward_run;
  assign capture_index_o  = load_index_i;
  assign capture_period_o = period_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      phase_high_q[lane] <= residual * load_index_i[lane][PointBits-1:IndexLowBits];
      phase_low_q[lane] <= residual * load_index_i[lane][IndexLowBits-1:0];
      phase_q[lane] <= {phase_high_q[lane], IndexLowBits'(0)} + 32'(phase_low_q[lane]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      logic [5:0] cos_phase;
      logic [5:0] sin_phase;
      cos_phase = phase_q[lane][31:26];
      sin_phase = cos_phase - 6'(QuarterSteps);
      rotated_q[lane][0] <= rotate(capture_sample_i[lane].i, cos_phase);
      rotated_q[lane][1] <= rotate(capture_sample_i[lane].q, sin_phase);
      rotated_minus_q[lane][0] <= rotate(capture_sample_i[lane].q, cos_phase);
      rotated_minus_q[lane][1] <= rotate(capture_sample_i[lane].i, sin_phase);
      load_data_o[lane].re <= $signed(rotated_q[lane][0]) + $signed(rotated_q[lane][1]);
      load_data_o[lane].im <= $signed(rotated_minus_q[lane][0]) - $signed(rotated_minus_q[lane][1]);
    end
  end

  // Code spectrum reads, shifted by the bin rotation
  logic [AcqLanes-1:0][2:0] source_bank;
  index_t [AcqLanes-1:0] source_addr;
  logic [AcqLanes-1:0][2:0] source_bank_q;
  logic [AcqLanes-1:0][2:0] source_bank_d2_q;

  always_comb begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      index_t shifted;
      shifted = index_t'(post_index_i[lane]) - rotation;
      source_bank[lane] = bz_acq_lane(bz_acq_index_t'(shifted), PointBits);
      source_addr[lane] = index_t'(bz_acq_lane_addr(bz_acq_index_t'(shifted), PointBits));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_o <= '0;
    end else begin
      for (int unsigned bank = 0; bank < AcqLanes; bank++) begin
        cache_valid_o[bank] <= 1'b0;
        for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
          if (post_valid_i && forward_run && source_bank[lane] == 3'(bank)) begin
            cache_valid_o[bank] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < AcqLanes; bank++) begin
      for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
        if (source_bank[lane] == 3'(bank)) begin
          cache_addr_o[bank] <= bz_acq_index_t'(source_addr[lane]);
        end
      end
    end
    source_bank_q <= source_bank;
    source_bank_d2_q <= source_bank_q;
  end

  // Product, rounded, shifted and clamped
  bz_acq_lanes_t [2:0] spectrum_q;
  bz_acq_lanes_t code_q;

  always_ff @(posedge clk_i) begin
    spectrum_q[0] <= post_data_i;
    spectrum_q[1] <= spectrum_q[0];
    spectrum_q[2] <= spectrum_q[1];
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      code_q[lane] <= cache_data_i[source_bank_d2_q[lane]];
    end
  end

  // Scaling, one copy per lane
  // The shifts come straight from the configuration register and would fan
  // out to every lane's rounding add and shifters. Each lane keeps its own
  // copy of them and of the rounding term, a cycle behind the register,
  // which is written only while no job runs. Synthesis would merge the equal
  // copies without the attribute.
  logic [AcqLanes-1:0][4:0] prod_shift_q;
  logic [AcqLanes-1:0][3:0] power_shift_q;
  low_sum_t [AcqLanes-1:0] round_term_q;

  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      prod_shift_q[lane]  <= prod_shift_i;
      power_shift_q[lane] <= power_shift_i;
      round_term_q[lane]  <= (prod_shift_i == '0) ? '0 : low_sum_t'(1) <<< (prod_shift_i - 5'd1);
    end
  end

  // The code operand is split into a signed high part and two unsigned 6-bit
  // parts, so no multiplier is wider than 18 x 7. The final add keeps the low
  // sum's bottom bits aside because no other term reaches them.
  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_product
    bz_acq_point_t x;
    bz_acq_point_t c;
    logic signed [CodeHighBits-1:0] c_re_high, c_im_high;
    logic signed [PartBits:0] c_re_middle, c_im_middle;
    logic signed [PartBits:0] c_re_low, c_im_low;
    code_high_product_t re_re_high_q, im_im_high_q, re_im_high_q, im_re_high_q;
    part_product_t re_re_middle_q, im_im_middle_q, re_im_middle_q, im_re_middle_q;
    part_product_t re_re_low_q, im_im_low_q, re_im_low_q, im_re_low_q;
    code_high_sum_t real_high_q, imag_high_q;
    part_sum_t real_middle_q, imag_middle_q;
    low_sum_t real_low_q, imag_low_q;
    upper_t real_upper, imag_upper;
    wide_t real_q, imag_q;
    wide_t real_shifted_q, imag_shifted_q;

    assign x = spectrum_q[2][lane];
    assign c = code_q[lane];
    assign c_re_high = c.re[AcqPointBits-1:2*PartBits];
    assign c_im_high = c.im[AcqPointBits-1:2*PartBits];
    assign c_re_middle = $signed({1'b0, c.re[2*PartBits-1:PartBits]});
    assign c_im_middle = $signed({1'b0, c.im[2*PartBits-1:PartBits]});
    assign c_re_low = $signed({1'b0, c.re[PartBits-1:0]});
    assign c_im_low = $signed({1'b0, c.im[PartBits-1:0]});

    // Partial products
    always_ff @(posedge clk_i) begin
      re_re_high_q   <= x.re * c_re_high;
      im_im_high_q   <= x.im * c_im_high;
      re_im_high_q   <= x.re * c_im_high;
      im_re_high_q   <= x.im * c_re_high;
      re_re_middle_q <= x.re * c_re_middle;
      im_im_middle_q <= x.im * c_im_middle;
      re_im_middle_q <= x.re * c_im_middle;
      im_re_middle_q <= x.im * c_re_middle;
      re_re_low_q    <= x.re * c_re_low;
      im_im_low_q    <= x.im * c_im_low;
      re_im_low_q    <= x.re * c_im_low;
      im_re_low_q    <= x.im * c_re_low;
    end

    // High, middle and low sums, rounding in the low sum
    always_ff @(posedge clk_i) begin
      real_high_q   <= code_high_sum_t'(re_re_high_q) - code_high_sum_t'(im_im_high_q);
      imag_high_q   <= code_high_sum_t'(re_im_high_q) + code_high_sum_t'(im_re_high_q);
      real_middle_q <= part_sum_t'(re_re_middle_q) - part_sum_t'(im_im_middle_q);
      imag_middle_q <= part_sum_t'(re_im_middle_q) + part_sum_t'(im_re_middle_q);
      real_low_q    <= low_sum_t'(re_re_low_q) - low_sum_t'(im_im_low_q) + round_term_q[lane];
      imag_low_q    <= low_sum_t'(re_im_low_q) + low_sum_t'(im_re_low_q) + round_term_q[lane];
    end

    // Sums at their offsets
    assign real_upper = (upper_t'(real_high_q) <<< PartBits) + upper_t'(real_middle_q)
        + upper_t'(real_low_q >>> PartBits);
    assign imag_upper = (upper_t'(imag_high_q) <<< PartBits) + upper_t'(imag_middle_q)
        + upper_t'(imag_low_q >>> PartBits);

    always_ff @(posedge clk_i) begin
      real_q <= {real_upper, real_low_q[PartBits-1:0]};
      imag_q <= {imag_upper, imag_low_q[PartBits-1:0]};
      real_shifted_q <= real_q >>> prod_shift_q[lane];
      imag_shifted_q <= imag_q >>> prod_shift_q[lane];
    end

    always_ff @(posedge clk_i) begin
      post_data_o[lane].re <= (real_shifted_q > ProductMax) ? 18'sd65536 :
          (real_shifted_q < -ProductMax) ? -18'sd65536 : real_shifted_q[AcqPointBits-1:0];
      post_data_o[lane].im <= (imag_shifted_q > ProductMax) ? 18'sd65536 :
          (imag_shifted_q < -ProductMax) ? -18'sd65536 : imag_shifted_q[AcqPointBits-1:0];
    end
  end

  // Power
  logic [3:0] power_valid_q;
  index_t [3:0][AcqLanes-1:0] power_tau_q;
  logic first_period;

  assign first_period = period_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= '0;
    end else begin
      power_valid_q <= {power_valid_q[2:0], post_valid_i && inverse_run};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      power_tau_q[0][lane] <= index_t'(post_index_i[lane]);
    end
    for (int unsigned stage = 1; stage < 4; stage++) begin
      power_tau_q[stage] <= power_tau_q[stage-1];
    end
  end

  logic [AcqLanes-1:0] acc_read;
  logic [AcqLanes-1:0] acc_write;
  logic [AcqLanes-1:0][AccAddrBits-1:0] acc_read_addr;
  logic [AcqLanes-1:0][AccAddrBits-1:0] acc_write_addr_q;
  logic [AcqLanes-1:0][1:0][AcqValueBits-1:0] acc_wdata_q;
  logic [AcqLanes-1:0][1:0][AcqValueBits-1:0] acc_rdata;
  logic acc_write_q;
  logic acc_last_q;
  logic acc_first_q;
  logic [AcqBinBits-1:0] acc_bin_q;
  logic bank_write;

  // The banks take every access a cycle ahead and keep their own copies of
  // its final register, so that no macro pin hangs on a register shared by
  // the whole array. A period only changes after the transform's last output.
  assign bank_write = power_valid_q[3] && power_tau_q[3][0][0] && !stop_i;

  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_power
    bz_acq_point_t y;
    logic signed [HighBits-1:0] re_high, im_high;
    logic signed [LowBits:0] re_low, im_low;
    high_product_t re_high_q, im_high_q;
    low_product_t re_low_q, im_low_q;
    logic [SquareBits-1:0] re_square_q, im_square_q;
    logic [PowerBits-1:0] power_sum_q;
    logic [PowerBits-1:0] power_shifted;
    value_t power_q;
    value_t even_power_q;
    logic [2:0][1:0][AcqValueBits-1:0] old_q;
    logic [1:0][AcqValueBits-1:0] old_pair;
    logic [AcqValueBits:0] even_sum;
    logic [AcqValueBits:0] odd_sum;
    index_t tau_write;
    index_t tau_read;

    assign y = post_data_i[lane];
    assign re_high = y.re[AcqPointBits-1:LowBits];
    assign im_high = y.im[AcqPointBits-1:LowBits];
    assign re_low = $signed({1'b0, y.re[LowBits-1:0]});
    assign im_low = $signed({1'b0, y.im[LowBits-1:0]});

    // Squares
    always_ff @(posedge clk_i) begin
      re_high_q <= y.re * re_high;
      im_high_q <= y.im * im_high;
      re_low_q <= y.re * re_low;
      im_low_q <= y.im * im_low;
      re_square_q <= SquareBits'((wide_t'(re_high_q) <<< LowBits) + wide_t'(re_low_q));
      im_square_q <= SquareBits'((wide_t'(im_high_q) <<< LowBits) + wide_t'(im_low_q));
      power_sum_q <= PowerBits'(re_square_q) + PowerBits'(im_square_q);
    end

    assign power_shifted = power_sum_q >> power_shift_q[lane];

    always_ff @(posedge clk_i) begin
      power_q <= (|power_shifted[PowerBits-1:AcqValueBits]) ? '1 : power_shifted[AcqValueBits-1:0];
      even_power_q <= power_q;
    end

    // Read with the even point, one cycle after it left the engine
    assign tau_read = power_tau_q[0][lane];
    assign acc_read[lane] = power_valid_q[0] && !tau_read[0] && !first_period;
    assign acc_read_addr[lane] = AccAddrBits'(bz_acq_lane_addr(
        bz_acq_index_t'(tau_read), PointBits
    ) >> 1);

    always_ff @(posedge clk_i) begin
      old_q[0] <= acc_rdata[lane];
      old_q[1] <= old_q[0];
      old_q[2] <= old_q[1];
    end

    // Add the pair when the odd point has its power
    assign old_pair = first_period ? '0 : old_q[2];
    assign even_sum = {1'b0, old_pair[0]} + {1'b0, even_power_q};
    assign odd_sum = {1'b0, old_pair[1]} + {1'b0, power_q};
    assign tau_write = power_tau_q[3][lane];
    assign acc_write[lane] = acc_write_q;

    always_ff @(posedge clk_i) begin
      if (power_valid_q[3] && tau_write[0]) begin
        acc_wdata_q[lane][0] <= even_sum[AcqValueBits] ? '1 : even_sum[AcqValueBits-1:0];
        acc_wdata_q[lane][1] <= odd_sum[AcqValueBits] ? '1 : odd_sum[AcqValueBits-1:0];
        acc_write_addr_q[lane] <= AccAddrBits'(bz_acq_lane_addr(
            bz_acq_index_t'(tau_write), PointBits
        ) >> 1);
        scan_tau_o[lane] <= bz_acq_index_t'({tau_write[PointBits-1:1], 1'b0});
      end
    end

    // Access a cycle ahead
    logic bank_read;
    logic bank_pair;
    logic [AccAddrBits-1:0] bank_read_addr;
    logic [AccAddrBits-1:0] bank_write_addr;
    logic [1:0][AcqValueBits-1:0] bank_wdata;

    assign bank_read = post_valid_i && inverse_run && !post_index_i[lane][0] && !first_period;
    assign bank_read_addr = AccAddrBits'(bz_acq_lane_addr(
        bz_acq_index_t'(index_t'(post_index_i[lane])), PointBits
    ) >> 1);
    assign bank_pair = power_valid_q[3] && tau_write[0];
    assign bank_write_addr = bank_pair ? AccAddrBits'(bz_acq_lane_addr(
        bz_acq_index_t'(tau_write), PointBits
    ) >> 1) : acc_write_addr_q[lane];
    assign bank_wdata[0] = !bank_pair ? acc_wdata_q[lane][0] :
        even_sum[AcqValueBits] ? '1 : even_sum[AcqValueBits-1:0];
    assign bank_wdata[1] = !bank_pair ? acc_wdata_q[lane][1] :
        odd_sum[AcqValueBits] ? '1 : odd_sum[AcqValueBits-1:0];

    bz_ram_sp #(
        .T             (logic [1:0][AcqValueBits-1:0]),
        .Depth         (AccDepth),
        .RegisterInputs(1'b1)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (bank_write ? bank_write_addr : bank_read_addr),
        .wdata_i(bank_wdata),
        .rdata_o(acc_rdata[lane])
    );
  end

  // One write per pair, every lane in step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_write_q <= 1'b0;
    end else begin
      acc_write_q <= power_valid_q[3] && power_tau_q[3][0][0] && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_last_q  <= last_period;
    acc_first_q <= first_period;
    acc_bin_q   <= bin_q;
  end

  assign scan_valid_o = {AcqLanes{acc_write_q && acc_last_q}};
  assign scan_value_o = acc_wdata_q;
  assign scan_bin_o   = acc_bin_q;

  // The pipelines above are built for these latencies
  if (LoadLatency != 4 || PostLatency != 8) begin : g_latency_check
    $error("bz_acq_search: load latency 4 and post latency 8 only");
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{acc_first_q, load_index_i, post_index_i};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  function automatic logic banks_distinct(logic [AcqLanes-1:0][2:0] banks);
    logic [AcqLanes-1:0] seen;
    seen = '0;
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      if (seen[banks[lane]]) begin
        return 1'b0;
      end
      seen[banks[lane]] = 1'b1;
    end
    return 1'b1;
  endfunction

  a_code_banks_distinct :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (post_valid_i && forward_run) |-> banks_distinct(
      source_bank
  ))
  else $error("bz_acq_search: two lanes read one code spectrum bank");

  a_acc_read_write_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) !(|(acc_read & acc_write)))
  else $error("bz_acq_search: accumulator read and write in one cycle");

  a_pair_in_order :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (power_valid_q[0] && !power_tau_q[0][0][0]) |=> power_valid_q[0] && power_tau_q[0][0][0])
  else $error("bz_acq_search: even point not followed by its odd partner");

  // The early accesses are the ones the banks took from the registers before
  typedef logic [1+1+AccAddrBits+2*AcqValueBits-1:0] access_t;

  function automatic access_t access_word(logic enable, logic write, logic [AccAddrBits-1:0] addr,
                                          logic [1:0][AcqValueBits-1:0] wdata);
    logic [1:0][AcqValueBits-1:0] written;
    written = (enable && write) ? wdata : '0;
    return {enable, write, enable ? addr : AccAddrBits'(0), written};
  endfunction

  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_access_check
    access_t access_ahead;
    access_t access_ahead_q;
    access_t access_before;

    assign access_ahead = access_word(
        g_power[lane].bank_read || bank_write,
        bank_write,
        bank_write ? g_power[lane].bank_write_addr : g_power[lane].bank_read_addr,
        g_power[lane].bank_wdata
    );
    assign access_before = access_word(
        acc_read[lane] || acc_write[lane],
        acc_write[lane],
        acc_write[lane] ? acc_write_addr_q[lane] : acc_read_addr[lane],
        acc_wdata_q[lane]
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        access_ahead_q <= '0;
      end else begin
        access_ahead_q <= access_ahead;
      end
    end

    a_bank_access_ahead :
    assert property (@(posedge clk_i) disable iff (in_reset) access_before == access_ahead_q)
    else $error("bz_acq_search: early bank access differs in lane %0d", lane);
  end

  a_no_done_with_output :
  assert property (@(posedge clk_i) disable iff (in_reset) !(post_valid_i && fft_done_i))
  else $error("bz_acq_search: transform done beside an output");

  a_job_on_ready :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (state_q == SEARCH_FORWARD_RUN || state_q == SEARCH_INVERSE_RUN) |-> !fft_valid_o)
  else $error("bz_acq_search: job offered while one runs");

  a_bins_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start_i |-> bin_count_i != '0 && int'(bin_count_i) <= AcqMaxBins)
  else $error("bz_acq_search: bin count %0d", bin_count_i);
`endif

endmodule

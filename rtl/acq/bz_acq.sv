// FFT acquisition unit: registers, the sequence of a job and its result. A
// START runs the capture, the code spectrum, the search over the bins, the
// peak result and, when asked for, the handoff, each unit started by the end
// of the one before. An ABORT stops the units at once but keeps BUSY until the
// engine has finished its transform and no code word is in flight, so that the
// next job finds every unit idle. A START already offered is cancelled
// instead, and the job ends on the handoff unit's own result.
module bz_acq
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic     acq_done_o,

    input logic          beat_valid_i,
    input bz_beat_t      beat_i,
    input bz_index_t     block_i,
    input bz_time_base_t time_base_i,
    input logic          time_lost_i,

    output logic             code_req_valid_o,
    input  logic             code_req_ready_i,
    output bz_acq_code_req_t code_req_o,
    input  logic             code_rsp_valid_i,
    output logic             code_rsp_ready_o,
    input  bz_acq_code_rsp_t code_rsp_i,

    output logic                   handoff_valid_o,
    input  logic                   handoff_ready_i,
    output bz_acq_handoff_t        handoff_o,
    output logic                   handoff_cancel_o,
    input  logic                   handoff_result_valid_i,
    input  bz_acq_handoff_result_t handoff_result_i
);

  localparam int unsigned LoadLatency = 4;
  localparam int unsigned PostLatency = 8;
  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;
  localparam int unsigned StrbBits = DataBits / 8;
  localparam int unsigned Words = 64;
  localparam int unsigned PointBits = $clog2(Cfg.fft_points);
  localparam int unsigned Channels = bz_num_chans(Cfg);
  localparam logic [AddrBits-1:8] UnitBase = 12'h005;

  typedef logic [DataBits-1:0] word_t;

  // Register words
  localparam int unsigned WordCommand = 0;
  localparam int unsigned WordStatus = 1;
  localparam int unsigned WordCaptureCtrl = 2;
  localparam int unsigned WordCaptureIndexLo = 3;
  localparam int unsigned WordCaptureIndexHi = 4;
  localparam int unsigned WordMixRate = 5;
  localparam int unsigned WordDecRate = 6;
  localparam int unsigned WordBinCenter = 7;
  localparam int unsigned WordBinStep = 8;
  localparam int unsigned WordSearchCtrl = 9;
  localparam int unsigned WordExclusion = 10;
  localparam int unsigned WordThreshold = 11;
  localparam int unsigned WordCodeCtrl = 12;
  localparam int unsigned WordCodeRamBase = 13;
  localparam int unsigned WordLfsrTaps = 14;
  localparam int unsigned WordLfsrInit = 15;
  localparam int unsigned WordLfsrStages = 16;
  localparam int unsigned WordSubcarrier = 17;
  localparam int unsigned WordCodeRateLo = 18;
  localparam int unsigned WordCodeRateHi = 19;
  localparam int unsigned WordCodeTag = 20;
  localparam int unsigned WordCacheCtrl = 21;
  localparam int unsigned WordCacheStatus = 22;
  localparam int unsigned WordCacheTags = 23;
  localparam int unsigned WordHoCtrl = 24;
  localparam int unsigned WordHoCarrierIf = 25;
  localparam int unsigned WordHoCodeRateLo = 26;
  localparam int unsigned WordHoCodeRateHi = 27;
  localparam int unsigned WordHoAidRatio = 28;
  localparam int unsigned WordStartIndexLo = 32;
  localparam int unsigned WordStartIndexHi = 33;
  localparam int unsigned WordGridMean = 34;
  localparam int unsigned WordSearchCycles = 35;
  localparam int unsigned WordPeakFirst = 36;
  localparam int unsigned WordPeakLast = 43;
  localparam int unsigned WordSentTarget = 44;
  localparam int unsigned WordSentCarrier = 45;
  localparam int unsigned WordSentCodeRateLo = 46;
  localparam int unsigned WordSentCodeRateHi = 47;
  localparam int unsigned WordSentCodeChip = 48;
  localparam int unsigned WordSentCodeFraction = 49;
  localparam int unsigned WordGridSumLo = 50;
  localparam int unsigned WordGridSumHi = 51;

  // Writable bits of the configuration words, 0 where a word holds none
  function automatic word_t config_mask(int unsigned index);
    case (index)
      WordCaptureCtrl: return 32'h0000_00F1;
      WordCaptureIndexLo, WordCaptureIndexHi, WordMixRate, WordDecRate, WordBinCenter,
      WordBinStep, WordThreshold, WordLfsrTaps, WordLfsrInit, WordSubcarrier, WordCodeRateLo,
      WordHoCarrierIf, WordHoCodeRateLo:
      return 32'hFFFF_FFFF;
      WordSearchCtrl: return 32'h000F_1F3F;
      WordExclusion: return 32'h003F_3FFF;
      WordCodeCtrl: return 32'h3F01_3FFF;
      WordCodeRamBase: return 32'h0000_1FFF;
      WordLfsrStages, WordCodeRateHi, WordHoCodeRateHi: return 32'h0000_00FF;
      WordCodeTag: return 32'h0000_FFFF;
      WordHoCtrl: return 32'h00FF_3F01;
      WordHoAidRatio: return 32'h0003_FFFF;
      default: return '0;
    endcase
  endfunction

  function automatic logic code_word(int unsigned index);
    return (index >= WordCodeCtrl && index <= WordCodeRateHi);
  endfunction

  typedef enum logic [2:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_WAIT    = 3'd1,
    PHASE_CAPTURE = 3'd2,
    PHASE_CODE    = 3'd3,
    PHASE_SEARCH  = 3'd4,
    PHASE_RESULT  = 3'd5,
    PHASE_HANDOFF = 3'd6
  } phase_e;

  word_t config_q[Words];
  phase_e phase_q;
  logic busy_q;
  logic stopping_q;
  logic lost_q;

  // Configuration fields
  logic at_index;
  bz_index_t capture_index;
  logic [3:0] req_shift;
  logic [31:0] mix_rate;
  logic [31:0] dec_rate;
  logic [31:0] bin_center;
  logic [31:0] bin_step;
  logic [AcqBinBits-1:0] bin_count;
  logic [4:0] prod_shift;
  logic [3:0] power_shift;
  logic [AcqIndexBits-1:0] exclusion_code;
  logic [AcqBinBits-1:0] exclusion_bins;
  logic [15:0] peak_ratio;
  logic [15:0] mean_ratio;
  logic [CodeChipBits-1:0] code_length;
  logic source_ram;
  logic [ChanBits-1:0] code_channel;
  logic [12:0] ram_base;
  bz_lfsr_cfg_t lfsr;
  logic [31:0] subcarrier;
  logic [CodeFractionBits-1:0] code_rate;
  logic [AcqTagBits-1:0] code_tag;
  logic ho_enable;
  logic [ChanBits-1:0] ho_channel;
  logic [7:0] ho_lead;
  logic [31:0] ho_carrier_if;
  logic [CodeFractionBits-1:0] ho_code_rate;
  logic [17:0] ho_aid_ratio;

  assign at_index = config_q[WordCaptureCtrl][0];
  assign req_shift = config_q[WordCaptureCtrl][7:4];
  assign capture_index = {config_q[WordCaptureIndexHi], config_q[WordCaptureIndexLo]};
  assign mix_rate = config_q[WordMixRate];
  assign dec_rate = config_q[WordDecRate];
  assign bin_center = config_q[WordBinCenter];
  assign bin_step = config_q[WordBinStep];
  assign bin_count = config_q[WordSearchCtrl][5:0];
  assign prod_shift = config_q[WordSearchCtrl][12:8];
  assign power_shift = config_q[WordSearchCtrl][19:16];
  assign exclusion_code = config_q[WordExclusion][13:0];
  assign exclusion_bins = config_q[WordExclusion][21:16];
  assign peak_ratio = config_q[WordThreshold][15:0];
  assign mean_ratio = config_q[WordThreshold][31:16];
  assign code_length = config_q[WordCodeCtrl][13:0];
  assign source_ram = config_q[WordCodeCtrl][16];
  assign code_channel = config_q[WordCodeCtrl][29:24];
  assign ram_base = config_q[WordCodeRamBase][12:0];
  assign lfsr = '{
          taps_a: config_q[WordLfsrTaps][15:0],
          taps_b: config_q[WordLfsrTaps][31:16],
          init_a: config_q[WordLfsrInit][15:0],
          init_b: config_q[WordLfsrInit][31:16],
          stages_a: config_q[WordLfsrStages][3:0],
          stages_b: config_q[WordLfsrStages][7:4]
      };
  assign subcarrier = config_q[WordSubcarrier];
  assign code_rate = {config_q[WordCodeRateHi][7:0], config_q[WordCodeRateLo]};
  assign code_tag = config_q[WordCodeTag][15:0];
  assign ho_enable = config_q[WordHoCtrl][0];
  assign ho_channel = config_q[WordHoCtrl][13:8];
  assign ho_lead = config_q[WordHoCtrl][23:16];
  assign ho_carrier_if = config_q[WordHoCarrierIf];
  assign ho_code_rate = {config_q[WordHoCodeRateHi][7:0], config_q[WordHoCodeRateLo]};
  assign ho_aid_ratio = config_q[WordHoAidRatio][17:0];

  // Access
  logic access;
  logic write;
  logic [5:0] word;
  logic in_unit;
  logic error;
  word_t write_value;
  word_t read_value;
  logic pready_q;
  logic start_request;
  logic abort_request;
  logic [1:0] cache_clear;
  logic code_write;

  function automatic word_t merge(word_t old_value, word_t new_value, logic [StrbBits-1:0] strobe);
    word_t merged;
    for (int b = 0; b < StrbBits; b++) begin
      merged[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  assign access = apb_req_i.psel && apb_req_i.penable && !pready_q;
  assign write = apb_req_i.pwrite;
  assign word = apb_req_i.paddr[7:2];
  assign in_unit = apb_req_i.paddr[AddrBits-1:8] == UnitBase;
  assign write_value = merge(config_q[word], apb_req_i.pwdata, apb_req_i.pstrb);

  always_comb begin
    error = 1'b0;
    if (!in_unit) begin
      error = 1'b1;
    end else if (int'(word) == WordCommand) begin
      error = write && busy_q && apb_req_i.pstrb[0] && apb_req_i.pwdata[0];
    end else if (int'(word) == WordCacheCtrl) begin
      error = write && busy_q;
    end else if (config_mask(int'(word)) != '0) begin
      error = write && busy_q;
    end else if (int'(word) == WordStatus || int'(word) == WordCacheStatus
                 || int'(word) == WordCacheTags
                 || (int'(word) >= WordStartIndexLo && int'(word) <= WordGridSumHi)) begin
      error = write;
    end else begin
      error = 1'b1;
    end
  end

  assign start_request = access && write && !error && int'(word) == WordCommand
      && apb_req_i.pstrb[0] && apb_req_i.pwdata[0];
  assign abort_request = access && write && !error && int'(word) == WordCommand
      && apb_req_i.pstrb[0] && apb_req_i.pwdata[1] && !apb_req_i.pwdata[0];
  assign cache_clear = (access && write && !error && int'(word) == WordCacheCtrl
                        && apb_req_i.pstrb[0]) ? apb_req_i.pwdata[1:0] : 2'b00;
  assign code_write = access && write && !error && code_word(int'(word));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Words; index++) begin
        config_q[index] <= '0;
      end
    end else if (access && write && !error && config_mask(int'(word)) != '0) begin
      config_q[word] <= write_value & config_mask(int'(word));
    end
  end

  // Units
  logic stop;
  logic capture_start;
  logic capture_started;
  bz_index_t capture_start_index;
  logic capture_done;
  logic capture_gap;
  logic code_start;
  logic code_ready;
  logic code_hit;
  logic code_entry;
  logic code_port_busy;
  logic [CodeChipBits-1:0] entry_length;
  logic [CodeFractionBits-1:0] entry_rate;
  logic [1:0] cache_valid;
  logic [1:0][AcqTagBits-1:0] cache_tags;
  logic search_start;
  logic search_done;
  logic peak_done;
  bz_acq_peak_t [AcqNumPeaks-1:0] peaks;
  logic [63:0] grid_sum;
  logic [AcqValueBits-1:0] grid_mean;
  logic passed;
  logic handoff_start;
  logic handoff_done;
  logic handoff_idle;
  logic handoff_offered;
  logic handoff_cancel;
  bz_acq_result_e handoff_result;

  logic fft_valid;
  logic fft_ready;
  bz_acq_fft_job_t fft_job;
  logic fft_done;
  logic load_valid;
  bz_acq_lane_index_t load_index;
  bz_acq_lanes_t load_data;
  logic post_valid;
  bz_acq_lane_index_t post_index;
  bz_acq_lanes_t post_data;
  bz_acq_lanes_t post_return;

  logic code_fft_valid;
  bz_acq_lanes_t code_load_data;
  logic search_fft_valid;
  bz_acq_fft_job_t search_fft_job;
  bz_acq_lanes_t search_load_data;

  logic capture_read_valid;
  bz_acq_lane_index_t capture_read_index;
  logic [1:0] capture_read_period;
  bz_iq_t [AcqLanes-1:0] capture_samples;
  logic [AcqLanes-1:0] cache_read_valid;
  bz_acq_index_t [AcqLanes-1:0] cache_read_addr;
  bz_acq_lanes_t cache_read_data;
  logic [AcqLanes-1:0] scan_valid;
  bz_acq_index_t [AcqLanes-1:0] scan_tau;
  logic [AcqLanes-1:0][1:0][AcqValueBits-1:0] scan_value;
  logic [AcqBinBits-1:0] scan_bin;

  bz_acq_capture #(
      .Cfg(Cfg)
  ) u_capture (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (capture_start),
      .stop_i         (stop),
      .at_index_i     (at_index),
      .capture_index_i(capture_index),
      .req_shift_i    (req_shift),
      .mix_rate_i     (mix_rate),
      .dec_rate_i     (dec_rate),
      .started_o      (capture_started),
      .start_index_o  (capture_start_index),
      .done_o         (capture_done),
      .gap_o          (capture_gap),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .time_lost_i    (time_lost_i),
      .read_valid_i   (capture_read_valid),
      .read_index_i   (capture_read_index),
      .read_period_i  (capture_read_period),
      .read_sample_o  (capture_samples)
  );

  bz_acq_code #(
      .Cfg        (Cfg),
      .LoadLatency(LoadLatency)
  ) u_code (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (code_start),
      .stop_i          (stop),
      .tag_i           (code_tag),
      .code_length_i   (code_length),
      .source_ram_i    (source_ram),
      .channel_i       (code_channel),
      .ram_base_i      (ram_base),
      .lfsr_i          (lfsr),
      .subcarrier_i    (subcarrier),
      .code_rate_i     (code_rate),
      .ready_o         (code_ready),
      .hit_o           (code_hit),
      .entry_o         (code_entry),
      .port_busy_o     (code_port_busy),
      .entry_length_o  (entry_length),
      .entry_rate_o    (entry_rate),
      .clear_i         (cache_clear),
      .code_write_i    (code_write),
      .valid_o         (cache_valid),
      .tags_o          (cache_tags),
      .code_req_valid_o(code_req_valid_o),
      .code_req_ready_i(code_req_ready_i),
      .code_req_o      (code_req_o),
      .code_rsp_valid_i(code_rsp_valid_i),
      .code_rsp_ready_o(code_rsp_ready_o),
      .code_rsp_i      (code_rsp_i),
      .fft_valid_o     (code_fft_valid),
      .fft_ready_i     (fft_ready),
      .fft_done_i      (fft_done),
      .load_valid_i    (load_valid),
      .load_index_i    (load_index),
      .load_data_o     (code_load_data),
      .post_valid_i    (post_valid),
      .post_index_i    (post_index),
      .post_data_i     (post_data),
      .search_entry_i  (code_entry),
      .read_valid_i    (cache_read_valid),
      .read_addr_i     (cache_read_addr),
      .read_data_o     (cache_read_data)
  );

  bz_acq_search #(
      .Cfg        (Cfg),
      .LoadLatency(LoadLatency),
      .PostLatency(PostLatency)
  ) u_search (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (search_start),
      .stop_i          (stop),
      .bin_center_i    (bin_center),
      .bin_step_i      (bin_step),
      .bin_count_i     (bin_count),
      .prod_shift_i    (prod_shift),
      .power_shift_i   (power_shift),
      .done_o          (search_done),
      .fft_valid_o     (search_fft_valid),
      .fft_job_o       (search_fft_job),
      .fft_ready_i     (fft_ready),
      .fft_done_i      (fft_done),
      .load_valid_i    (load_valid),
      .load_index_i    (load_index),
      .load_data_o     (search_load_data),
      .post_valid_i    (post_valid),
      .post_index_i    (post_index),
      .post_data_i     (post_data),
      .post_data_o     (post_return),
      .capture_valid_o (capture_read_valid),
      .capture_index_o (capture_read_index),
      .capture_period_o(capture_read_period),
      .capture_sample_i(capture_samples),
      .cache_valid_o   (cache_read_valid),
      .cache_addr_o    (cache_read_addr),
      .cache_data_i    (cache_read_data),
      .scan_valid_o    (scan_valid),
      .scan_tau_o      (scan_tau),
      .scan_value_o    (scan_value),
      .scan_bin_o      (scan_bin)
  );

  // The engine serves the code spectrum and the search, never both at once
  assign fft_valid = (phase_q == PHASE_CODE) ? code_fft_valid : search_fft_valid;
  assign fft_job = (phase_q == PHASE_CODE) ?
      '{inverse: 1'b0, load: 1'b1, writeback: 1'b0}
      : search_fft_job;
  assign load_data = (phase_q == PHASE_CODE) ? code_load_data : search_load_data;

  bz_acq_fft #(
      .Cfg        (Cfg),
      .LoadLatency(LoadLatency),
      .PostLatency(PostLatency)
  ) u_fft (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (fft_valid && !stop),
      .job_ready_o (fft_ready),
      .job_i       (fft_job),
      .done_o      (fft_done),
      .load_valid_o(load_valid),
      .load_index_o(load_index),
      .load_data_i (load_data),
      .post_valid_o(post_valid),
      .post_index_o(post_index),
      .post_data_o (post_data),
      .post_data_i (post_return)
  );

  bz_acq_peak #(
      .Cfg(Cfg)
  ) u_peak (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (search_start),
      .stop_i          (stop),
      .search_done_i   (search_done),
      .exclusion_code_i(exclusion_code),
      .exclusion_bins_i(exclusion_bins),
      .bin_count_i     (bin_count),
      .peak_ratio_i    (peak_ratio),
      .mean_ratio_i    (mean_ratio),
      .scan_valid_i    (scan_valid),
      .scan_tau_i      (scan_tau),
      .scan_value_i    (scan_value),
      .scan_bin_i      (scan_bin),
      .done_o          (peak_done),
      .peaks_o         (peaks),
      .sum_o           (grid_sum),
      .mean_o          (grid_mean),
      .pass_o          (passed)
  );

  bz_acq_handoff u_handoff (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (handoff_start),
      .stop_i         (stop),
      .cancel_i       (handoff_cancel),
      .lost_i         (lost_q || time_lost_i),
      .tau_i          (peaks[0].tau),
      .bin_i          (peaks[0].bin),
      .bin_count_i    (bin_count),
      .bin_center_i   (bin_center),
      .bin_step_i     (bin_step),
      .mix_rate_i     (mix_rate),
      .dec_rate_i     (dec_rate),
      .code_rate_i    (entry_rate),
      .code_length_i  (entry_length),
      .start_index_i  (capture_start_index),
      .block_i        (block_i),
      .channel_i      (ho_channel),
      .lead_i         (ho_lead),
      .carrier_if_i   (ho_carrier_if),
      .ho_code_rate_i (ho_code_rate),
      .aid_ratio_i    (ho_aid_ratio),
      .handoff_valid_o(handoff_valid_o),
      .handoff_ready_i(handoff_ready_i),
      .handoff_o      (handoff_o),
      .cancel_o       (handoff_cancel_o),
      .result_valid_i (handoff_result_valid_i),
      .result_i       (handoff_result_i),
      .done_o         (handoff_done),
      .idle_o         (handoff_idle),
      .offered_o      (handoff_offered),
      .result_o       (handoff_result)
  );

  // Time lost since the start, for the handoff. Within the capture the
  // capture itself ends the job, so the flag matters only afterwards.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (capture_start) begin
      lost_q <= 1'b0;
    end else if (busy_q && time_lost_i) begin
      lost_q <= 1'b1;
    end
  end

  // Job sequence
  logic bad_config;
  logic job_end;
  bz_acq_result_e job_result;
  logic drained;

  assign bad_config = bin_count == '0 || int'(bin_count) > AcqMaxBins || code_length == '0
      || code_rate[CodeFractionBits-1] || (source_ram && int'(code_channel) >= Channels)
      || (ho_enable && (ho_code_rate[CodeFractionBits-1] || int'(ho_channel) >= Channels));
  assign drained = fft_ready && !code_port_busy && handoff_idle;
  // Once the START is offered an ABORT goes to the handoff unit alone, which
  // withdraws the START or has the window drop it or leave it pending
  assign stop = abort_request && busy_q && !stopping_q && !handoff_offered;
  assign handoff_cancel = abort_request && busy_q && handoff_offered;

  assign capture_start = start_request && !bad_config;
  assign code_start = capture_done && phase_q == PHASE_CAPTURE && !stopping_q;
  assign search_start = code_ready && phase_q == PHASE_CODE;
  assign handoff_start = peak_done && passed && ho_enable && phase_q == PHASE_RESULT;

  always_comb begin
    job_end = 1'b0;
    job_result = ACQ_RESULT_NONE;
    if (start_request && bad_config) begin
      job_end = 1'b1;
      job_result = ACQ_RESULT_BAD_CONFIG;
    end else if (stopping_q && drained) begin
      job_end = 1'b1;
      job_result = ACQ_RESULT_ABORTED;
    end else if (!stopping_q && capture_gap) begin
      job_end = 1'b1;
      job_result = ACQ_RESULT_GAP;
    end else if (phase_q == PHASE_RESULT && peak_done && !handoff_start) begin
      job_end = 1'b1;
      job_result = passed ? ACQ_RESULT_PASS : ACQ_RESULT_FAIL;
    end else if (!stopping_q && phase_q == PHASE_HANDOFF && handoff_done) begin
      job_end = 1'b1;
      job_result = handoff_result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
      busy_q <= 1'b0;
      stopping_q <= 1'b0;
    end else if (job_end) begin
      phase_q <= PHASE_IDLE;
      busy_q <= 1'b0;
      stopping_q <= 1'b0;
    end else if (stop) begin
      stopping_q <= 1'b1;
    end else if (!stopping_q) begin
      case (phase_q)
        PHASE_IDLE: begin
          if (capture_start) begin
            phase_q <= PHASE_WAIT;
            busy_q  <= 1'b1;
          end
        end
        PHASE_WAIT: begin
          if (capture_started) begin
            phase_q <= PHASE_CAPTURE;
          end
        end
        PHASE_CAPTURE: begin
          if (capture_done) begin
            phase_q <= PHASE_CODE;
          end
        end
        PHASE_CODE: begin
          if (code_ready) begin
            phase_q <= PHASE_SEARCH;
          end
        end
        PHASE_SEARCH: begin
          if (search_done) begin
            phase_q <= PHASE_RESULT;
          end
        end
        PHASE_RESULT: begin
          if (handoff_start) begin
            phase_q <= PHASE_HANDOFF;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Results
  logic            [            3:0] result_q;
  logic                              cache_hit_q;
  logic                              cache_entry_q;
  bz_index_t                         start_index_q;
  logic            [           31:0] search_cycles_q;
  logic                              counting_q;
  bz_acq_peak_t    [AcqNumPeaks-1:0] peaks_q;
  logic            [           63:0] grid_sum_q;
  logic            [           31:0] grid_mean_q;
  bz_acq_handoff_t                   sent_q;
  logic                              reported_valid;
  bz_index_t                         reported_index;

  // The time base is registered with the start so that the port feeds no compare
  logic                              report_valid_q;
  bz_index_t                         report_index_q;
  bz_time_base_t                     report_time_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
    end else begin
      report_valid_q <= capture_started;
    end
  end

  always_ff @(posedge clk_i) begin
    report_index_q <= capture_start_index;
    report_time_base_q <= time_base_i;
  end

  bz_reported_index u_reported_index (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (report_valid_q),
      .index_i    (report_index_q),
      .time_base_i(report_time_base_q),
      .valid_o    (reported_valid),
      .reported_o (reported_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      cache_hit_q <= 1'b0;
      cache_entry_q <= 1'b0;
      start_index_q <= '0;
      search_cycles_q <= '0;
      counting_q <= 1'b0;
      peaks_q <= '0;
      grid_sum_q <= '0;
      grid_mean_q <= '0;
      sent_q <= '0;
      acq_done_o <= 1'b0;
    end else begin
      acq_done_o <= job_end;
      if (job_end) begin
        result_q   <= job_result;
        counting_q <= 1'b0;
      end
      if (search_start) begin
        cache_hit_q   <= code_hit;
        cache_entry_q <= code_entry;
      end
      if (reported_valid) begin
        start_index_q <= reported_index;
      end
      if (code_start) begin
        search_cycles_q <= '0;
        counting_q <= 1'b1;
      end else if (counting_q && search_cycles_q != '1) begin
        search_cycles_q <= search_cycles_q + 1'b1;
      end
      if (peak_done && phase_q == PHASE_RESULT) begin
        counting_q <= 1'b0;
        peaks_q <= peaks;
        grid_sum_q <= grid_sum;
        grid_mean_q <= grid_mean;
      end
      if (handoff_valid_o && handoff_ready_i) begin
        sent_q <= handoff_o;
      end
    end
  end

  // Reads, with the high words of the result pairs held at the low read
  word_t start_index_hold_q;
  word_t grid_sum_hold_q;

  always_comb begin
    read_value = '0;
    case (int'(word))
      WordStatus: begin
        read_value[0]   = busy_q;
        read_value[3:1] = phase_q;
        read_value[7:4] = result_q;
        read_value[8]   = cache_hit_q;
        read_value[9]   = cache_entry_q;
      end
      WordCacheStatus: read_value[1:0] = cache_valid;
      WordCacheTags: read_value = {cache_tags[1], cache_tags[0]};
      WordStartIndexLo: read_value = start_index_q[31:0];
      WordStartIndexHi: read_value = start_index_hold_q;
      WordGridMean: read_value = grid_mean_q;
      WordSearchCycles: read_value = search_cycles_q;
      WordSentTarget: read_value = sent_q.target_block;
      WordSentCarrier: read_value = sent_q.carrier_rate;
      WordSentCodeRateLo: read_value = sent_q.code_rate[31:0];
      WordSentCodeRateHi: read_value[7:0] = sent_q.code_rate[39:32];
      WordSentCodeChip: read_value[13:0] = sent_q.code_chip;
      WordSentCodeFraction: read_value = sent_q.code_fraction;
      WordGridSumLo: read_value = grid_sum_q[31:0];
      WordGridSumHi: read_value = grid_sum_hold_q;
      default: begin
        if (int'(word) >= WordPeakFirst && int'(word) <= WordPeakLast) begin
          if (!word[0]) begin
            read_value = peaks_q[(word-6'(WordPeakFirst))>>1].value;
          end else begin
            read_value[13:0] = peaks_q[(word-6'(WordPeakFirst))>>1].tau;
            read_value[21:16] = peaks_q[(word-6'(WordPeakFirst))>>1].bin;
            read_value[31] = peaks_q[(word-6'(WordPeakFirst))>>1].valid;
          end
        end else begin
          read_value = config_q[word];
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_index_hold_q <= '0;
      grid_sum_hold_q <= '0;
    end else if (access && !write && !error) begin
      if (int'(word) == WordStartIndexLo) begin
        start_index_hold_q <= start_index_q[63:32];
      end
      if (int'(word) == WordGridSumLo) begin
        grid_sum_hold_q <= grid_sum_q[63:32];
      end
    end
  end

  // Response
  logic  pslverr_q;
  word_t prdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      prdata_q  <= (access && !write && !error) ? read_value : '0;
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata = prdata_q;
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{apb_req_i.pprot, apb_req_i.paddr[31:AddrBits], apb_req_i.paddr[1:0],
                    grid_sum[PointBits-1:0], sent_q.channel};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pready |=> !apb_rsp_o.pready)
  else $error("bz_acq: PREADY longer than one cycle");

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_rsp_o.pready && apb_rsp_o.pslverr) |-> (apb_rsp_o.prdata == '0))
  else $error("bz_acq: failed transfer with read data");

  a_engine_idle_at_job :
  assert property (@(posedge clk_i) disable iff (in_reset) capture_start |-> fft_ready)
  else $error("bz_acq: job started while the engine runs");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) acq_done_o |=> !acq_done_o)
  else $error("bz_acq: ACQ_DONE longer than one cycle");

  a_busy_with_phase :
  assert property (@(posedge clk_i) disable iff (in_reset) (phase_q != PHASE_IDLE) |-> busy_q)
  else $error("bz_acq: phase %0d while idle", phase_q);

  // The top registers block_i from every beat and resets it to 0, so a
  // handoff must come after a beat to take a loaded block number
  logic beat_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_seen_q <= 1'b0;
    end else if (beat_valid_i) begin
      beat_seen_q <= 1'b1;
    end
  end

  a_handoff_after_beat :
  assert property (@(posedge clk_i) disable iff (in_reset) handoff_start |-> beat_seen_q)
  else $error("bz_acq: handoff before any beat since reset");

  a_no_config_change_busy :
  assert property (@(posedge clk_i) disable iff (in_reset) busy_q |=> $stable(
      bin_count
  ) && $stable(
      code_tag
  ) && $stable(
      code_rate
  ))
  else $error("bz_acq: configuration changed during a job");
`endif

endmodule

// Correlator slice: carrier wipe-off and nine complex taps at two samples per
// cycle for the 12 channels of one slice, one slot per channel and block. The
// replica values do not depend on the samples, so we start the replica a few
// cycles before the samples arrive and meet its output with samples that are
// already wiped for every carrier phase. Each slot ends in one partial-sum
// record, the updated context and, in an epoch block, the captured NCO state.
module bz_corr_slice
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter int unsigned Slice = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         job_valid_i,
    input bz_slot_job_t job_i,

    input logic              sample_valid_i,
    input logic        [4:0] sample_word_i,
    input bz_iq_pair_t       sample_pair_i,

    output logic         ctx_wb_valid_o,
    output bz_chan_ctx_t ctx_wb_o,

    output logic     psum_valid_o,
    output bz_psum_t psum_o,
    output logic     psum_round_end_o,

    output logic      latch_valid_o,
    output bz_latch_t latch_o,

    input  logic           code_write_valid_i,
    input  bz_code_write_t code_write_i,
    output logic           code_write_ready_o,

    // Acquisition reads, channel index within the slice
    input  logic                 code_read_valid_i,
    output logic                 code_read_ready_o,
    input  bz_code_read_t        code_read_i,
    output logic                 code_read_data_valid_o,
    output logic          [31:0] code_read_data_o
);

  localparam int unsigned WordBits = 5;
  localparam int unsigned TrigBits = 3;
  localparam int unsigned WipedBits = 7;
  localparam logic [WordBits-1:0] LastWord = '1;

  // Replica timing, as bz_replica documents it
  localparam int unsigned ReplicaLatency = 6;
  localparam int unsigned ReplicaMinLead = 28;

  // Samples reach the tap adders after the input register, SampleDelay more
  // stages and the wipe-off candidates. The replica is started ReplicaLead
  // cycles after the job so that its values meet them there.
  localparam int unsigned SampleStages = 2;
  localparam int unsigned SampleDelay =
      (ReplicaLatency + ReplicaMinLead > Cfg.slot_cycles + SampleStages)
      ? ReplicaLatency + ReplicaMinLead - Cfg.slot_cycles - SampleStages : 0;
  localparam int unsigned ReplicaLead =
      Cfg.slot_cycles + SampleStages + SampleDelay - ReplicaLatency;
  localparam int unsigned LeadBits = $clog2(ReplicaLead + 1);
  localparam int unsigned RecordLatency = SampleStages + SampleDelay + 1;
  localparam int unsigned MaxRecordLatency = 4;
  localparam int unsigned MaxContextLatency = 8;

  localparam logic [ChanBits-1:0] LastChannel = ChanBits'((Slice + 1) * Cfg.chans_per_slice - 1);

  typedef struct packed {
    bz_slot_mode_e              mode;
    logic [ChanBits-1:0]        channel;
    logic [GenBits-1:0]         generation;
    bz_index_t                  block;
    logic                       start;
    logic                       stop;
    logic                       settings;
    bz_integ_cfg_t              integ_cfg;
    logic                       sync;
    bz_sync_set_t               sync_set;
    logic                       epoch;
    logic [BlockOffsetBits-1:0] epoch_offset;
    logic [PeriodBits-1:0]      period;
  } slot_info_t;

  // Slot bookkeeping
  slot_info_t                           job_info;
  slot_info_t                           pending_q;
  slot_info_t                           stream_q;
  slot_info_t                           stream_d;
  logic                                 word_zero_in;

  // Replica cadence
  logic           [       LeadBits-1:0] lead_count_q;
  logic                                 lead_busy_q;
  logic                                 cadence_start;
  logic                                 cadence_valid_q;
  logic           [       WordBits-1:0] cadence_word_q;

  // Sample path
  logic                                 delayed_valid;
  logic           [       WordBits-1:0] delayed_word;
  bz_iq_pair_t                          delayed_pair;
  logic                                 delayed_active;
  logic                                 tap_valid;
  logic           [       WordBits-1:0] tap_word;
  logic                                 tap_active;
  logic                                 tap_first;
  logic signed    [      WipedBits-1:0] wiped_i           [2];
  logic signed    [      WipedBits-1:0] wiped_q           [2];
  logic                                 negate            [2];
  logic                                 take_current      [2];
  logic                                 take_next         [2];
  logic                                 code_epoch;
  logic           [BlockOffsetBits-1:0] code_epoch_offset;
  bz_partial_iq_t [        NumTaps-1:0] current_sums;
  bz_partial_iq_t [        NumTaps-1:0] next_sums;
  bz_psum_t                             header;

  // Replica outputs
  logic                                 rep_valid;
  logic           [       WordBits-1:0] rep_word;
  logic signed    [       TrigBits-1:0] rep_cos           [2];
  logic signed    [       TrigBits-1:0] rep_sin           [2];
  logic           [        NumTaps-1:0] rep_taps          [2];
  logic                                 rep_next_period   [2];
  logic                                 capture_valid;
  bz_nco_t                              capture_nco;
  logic                                 ctx_valid;
  bz_chan_ctx_t                         ctx;

  always_comb begin
    job_info = '{
        mode: job_i.mode,
        channel: job_i.channel,
        generation: job_i.ctx.generation,
        block: job_i.block,
        start: job_i.start,
        stop: job_i.stop,
        settings: job_i.settings,
        integ_cfg: job_i.integ_cfg,
        sync: job_i.sync,
        sync_set: job_i.sync_set,
        epoch: job_i.epoch,
        epoch_offset: job_i.epoch_offset,
        period: job_i.ctx.nco.period
    };
  end

  // A job is held until its first sample arrives 32 cycles later, and the
  // slot's labels then stay until the next slot's first sample.
  assign word_zero_in = sample_valid_i && (sample_word_i == '0);
  assign stream_d = word_zero_in ? pending_q : stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      stream_q  <= '0;
    end else begin
      if (job_valid_i) begin
        pending_q <= job_info;
      end
      stream_q <= stream_d;
    end
  end

  // Replica cadence
  // The cadence runs ReplicaLead cycles after the job instead of following
  // the sample input, so that the replica output is ready when the samples
  // reach the tap adders.
  assign cadence_start = lead_busy_q && (lead_count_q == LeadBits'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_count_q <= '0;
      lead_busy_q <= 1'b0;
      cadence_valid_q <= 1'b0;
      cadence_word_q <= '0;
    end else begin
      if (job_valid_i) begin
        lead_count_q <= LeadBits'(ReplicaLead - 1);
        lead_busy_q  <= 1'b1;
      end else if (lead_busy_q) begin
        lead_count_q <= lead_count_q - 1'b1;
        lead_busy_q  <= !cadence_start;
      end

      if (cadence_start) begin
        cadence_valid_q <= 1'b1;
        cadence_word_q  <= '0;
      end else if (cadence_valid_q) begin
        cadence_valid_q <= (cadence_word_q != LastWord);
        cadence_word_q  <= cadence_word_q + 1'b1;
      end
    end
  end

  bz_replica #(
      .Cfg  (Cfg),
      .Slice(Slice)
  ) u_replica (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .job_valid_i           (job_valid_i),
      .job_i                 (job_i),
      .sample_valid_i        (cadence_valid_q),
      .sample_word_i         (cadence_word_q),
      .rep_valid_o           (rep_valid),
      .rep_word_o            (rep_word),
      .rep_cos_o             (rep_cos),
      .rep_sin_o             (rep_sin),
      .rep_taps_o            (rep_taps),
      .rep_next_period_o     (rep_next_period),
      .capture_valid_o       (capture_valid),
      .capture_nco_o         (capture_nco),
      .ctx_valid_o           (ctx_valid),
      .ctx_o                 (ctx),
      .code_write_valid_i    (code_write_valid_i),
      .code_write_i          (code_write_i),
      .code_write_ready_o    (code_write_ready_o),
      .code_read_valid_i     (code_read_valid_i),
      .code_read_ready_o     (code_read_ready_o),
      .code_read_i           (code_read_i),
      .code_read_data_valid_o(code_read_data_valid_o),
      .code_read_data_o      (code_read_data_o)
  );

  // Sample path
  bz_corr_samples #(
      .Cfg  (Cfg),
      .Delay(SampleDelay)
  ) u_samples (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_word_i (sample_word_i),
      .sample_pair_i (sample_pair_i),
      .correlate_i   (stream_d.mode == SLOT_TRACK),
      .active_i      (stream_d.mode != SLOT_IDLE),
      .valid_o       (delayed_valid),
      .word_o        (delayed_word),
      .pair_o        (delayed_pair),
      .active_o      (delayed_active)
  );

  bz_corr_wipe #(
      .Cfg(Cfg)
  ) u_wipe (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (delayed_valid),
      .word_i   (delayed_word),
      .pair_i   (delayed_pair),
      .active_i (delayed_active),
      .valid_o  (tap_valid),
      .word_o   (tap_word),
      .active_o (tap_active),
      .cos_i    (rep_cos),
      .sin_i    (rep_sin),
      .wiped_i_o(wiped_i),
      .wiped_q_o(wiped_q),
      .negate_o (negate)
  );

  bz_corr_split #(
      .Cfg(Cfg)
  ) u_split (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (tap_valid),
      .word_i             (tap_word),
      .active_i           (tap_active),
      .next_period_i      (rep_next_period),
      .take_current_o     (take_current),
      .take_next_o        (take_next),
      .code_epoch_o       (code_epoch),
      .code_epoch_offset_o(code_epoch_offset)
  );

  bz_corr_taps #(
      .Cfg(Cfg)
  ) u_taps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (tap_valid),
      .word_i        (tap_word),
      .wiped_i_i     (wiped_i),
      .wiped_q_i     (wiped_q),
      .negate_i      (negate),
      .taps_i        (rep_taps),
      .take_current_i(take_current),
      .take_next_i   (take_next),
      .current_sums_o(current_sums),
      .next_sums_o   (next_sums)
  );

  // Record
  assign tap_first = tap_valid && (tap_word == '0);

  always_comb begin
    header = '0;
    header.channel = stream_q.channel;
    header.generation = stream_q.generation;
    header.block = stream_q.block;
    header.active = (stream_q.mode != SLOT_IDLE);
    header.start = stream_q.start;
    header.stop = stream_q.stop;
    header.coasted = (stream_q.mode == SLOT_COAST);
    header.settings = stream_q.settings;
    header.integ_cfg = stream_q.integ_cfg;
    header.sync = stream_q.sync;
    header.sync_set = stream_q.sync_set;
    header.period = stream_q.period;
  end

  bz_corr_record #(
      .Cfg(Cfg)
  ) u_record (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (tap_valid),
      .word_i             (tap_word),
      .header_i           (header),
      .round_end_i        (stream_q.channel == LastChannel),
      .code_epoch_i       (code_epoch),
      .code_epoch_offset_i(code_epoch_offset),
      .current_sums_i     (current_sums),
      .next_sums_i        (next_sums),
      .psum_valid_o       (psum_valid_o),
      .psum_o             (psum_o),
      .psum_round_end_o   (psum_round_end_o)
  );

  bz_corr_capture u_capture (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (tap_first),
      .channel_i      (stream_q.channel),
      .generation_i   (stream_q.generation),
      .active_i       (stream_q.mode != SLOT_IDLE),
      .block_i        (stream_q.block),
      .epoch_i        (stream_q.epoch),
      .epoch_offset_i (stream_q.epoch_offset),
      .capture_valid_i(capture_valid),
      .capture_nco_i  (capture_nco),
      .latch_valid_o  (latch_valid_o),
      .latch_o        (latch_o)
  );

  // Context write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_wb_valid_o <= 1'b0;
    end else begin
      ctx_wb_valid_o <= ctx_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_valid) begin
      ctx_wb_o <= ctx;
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  if (ReplicaLead < ReplicaMinLead || ReplicaLead > Cfg.slot_cycles) begin : gen_lead_check
    $error(
        "replica lead of %0d cycles is outside %0d to %0d",
        ReplicaLead,
        ReplicaMinLead,
        Cfg.slot_cycles
    );
  end

  if (RecordLatency > MaxRecordLatency) begin : gen_latency_check
    $error("record latency of %0d cycles is above %0d", RecordLatency, MaxRecordLatency);
  end

  if (Cfg.samples_per_block != 2 << WordBits) begin : gen_block_check
    $error("samples_per_block must be 64");
  end

  if (Slice >= Cfg.num_slices) begin : gen_slice_check
    $error("slice %0d of %0d", Slice, Cfg.num_slices);
  end

  a_job_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_i |=> !job_valid_i [* (Cfg.slot_cycles - 1)])
  else $error("jobs closer than one slot");

  logic [Cfg.slot_cycles-1:0] job_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_history_q <= '0;
    end else begin
      job_history_q <= {job_history_q[Cfg.slot_cycles-2:0], job_valid_i};
    end
  end

  a_samples_follow_job :
  assert property (@(posedge clk_i) disable iff (in_reset)
    word_zero_in == job_history_q[Cfg.slot_cycles-1])
  else $error("first sample and job are not %0d cycles apart", Cfg.slot_cycles);

  a_replica_aligned :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (rep_valid == tap_valid) && (!tap_valid || (rep_word == tap_word)))
  else
    $error(
        "replica word %0d (valid %0d) against sample word %0d (valid %0d)",
        rep_word,
        rep_valid,
        tap_word,
        tap_valid
    );

  a_active_context :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (job_valid_i && (job_i.mode != SLOT_IDLE)) |-> job_i.ctx.active)
  else
    $error("channel %0d: job for an inactive context in mode %s", job_i.channel, job_i.mode.name());

  a_record_latency :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (sample_valid_i && (sample_word_i == LastWord)) |-> ##(RecordLatency) psum_valid_o)
  else $error("no record %0d cycles after the last sample of a slot", RecordLatency);

  // Context write-back within MaxContextLatency cycles of the last sample
  logic       last_sample_in;
  logic [3:0] since_last_q;
  logic [1:0] contexts_owed_q;

  assign last_sample_in = sample_valid_i && (sample_word_i == LastWord);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_last_q <= '1;
      contexts_owed_q <= '0;
    end else begin
      if (last_sample_in) begin
        since_last_q <= 4'd1;
      end else if (since_last_q != '1) begin
        since_last_q <= since_last_q + 1'b1;
      end
      contexts_owed_q <= contexts_owed_q + 2'(last_sample_in) - 2'(ctx_wb_valid_o);
    end
  end

  a_context_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (contexts_owed_q != '0) |-> (since_last_q <= 4'(MaxContextLatency)))
  else $error("no context write-back %0d cycles after the last sample", MaxContextLatency);

  a_one_context_per_slot :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (contexts_owed_q <= 2'd1) && !(ctx_wb_valid_o && (contexts_owed_q == '0)))
  else $error("context write-backs and slots out of step");
`endif

endmodule

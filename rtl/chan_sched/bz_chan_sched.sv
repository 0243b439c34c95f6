// Tracking scheduler. Each queued block gets a round in which the slices run
// their slots in lockstep, one job every 32 cycles, and the samples of a
// slot follow its job by exactly 32 cycles. For every job we merge the stored
// context with the channel table, the command that applies at this block and
// any loop update for it, and the slices write the context back after the
// slot. The job is built from registered decisions and the RAM outputs in the
// cycle it leaves, so the slot-0 fetch is only one cycle ahead of the round.
module bz_chan_sched
  import bz_pkg::*;
  import bz_sched_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    localparam int unsigned Slices        = Cfg.num_slices,
    localparam int unsigned Slots         = Cfg.chans_per_slice,
    localparam int unsigned NumChans      = Slices * Slots,
    localparam int unsigned SlotIndexBits = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         desc_valid_i,
    input bz_blk_desc_t desc_i,

    output logic           bb_rd_en_o,
    output bz_slot_t       bb_rd_slot_o,
    output logic     [4:0] bb_rd_word_o,
    output logic           bb_release_o,
    output bz_slot_t       bb_release_slot_o,

    output logic       sample_valid_o,
    output logic [4:0] sample_word_o,

    output logic         job_valid_o,
    output bz_slot_job_t job_o      [Slices],

    input logic         ctx_wb_valid_i[Slices],
    input bz_chan_ctx_t ctx_wb_i      [Slices],

    input logic         cmd_valid_i,
    input bz_chan_cmd_t cmd_i,

    output bz_chan_status_t chan_status_o[NumChans],

    output logic                shadow_rd_en_o,
    output logic [ChanBits-1:0] shadow_rd_channel_o,
    output logic [         4:0] shadow_rd_word_o,
    input  logic [        31:0] shadow_rd_data_i,

    input logic            update_valid_i,
    input bz_rate_update_t update_i,

    input logic drain_i,

    input logic psum_valid_i,
    input logic psum_round_end_i,

    output bz_sched_status_t status_o,
    output logic             cmd_rejected_o,
    output logic             late_update_o,
    output logic             channel_stopped_o
);

  // Slot copies, one per wide consumer and one per column group of each
  // context store
  localparam int unsigned CtxGroups = 4;
  localparam int unsigned CopyCtx = 0;
  localparam int unsigned CopyLoader = CtxGroups * Slices;
  localparam int unsigned CopyJob = CopyLoader + Slices;
  localparam int unsigned CopyCmd = CopyJob + Slices;
  localparam int unsigned CopyUpdate = CopyCmd + Slices;
  localparam int unsigned CopyUpdateCommon = CopyUpdate + Slices;
  localparam int unsigned SlotCopies = CopyUpdateCommon + 1;
  localparam int unsigned FetchCopies = (CtxGroups + 1) * Slices;

  // Sequencer
  logic                              round_start;
  logic                              round_valid;
  logic                              select;
  logic                              diff;
  logic                              decide;
  logic                              job;
  logic        [  SlotIndexBits-1:0] slot;
  logic        [  SlotIndexBits-1:0] slot_copy          [      SlotCopies];
  logic                              fetch_copy         [     FetchCopies];
  bz_index_t                         round_block;
  logic                              round_coast;
  logic                              round_time_lost;
  logic                              round_epoch;
  logic        [BlockOffsetBits-1:0] round_epoch_offset;
  logic        [  SlotIndexBits-1:0] wb_slot            [CtxGroups*Slices];
  logic        [ QueueCountBits-1:0] queued;
  logic                              queue_overflow;
  bz_counter_t                       rounds;
  bz_counter_t                       coast_rounds;
  bz_counter_t                       round_cycles_max;

  bz_sched_seq #(
      .Cfg        (Cfg),
      .SlotCopies (SlotCopies),
      .FetchCopies(FetchCopies),
      .WbCopies   (CtxGroups * Slices)
  ) u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .desc_valid_i        (desc_valid_i),
      .desc_i              (desc_i),
      .drain_i             (drain_i),
      .round_start_o       (round_start),
      .round_valid_o       (round_valid),
      .select_o            (select),
      .diff_o              (diff),
      .decide_o            (decide),
      .job_o               (job),
      .slot_o              (slot),
      .slot_copy_o         (slot_copy),
      .fetch_copy_o        (fetch_copy),
      .round_block_o       (round_block),
      .round_coast_o       (round_coast),
      .round_time_lost_o   (round_time_lost),
      .round_epoch_o       (round_epoch),
      .round_epoch_offset_o(round_epoch_offset),
      .bb_rd_en_o          (bb_rd_en_o),
      .bb_rd_slot_o        (bb_rd_slot_o),
      .bb_rd_word_o        (bb_rd_word_o),
      .bb_release_o        (bb_release_o),
      .bb_release_slot_o   (bb_release_slot_o),
      .sample_valid_o      (sample_valid_o),
      .sample_word_o       (sample_word_o),
      .wb_slot_o           (wb_slot),
      .psum_valid_i        (psum_valid_i),
      .psum_round_end_i    (psum_round_end_i),
      .queued_o            (queued),
      .queue_overflow_o    (queue_overflow),
      .rounds_o            (rounds),
      .coast_rounds_o      (coast_rounds),
      .round_cycles_max_o  (round_cycles_max)
  );

  logic [SlotIndexBits-1:0] ctx_slot    [Slices] [CtxGroups];
  logic [SlotIndexBits-1:0] loader_slot [Slices];
  logic [SlotIndexBits-1:0] job_slot    [Slices];
  logic [SlotIndexBits-1:0] cmd_slot    [Slices];
  logic [SlotIndexBits-1:0] update_slot [Slices];
  logic                     ctx_fetch   [Slices] [CtxGroups];
  logic [SlotIndexBits-1:0] ctx_wb_slot [Slices] [CtxGroups];
  logic                     loader_fetch[Slices];

  for (genvar s = 0; s < Slices; s++) begin : gen_copy
    assign loader_slot[s]  = slot_copy[CopyLoader+s];
    assign job_slot[s]     = slot_copy[CopyJob+s];
    assign cmd_slot[s]     = slot_copy[CopyCmd+s];
    assign update_slot[s]  = slot_copy[CopyUpdate+s];
    assign loader_fetch[s] = fetch_copy[CtxGroups*Slices+s];

    for (genvar g = 0; g < CtxGroups; g++) begin : gen_ctx_copy
      assign ctx_slot[s][g]    = slot_copy[CopyCtx+CtxGroups*s+g];
      assign ctx_fetch[s][g]   = fetch_copy[CtxGroups*s+g];
      assign ctx_wb_slot[s][g] = wb_slot[CtxGroups*s+g];
    end
  end

  // Channel table and commands
  logic       [       NumChans-1:0] load_request;
  bz_cmd_op_e                       load_opcode        [NumChans];
  logic                             load_done;
  logic       [       ChanBits-1:0] load_channel;
  bz_cmd_op_e                       applied            [  Slices];
  logic                             stop               [  Slices];
  logic                             active_before      [  Slices];
  logic                             active_after       [  Slices];
  logic       [        GenBits-1:0] generation_before  [  Slices];
  logic       [        GenBits-1:0] generation_after   [  Slices];
  logic       [BlockOffsetBits-1:0] command_rate_offset[  Slices];

  bz_sched_cmd #(
      .Cfg(Cfg)
  ) u_cmd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_valid_i        (cmd_valid_i),
      .cmd_i              (cmd_i),
      .select_i           (select),
      .diff_i             (diff),
      .decide_i           (decide),
      .lane_slot_i        (cmd_slot),
      .round_block_i      (round_block[TargetBits-1:0]),
      .time_lost_i        (round_time_lost),
      .load_request_o     (load_request),
      .load_opcode_o      (load_opcode),
      .load_done_i        (load_done),
      .load_channel_i     (load_channel),
      .applied_o          (applied),
      .stop_o             (stop),
      .active_before_o    (active_before),
      .active_after_o     (active_after),
      .generation_before_o(generation_before),
      .generation_after_o (generation_after),
      .rate_offset_o      (command_rate_offset),
      .chan_status_o      (chan_status_o),
      .cmd_rejected_o     (cmd_rejected_o),
      .channel_stopped_o  (channel_stopped_o)
  );

  bz_chan_ctx_t  start_ctx[Slices];
  bz_integ_cfg_t integ_cfg[Slices];
  bz_sync_set_t  sync_set [Slices];

  bz_cmd_loader #(
      .Cfg(Cfg)
  ) u_loader (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .request_i          (load_request),
      .opcode_i           (load_opcode),
      .done_o             (load_done),
      .done_channel_o     (load_channel),
      .shadow_rd_en_o     (shadow_rd_en_o),
      .shadow_rd_channel_o(shadow_rd_channel_o),
      .shadow_rd_word_o   (shadow_rd_word_o),
      .shadow_rd_data_i   (shadow_rd_data_i),
      .rd_en_i            (loader_fetch),
      .rd_slot_i          (loader_slot),
      .start_ctx_o        (start_ctx),
      .integ_cfg_o        (integ_cfg),
      .sync_set_o         (sync_set)
  );

  // Loop updates
  logic                               update_due       [Slices];
  logic        [         GenBits-1:0] update_generation[Slices];
  logic        [ BlockOffsetBits-1:0] update_offset    [Slices];
  logic signed [       PhaseBits-1:0] update_rate      [Slices];
  logic        [CodeFractionBits-1:0] update_code_rate [Slices];
  logic                               late_update;
  logic                               late_sticky_q;
  logic                               rates_applied    [Slices];

  // A host RATES drops whatever update the loop made before it saw the command
  for (genvar s = 0; s < Slices; s++) begin : gen_rates_applied
    assign rates_applied[s] = job && (applied[s] == CMD_RATES);
  end

  bz_update_table #(
      .Cfg(Cfg)
  ) u_updates (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .update_valid_i   (update_valid_i),
      .update_i         (update_i),
      .round_start_i    (round_start),
      .round_valid_i    (round_valid),
      .round_block_i    (round_block[TargetBits-1:0]),
      .round_time_lost_i(round_time_lost),
      .select_i         (select),
      .slot_i           (slot_copy[CopyUpdateCommon]),
      .lane_slot_i      (update_slot),
      .drop_i           (rates_applied),
      .due_o            (update_due),
      .generation_o     (update_generation),
      .offset_o         (update_offset),
      .rate_o           (update_rate),
      .code_rate_o      (update_code_rate),
      .late_o           (late_update)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_sticky_q <= 1'b0;
    end else if (late_update) begin
      late_sticky_q <= 1'b1;
    end
  end

  assign late_update_o = late_update;

  // Context stores and jobs
  for (genvar s = 0; s < Slices; s++) begin : gen_slice
    bz_chan_ctx_t stored_ctx;
    logic         use_update;

    bz_ctx_store #(
        .Cfg   (Cfg),
        .Groups(CtxGroups)
    ) u_ctx_store (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (ctx_fetch[s]),
        .rd_slot_i(ctx_slot[s]),
        .rd_ctx_o (stored_ctx),
        .wr_en_i  (ctx_wb_valid_i[s]),
        .wr_slot_i(ctx_wb_slot[s]),
        .wr_ctx_i (ctx_wb_i[s])
    );

    // A host RATES for the same block wins over the loop, and an update of an
    // earlier generation is dropped.
    assign use_update = update_due[s] && active_before[s] && active_after[s]
                      && (update_generation[s] == generation_before[s])
                      && (applied[s] != CMD_START) && (applied[s] != CMD_STOP)
                      && (applied[s] != CMD_RATES);

    always_comb begin
      job_o[s] = '0;
      job_o[s].channel = ChanBits'(s * Slots) + ChanBits'(job_slot[s]);
      job_o[s].block = round_block;
      job_o[s].epoch = round_epoch;
      job_o[s].epoch_offset = round_epoch_offset;

      if (!active_after[s]) begin
        job_o[s].mode = SLOT_IDLE;
      end else if (round_coast) begin
        job_o[s].mode = SLOT_COAST;
      end else begin
        job_o[s].mode = SLOT_TRACK;
      end

      // Context
      if (applied[s] == CMD_START) begin
        job_o[s].ctx = start_ctx[s];
      end else if (active_after[s] || stop[s]) begin
        job_o[s].ctx = stored_ctx;
      end
      if (applied[s] == CMD_SETTINGS) begin
        job_o[s].ctx.spacing = start_ctx[s].spacing;
      end
      job_o[s].ctx.active = active_after[s];
      job_o[s].ctx.generation = generation_after[s];

      // In-band commands
      job_o[s].start = (applied[s] == CMD_START);
      job_o[s].stop = stop[s];
      if ((applied[s] == CMD_START) || (applied[s] == CMD_SETTINGS)) begin
        job_o[s].integ_cfg = integ_cfg[s];
      end
      job_o[s].settings = (applied[s] == CMD_SETTINGS);
      if (applied[s] == CMD_SYNC) begin
        job_o[s].sync = 1'b1;
        job_o[s].sync_set = sync_set[s];
      end

      // Rate changes
      if (applied[s] == CMD_RATES) begin
        job_o[s].rates = 1'b1;
        job_o[s].rate_update = 1'b1;
        job_o[s].rate_offset = command_rate_offset[s];
        job_o[s].new_rate = start_ctx[s].nco.rate;
        job_o[s].new_code_rate = start_ctx[s].nco.code_rate;
      end else if (use_update) begin
        job_o[s].rate_update = 1'b1;
        job_o[s].rate_offset = update_offset[s];
        job_o[s].new_rate = update_rate[s];
        job_o[s].new_code_rate = update_code_rate[s];
      end
    end
  end

  assign job_valid_o = job;

  // Status
  assign status_o = '{
          late_update: late_sticky_q,
          queue_overflow: queue_overflow,
          queued: queued,
          round_block: round_block,
          rounds: rounds,
          coast_rounds: coast_rounds,
          round_cycles_max: round_cycles_max
      };

`ifndef SYNTHESIS
  localparam int unsigned WritebackWindow = 8;
  localparam int unsigned SampleDelay = 32;

  logic in_reset;
  assign in_reset = !rst_ni;

  // One slot per channel per round, slots in order
  logic        [Slots-1:0] round_slots_q;
  logic                    any_round_q;
  int unsigned             since_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_slots_q <= '0;
      any_round_q   <= 1'b0;
      since_job_q   <= 0;
    end else begin
      if (since_job_q < 1000) begin
        since_job_q <= since_job_q + 1;
      end
      if (job) begin
        since_job_q <= 1;
        if (slot == '0) begin
          round_slots_q <= Slots'(1);
          any_round_q   <= 1'b1;
        end else begin
          round_slots_q[slot] <= 1'b1;
        end
      end
    end
  end

  a_round_complete :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (job && (slot == '0) && any_round_q) |-> (round_slots_q == '1))
  else $error("round started before every slot of the previous one, slots 0x%0h", round_slots_q);

  a_one_slot_per_round :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (job && (slot != '0)) |-> !round_slots_q[slot] && round_slots_q[slot-1'b1])
  else $error("slot %0d issued out of order, slots 0x%0h", slot, round_slots_q);

  a_job_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (job && (slot != '0)) |-> (since_job_q == SampleDelay))
  else $error("job of slot %0d %0d cycles after the previous one", slot, since_job_q);

  a_jobs_apart :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job |-> !any_round_q || (since_job_q >= SampleDelay))
  else $error("jobs %0d cycles apart", since_job_q);

  // Samples exactly 32 cycles after their job, words in order
  logic [SampleDelay-1:0] job_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_history_q <= '0;
    end else begin
      job_history_q <= {job_history_q[SampleDelay-2:0], job};
    end
  end

  a_samples_follow_job :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_history_q[SampleDelay-1] |-> sample_valid_o && (sample_word_o == '0))
  else $error("no sample word 0 32 cycles after a job");

  a_sample_word_0_has_job :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (sample_valid_o && (sample_word_o == '0)) |-> job_history_q[SampleDelay-1])
  else $error("sample word 0 without a job 32 cycles before");

  a_sample_words_consecutive :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (sample_valid_o && (sample_word_o != 5'd31))
    |=> sample_valid_o && (sample_word_o == $past(
      sample_word_o
  ) + 5'd1))
  else $error("sample words not consecutive");

  a_read_leads_sample :
  assert property (@(posedge clk_i) disable iff (in_reset)
    bb_rd_en_o |=> sample_valid_o && (sample_word_o == $past(
      bb_rd_word_o
  )))
  else $error("ring read without its sample beat");

  // Every channel exactly once per round
  localparam int unsigned CheckIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1;

  logic [NumChans-1:0] round_channels_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_channels_q <= '0;
    end else if (job) begin
      if (slot == '0) begin
        round_channels_q <= '0;
      end
      for (int s = 0; s < Slices; s++) begin
        round_channels_q[job_o[s].channel[CheckIndexBits-1:0]] <= 1'b1;
      end
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_channel_once
    a_channel_once_per_round :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (job && (slot != '0)) |-> !round_channels_q[job_o[s].channel[CheckIndexBits-1:0]])
    else $error("channel %0d given a second slot in one round", job_o[s].channel);

    a_channel_of_slot :
    assert property (@(posedge clk_i) disable iff (in_reset)
      job |-> (int'(job_o[s].channel) == s * Slots + int'(slot)))
    else $error("slice %0d slot %0d carries channel %0d", s, slot, job_o[s].channel);
  end

  a_round_covers_channels :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (job && (slot == '0) && any_round_q) |-> (round_channels_q == '1))
  else $error("round ended without every channel, channels 0x%0h", round_channels_q);

  // Drain rule, counted apart from the sequencer: a round may start only
  // while fewer than two earlier rounds wait for their drain.
  int unsigned rounds_started_q;
  int unsigned rounds_drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounds_started_q <= 0;
      rounds_drained_q <= 0;
    end else begin
      if (round_start) begin
        rounds_started_q <= rounds_started_q + 1;
      end
      if (drain_i) begin
        rounds_drained_q <= rounds_drained_q + 1;
      end
    end
  end

  a_drain_rule :
  assert property (@(posedge clk_i) disable iff (in_reset)
    round_start |-> (rounds_started_q - rounds_drained_q) <= 1)
  else
    $error("round started with %0d earlier rounds undrained", rounds_started_q - rounds_drained_q);

  a_drain_after_round :
  assert property (@(posedge clk_i) disable iff (in_reset)
    drain_i |-> rounds_drained_q < rounds_started_q)
  else $error("drain without a round started");

  a_round_start_paced :
  assert property (@(posedge clk_i) disable iff (in_reset)
    round_start |=> ##4 (job && (slot == '0)))
  else $error("round start without its first job five cycles later");

  // A loop update reaches a job only if it arrived, one cycle after its
  // valid, before the select of its channel for its block. We follow each
  // channel's last select and keep its latest update that came in time.
  bz_rate_update_t arrival_q;
  logic            arrival_valid_q;
  logic            channel_selected_q[NumChans];
  bz_index_t       channel_block_q   [NumChans];
  bz_rate_update_t in_time_q         [NumChans];
  logic            in_time_seen_q    [NumChans];
  bz_rate_update_t selected_update_q [  Slices];
  logic            selected_seen_q   [  Slices];
  logic            arrival_late;

  always_comb begin
    logic        [TargetBits-1:0] distance;
    int unsigned                  channel;
    channel = int'(arrival_q.channel);
    distance = '0;
    arrival_late = 1'b0;
    if (channel < NumChans) begin
      if (select && (channel % Slots == int'(slot))) begin
        distance = arrival_q.apply_index[BlockOffsetBits+:TargetBits] - round_block[TargetBits-1:0];
        arrival_late = distance[TargetBits-1] || (distance == '0);
      end else if (channel_selected_q[channel]) begin
        distance = arrival_q.apply_index[BlockOffsetBits+:TargetBits]
                 - channel_block_q[channel][TargetBits-1:0];
        arrival_late = distance[TargetBits-1] || (distance == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_q       <= '0;
      arrival_valid_q <= 1'b0;
      for (int c = 0; c < NumChans; c++) begin
        channel_selected_q[c] <= 1'b0;
        channel_block_q[c]    <= '0;
        in_time_q[c]          <= '0;
        in_time_seen_q[c]     <= 1'b0;
      end
      for (int s = 0; s < Slices; s++) begin
        selected_update_q[s] <= '0;
        selected_seen_q[s]   <= 1'b0;
      end
    end else begin
      arrival_valid_q <= update_valid_i;
      arrival_q       <= update_i;
      if (arrival_valid_q && !arrival_late && (int'(arrival_q.channel) < NumChans)) begin
        in_time_q[arrival_q.channel[CheckIndexBits-1:0]]      <= arrival_q;
        in_time_seen_q[arrival_q.channel[CheckIndexBits-1:0]] <= 1'b1;
      end
      if (select) begin
        for (int s = 0; s < Slices; s++) begin
          channel_selected_q[s*Slots+int'(slot)] <= 1'b1;
          channel_block_q[s*Slots+int'(slot)]    <= round_block;
          selected_update_q[s]                   <= in_time_q[s*Slots+int'(slot)];
          selected_seen_q[s]                     <= in_time_seen_q[s*Slots+int'(slot)];
        end
      end
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_no_late_update
    logic loop_rates;
    assign loop_rates = job && job_o[s].rate_update && (applied[s] != CMD_RATES);

    a_no_late_update :
    assert property (@(posedge clk_i) disable iff (in_reset)
      loop_rates |-> selected_seen_q[s]
                  && (selected_update_q[s].channel == job_o[s].channel)
                  && (selected_update_q[s].apply_index[BlockOffsetBits+:TargetBits]
                      == round_block[TargetBits-1:0])
                  && (selected_update_q[s].apply_index[BlockOffsetBits-1:0]
                      == job_o[s].rate_offset)
                  && (selected_update_q[s].rate == job_o[s].new_rate)
                  && (selected_update_q[s].code_rate == job_o[s].new_code_rate))
    else
      $error(
          "channel %0d: loop rates in block 0x%0h do not match an update that came before the select",
          job_o[s].channel,
          round_block
      );
  end

  // Write-back within 8 cycles of the slot's last sample
  logic        wb_open_q[Slices];
  int unsigned wb_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_age_q <= 0;
      for (int s = 0; s < Slices; s++) begin
        wb_open_q[s] <= 1'b0;
      end
    end else begin
      if (wb_age_q < 1000) begin
        wb_age_q <= wb_age_q + 1;
      end
      if (sample_valid_o && (sample_word_o == 5'd31)) begin
        wb_age_q <= 0;
      end
      for (int s = 0; s < Slices; s++) begin
        if (sample_valid_o && (sample_word_o == 5'd31)) begin
          wb_open_q[s] <= 1'b1;
        end else if (ctx_wb_valid_i[s]) begin
          wb_open_q[s] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_writeback
    a_writeback_expected :
    assert property (@(posedge clk_i) disable iff (in_reset)
      ctx_wb_valid_i[s] |-> wb_open_q[s] && (wb_age_q < WritebackWindow))
    else $error("slice %0d: context write-back outside its window", s);

    a_writeback_in_time :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (wb_open_q[s] && (wb_age_q >= WritebackWindow)) |-> ctx_wb_valid_i[s])
    else $error("slice %0d: context write-back later than 8 cycles", s);

    a_job_ctx_flags :
    assert property (@(posedge clk_i) disable iff (in_reset)
      job |-> (job_o[s].ctx.active == (job_o[s].mode != SLOT_IDLE)))
    else $error("slice %0d: job mode and context disagree", s);
  end

  // Ring slots released in the order they were queued
  bz_slot_t    held_slots_q[16];
  int unsigned held_head_q;
  int unsigned held_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_head_q <= 0;
      held_tail_q <= 0;
    end else begin
      if (desc_valid_i && desc_i.slot_valid) begin
        held_slots_q[held_tail_q%16] <= desc_i.slot;
        held_tail_q <= held_tail_q + 1;
      end
      if (bb_release_o) begin
        held_head_q <= held_head_q + 1;
      end
    end
  end

  a_release_in_order :
  assert property (@(posedge clk_i) disable iff (in_reset)
    bb_release_o |-> (held_head_q != held_tail_q)
                  && (bb_release_slot_o == held_slots_q[held_head_q%16]))
  else $error("ring slot %0d released out of order", bb_release_slot_o);

  a_late_flag_sticky :
  assert property (@(posedge clk_i) disable iff (in_reset) $past(late_sticky_q) |-> late_sticky_q)
  else $error("late-update flag cleared");
`endif

endmodule

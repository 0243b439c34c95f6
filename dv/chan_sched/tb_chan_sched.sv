// Unit testbench of bz_chan_sched with shadow, slice, ring and drain models

module tb_chan_sched;
  import bz_pkg::*;
  import bz_sched_pkg::*;

  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned Slots = Cfg.chans_per_slice;
  localparam int unsigned NumChans = Slices * Slots;
  localparam int unsigned SlotCycles = 32;
  localparam int unsigned SamplesPerBlock = 64;
  localparam int unsigned RingSlots = Cfg.ring_blocks;
  localparam int unsigned ShadowWords = 32;
  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned WatchdogCycles = 8_000_000;
  localparam int unsigned RoundLimit = 420;

  // Descriptor queue: entries without a ring slot leave room for the ring
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned OtherLimit = QueueDepth - RingSlots;
  localparam longint unsigned RunMax = 2 ** RunCountBits - 1;

  // The real slice makes its record 3 cycles after a slot's last sample and
  // writes the context back within 8.
  localparam int unsigned RecordLatency = 3;
  localparam int unsigned WritebackMax = 7;

  // Decisions are checked this many cycles late, once the job they shape is seen
  localparam int unsigned Lag = 6;
  localparam int unsigned HistoryDepth = 16;

  // Shadow word numbers
  localparam int unsigned WordCode = 0;
  localparam int unsigned WordRamBase = 1;
  localparam int unsigned WordDataTaps = 2;
  localparam int unsigned WordDataInit = 3;
  localparam int unsigned WordPilotTaps = 4;
  localparam int unsigned WordPilotInit = 5;
  localparam int unsigned WordStages = 6;
  localparam int unsigned WordDataSubcarrier = 7;
  localparam int unsigned WordPilotSubcarrier = 8;
  localparam int unsigned WordSpacing = 9;
  localparam int unsigned WordCarrierRate = 10;
  localparam int unsigned WordCodeRateLow = 11;
  localparam int unsigned WordCodeRateHigh = 12;
  localparam int unsigned WordCarrierPhase = 13;
  localparam int unsigned WordCodeChip = 14;
  localparam int unsigned WordCodeFraction = 15;
  localparam int unsigned WordIntegration = 16;
  localparam int unsigned WordSync = 17;
  localparam int unsigned WordDataState = 21;
  localparam int unsigned WordPilotState = 22;

  typedef logic [ShadowWords-1:0][31:0] shadow_t;

  typedef struct {
    bit              desc_valid;
    bz_blk_desc_t    desc;
    bit              cmd_valid;
    bz_chan_cmd_t    cmd;
    bit              update_valid;
    bz_rate_update_t update;
    bit              drain;
    bit              job_valid;
    bz_slot_job_t [Slices-1:0] jobs;
    bit              load_done;
    logic [ChanBits-1:0] load_channel;
    bit              shadow_rd_en;
    logic [ChanBits-1:0] shadow_rd_channel;
    logic [4:0]      shadow_rd_word;
    bz_chan_status_t [NumChans-1:0] status;
    bit              cmd_rejected;
    bit              channel_stopped;
    bit              late_update;
    bz_sched_status_t sched;
  } sample_t;

  // One block of the expected round order
  typedef struct {
    longint unsigned block;
    bit              coast_kind;
    bit              time_lost;
    bit              epoch;
    logic [BlockOffsetBits-1:0] epoch_offset;
    bit              ring_valid;
    bz_slot_t        ring_slot;
    longint unsigned pushed;
  } block_t;

  // One entry of the descriptor queue
  typedef struct {
    longint unsigned count;
    longint unsigned remaining;
    bit              lost_run;
    bit              epoch;
    bit              ring;
  } entry_t;

  typedef struct {
    block_t          info;
    bit              coast;
    longint unsigned first_job;
    int unsigned     next_slot;
    int unsigned     active_jobs;
    bit              ended;
  } round_t;

  // Test selection
  string test_name;
  int unsigned seed;

  // DUT connections
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic desc_valid = 1'b0;
  bz_blk_desc_t desc = '0;
  logic bb_rd_en;
  bz_slot_t bb_rd_slot;
  logic [4:0] bb_rd_word;
  logic bb_release;
  bz_slot_t bb_release_slot;
  logic sample_valid;
  logic [4:0] sample_word;
  logic job_valid;
  bz_slot_job_t job[Slices];
  logic ctx_wb_valid[Slices];
  bz_chan_ctx_t ctx_wb[Slices];
  logic cmd_valid = 1'b0;
  bz_chan_cmd_t cmd = '0;
  bz_chan_status_t chan_status[NumChans];
  logic shadow_rd_en;
  logic [ChanBits-1:0] shadow_rd_channel;
  logic [4:0] shadow_rd_word;
  logic [31:0] shadow_rd_data;
  logic update_valid = 1'b0;
  bz_rate_update_t update = '0;
  logic drain = 1'b0;
  logic psum_valid = 1'b0;
  logic psum_round_end = 1'b0;
  bz_sched_status_t status;
  logic cmd_rejected;
  logic late_update;
  logic channel_stopped;

  bz_chan_sched #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .desc_valid_i       (desc_valid),
      .desc_i             (desc),
      .bb_rd_en_o         (bb_rd_en),
      .bb_rd_slot_o       (bb_rd_slot),
      .bb_rd_word_o       (bb_rd_word),
      .bb_release_o       (bb_release),
      .bb_release_slot_o  (bb_release_slot),
      .sample_valid_o     (sample_valid),
      .sample_word_o      (sample_word),
      .job_valid_o        (job_valid),
      .job_o              (job),
      .ctx_wb_valid_i     (ctx_wb_valid),
      .ctx_wb_i           (ctx_wb),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .chan_status_o      (chan_status),
      .shadow_rd_en_o     (shadow_rd_en),
      .shadow_rd_channel_o(shadow_rd_channel),
      .shadow_rd_word_o   (shadow_rd_word),
      .shadow_rd_data_i   (shadow_rd_data),
      .update_valid_i     (update_valid),
      .update_i           (update),
      .drain_i            (drain),
      .psum_valid_i       (psum_valid),
      .psum_round_end_i   (psum_round_end),
      .status_o           (status),
      .cmd_rejected_o     (cmd_rejected),
      .late_update_o      (late_update),
      .channel_stopped_o  (channel_stopped)
  );

  // Clock
  always #(ClockPeriod / 2) clk = ~clk;

  // Cycle count: at a rising edge the monitor sees cycle `cycle`, and after
  // the edge the drivers set the inputs of the next one.
  longint unsigned cycle = 0;
  longint unsigned reset_end = 0;
  bit reset_seen = 1'b0;

  int unsigned error_count = 0;
  int unsigned coverage[string];

  function automatic void error(string message);
    error_count++;
    $display("ERROR: cycle %0d %s: %s", cycle, test_name, message);
    if (error_count >= 20) $fatal(1, "ERROR: %s stopped after %0d errors", test_name, error_count);
  endfunction

  function automatic void count(string name);
    if (coverage.exists(name)) coverage[name]++;
    else coverage[name] = 1;
  endfunction

  function automatic int unsigned covered(string name);
    return coverage.exists(name) ? coverage[name] : 0;
  endfunction

  //--------------------------------------------------------------------------
  // NCO rules
  //--------------------------------------------------------------------------

  function automatic bz_nco_t nco_advance(bz_nco_t start, logic [CodeChipBits-1:0] code_length,
                                          bit change, int unsigned change_at,
                                          logic signed [PhaseBits-1:0] new_rate,
                                          logic [CodeFractionBits-1:0] new_code_rate);
    bz_nco_t nco;
    logic [PhaseBits-1:0] previous;
    logic [CodeFractionBits:0] sum;
    nco = start;
    for (int unsigned k = 0; k < SamplesPerBlock; k++) begin
      if (change && (k == change_at)) begin
        nco.rate = new_rate;
        nco.code_rate = new_code_rate;
      end
      previous = nco.phase;
      nco.phase = nco.phase + nco.rate;
      if (!nco.rate[PhaseBits-1] && (nco.phase < previous)) nco.cycles = nco.cycles + 1;
      else if (nco.rate[PhaseBits-1] && (nco.phase > previous)) nco.cycles = nco.cycles - 1;
      sum = {1'b0, nco.fraction} + {1'b0, nco.code_rate};
      nco.fraction = sum[CodeFractionBits-1:0];
      if (sum[CodeFractionBits]) begin
        nco.chip = nco.chip + 1'b1;
        if (nco.chip == code_length) begin
          nco.chip = '0;
          nco.period = nco.period + 1;
        end
      end
    end
    return nco;
  endfunction

  // Context after a slot, as a slice writes it back
  function automatic bz_chan_ctx_t slot_result(bz_slot_job_t slot_job);
    bz_chan_ctx_t ctx;
    ctx = slot_job.ctx;
    if (slot_job.mode != SLOT_IDLE) begin
      ctx.nco = nco_advance(slot_job.ctx.nco, slot_job.ctx.code.code_length,
                            slot_job.rate_update, slot_job.rate_offset, slot_job.new_rate,
                            slot_job.new_code_rate);
    end
    return ctx;
  endfunction

  //--------------------------------------------------------------------------
  // Shadow registers
  //--------------------------------------------------------------------------

  shadow_t shadow_q[NumChans];

  always_ff @(posedge clk) begin
    if (shadow_rd_en) begin
      shadow_rd_data <= shadow_q[shadow_rd_channel][shadow_rd_word];
    end
  end

  function automatic bz_chan_ctx_t ctx_from_shadows(shadow_t words);
    bz_chan_ctx_t ctx;
    logic [CodeChipBits-1:0] chip;
    logic [CodeChipBits-1:0] length;
    logic [CodeChipBits-1:0] lfsr_chip;
    ctx = '0;
    length = words[WordCode][13:0];
    chip = words[WordCodeChip][13:0];
    lfsr_chip = (chip >= 2) ? chip - 2 : chip + length - 2;
    ctx.code.code_length = length;
    ctx.code.data_lfsr = words[WordCode][16];
    ctx.code.pilot_lfsr = words[WordCode][17];
    ctx.code.data_base = words[WordRamBase][12:0];
    ctx.code.pilot_base = words[WordRamBase][28:16];
    ctx.code.data_lfsr_cfg.taps_a = words[WordDataTaps][15:0];
    ctx.code.data_lfsr_cfg.taps_b = words[WordDataTaps][31:16];
    ctx.code.data_lfsr_cfg.init_a = words[WordDataInit][15:0];
    ctx.code.data_lfsr_cfg.init_b = words[WordDataInit][31:16];
    ctx.code.pilot_lfsr_cfg.taps_a = words[WordPilotTaps][15:0];
    ctx.code.pilot_lfsr_cfg.taps_b = words[WordPilotTaps][31:16];
    ctx.code.pilot_lfsr_cfg.init_a = words[WordPilotInit][15:0];
    ctx.code.pilot_lfsr_cfg.init_b = words[WordPilotInit][31:16];
    ctx.code.data_lfsr_cfg.stages_a = words[WordStages][3:0];
    ctx.code.data_lfsr_cfg.stages_b = words[WordStages][7:4];
    ctx.code.pilot_lfsr_cfg.stages_a = words[WordStages][11:8];
    ctx.code.pilot_lfsr_cfg.stages_b = words[WordStages][15:12];
    ctx.code.data_subcarrier = words[WordDataSubcarrier];
    ctx.code.pilot_subcarrier = words[WordPilotSubcarrier];
    ctx.spacing = spacing_from_shadows(words);
    ctx.nco.phase = words[WordCarrierPhase];
    ctx.nco.rate = words[WordCarrierRate];
    ctx.nco.cycles = '0;
    ctx.nco.chip = chip;
    ctx.nco.fraction = {words[WordCodeFraction], 8'd0};
    ctx.nco.code_rate = {words[WordCodeRateHigh][7:0], words[WordCodeRateLow]};
    ctx.nco.period = '0;
    ctx.data_window.lfsr_a = words[WordDataState][15:0];
    ctx.data_window.lfsr_b = words[WordDataState][31:16];
    ctx.data_window.lfsr_chip = lfsr_chip;
    ctx.pilot_window.lfsr_a = words[WordPilotState][15:0];
    ctx.pilot_window.lfsr_b = words[WordPilotState][31:16];
    ctx.pilot_window.lfsr_chip = lfsr_chip;
    return ctx;
  endfunction

  function automatic bz_spacing_t spacing_from_shadows(shadow_t words);
    return '{
        data_el: words[WordSpacing][6:0],
        pilot_el: words[WordSpacing][14:8],
        pilot_wide: words[WordSpacing][22:16]
    };
  endfunction

  function automatic bz_integ_cfg_t integ_from_shadows(shadow_t words);
    return '{
        data_length: words[WordIntegration][4:0],
        pilot_length: words[WordIntegration][12:8],
        data_secondary_length: words[WordIntegration][23:16],
        pilot_secondary_length: words[WordIntegration][31:24]
    };
  endfunction

  function automatic bz_sync_set_t sync_from_shadows(shadow_t words);
    return '{
        pilot_index: words[WordSync][6:0],
        pilot_polarity: words[WordSync][8],
        data_index: words[WordSync][22:16],
        data_polarity: words[WordSync][24]
    };
  endfunction

  function automatic logic [ShadowWords-1:0] words_of(bz_cmd_op_e opcode);
    logic [ShadowWords-1:0] mask;
    mask = '0;
    case (opcode)
      CMD_START: begin
        for (int w = WordCode; w <= WordIntegration; w++) mask[w] = 1'b1;
        mask[WordDataState] = 1'b1;
        mask[WordPilotState] = 1'b1;
      end
      CMD_SETTINGS: begin
        mask[WordSpacing] = 1'b1;
        mask[WordIntegration] = 1'b1;
      end
      CMD_RATES: begin
        mask[WordCarrierRate] = 1'b1;
        mask[WordCodeRateLow] = 1'b1;
        mask[WordCodeRateHigh] = 1'b1;
      end
      CMD_SYNC: mask[WordSync] = 1'b1;
      default: ;
    endcase
    return mask;
  endfunction

  //--------------------------------------------------------------------------
  // Bench-driven inputs, set after each rising edge for the next cycle
  //--------------------------------------------------------------------------

  bz_chan_ctx_t    writeback_plan  [Slices][longint unsigned];
  bit              record_plan     [longint unsigned];
  longint unsigned drain_plan      [$];
  longint unsigned drains_held;
  bit              drain_hold = 1'b0;
  int unsigned     drain_min = 20;
  int unsigned     drain_max = 200;

  // Drains leave in order, one cycle apart at least
  function automatic void plan_drain(longint unsigned at);
    if ((drain_plan.size() != 0) && (at <= drain_plan[$])) at = drain_plan[$] + 1;
    drain_plan.push_back(at);
  endfunction

  // Slice models
  bz_slot_job_t waiting_job[Slices];
  bz_slot_job_t running_job[Slices];

  always @(negedge clk) begin
    for (int s = 0; s < Slices; s++) begin
      if (writeback_plan[s].exists(cycle)) begin
        ctx_wb_valid[s] = 1'b1;
        ctx_wb[s] = writeback_plan[s][cycle];
        writeback_plan[s].delete(cycle);
      end else begin
        ctx_wb_valid[s] = 1'b0;
        ctx_wb[s] = bz_chan_ctx_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      end
    end
    psum_valid = record_plan.exists(cycle);
    psum_round_end = psum_valid && record_plan[cycle];
    if (psum_valid) record_plan.delete(cycle);
    drain = 1'b0;
    if (!drain_hold && (drains_held != 0)) begin
      plan_drain(cycle + $urandom_range(1, 3));
      drains_held--;
    end
    if ((drain_plan.size() != 0) && (drain_plan[0] <= cycle)) begin
      drain = 1'b1;
      void'(drain_plan.pop_front());
    end
  end

  //--------------------------------------------------------------------------
  // Scoreboard state
  //--------------------------------------------------------------------------

  sample_t history[HistoryDepth];

  // Rounds
  block_t          block_queue[$];
  round_t          rounds[$];
  int              current_round = -1;
  int              job_round[longint unsigned];
  longint unsigned rounds_started = 0;
  longint unsigned coast_started = 0;
  longint unsigned drain_cycles[$];
  longint unsigned drains_total = 0;
  longint unsigned round_ends = 0;
  longint unsigned worst_round = 0;
  longint unsigned worst_full_round = 0;
  longint unsigned worst_load = 0;
  longint unsigned last_round_block = 0;
  longint unsigned descs_pushed = 0;
  bz_slot_t        ring_held[$];
  longint unsigned last_job_cycle[Slots];
  longint unsigned last_job_block[Slots];

  // Descriptor queue, stepped 5 cycles late once the round starts are known
  localparam int unsigned QueueLag = 5;
  entry_t          entries[$];
  bz_blk_desc_t    arrivals[longint unsigned];
  bit              round_start_at[longint unsigned];
  int unsigned     queued_at[longint unsigned];
  bit              overflow_at[longint unsigned];
  bit              model_overflow = 1'b0;
  bit              model_resume_lost = 1'b0;
  int unsigned     peak_entries = 0;
  int unsigned     peak_blocks = 0;
  longint unsigned drops = 0;

  // Stream expectations by cycle
  int              expect_sample[longint unsigned];
  int              expect_read[longint unsigned];
  int              expect_release[longint unsigned];

  // Channel table
  bit              model_active[NumChans];
  logic [GenBits-1:0] model_generation[NumChans];
  bz_cmd_result_e  model_result[NumChans];
  bit              model_pending[NumChans];
  bit              model_loaded[NumChans];
  bit              model_seen_pending[NumChans];
  bit              model_start_lost[NumChans];
  bz_chan_cmd_t    model_cmd[NumChans];
  shadow_t         model_snapshot[NumChans];
  logic [ShadowWords-1:0] model_words_read[NumChans];
  longint unsigned model_issued[NumChans];
  bz_chan_ctx_t    model_ctx[NumChans];

  // Pending update table
  bit              table_valid[NumChans];
  bz_rate_update_t table_entry[NumChans];
  bit              select_seen = 1'b0;
  logic [TargetBits-1:0] select_block;
  logic [Slots-1:0] selected;
  bit              due[Slices];
  bz_rate_update_t due_entry[Slices];
  bit              model_late_sticky = 1'b0;

  function automatic longint unsigned tick_of(longint unsigned at);
    return (at - reset_end) % SlotCycles;
  endfunction

  function automatic int unsigned slot_of_job(sample_t entry);
    return int'(entry.jobs[0].channel);
  endfunction

  function automatic longint unsigned drains_before(longint unsigned at);
    longint unsigned total;
    total = drains_total;
    for (int k = drain_cycles.size() - 1; k >= 0; k--) begin
      if (drain_cycles[k] >= at) total--;
      else break;
    end
    return total;
  endfunction

  function automatic int unsigned blocks_waiting(longint unsigned limit);
    int unsigned total;
    total = 0;
    foreach (block_queue[k]) begin
      if (block_queue[k].pushed < limit) total++;
    end
    return total;
  endfunction

  function automatic string job_text(bz_slot_job_t value);
    return $sformatf(
        "ch=%0d mode=%0d block=%0d start=%0d stop=%0d rate=%0d/%0d/%0h/%0h settings=%0d sync=%0d epoch=%0d/%0d active=%0d gen=%0d phase=%0h chip=%0d frac=%0h period=%0d",
        value.channel, value.mode, value.block, value.start, value.stop, value.rate_update,
        value.rate_offset, value.new_rate, value.new_code_rate, value.settings, value.sync,
        value.epoch, value.epoch_offset, value.ctx.active, value.ctx.generation,
        value.ctx.nco.phase, value.ctx.nco.chip, value.ctx.nco.fraction, value.ctx.nco.period);
  endfunction

  //--------------------------------------------------------------------------
  // Monitor: what is known at once
  //--------------------------------------------------------------------------

  function automatic void new_descriptor(bz_blk_desc_t value, longint unsigned at);
    descs_pushed++;
    if (value.count == 0) begin
      error("bench pushed a descriptor with no block");
      return;
    end
    if (value.slot_valid) begin
      ring_held.push_back(value.slot);
    end
    arrivals[at] = value;
  endfunction

  function automatic void expand_blocks(bz_blk_desc_t value, longint unsigned at);
    for (int unsigned k = 0; k < value.count; k++) begin
      block_t entry;
      entry.block = value.block + k;
      entry.coast_kind = value.lost || value.erased;
      entry.time_lost = value.time_lost && (k == 0);
      entry.epoch = value.epoch && (value.epoch_offset[RunOffsetBits-1:BlockOffsetBits] == k);
      entry.epoch_offset = value.epoch_offset[BlockOffsetBits-1:0];
      entry.ring_valid = value.slot_valid;
      entry.ring_slot = value.slot;
      entry.pushed = at;
      block_queue.push_back(entry);
    end
    if (block_queue.size() > peak_blocks) peak_blocks = block_queue.size();
  endfunction

  // Queue in cycle t: the fill level as the cycle starts, the round started
  // in it, then its descriptor. A lost block joins a lost run at the tail
  // unless both carry an epoch, and the run that leaves in this cycle takes
  // nothing. After a drop the next descriptor let in loses the time base.
  function automatic void queue_step(longint unsigned t);
    int unsigned others;
    bz_blk_desc_t value;
    bit lost_block;
    bit merge;
    bit full;

    queued_at[t] = entries.size();
    overflow_at[t] = model_overflow;
    others = 0;
    foreach (entries[k]) if (!entries[k].ring) others++;

    if (round_start_at.exists(t)) begin
      round_start_at.delete(t);
      if (entries.size() == 0) begin
        error("round started with no descriptor queued");
      end else begin
        entries[0].remaining--;
        if (entries[0].remaining == 0) void'(entries.pop_front());
      end
    end

    if (!arrivals.exists(t)) return;
    value = arrivals[t];
    arrivals.delete(t);
    lost_block = value.lost && !value.slot_valid && !value.time_lost && (value.count == 1);
    merge = lost_block && !model_resume_lost && (entries.size() != 0) && entries[$].lost_run
         && (entries[$].count < RunMax) && !(value.epoch && entries[$].epoch);
    full = value.slot_valid ? (queued_at[t] == QueueDepth) : (others == OtherLimit);

    if (merge) begin
      entries[$].count++;
      entries[$].remaining++;
      if (value.epoch) begin
        entries[$].epoch = 1'b1;
        count("merge_epoch");
      end
      count("merge");
    end else if (full) begin
      model_overflow = 1'b1;
      model_resume_lost = 1'b1;
      drops++;
      count("queue_drop");
      if (value.slot_valid) error("descriptor with a ring slot dropped");
      return;
    end else begin
      entry_t entry;
      if (model_resume_lost) begin
        value.time_lost = 1'b1;
        count("resume_time_lost");
      end
      model_resume_lost = 1'b0;
      entry.count = value.count;
      entry.remaining = value.count;
      entry.lost_run = value.lost && !value.slot_valid;
      entry.epoch = value.epoch;
      entry.ring = value.slot_valid;
      entries.push_back(entry);
      if (entries.size() > peak_entries) peak_entries = entries.size();
    end
    expand_blocks(value, t);
  endfunction

  // Round starts and slots, checked on every tick-0 cycle
  function automatic void check_schedule(longint unsigned at, sample_t now);
    bit in_round;
    bit start_expected;
    longint unsigned decision;
    longint unsigned outstanding;
    int unsigned slot;

    if (now.job_valid && (tick_of(at) != 0)) begin
      error($sformatf("job at tick %0d", tick_of(at)));
      return;
    end
    if (tick_of(at) != 0) return;

    decision = at - 5;
    in_round = (current_round >= 0) && (rounds[current_round].next_slot < Slots);
    outstanding = rounds_started - drains_before(decision);
    start_expected = !in_round && (blocks_waiting(decision) > 0) && (outstanding < 2);
    if (!in_round && (blocks_waiting(decision) > 0) && (outstanding >= 2)) count("drain_wait");

    if (!now.job_valid) begin
      if (in_round) error($sformatf("slot %0d missing", rounds[current_round].next_slot));
      if (start_expected) error("a round could start but did not");
      return;
    end

    slot = slot_of_job(now);
    if (in_round) begin
      if (slot != rounds[current_round].next_slot) begin
        error($sformatf("slot %0d where %0d was due", slot, rounds[current_round].next_slot));
      end
    end else begin
      round_t round;
      if (!start_expected) begin
        error($sformatf("round started with %0d blocks waiting and %0d rounds undrained",
                        blocks_waiting(decision), outstanding));
      end
      if (slot != 0) error($sformatf("round begins with slot %0d", slot));
      if (block_queue.size() == 0) begin
        error("round without a block");
        return;
      end
      round.info = block_queue[0];
      round.coast = round.info.coast_kind || (blocks_waiting(decision) > 2);
      round.first_job = at;
      round.next_slot = 0;
      round.active_jobs = 0;
      round.ended = 1'b0;
      void'(block_queue.pop_front());
      round_start_at[decision] = 1'b1;
      rounds.push_back(round);
      current_round = rounds.size() - 1;
      rounds_started++;
      if (round.coast) coast_started++;
      if (round.coast && !round.info.coast_kind) count("backlog_coast");
      if (round.info.coast_kind) count("coast_round");
      if (round.info.time_lost) count("time_lost_round");
      if (round.info.ring_valid) count("ring_round");
      last_round_block = round.info.block;
      if (now.sched.round_block != round.info.block) begin
        error($sformatf("ROUND_BLOCK %0d, round of block %0d",
                        now.sched.round_block, round.info.block));
      end
    end

    job_round[at] = current_round;
    rounds[current_round].next_slot++;
    for (int s = 0; s < Slices; s++) begin
      if (now.jobs[s].mode != SLOT_IDLE) rounds[current_round].active_jobs++;
    end

    // Samples, ring reads and the release that this slot owes
    for (int unsigned word = 0; word < 32; word++) begin
      expect_sample[at + SlotCycles + word] = word;
      if (rounds[current_round].info.ring_valid) begin
        expect_read[at + SlotCycles - 1 + word] = rounds[current_round].info.ring_slot * 32 + word;
      end
    end
    if ((slot == Slots - 1) && rounds[current_round].info.ring_valid) begin
      expect_release[at + 2 * SlotCycles - 1] = rounds[current_round].info.ring_slot;
    end
  endfunction

  function automatic void check_stream(longint unsigned at);
    if (expect_sample.exists(at)) begin
      if (!sample_valid || (sample_word != 5'(expect_sample[at]))) begin
        error($sformatf("sample word %0d expected, seen valid %0d word %0d", expect_sample[at],
                        sample_valid, sample_word));
      end
      expect_sample.delete(at);
    end else if (sample_valid) begin
      error("sample word without a slot");
    end

    if (expect_read.exists(at)) begin
      if (!bb_rd_en || (bb_rd_slot != bz_slot_t'(expect_read[at] / 32))
          || (bb_rd_word != 5'(expect_read[at] % 32))) begin
        error($sformatf("ring read of slot %0d word %0d expected, seen %0d %0d %0d",
                        expect_read[at] / 32, expect_read[at] % 32, bb_rd_en, bb_rd_slot,
                        bb_rd_word));
      end
      expect_read.delete(at);
    end else if (bb_rd_en) begin
      error("ring read outside a slot with a ring block");
    end

    if (expect_release.exists(at)) begin
      if (!bb_release || (bb_release_slot != bz_slot_t'(expect_release[at]))) begin
        error($sformatf("release of ring slot %0d expected, seen %0d %0d",
                        expect_release[at], bb_release, bb_release_slot));
      end
      expect_release.delete(at);
    end else if (bb_release) begin
      error($sformatf("release of ring slot %0d outside a round end", bb_release_slot));
    end

    if (bb_release) begin
      count("release");
      if ((ring_held.size() == 0) || (ring_held[0] != bb_release_slot)) begin
        error($sformatf("ring slot %0d released out of order", bb_release_slot));
      end else begin
        void'(ring_held.pop_front());
      end
    end
  endfunction

  // Slice models: the job waits for its first sample, the last sample
  // schedules the record of slice 0 and every slice's write-back.
  function automatic void slice_models(longint unsigned at);
    for (int s = 0; s < Slices; s++) begin
      if (sample_valid && (sample_word == 0)) begin
        running_job[s] = waiting_job[s];
      end
      if (job_valid) begin
        waiting_job[s] = job[s];
      end
      if (sample_valid && (sample_word == 5'd31)) begin
        writeback_plan[s][at + $urandom_range(1, WritebackMax)] = slot_result(running_job[s]);
        if (s == 0) begin
          record_plan[at + RecordLatency] = (running_job[s].channel == ChanBits'(Slots - 1));
        end
      end
    end
  endfunction

  function automatic void round_end(longint unsigned at);
    longint unsigned length;
    int index;
    index = -1;
    foreach (rounds[k]) begin
      if (!rounds[k].ended && (rounds[k].next_slot == Slots)) begin
        index = k;
        break;
      end
    end
    if (index < 0) begin
      error("round-end record without a round");
      return;
    end
    rounds[index].ended = 1'b1;
    round_ends++;
    length = at - (rounds[index].first_job - 1);
    if (length > worst_round) worst_round = length;
    if ((rounds[index].active_jobs == NumChans) && (length > worst_full_round)) begin
      worst_full_round = length;
    end
    if (length > RoundLimit) begin
      error($sformatf("round of block %0d took %0d cycles", rounds[index].info.block, length));
    end
    if (drain_hold) drains_held++;
    else plan_drain(at + $urandom_range(drain_min, drain_max));
  endfunction

  //--------------------------------------------------------------------------
  // Monitor: decisions, checked Lag cycles late
  //--------------------------------------------------------------------------

  // Select of one slot: the round's block and the loop updates due. The
  // first select of a time-lost round clears the table and hands out nothing.
  function automatic void do_select(longint unsigned at, int unsigned slot, round_t round);
    if (slot == 0) begin
      select_seen = 1'b1;
      select_block = round.info.block[TargetBits-1:0];
      selected = '0;
      if (round.info.time_lost) begin
        for (int c = 0; c < NumChans; c++) begin
          if (table_valid[c]) count("update_cleared");
          table_valid[c] = 1'b0;
        end
      end
    end
    for (int s = 0; s < Slices; s++) begin
      int unsigned channel;
      channel = s * Slots + slot;
      due[s] = table_valid[channel]
            && (table_entry[channel].apply_index[BlockOffsetBits+:TargetBits] == select_block);
      due_entry[s] = table_entry[channel];
      if (due[s]) table_valid[channel] = 1'b0;
      model_seen_pending[channel] = model_pending[channel];
    end
    selected[slot] = 1'b1;
  endfunction

  // Channels whose RATES job leaves in a cycle. The job drops the channel's
  // pending update, one stored in that same cycle included.
  int unsigned rates_drop[longint unsigned][$];

  function automatic void do_rates_drop(longint unsigned at);
    if (!rates_drop.exists(at)) return;
    foreach (rates_drop[at][k]) begin
      if (table_valid[rates_drop[at][k]]) count("update_dropped_by_rates");
      table_valid[rates_drop[at][k]] = 1'b0;
    end
    rates_drop.delete(at);
  endfunction

  // Arrival of a loop update, one cycle after its valid
  function automatic bit do_arrival(bz_rate_update_t value);
    logic [TargetBits-1:0] block;
    logic [TargetBits-1:0] distance;
    int unsigned channel;
    bit late;
    channel = value.channel;
    block = value.apply_index[BlockOffsetBits+:TargetBits];
    distance = block - select_block;
    late = select_seen && (distance[TargetBits-1]
                           || ((distance == 0) && selected[channel % Slots]));
    if (late) begin
      model_late_sticky = 1'b1;
      count("update_late");
    end else begin
      table_valid[channel] = 1'b1;
      table_entry[channel] = value;
    end
    return late;
  endfunction

  // Decision of one slot in every slice and the job it makes
  function automatic void do_decide(longint unsigned at, int unsigned slot, round_t round,
                                    bz_slot_job_t seen[Slices], output bit rejected,
                                    output bit stopped);
    rejected = 1'b0;
    stopped = 1'b0;
    for (int s = 0; s < Slices; s++) begin
      int unsigned channel;
      bit ready;
      bit refuse;
      bit mark;
      bit active_before;
      logic [GenBits-1:0] generation_before;
      bz_cmd_op_e applied;
      bit stop;
      bz_cmd_result_e outcome;
      bit use_update;
      logic [TargetBits-1:0] distance;
      bz_slot_job_t expected;
      shadow_t words;

      channel = s * Slots + slot;
      ready = model_pending[channel] && model_loaded[channel];
      active_before = model_active[channel];
      generation_before = model_generation[channel];
      applied = CMD_NONE;
      stop = 1'b0;
      outcome = RESULT_NONE;
      words = model_snapshot[channel];
      distance = model_cmd[channel].target_block - round.info.block[TargetBits-1:0];

      // A START pending at the select of a time-lost round for a later block
      // is refused, at once or once its shadows are copied
      mark = round.info.time_lost && model_seen_pending[channel]
          && (model_cmd[channel].opcode == CMD_START) && !distance[TargetBits-1] && (distance != 0);
      refuse = ready && (mark || model_start_lost[channel]);
      if (mark && !ready) begin
        model_start_lost[channel] = 1'b1;
        count("start_lost_marked");
      end

      // Command of this block
      if (refuse) begin
        outcome = RESULT_START_LOST;
        model_pending[channel] = 1'b0;
        count(mark ? "start_lost" : "start_lost_deferred");
        model_start_lost[channel] = 1'b0;
      end else if (ready && distance[TargetBits-1]) begin
        outcome = RESULT_LATE;
        model_pending[channel] = 1'b0;
        count("cmd_late");
      end else if (ready && (distance == 0)) begin
        model_pending[channel] = 1'b0;
        if (model_cmd[channel].opcode == CMD_START) begin
          outcome = RESULT_APPLIED;
          applied = CMD_START;
          model_active[channel] = 1'b1;
          model_generation[channel] = model_generation[channel] + 1'b1;
          count("cmd_start");
        end else if (!model_active[channel]) begin
          outcome = RESULT_INACTIVE;
          count("cmd_inactive");
        end else begin
          outcome = RESULT_APPLIED;
          applied = model_cmd[channel].opcode;
          count($sformatf("cmd_%s", applied.name()));
          if (applied == CMD_STOP) begin
            stop = 1'b1;
            model_active[channel] = 1'b0;
          end
        end
      end
      if (outcome inside {RESULT_LATE, RESULT_INACTIVE, RESULT_START_LOST}) rejected = 1'b1;

      // A lost time base stops the channel after the command, and a refused
      // START keeps its own result
      if (round.info.time_lost && model_active[channel]) begin
        stop = 1'b1;
        model_active[channel] = 1'b0;
        if (refuse) count("start_lost_active");
        else outcome = RESULT_TIME_LOST;
        stopped = 1'b1;
        count("time_lost_stop");
        if (applied != CMD_NONE) count("time_lost_after_command");
      end
      if (outcome != RESULT_NONE) model_result[channel] = outcome;

      use_update = due[s] && active_before && model_active[channel]
                && (due_entry[s].generation == generation_before)
                && (applied != CMD_START) && (applied != CMD_STOP) && (applied != CMD_RATES);
      if (due[s]) begin
        if (use_update) count("update_applied");
        else if (applied == CMD_RATES) count("update_lost_to_rates");
        else if (due_entry[s].generation != generation_before) count("update_stale");
        else count("update_dropped_other");
      end

      // Expected job
      expected = '0;
      expected.channel = ChanBits'(channel);
      expected.block = round.info.block;
      expected.epoch = round.info.epoch;
      expected.epoch_offset = round.info.epoch_offset;
      if (!model_active[channel]) expected.mode = SLOT_IDLE;
      else if (round.coast) expected.mode = SLOT_COAST;
      else expected.mode = SLOT_TRACK;
      if (applied == CMD_START) expected.ctx = ctx_from_shadows(words);
      else if (model_active[channel] || stop) expected.ctx = model_ctx[channel];
      if (applied == CMD_SETTINGS) expected.ctx.spacing = spacing_from_shadows(words);
      expected.ctx.active = model_active[channel];
      expected.ctx.generation = model_generation[channel];
      expected.start = (applied == CMD_START);
      expected.stop = stop;
      if ((applied == CMD_START) || (applied == CMD_SETTINGS)) begin
        expected.integ_cfg = integ_from_shadows(words);
      end
      expected.settings = (applied == CMD_SETTINGS);
      if (applied == CMD_SYNC) begin
        expected.sync = 1'b1;
        expected.sync_set = sync_from_shadows(words);
      end
      if (applied == CMD_RATES) begin
        rates_drop[at+2].push_back(channel);
        expected.rates = 1'b1;
        expected.rate_update = 1'b1;
        expected.rate_offset = model_cmd[channel].offset;
        expected.new_rate = words[WordCarrierRate];
        expected.new_code_rate = {words[WordCodeRateHigh][7:0], words[WordCodeRateLow]};
      end else if (use_update) begin
        expected.rate_update = 1'b1;
        expected.rate_offset = due_entry[s].apply_index[BlockOffsetBits-1:0];
        expected.new_rate = due_entry[s].rate;
        expected.new_code_rate = due_entry[s].code_rate;
      end

      // The epoch offset is a don't-care in a block without an epoch
      if (!expected.epoch) expected.epoch_offset = seen[s].epoch_offset;

      if (seen[s] !== expected) begin
        error($sformatf("slice %0d slot %0d block %0d job\n  seen     %s\n  expected %s", s,
                        slot, round.info.block, job_text(seen[s]), job_text(expected)));
        if (seen[s].ctx !== expected.ctx) begin
          error($sformatf("  context differs: code %0d spacing %0d windows %0d %0d nco %0d",
                          seen[s].ctx.code !== expected.ctx.code,
                          seen[s].ctx.spacing !== expected.ctx.spacing,
                          seen[s].ctx.data_window !== expected.ctx.data_window,
                          seen[s].ctx.pilot_window !== expected.ctx.pilot_window,
                          seen[s].ctx.nco !== expected.ctx.nco));
        end
      end
      if (expected.mode == SLOT_TRACK) count("slot_track");
      if (expected.mode == SLOT_COAST) count("slot_coast");
      if ((expected.mode == SLOT_COAST) && (applied != CMD_NONE)) count("command_in_coast");
      if (expected.rate_update && (expected.rate_offset != 0)) count("rate_inside_block");
      model_ctx[channel] = slot_result(expected);
    end
  endfunction

  function automatic void do_command(bz_chan_cmd_t value, longint unsigned at,
                                     output bit busy);
    int unsigned channel;
    busy = 1'b0;
    if (!(value.opcode inside {CMD_START, CMD_STOP, CMD_SETTINGS, CMD_RATES, CMD_SYNC})) begin
      count("cmd_ignored");
      return;
    end
    channel = value.channel;
    if (model_pending[channel]) begin
      busy = 1'b1;
      model_result[channel] = RESULT_BUSY;
      count("cmd_busy");
      return;
    end
    model_pending[channel] = 1'b1;
    model_loaded[channel] = 1'b0;
    model_start_lost[channel] = 1'b0;
    model_cmd[channel] = value;
    model_snapshot[channel] = shadow_q[channel];
    model_words_read[channel] = '0;
    model_issued[channel] = at;
  endfunction

  function automatic void process(longint unsigned at);
    sample_t now;
    sample_t next;
    bit rejected;
    bit stopped;
    bit busy;
    bit late;
    longint unsigned expected_queue;

    now = history[at % HistoryDepth];
    next = history[(at + 1) % HistoryDepth];
    rejected = 1'b0;
    stopped = 1'b0;
    late = 1'b0;

    // Descriptor queue level and overflow flag as the cycle starts
    if (!queued_at.exists(at)) begin
      error("queue model has no level for this cycle");
    end else begin
      expected_queue = queued_at[at];
      if (now.sched.queued != QueueCountBits'(expected_queue)) begin
        error($sformatf("queued descriptors %0d, expected %0d", now.sched.queued, expected_queue));
      end
      if (now.sched.queue_overflow != overflow_at[at]) begin
        error($sformatf("QUEUE_OVERFLOW %0d, expected %0d", now.sched.queue_overflow,
                        overflow_at[at]));
      end
      queued_at.delete(at);
      overflow_at.delete(at);
    end

    // Select of the slot whose job leaves 4 cycles later
    if (history[(at + 4) % HistoryDepth].job_valid) begin
      longint unsigned job_at;
      job_at = at + 4;
      do_select(at, slot_of_job(history[job_at % HistoryDepth]), rounds[job_round[job_at]]);
    end

    // Loop update registered in the previous cycle
    if (history[(at - 1) % HistoryDepth].update_valid) begin
      late = do_arrival(history[(at - 1) % HistoryDepth].update);
    end
    do_rates_drop(at);

    // Decision of the slot whose job leaves 2 cycles later
    if (history[(at + 2) % HistoryDepth].job_valid) begin
      longint unsigned job_at;
      bz_slot_job_t seen[Slices];
      job_at = at + 2;
      for (int s = 0; s < Slices; s++) seen[s] = history[job_at % HistoryDepth].jobs[s];
      do_decide(at, slot_of_job(history[job_at % HistoryDepth]), rounds[job_round[job_at]], seen,
                rejected, stopped);
    end

    // Shadow reads of the loader
    if (now.shadow_rd_en) begin
      int unsigned channel;
      channel = now.shadow_rd_channel;
      if (!model_pending[channel] || model_loaded[channel]) begin
        error($sformatf("shadow read of channel %0d, which has nothing to load", channel));
      end else if (model_words_read[channel][now.shadow_rd_word]) begin
        error($sformatf("shadow word %0d of channel %0d read twice", now.shadow_rd_word, channel));
      end else begin
        model_words_read[channel][now.shadow_rd_word] = 1'b1;
      end
    end

    // Command from the host
    busy = 1'b0;
    if (now.cmd_valid) do_command(now.cmd, at, busy);

    if (now.load_done) begin
      int unsigned channel;
      channel = now.load_channel;
      if (!model_pending[channel] || model_loaded[channel]) begin
        error($sformatf("load done for channel %0d, which has nothing to load", channel));
      end else if (model_words_read[channel] != words_of(model_cmd[channel].opcode)) begin
        error($sformatf("channel %0d %s loaded words %0h", channel,
                        model_cmd[channel].opcode.name(), model_words_read[channel]));
      end
      model_loaded[channel] = 1'b1;
      if (at - model_issued[channel] > worst_load) worst_load = at - model_issued[channel];
    end

    // Every pending command is loaded well before it can matter
    for (int c = 0; c < NumChans; c++) begin
      if (model_pending[c] && !model_loaded[c] && (at - model_issued[c] > 2000)) begin
        error($sformatf("channel %0d command not loaded after 2000 cycles", c));
        model_loaded[c] = 1'b1;
      end
    end

    // Outputs of the cycle after
    if (next.cmd_rejected != (rejected || busy)) begin
      error($sformatf("CMD_REJECTED pulse %0d, expected %0d", next.cmd_rejected,
                      rejected || busy));
    end
    if (next.channel_stopped != stopped) begin
      error($sformatf("CHANNEL_STOPPED pulse %0d, expected %0d", next.channel_stopped, stopped));
    end
    if (next.late_update != late) begin
      error($sformatf("LATE_UPDATE pulse %0d, expected %0d", next.late_update, late));
    end
    if (history[(at + 2) % HistoryDepth].sched.late_update != model_late_sticky) begin
      error("LATE_UPDATE status differs");
    end
    for (int c = 0; c < NumChans; c++) begin
      bz_chan_status_t expected;
      expected = '{
          active: model_active[c],
          pending: model_pending[c],
          last_result: model_result[c],
          generation: model_generation[c]
      };
      if (next.status[c] !== expected) begin
        error($sformatf("channel %0d status active=%0d pending=%0d result=%0d gen=%0d, expected %0d %0d %0d %0d",
                        c, next.status[c].active, next.status[c].pending,
                        next.status[c].last_result, next.status[c].generation, expected.active,
                        expected.pending, expected.last_result, expected.generation));
      end
    end
  endfunction

  always @(posedge clk) begin
    sample_t now;

    if (!rst_n) begin
      reset_seen = 1'b0;
    end else begin
      if (!reset_seen) begin
        reset_seen = 1'b1;
        reset_end = cycle;
      end

      now.desc_valid = desc_valid;
      now.desc = desc;
      now.cmd_valid = cmd_valid;
      now.cmd = cmd;
      now.update_valid = update_valid;
      now.update = update;
      now.drain = drain;
      now.job_valid = job_valid;
      for (int s = 0; s < Slices; s++) now.jobs[s] = job[s];
      now.load_done = u_dut.load_done;
      now.load_channel = u_dut.load_channel;
      now.shadow_rd_en = shadow_rd_en;
      now.shadow_rd_channel = shadow_rd_channel;
      now.shadow_rd_word = shadow_rd_word;
      for (int c = 0; c < NumChans; c++) now.status[c] = chan_status[c];
      now.cmd_rejected = cmd_rejected;
      now.channel_stopped = channel_stopped;
      now.late_update = late_update;
      now.sched = status;
      history[cycle % HistoryDepth] = now;
      if (job_valid) begin
        last_job_cycle[job[0].channel] = cycle;
        last_job_block[job[0].channel] = job[0].block;
      end

      if (desc_valid) new_descriptor(desc, cycle);
      if (drain) begin
        drains_total++;
        drain_cycles.push_back(cycle);
        if (drains_total > round_ends) error("drain before its round ended");
      end
      check_schedule(cycle, now);
      check_stream(cycle);
      slice_models(cycle);
      if (psum_valid && psum_round_end) round_end(cycle);
      if (cycle >= reset_end + QueueLag) queue_step(cycle - QueueLag);

      if (now.sched.rounds != bz_counter_t'(rounds_started - (now.job_valid
          && (slot_of_job(now) == 0)))) begin
        error($sformatf("ROUNDS %0d, expected %0d", now.sched.rounds, rounds_started));
      end
      if (now.sched.coast_rounds != bz_counter_t'(coast_started - (now.job_valid
          && (slot_of_job(now) == 0) && rounds[current_round].coast))) begin
        error($sformatf("COAST_ROUNDS %0d, expected %0d", now.sched.coast_rounds, coast_started));
      end

      if (cycle >= reset_end + Lag + 1) process(cycle - Lag);
    end

    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "ERROR: watchdog expired in %s", test_name);
  end

  //--------------------------------------------------------------------------
  // Drivers, all acting on the cycle after the current edge
  //--------------------------------------------------------------------------

  // Wait until inputs set now hold in cycle `at`
  task automatic wait_until(longint unsigned at);
    while (cycle < at) @(negedge clk);
  endtask

  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic send_descriptor(bz_blk_desc_t value);
    desc_valid = 1'b1;
    desc = value;
    next_cycle();
    desc_valid = 1'b0;
    desc = bz_blk_desc_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  task automatic send_command(int unsigned channel, bz_cmd_op_e opcode,
                              logic [TargetBits-1:0] target, int unsigned offset = 0);
    cmd_valid = 1'b1;
    cmd = '{
        channel: ChanBits'(channel),
        opcode: opcode,
        target_block: target,
        offset: BlockOffsetBits'(offset)
    };
    next_cycle();
    cmd_valid = 1'b0;
    cmd = bz_chan_cmd_t'($urandom());
  endtask

  task automatic send_update(int unsigned channel, logic [GenBits-1:0] generation,
                             longint unsigned apply_index, logic [31:0] rate,
                             logic [39:0] code_rate);
    update_valid = 1'b1;
    update = '{
        channel: ChanBits'(channel),
        generation: generation,
        apply_index: apply_index,
        rate: rate,
        code_rate: code_rate
    };
    next_cycle();
    update_valid = 1'b0;
    update = bz_rate_update_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
  endtask

  // Shadows are locked while a command is pending, as the host does
  task automatic write_shadow(int unsigned channel, int unsigned word, logic [31:0] value);
    if (chan_status[channel].pending) error($sformatf("bench wrote a shadow of channel %0d while pending", channel));
    shadow_q[channel][word] = value;
  endtask

  function automatic logic [39:0] random_code_rate();
    return {2'b00, 38'({$urandom(), $urandom()})} | 40'h40_0000_0000 >> $urandom_range(0, 3);
  endfunction

  task automatic random_start_shadows(int unsigned channel);
    logic [13:0] length;
    length = 14'($urandom_range(128, 16383));
    if ($urandom_range(1)) length = 14'($urandom_range(128, 300));
    write_shadow(channel, WordCode, {14'($urandom()), 2'($urandom()), 2'b00, length});
    write_shadow(channel, WordRamBase, $urandom());
    write_shadow(channel, WordDataTaps, $urandom());
    write_shadow(channel, WordDataInit, $urandom());
    write_shadow(channel, WordPilotTaps, $urandom());
    write_shadow(channel, WordPilotInit, $urandom());
    write_shadow(channel, WordStages, $urandom());
    write_shadow(channel, WordDataSubcarrier, $urandom());
    write_shadow(channel, WordPilotSubcarrier, $urandom());
    write_shadow(channel, WordSpacing, $urandom());
    write_shadow(channel, WordCarrierRate, $urandom());
    random_rate_shadows(channel);
    write_shadow(channel, WordCarrierPhase, $urandom());
    write_shadow(channel, WordCodeChip, {18'($urandom()), 14'($urandom_range(0, length - 1))});
    write_shadow(channel, WordCodeFraction, $urandom());
    write_shadow(channel, WordIntegration, $urandom());
    write_shadow(channel, WordSync, $urandom());
    write_shadow(channel, WordDataState, $urandom());
    write_shadow(channel, WordPilotState, $urandom());
    for (int w = 18; w <= 20; w++) write_shadow(channel, w, $urandom());
    for (int w = 23; w < ShadowWords; w++) write_shadow(channel, w, $urandom());
  endtask

  task automatic random_rate_shadows(int unsigned channel);
    logic [39:0] code_rate;
    code_rate = random_code_rate();
    write_shadow(channel, WordCarrierRate, $urandom());
    write_shadow(channel, WordCodeRateLow, code_rate[31:0]);
    write_shadow(channel, WordCodeRateHigh, {24'($urandom()), code_rate[39:32]});
  endtask

  // Commands wait for the channel's previous one to resolve
  task automatic wait_not_pending(int unsigned channel);
    while (chan_status[channel].pending) next_cycle();
  endtask

  task automatic command(int unsigned channel, bz_cmd_op_e opcode, logic [TargetBits-1:0] target,
                         int unsigned offset = 0);
    wait_not_pending(channel);
    case (opcode)
      CMD_START: random_start_shadows(channel);
      CMD_SETTINGS: begin
        write_shadow(channel, WordSpacing, $urandom());
        write_shadow(channel, WordIntegration, $urandom());
      end
      CMD_RATES: random_rate_shadows(channel);
      CMD_SYNC: write_shadow(channel, WordSync, $urandom());
      default: ;
    endcase
    send_command(channel, opcode, target, offset);
  endtask

  //--------------------------------------------------------------------------
  // Block source: one descriptor per block time, ring slots taken in order
  //--------------------------------------------------------------------------

  longint unsigned next_block = 1000;
  int unsigned     ring_next = 0;
  int unsigned     block_period = 512;
  int unsigned     lost_percent = 0;
  int unsigned     erased_percent = 0;
  int unsigned     epoch_percent = 30;
  bit              source_on = 1'b0;
  bit              source_time_lost = 1'b0;
  int unsigned     erased_run = 0;

  // Epochs at a fixed sample period, or at random when the period is 0
  longint unsigned epoch_period = 0;
  longint unsigned epoch_phase = 0;

  function automatic bz_blk_desc_t make_descriptor(longint unsigned block, int unsigned run,
                                                   bit erased, bit lost, bit time_lost);
    bz_blk_desc_t value;
    value = '0;
    value.block = block;
    value.count = RunCountBits'(run);
    value.erased = erased;
    value.lost = lost && !erased;
    if (!erased && !lost) begin
      if (ring_held.size() >= RingSlots) begin
        value.lost = 1'b1;
        count("ring_full_lost");
      end else begin
        value.slot_valid = 1'b1;
        value.slot = bz_slot_t'(ring_next);
        ring_next = (ring_next + 1) % RingSlots;
      end
    end
    if (epoch_period != 0) begin
      longint unsigned first;
      longint unsigned distance;
      first = block * SamplesPerBlock;
      distance = (epoch_phase + epoch_period - first % epoch_period) % epoch_period;
      if (distance < run * SamplesPerBlock) begin
        value.epoch = 1'b1;
        value.epoch_offset = RunOffsetBits'(distance);
        value.sync = 1'($urandom());
      end
    end else if ($urandom_range(99) < epoch_percent) begin
      value.epoch = 1'b1;
      value.epoch_offset = RunOffsetBits'($urandom_range(run * SamplesPerBlock - 1));
      value.sync = 1'($urandom());
    end
    value.time_lost = time_lost;
    return value;
  endfunction

  task automatic push_block(bit erased = 0, bit lost = 0, bit time_lost = 0, int unsigned run = 1);
    send_descriptor(make_descriptor(next_block, run, erased, lost, time_lost));
    next_block += run;
  endtask

  initial begin
    forever begin
      wait (source_on);
      if ($urandom_range(99) < erased_percent) begin
        int unsigned run;
        run = ($urandom_range(3) == 0) ? $urandom_range(2, 6) : 1;
        push_block(1, 0, source_time_lost, run);
        source_time_lost = 1'b0;
        repeat (block_period * run - 1) next_cycle();
      end else begin
        push_block(0, $urandom_range(99) < lost_percent, source_time_lost);
        source_time_lost = 1'b0;
        repeat (block_period - 1) next_cycle();
      end
    end
  end

  //--------------------------------------------------------------------------
  // Test helpers
  //--------------------------------------------------------------------------

  task automatic wait_job(int unsigned slot, output longint unsigned at,
                          output longint unsigned block);
    longint unsigned previous;
    previous = last_job_cycle[slot];
    while (last_job_cycle[slot] == previous) next_cycle();
    at = last_job_cycle[slot];
    block = last_job_block[slot];
  endtask

  function automatic logic [GenBits-1:0] generation_of(int unsigned channel);
    return chan_status[channel].generation;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) next_cycle();
    rst_n = 1'b1;
    next_cycle();
  endtask

  task automatic settle(int unsigned blocks);
    repeat (blocks * block_period) next_cycle();
  endtask

  task automatic start_all(longint unsigned target);
    for (int c = 0; c < NumChans; c++) command(c, CMD_START, target[TargetBits-1:0]);
  endtask

  function automatic void require(string name, int unsigned minimum);
    if (covered(name) < minimum) begin
      error($sformatf("scenario %s seen %0d times, test needs %0d", name, covered(name), minimum));
    end
  endfunction

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  // 48 channels in real time with commands and on-time loop updates
  task automatic test_rounds48();
    source_on = 1'b1;
    settle(2);
    start_all(last_round_block + 6);
    settle(8);
    for (int n = 0; n < 40; n++) begin
      int unsigned channel;
      channel = $urandom_range(NumChans - 1);
      case ($urandom_range(3))
        0: command(channel, CMD_SETTINGS, last_round_block + 3);
        1: command(channel, CMD_SYNC, last_round_block + 3);
        2: command(channel, CMD_RATES, last_round_block + 3, $urandom_range(63));
        default: begin
          send_update(channel, generation_of(channel),
                      (last_round_block + 3) * SamplesPerBlock + $urandom_range(63), $urandom(),
                      random_code_rate());
        end
      endcase
      repeat ($urandom_range(20, 200)) next_cycle();
    end
    settle(10);
    require("slot_track", 48 * 20);
    require("cmd_start", 48);
    require("update_applied", 3);
    require("cmd_CMD_RATES", 3);
  endtask

  // Applied, late, busy and inactive commands, restarts and ignored opcodes
  task automatic test_commands();
    longint unsigned at;
    longint unsigned block;
    longint unsigned target;
    int unsigned busy_before;

    source_on = 1'b1;
    settle(2);

    // Applied at the target block
    command(0, CMD_START, last_round_block + 3);
    command(13, CMD_START, last_round_block + 3);
    command(26, CMD_START, last_round_block + 4);
    settle(6);

    // Late
    command(1, CMD_START, last_round_block - 2);
    command(0, CMD_SETTINGS, last_round_block);
    settle(3);

    // Busy, and the pending one is kept
    command(2, CMD_START, last_round_block + 5);
    send_command(2, CMD_STOP, last_round_block + 3);
    repeat (3) next_cycle();
    send_command(2, CMD_START, last_round_block + 4);
    settle(7);

    // Inactive
    command(3, CMD_STOP, last_round_block + 2);
    command(4, CMD_SETTINGS, last_round_block + 2);
    command(5, CMD_RATES, last_round_block + 2, 9);
    command(6, CMD_SYNC, last_round_block + 2);
    settle(4);

    // Restart, settings, sync and rates on active channels
    command(0, CMD_START, last_round_block + 3);
    command(13, CMD_SETTINGS, last_round_block + 3);
    command(26, CMD_SYNC, last_round_block + 3);
    command(2, CMD_RATES, last_round_block + 3, 37);
    settle(5);

    // Opcodes 0, 6 and 7 change nothing
    send_command(13, bz_cmd_op_e'(0), last_round_block + 2);
    next_cycle();
    send_command(13, bz_cmd_op_e'(6), last_round_block + 2);
    next_cycle();
    send_command(13, bz_cmd_op_e'(7), last_round_block + 2);
    settle(2);

    // A command in the cycle that resolves the pending one is taken, one
    // cycle earlier it is busy. Channel 7 is slice 0 slot 7, decided at tick
    // 30 after the job of slot 6.
    target = last_round_block + 3;
    command(7, CMD_START, target[TargetBits-1:0]);
    do wait_job(6, at, block); while (block[TargetBits-1:0] != target[TargetBits-1:0]);
    busy_before = covered("cmd_busy");
    wait_until(at + 29);
    send_command(7, CMD_STOP, target[TargetBits-1:0] + 3);
    send_command(7, CMD_SETTINGS, target[TargetBits-1:0] + 3);
    next_cycle();
    if (!chan_status[7].active || !chan_status[7].pending
        || (chan_status[7].last_result != RESULT_APPLIED)) begin
      error("command in the resolving cycle not taken, or START not applied");
    end
    repeat (Lag + 2) next_cycle();
    if (covered("cmd_busy") != busy_before + 1) error("command before the resolving cycle not busy");
    settle(6);

    // Stops
    command(0, CMD_STOP, last_round_block + 2);
    command(13, CMD_STOP, last_round_block + 2);
    settle(5);

    require("cmd_start", 4);
    require("cmd_late", 2);
    require("cmd_busy", 2);
    require("cmd_inactive", 4);
    require("cmd_ignored", 3);
    require("cmd_CMD_SETTINGS", 2);
    require("cmd_CMD_SYNC", 1);
    require("cmd_CMD_RATES", 1);
    require("cmd_CMD_STOP", 2);
  endtask

  // Loop updates: exact sample, stale generation, RATES in the same block,
  // late arrival around the select
  task automatic test_updates();
    longint unsigned at;
    longint unsigned block;
    logic [GenBits-1:0] old_generation;
    int unsigned late_before;
    int unsigned applied_before;

    source_on = 1'b1;
    settle(2);
    start_all(last_round_block + 6);
    settle(9);

    // On time, inside a block and at its first sample
    send_update(5, generation_of(5), (last_round_block + 3) * 64 + 17, $urandom(),
                random_code_rate());
    send_update(17, generation_of(17), (last_round_block + 3) * 64, $urandom(),
                random_code_rate());
    send_update(40, generation_of(40), (last_round_block + 2) * 64 + 63, $urandom(),
                random_code_rate());
    settle(4);

    // Stale generation after a restart
    old_generation = generation_of(9);
    command(9, CMD_START, last_round_block + 3);
    wait_not_pending(9);
    send_update(9, old_generation, (last_round_block + 3) * 64 + 5, $urandom(),
                random_code_rate());
    settle(4);

    // RATES and a loop update in one block
    command(21, CMD_RATES, last_round_block + 4, 11);
    send_update(21, generation_of(21), (last_round_block + 4) * 64 + 30, $urandom(),
                random_code_rate());
    settle(5);

    // Late: for a block already passed
    send_update(30, generation_of(30), (last_round_block - 1) * 64 + 3, $urandom(),
                random_code_rate());
    settle(1);

    // Around the select of slot 5, which is at tick 28 after the job of slot 4:
    // an update valid at tick 26 is in time, one at tick 27 is late.
    late_before = covered("update_late");
    applied_before = covered("update_applied");
    wait_job(4, at, block);
    wait_until(at + 26);
    send_update(5, generation_of(5), block * 64 + 8, $urandom(), random_code_rate());
    repeat (Lag + 8) next_cycle();
    if ((covered("update_late") != late_before) || (covered("update_applied") != applied_before + 1)) begin
      error("update two cycles before its select not applied");
    end
    wait_job(4, at, block);
    wait_until(at + 27);
    send_update(5, generation_of(5), block * 64 + 9, $urandom(), random_code_rate());
    wait_job(4, at, block);
    wait_until(at + 27);
    send_update(29, generation_of(29), block * 64 + 9, $urandom(), random_code_rate());
    repeat (Lag + 8) next_cycle();
    if (covered("update_late") != late_before + 2) error("update one cycle before its select not late");
    settle(4);

    // Updates to every channel for one block
    for (int c = 0; c < NumChans; c++) begin
      send_update(c, generation_of(c), (last_round_block + 3) * 64 + $urandom_range(63),
                  $urandom(), random_code_rate());
    end
    settle(5);

    require("update_applied", NumChans);
    require("update_stale", 1);
    require("update_lost_to_rates", 1);
    require("update_late", 3);
    require("rate_inside_block", 2);
  endtask

  // Behind real time: drains held back, bursts of descriptors, backlog coast
  task automatic test_behind();
    source_on = 1'b1;
    settle(2);
    start_all(last_round_block + 6);
    settle(8);
    source_on = 1'b0;
    settle(1);

    // Drains held: no round for block b + 2 before the drain of b
    drain_hold = 1'b1;
    for (int n = 0; n < 6; n++) push_block();
    repeat (3000) next_cycle();
    drain_hold = 1'b0;
    settle(6);

    // Bursts of blocks: all but the newest two are coasted
    for (int n = 0; n < 7; n++) push_block();
    settle(8);
    for (int n = 0; n < 5; n++) begin
      push_block();
      repeat ($urandom_range(1, 300)) next_cycle();
    end
    drain_min = 300;
    drain_max = 330;
    for (int n = 0; n < 6; n++) push_block();
    settle(10);
    require("drain_wait", 2);
    require("backlog_coast", 5);
    require("slot_coast", 48 * 5);
  endtask

  // A time-lost descriptor stops every active channel after the block's commands
  task automatic test_time_lost();
    source_on = 1'b1;
    settle(2);
    for (int c = 0; c < NumChans - 6; c++) command(c, CMD_START, last_round_block + 6);
    settle(8);
    source_on = 1'b0;
    settle(1);

    // Commands aimed at the time-lost block
    command(0, CMD_STOP, next_block);
    command(1, CMD_SETTINGS, next_block);
    command(2, CMD_RATES, next_block, 12);
    command(3, CMD_SYNC, next_block);
    command(4, CMD_START, next_block);
    command(NumChans - 1, CMD_START, next_block);
    command(NumChans - 2, CMD_STOP, next_block);
    command(5, CMD_SETTINGS, next_block - 5);
    command(6, CMD_STOP, next_block + 2);
    send_update(7, generation_of(7), next_block * 64 + 3, $urandom(), random_code_rate());
    push_block(1, 0, 1);
    repeat (block_period - 1) next_cycle();
    source_on = 1'b1;
    settle(4);

    // Restart after the loss, then a lost time base in an erased run
    for (int c = 12; c < 24; c++) command(c, CMD_START, last_round_block + 4);
    settle(6);
    source_time_lost = 1'b1;
    settle(6);
    require("time_lost_round", 2);
    require("time_lost_stop", 42 + 12);
    require("time_lost_after_command", 3);
    require("cmd_late", 1);
  endtask

  // STARTs pending at the select of a time-lost round for a later block are
  // refused with their own result, on active and inactive channels, at once
  // or once their shadows are copied. Those for the block itself, before it
  // or taken from the select cycle on follow the usual rules.
  task automatic test_start_lost();
    longint unsigned at;
    longint unsigned block;
    longint unsigned lost_block;

    source_on = 1'b1;
    settle(2);
    for (int c = 0; c < 12; c++) command(c, CMD_START, last_round_block + 6);
    settle(8);
    source_on = 1'b0;
    settle(1);

    lost_block = next_block;
    command(0, CMD_START, lost_block + 3);
    command(1, CMD_START, lost_block + 40);
    command(2, CMD_RATES, lost_block + 3, 5);
    command(12, CMD_START, lost_block + 1);
    command(13, CMD_START, lost_block + 20);
    command(14, CMD_START, lost_block);
    command(15, CMD_START, lost_block - 1);
    command(16, CMD_SETTINGS, lost_block + 3);
    command(25, CMD_START, lost_block + 2);
    command(37, CMD_START, lost_block + 29);
    repeat (200) next_cycle();

    // A run of 30 lost blocks. Slot 7 is selected 28 cycles after the job
    // of slot 6 and slot 8 a slot later.
    push_block(1, 0, 1, 30);
    do wait_job(6, at, block); while (block != lost_block);
    wait_until(at + 27);
    send_command(7, CMD_START, lost_block[TargetBits-1:0] + 5);
    wait_until(at + 60);
    send_command(8, CMD_START, lost_block[TargetBits-1:0] + 5);
    do wait_job(Slots - 1, at, block); while (block != lost_block);
    if (!chan_status[7].pending || (chan_status[7].last_result != RESULT_TIME_LOST)) begin
      error("START still being copied was resolved in the time-lost round");
    end
    command(20, CMD_START, lost_block + 10);
    while (last_round_block < lost_block + 29) next_cycle();
    source_on = 1'b1;
    settle(6);

    for (int c = 0; c < NumChans; c++) begin
      bz_cmd_result_e expected;
      bit active;
      case (c)
        0, 1, 7, 12, 13, 25, 37: expected = RESULT_START_LOST;
        2, 16: expected = RESULT_INACTIVE;
        14: expected = RESULT_TIME_LOST;
        15: expected = RESULT_LATE;
        8, 20: expected = RESULT_APPLIED;
        default: expected = (c < 12) ? RESULT_TIME_LOST : RESULT_NONE;
      endcase
      active = (c == 8) || (c == 20);
      if ((chan_status[c].last_result != expected) || (chan_status[c].active != active)
          || chan_status[c].pending) begin
        error($sformatf("channel %0d result %0d active %0d pending %0d, expected %0d %0d 0", c,
                        chan_status[c].last_result, chan_status[c].active,
                        chan_status[c].pending, expected, active));
      end
    end
    require("start_lost", 6);
    require("start_lost_active", 2);
    require("start_lost_marked", 1);
    require("start_lost_deferred", 1);
    require("time_lost_stop", 12);
  endtask

  // Lost and erased descriptors, runs, and the ring release once per round
  task automatic test_lost_erased();
    source_on = 1'b1;
    settle(2);
    start_all(last_round_block + 6);
    settle(8);
    lost_percent = 25;
    erased_percent = 20;
    epoch_percent = 60;
    settle(60);
    lost_percent = 0;
    erased_percent = 0;
    settle(6);
    require("coast_round", 10);
    require("release", 30);
    require("slot_coast", 48 * 10);
  endtask

  // One gap of erased blocks in real time. The run is coasted one block per
  // round while a new block arrives every block time, so the backlog grows
  // until the run is done and then shrinks by a block every three block
  // times. Catch-up ends when, after the run, at most one descriptor waits.
  task automatic run_gap(int unsigned gap);
    longint unsigned start;
    longint unsigned first_block;
    longint unsigned entries_done;
    longint unsigned blocks_done;
    longint unsigned arrived;
    int unsigned coast_before;
    longint unsigned drops_before;

    source_on = 1'b0;
    settle(1);
    peak_entries = 0;
    peak_blocks = 0;
    coast_before = covered("coast_round");
    drops_before = drops;
    first_block = next_block;
    start = cycle;
    push_block(1, 0, 0, gap);
    arrived = descs_pushed;
    source_on = 1'b1;

    while (last_round_block < first_block + gap - 1) next_cycle();
    while (status.queued > 1) next_cycle();
    entries_done = cycle;
    while (block_queue.size() > 1) next_cycle();
    blocks_done = cycle;
    arrived = descs_pushed - arrived;

    $display("gap of %0d blocks, epochs every %0d samples: %0d cycles (%0d block times) to one queued descriptor, %0d cycles (%0d block times) to one queued block",
             gap, epoch_period, entries_done - start, (entries_done - start) / block_period,
             blocks_done - start, (blocks_done - start) / block_period);
    $display("  %0d blocks arrived, peak %0d descriptors and %0d blocks queued, %0d blocks coasted, %0d descriptors dropped",
             arrived, peak_entries, peak_blocks, covered("coast_round") - coast_before,
             drops - drops_before);
    settle(6);
  endtask

  task automatic check_all_active();
    int unsigned inactive;
    inactive = 0;
    for (int c = 0; c < NumChans; c++) if (!chan_status[c].active) inactive++;
    if (inactive != 0) error($sformatf("%0d channels not active after the gaps", inactive));
  endtask

  // Gaps of 40 and 1,000 blocks with 48 channels active and no overflow
  task automatic test_long_gap(longint unsigned period);
    source_on = 1'b1;
    epoch_period = period;
    epoch_phase = $urandom_range(period - 1);
    settle(2);
    start_all(last_round_block + 6);
    settle(8);
    run_gap(40);
    run_gap(1000);
    check_all_active();
    if (status.queue_overflow) error("descriptor queue overflow");
    require("coast_round", 1040);
    require("merge", 200);
    require("merge_epoch", 1);
    require("slot_coast", 48 * 1040);
  endtask

  // An epoch in every block keeps lost blocks apart, so the queue fills.
  // The flag must rise and the next descriptor let in stop every channel.
  task automatic test_queue_overflow();
    source_on = 1'b1;
    epoch_period = SamplesPerBlock;
    epoch_phase = $urandom_range(SamplesPerBlock - 1);
    settle(2);
    start_all(last_round_block + 6);
    settle(8);
    if (status.queue_overflow) error("QUEUE_OVERFLOW set before the gap");
    command(5, CMD_START, last_round_block + 1000);
    settle(1);
    run_gap(60);
    if (!status.queue_overflow) error("QUEUE_OVERFLOW not set");
    for (int c = 0; c < NumChans; c++) begin
      if (chan_status[c].active || chan_status[c].pending
          || (chan_status[c].last_result != ((c == 5) ? RESULT_START_LOST : RESULT_TIME_LOST))) begin
        error($sformatf("channel %0d active %0d result %0d after the overflow", c,
                        chan_status[c].active, chan_status[c].last_result));
      end
    end
    require("queue_drop", 1);
    require("resume_time_lost", 1);
    require("time_lost_stop", NumChans);
    require("start_lost_active", 1);
  endtask

  // A loop update for a block that never gets a round. The time-lost round
  // that skips it clears the table, so the entry is not handed to the block
  // 2^32 later, where the channel runs again with the update's generation.
  task automatic test_skipped_update();
    int unsigned        channel;
    longint unsigned    skipped;
    longint unsigned    wrapped;
    longint unsigned    at;
    longint unsigned    block;
    logic [GenBits-1:0] update_generation;

    channel = 7;
    source_on = 1'b1;
    settle(2);
    command(channel, CMD_START, last_round_block + 6);
    settle(8);
    source_on = 1'b0;
    settle(1);

    // Update two blocks ahead, then a time-lost jump past its block
    skipped = next_block + 1;
    update_generation = generation_of(channel);
    send_update(channel, update_generation, skipped * 64 + 5, $urandom(), random_code_rate());
    settle(1);
    wrapped = skipped + 64'h1_0000_0000;
    next_block = wrapped - 200;
    push_block(1, 0, 1);
    repeat (block_period - 1) next_cycle();
    source_on = 1'b1;
    settle(3);
    if (chan_status[channel].active) error("channel active after the time-lost block");

    // Sixteen STARTs bring the generation back to the update's
    for (int n = 0; n < (1 << GenBits); n++) begin
      command(channel, CMD_START, last_round_block + 4);
      wait_not_pending(channel);
    end
    if (!chan_status[channel].active || (generation_of(channel) != update_generation)) begin
      error($sformatf("channel active %0d generation %0d after the restarts, expected 1 and %0d",
                      chan_status[channel].active, generation_of(channel), update_generation));
    end
    if (last_round_block + 2 >= wrapped) error("restarts ran up to the wrapped block");

    // The job at the wrapped block takes no loop update
    block = 0;
    while (block < wrapped) wait_job(channel, at, block);
    if (block != wrapped) begin
      error($sformatf("channel %0d job at block 0x%0h, expected 0x%0h", channel, block, wrapped));
    end else if (history[at % HistoryDepth].jobs[0].rate_update) begin
      error($sformatf("update for block 0x%0h applied at block 0x%0h", skipped, wrapped));
    end
    settle(2);
    require("update_cleared", 1);
    require("time_lost_round", 1);
  endtask

  // Everything at random
  task automatic test_random();
    source_on = 1'b1;
    block_period = $urandom_range(512, 700);
    settle(2);
    for (int c = 0; c < NumChans; c++) begin
      if ($urandom_range(3) != 0) command(c, CMD_START, last_round_block + $urandom_range(3, 8));
    end
    for (int n = 0; n < 400; n++) begin
      int unsigned channel;
      int unsigned choice;
      channel = $urandom_range(NumChans - 1);
      choice = $urandom_range(99);
      if (choice < 20) begin
        send_command(channel, bz_cmd_op_e'($urandom_range(7)),
                     last_round_block + $urandom_range(0, 6) - 1, $urandom_range(63));
      end else if (choice < 30) begin
        if (!chan_status[channel].pending && !chan_status[channel].active) begin
          command(channel, CMD_START, last_round_block + $urandom_range(2, 5));
        end
      end else if (choice < 45) begin
        if (!chan_status[channel].pending) begin
          command(channel, bz_cmd_op_e'($urandom_range(1, 5)),
                  last_round_block + $urandom_range(0, 5), $urandom_range(63));
        end
      end else if (choice < 80) begin
        // Mostly to active channels, since refused STARTs leave many idle
        for (int tries = 0; (tries < 4) && !chan_status[channel].active; tries++) begin
          channel = $urandom_range(NumChans - 1);
        end
        send_update(channel,
                    ($urandom_range(9) == 0) ? generation_of(channel) - 1 : generation_of(channel),
                    (last_round_block + $urandom_range(0, 3)) * 64 + $urandom_range(63),
                    $urandom(), random_code_rate());
      end else if (choice < 84) begin
        lost_percent = $urandom_range(0, 20);
        erased_percent = $urandom_range(0, 15);
        block_period = $urandom_range(512, 700);
        drain_min = $urandom_range(1, 100);
        drain_max = drain_min + $urandom_range(0, 400);
      end else if (choice < 85) begin
        source_time_lost = 1'b1;
      end else if (choice < 87) begin
        drain_hold = 1'b1;
        repeat ($urandom_range(100, 1500)) next_cycle();
        drain_hold = 1'b0;
      end
      repeat ($urandom_range(1, 150)) next_cycle();
    end
    lost_percent = 0;
    erased_percent = 0;
    block_period = 512;
    drain_min = 20;
    drain_max = 200;
    settle(8);
    require("slot_track", 200);
    require("cmd_start", 10);
    require("update_applied", 10);
    require("update_late", 1);
  endtask

  //--------------------------------------------------------------------------
  // Main
  //--------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rounds48";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int c = 0; c < NumChans; c++) begin
      shadow_q[c] = '0;
      model_active[c] = 1'b0;
      model_generation[c] = '0;
      model_result[c] = RESULT_NONE;
      model_pending[c] = 1'b0;
      model_loaded[c] = 1'b0;
      model_seen_pending[c] = 1'b0;
      model_start_lost[c] = 1'b0;
      model_cmd[c] = '0;
      model_ctx[c] = '0;
      table_valid[c] = 1'b0;
    end
    for (int s = 0; s < Slices; s++) begin
      ctx_wb_valid[s] = 1'b0;
      ctx_wb[s] = '0;
    end
    for (int k = 0; k < Slots; k++) last_job_cycle[k] = 0;
    drains_held = 0;
    next_block = 64'h0000_0001_FFFF_FFF0 + $urandom_range(0, 7);

    reset_dut();

    case (test_name)
      "rounds48": test_rounds48();
      "commands": test_commands();
      "updates": test_updates();
      "behind": test_behind();
      "time_lost": test_time_lost();
      "lost_erased": test_lost_erased();
      "start_lost": test_start_lost();
      "random": test_random();
      "long_gap": test_long_gap(1500);
      "long_gap_8192": test_long_gap(8192);
      "long_gap_sparse": test_long_gap(75000);
      "queue_overflow": test_queue_overflow();
      "skipped_update": test_skipped_update();
      default: $fatal(1, "ERROR: unknown test %s", test_name);
    endcase

    // Drain everything in flight
    source_on = 1'b0;
    drain_hold = 1'b0;
    repeat (4000) next_cycle();
    if (block_queue.size() != 0) error($sformatf("%0d blocks never got a round", block_queue.size()));
    if (round_ends != rounds_started) error("a round never ended");
    if (drains_total != rounds_started) error("a round was never drained");
    if (ring_held.size() != 0) error($sformatf("%0d ring slots never released", ring_held.size()));
    if (expect_sample.size() != 0 || expect_read.size() != 0 || expect_release.size() != 0) begin
      error("stream expectations left over");
    end
    if (status.round_cycles_max != bz_counter_t'(worst_round)) begin
      error($sformatf("ROUND_CYCLES_MAX %0d, measured %0d", status.round_cycles_max, worst_round));
    end

    $display("rounds=%0d coasted=%0d worst round %0d cycles, worst with 48 active %0d cycles (limit %0d)",
             rounds_started, coast_started, worst_round, worst_full_round, RoundLimit);
    $display("longest shadow load %0d cycles from the command", worst_load);
    foreach (coverage[name]) $display("  %s: %0d", name, coverage[name]);
    if (error_count != 0) $fatal(1, "ERROR: %s failed with %0d errors", test_name, error_count);
    $display("TEST PASSED chan_sched %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule

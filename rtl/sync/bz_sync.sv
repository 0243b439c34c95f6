// Secondary-code and bit synchronizer. Every dump reads its channel's state
// word and pilot pattern, forms the new sign history or bit counters and the
// symbol sums, and after the pattern compare and the bit verdict a single
// stage decides the next state, a sync or unsync command and a finished
// symbol. The latency from dump to command is fixed, and a start or stop that
// hits a channel while its dump is in flight cancels that dump's write-back.
module bz_sync
  import bz_pkg::*;
  import bz_sync_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // slot jobs, snooped for start, stop and settings (as bz_loop_proc does)
    input  logic              job_valid_i,
    input  bz_slot_job_t      job_i                [Cfg.num_slices],
    // dump records from the integration unit, at least 8 cycles apart
    input  logic              dump_valid_i,
    // The code-period powers are for the loop processor only.
    // verilator lint_off UNUSEDSIGNAL
    input  bz_dump_t          dump_i,
    // verilator lint_on UNUSEDSIGNAL
    // host pattern writes into the integration unit's store; taken when valid and ready
    input  logic              pattern_write_valid_i,
    input  bz_pattern_write_t pattern_write_i,
    input  logic              pattern_write_ready_i,
    // sync and unsync commands to bz_sync_inject, one-cycle valid
    output logic              cmd_valid_o,
    output bz_sync_cmd_t      cmd_o,
    // soft symbols to the record DMA, one-cycle valid, at least 8 cycles apart
    output logic              symbol_valid_o,
    output bz_symbol_t        symbol_o,
    // APB target for 0x00800-0x008FF and 0x09000-0x09FFF (psel only there; paddr full)
    input  apb_req_t          apb_req_i,
    output apb_rsp_t          apb_rsp_o,
    // from bz_sync_inject: a command whose target block had passed (SYNC_ERROR.SYNC_LATE)
    input  logic              late_i,
    // per-channel status for the channel STATUS register bits 12 and 13
    output logic              synced_o             [      NumChans],
    output logic              lost_o               [      NumChans],
    // one-cycle event for IRQ_STATUS bit 15
    output logic              sync_lost_o
);

  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1;
  localparam int unsigned DumpSpacing = 8;
  localparam int unsigned MaxLatency = 32;
  localparam int unsigned UnitLatency = 5;

  // Dump to command: intake, read, word, prepare, the compare and verdict
  // units, decision, command register
  localparam int unsigned CmdLatency = 4 + UnitLatency + 2;
  localparam int unsigned SymbolLatency = 4 + UnitLatency + 1 + 3;

  // Job snoop. The fields we use are registered first, together with each
  // channel's hit and its length compare. Jobs are at least 32 cycles apart,
  // so the length a job is compared with cannot change before the job is
  // applied. The flags keep the port decode and the length compare off the
  // paths into every channel's status and the write-back enable.
  typedef struct packed {
    logic                  start;
    logic                  stop;
    logic                  settings;
    logic [GenBits-1:0]    generation;
    logic [LengthBits-1:0] length;
  } job_t;

  job_t                  job_q         [  Slices];
  logic                  hit_q         [NumChans];
  logic                  relength_q    [NumChans];
  logic                  touch_q       [NumChans];
  logic                  touch         [NumChans];
  logic                  start_hit     [NumChans];
  logic                  stop_hit      [NumChans];
  logic                  settings_hit  [NumChans];
  logic                  relength      [NumChans];
  logic [   GenBits-1:0] job_generation[NumChans];
  logic [LengthBits-1:0] job_length    [NumChans];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slices; s++) begin
        job_q[s] <= '0;
      end
    end else begin
      if (job_valid_i) begin
        for (int s = 0; s < Slices; s++) begin
          job_q[s] <= '{
              start: job_i[s].start,
              stop: job_i[s].stop,
              settings: job_i[s].settings,
              generation: job_i[s].ctx.generation,
              length: job_i[s].integ_cfg.pilot_secondary_length
          };
        end
      end
    end
  end

  // Channel registers
  bz_sync_settings_t                  staged      [NumChans];
  bz_sync_settings_t                  active_q    [NumChans];
  logic              [   GenBits-1:0] generation_q[NumChans];
  logic              [LengthBits-1:0] length_q    [NumChans];
  logic                               running_q   [NumChans];
  logic                               fresh_q     [NumChans];
  logic                               counted_q   [NumChans];
  bz_sync_status_t                    status_q    [NumChans];

  // A new secondary length restarts the search like a start
  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_snoop
    localparam int unsigned Slice = chan / Cfg.chans_per_slice;

    logic job_here;
    logic differs;

    assign job_here = job_valid_i && (job_i[Slice].channel == ChanBits'(chan));
    assign differs  = job_i[Slice].integ_cfg.pilot_secondary_length != length_q[chan];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hit_q[chan] <= 1'b0;
        relength_q[chan] <= 1'b0;
        touch_q[chan] <= 1'b0;
      end else begin
        hit_q[chan] <= job_here;
        relength_q[chan] <= job_here && job_i[Slice].settings && differs;
        touch_q[chan] <= job_here && (job_i[Slice].start || job_i[Slice].stop
                                   || (job_i[Slice].settings && differs));
      end
    end

    assign start_hit[chan] = hit_q[chan] && job_q[Slice].start;
    assign stop_hit[chan] = hit_q[chan] && job_q[Slice].stop;
    assign settings_hit[chan] = hit_q[chan] && job_q[Slice].settings;
    assign relength[chan] = relength_q[chan];
    assign touch[chan] = touch_q[chan];
    assign job_generation[chan] = job_q[Slice].generation;
    assign job_length[chan] = job_q[Slice].length;
  end

  // Intake
  logic          in_valid_q;
  bz_sync_dump_t in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_q <= '0;
    end else begin
      in_valid_q <= dump_valid_i;
      if (dump_valid_i) begin
        in_q.channel <= dump_i.channel;
        in_q.generation <= dump_i.generation;
        in_q.data_end <= dump_i.data_end;
        in_q.pilot_end <= dump_i.pilot_end;
        in_q.data_length <= dump_i.data_length;
        in_q.data_wiped <= dump_i.data_wiped;
        in_q.pilot_wiped <= dump_i.pilot_wiped;
        in_q.coasted <= dump_i.coasted != '0;
        in_q.end_index <= dump_i.end_index;
        in_q.period <= dump_i.period;
        in_q.pilot_negative <= dump_i.sums[TAP_PILOT_PROMPT].i[AccBits-1];
        in_q.data_negative <= dump_i.sums[TAP_DATA_PROMPT].i[AccBits-1];
        in_q.data_i <= dump_i.sums[TAP_DATA_PROMPT].i;
        in_q.data_q <= dump_i.sums[TAP_DATA_PROMPT].q;
      end
    end
  end

  // Read: state word, pattern and the channel's settings
  logic [ChanIndexBits-1:0] read_channel;
  logic                     read_accept;

  assign read_channel = in_q.channel[ChanIndexBits-1:0];
  assign read_accept = in_valid_q && (int'(in_q.channel) < NumChans)
                    && (in_q.generation == generation_q[read_channel]);

  logic                               word_valid_q;
  bz_sync_dump_t                      word_dump_q;
  bz_sync_settings_t                  word_settings_q;
  logic              [LengthBits-1:0] word_length_q;
  logic                               word_fresh_q;
  logic                               word_counted_q;
  logic                               word_running_q;
  logic              [PeriodBits-1:0] word_period_before_q;
  logic              [PeriodBits-1:0] word_target_period_q;
  logic              [TargetBits-1:0] word_target_block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_dump_q <= '0;
      word_settings_q <= SettingsReset;
      word_length_q <= '0;
      word_fresh_q <= 1'b0;
      word_counted_q <= 1'b0;
      word_running_q <= 1'b0;
      word_period_before_q <= '0;
      word_target_period_q <= '0;
      word_target_block_q <= '0;
    end else begin
      word_valid_q <= read_accept;
      if (read_accept) begin
        word_dump_q <= in_q;
        word_settings_q <= active_q[read_channel];
        word_length_q <= length_q[read_channel];
        word_fresh_q <= fresh_q[read_channel];
        word_counted_q <= counted_q[read_channel];
        word_running_q <= running_q[read_channel];
        word_period_before_q <= in_q.period - 1'b1;
        word_target_period_q <= in_q.period + 32'd2;
        word_target_block_q <= in_q.end_index[BlockOffsetBits+:TargetBits] + 32'd2;
      end
    end
  end

  bz_sync_word_t                     state_rdata;
  logic          [  HistoryBits-1:0] pattern_rdata;
  logic                              write_enable;
  logic          [ChanIndexBits-1:0] write_channel;
  bz_sync_word_t                     write_word;

  bz_ram_1r1w #(
      .T    (bz_sync_word_t),
      .Depth(NumChans)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_enable),
      .waddr_i(write_channel),
      .wdata_i(write_word),
      .re_i   (read_accept),
      .raddr_i(read_channel),
      .rdata_o(state_rdata)
  );

  bz_sync_pattern #(
      .Cfg(Cfg)
  ) u_pattern (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (read_accept),
      .read_channel_i(read_channel),
      .pattern_o     (pattern_rdata),
      .write_valid_i (pattern_write_valid_i && pattern_write_ready_i),
      .write_i       (pattern_write_i)
  );

  // Word: a channel that was started or stopped since its last dump starts
  // from a clear word
  logic                                prep_valid_q;
  bz_sync_dump_t                       prep_dump_q;
  bz_sync_settings_t                   prep_settings_q;
  logic              [ LengthBits-1:0] prep_length_q;
  logic              [ PeriodBits-1:0] prep_period_before_q;
  logic              [ PeriodBits-1:0] prep_target_period_q;
  logic              [ TargetBits-1:0] prep_target_block_q;
  bz_sync_word_t                       prep_word_q;
  logic              [HistoryBits-1:0] prep_pattern_q;
  bz_sync_word_t                       clear_word;

  // A new secondary length keeps the records' symbol count, which lives in
  // the state word. The stored word is the channel's own only once a word
  // has been written since its start.
  always_comb begin
    clear_word = '0;
    clear_word.state = bz_sync_first_state(word_running_q, word_settings_q.mode);
    if (word_counted_q) begin
      clear_word.symbol_count = state_rdata.symbol_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
      prep_dump_q <= '0;
      prep_settings_q <= SettingsReset;
      prep_length_q <= '0;
      prep_period_before_q <= '0;
      prep_target_period_q <= '0;
      prep_target_block_q <= '0;
      prep_word_q <= '0;
      prep_pattern_q <= '0;
    end else begin
      prep_valid_q <= word_valid_q;
      if (word_valid_q) begin
        prep_dump_q <= word_dump_q;
        prep_settings_q <= word_settings_q;
        prep_length_q <= word_length_q;
        prep_period_before_q <= word_period_before_q;
        prep_target_period_q <= word_target_period_q;
        prep_target_block_q <= word_target_block_q;
        prep_word_q <= word_fresh_q ? clear_word : state_rdata;
        prep_pattern_q <= pattern_rdata;
      end
    end
  end

  // Prepare: new history, bit counters and symbol sums, and the tests that
  // the decision needs
  bz_sync_ctx_t prep_ctx;

  bz_sync_prepare u_prepare (
      .dump_i         (prep_dump_q),
      .settings_i     (prep_settings_q),
      .length_i       (prep_length_q),
      .word_i         (prep_word_q),
      .period_before_i(prep_period_before_q),
      .target_period_i(prep_target_period_q),
      .target_block_i (prep_target_block_q),
      .ctx_o          (prep_ctx)
  );

  // Compare and verdict, beside the context
  localparam int unsigned CtxStages = UnitLatency + 1;

  logic                           ctx_valid_q   [CtxStages];
  bz_sync_ctx_t                   ctx_q         [CtxStages];
  logic         [HistoryBits-1:0] pattern_q;
  logic         [ LengthBits-1:0] unit_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < CtxStages; s++) begin
        ctx_valid_q[s] <= 1'b0;
        ctx_q[s] <= '0;
      end
      pattern_q <= '0;
      unit_length_q <= '0;
    end else begin
      ctx_valid_q[0] <= prep_valid_q;
      if (prep_valid_q) begin
        ctx_q[0] <= prep_ctx;
        pattern_q <= prep_pattern_q;
        unit_length_q <= prep_length_q;
      end
      for (int s = 1; s < CtxStages; s++) begin
        ctx_valid_q[s] <= ctx_valid_q[s-1];
        ctx_q[s] <= ctx_q[s-1];
      end
    end
  end

  logic [     ScoreBits-1:0] mismatches;
  logic                      match;
  logic                      match_inverted;
  logic [BitCounterBits-1:0] best;
  logic [BitPeriodsBits-1:0] best_offset;
  logic                      bit_pass;
  logic [BitCounterBits-1:0] runner_up;

  bz_sync_match u_match (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .history_i       (ctx_q[0].word.work[HistoryBits-1:0]),
      .pattern_i       (pattern_q),
      .length_i        (unit_length_q),
      .tolerance_i     (ctx_q[0].settings.tolerance),
      .mismatches_o    (mismatches),
      .match_o         (match),
      .match_inverted_o(match_inverted)
  );

  bz_sync_bit u_bit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .counters_i   (bz_sync_counters_t'(ctx_q[0].word.work[CountersBits-1:0])),
      .factor_i     (ctx_q[0].settings.bit_factor),
      .best_o       (best),
      .best_offset_o(best_offset),
      .runner_up_o  (runner_up),
      .pass_o       (bit_pass)
  );

  // Decision
  bz_sync_word_t                       step_word;
  logic                                step_cmd_valid;
  bz_sync_cmd_t                        step_cmd;
  logic                                step_symbol_valid;
  bz_sync_raw_symbol_t                 step_symbol;
  logic                                step_score_valid;
  logic                [ScoreBits-1:0] step_score;
  logic                                step_lost;

  bz_sync_step u_step (
      .ctx_i           (ctx_q[CtxStages-1]),
      .mismatches_i    (mismatches),
      .match_i         (match),
      .match_inverted_i(match_inverted),
      .best_i          (best),
      .best_offset_i   (best_offset),
      .bit_pass_i      (bit_pass),
      .word_o          (step_word),
      .cmd_valid_o     (step_cmd_valid),
      .cmd_o           (step_cmd),
      .symbol_valid_o  (step_symbol_valid),
      .symbol_o        (step_symbol),
      .score_valid_o   (step_score_valid),
      .score_o         (step_score),
      .lost_o          (step_lost)
  );

  // Write-back, dropped when a start or stop has hit the channel since its read
  logic                                    write_valid_q;
  bz_sync_word_t                           write_word_q;
  logic                [ChanIndexBits-1:0] write_channel_q;
  logic                                    write_cmd_q;
  bz_sync_cmd_t                            write_cmd_data_q;
  logic                                    write_symbol_q;
  bz_sync_raw_symbol_t                     write_symbol_data_q;
  logic                                    write_score_q;
  logic                [    ScoreBits-1:0] write_score_data_q;
  logic                                    write_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_word_q <= '0;
      write_channel_q <= '0;
      write_cmd_q <= 1'b0;
      write_cmd_data_q <= '0;
      write_symbol_q <= 1'b0;
      write_symbol_data_q <= '0;
      write_score_q <= 1'b0;
      write_score_data_q <= '0;
      write_lost_q <= 1'b0;
    end else begin
      write_valid_q <= ctx_valid_q[CtxStages-1];
      write_cmd_q <= ctx_valid_q[CtxStages-1] && step_cmd_valid;
      write_symbol_q <= ctx_valid_q[CtxStages-1] && step_symbol_valid;
      write_score_q <= ctx_valid_q[CtxStages-1] && step_score_valid;
      write_lost_q <= ctx_valid_q[CtxStages-1] && step_lost;
      if (ctx_valid_q[CtxStages-1]) begin
        write_word_q <= step_word;
        write_channel_q <= ctx_q[CtxStages-1].dump.channel[ChanIndexBits-1:0];
        write_cmd_data_q <= step_cmd;
        write_symbol_data_q <= step_symbol;
        write_score_data_q <= step_score;
      end
    end
  end

  assign write_enable = write_valid_q && !fresh_q[write_channel_q] && !touch[write_channel_q];
  assign write_channel = write_channel_q;
  assign write_word = write_word_q;

  // Channel registers: generation, settings, status
  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_channel
    logic read_here;
    logic write_here;

    assign read_here  = read_accept && (read_channel == ChanIndexBits'(chan));
    assign write_here = write_enable && (write_channel_q == ChanIndexBits'(chan));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        generation_q[chan] <= '0;
        active_q[chan] <= SettingsReset;
        length_q[chan] <= '0;
        running_q[chan] <= 1'b0;
        fresh_q[chan] <= 1'b1;
        counted_q[chan] <= 1'b0;
      end else begin
        if (read_here) begin
          fresh_q[chan] <= 1'b0;
        end
        if (write_here) begin
          counted_q[chan] <= 1'b1;
        end
        if (start_hit[chan] || stop_hit[chan]) begin
          counted_q[chan] <= 1'b0;
        end
        if (settings_hit[chan]) begin
          length_q[chan] <= job_length[chan];
        end
        if (start_hit[chan]) begin
          generation_q[chan] <= job_generation[chan];
          active_q[chan] <= staged[chan];
          length_q[chan] <= job_length[chan];
          running_q[chan] <= 1'b1;
        end
        if (stop_hit[chan]) begin
          running_q[chan] <= 1'b0;
        end
        if (touch[chan]) begin
          fresh_q[chan] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[chan] <= '0;
      end else if (start_hit[chan]) begin
        status_q[chan] <= '0;
        status_q[chan].state <= bz_sync_first_state(1'b1, staged[chan].mode);
      end else if (stop_hit[chan]) begin
        status_q[chan].state <= SYNC_IDLE;
      end else if (relength[chan]) begin
        status_q[chan].state <= bz_sync_first_state(running_q[chan], active_q[chan].mode);
      end else if (write_here) begin
        status_q[chan].state <= write_word_q.state;
        status_q[chan].polarity <= write_word_q.polarity;
        status_q[chan].bit_offset <= write_word_q.bit_offset;
        if (write_score_q) begin
          status_q[chan].score <= write_score_data_q;
        end
        if (write_lost_q) begin
          status_q[chan].lost <= 1'b1;
        end
        if (write_symbol_q && (status_q[chan].symbols != '1)) begin
          status_q[chan].symbols <= status_q[chan].symbols + 1'b1;
        end
      end
    end

    assign synced_o[chan] = status_q[chan].state == SYNC_SYNCED;
    assign lost_o[chan]   = status_q[chan].lost;
  end

  // Outputs
  logic         cmd_valid_q;
  bz_sync_cmd_t cmd_q;
  logic         sync_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
      sync_lost_q <= 1'b0;
    end else begin
      cmd_valid_q <= write_enable && write_cmd_q;
      sync_lost_q <= write_enable && write_lost_q;
      if (write_enable && write_cmd_q) begin
        cmd_q <= write_cmd_data_q;
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;
  assign sync_lost_o = sync_lost_q;

  bz_sync_symbol u_symbol (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .raw_valid_i   (write_enable && write_symbol_q),
      .raw_i         (write_symbol_data_q),
      .symbol_valid_o(symbol_valid_o),
      .symbol_o      (symbol_o)
  );

  bz_sync_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .staged_o (staged),
      .status_i (status_q),
      .late_i   (late_i)
  );

  // Dump fields that the synchronizer does not use
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{dump_i.settings_generation, dump_i.pilot_length, dump_i.end_coasted, runner_up};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  if (CmdLatency > MaxLatency || SymbolLatency > MaxLatency) begin : gen_latency_check
    $error("bz_sync: dump to command or symbol latency above %0d cycles", MaxLatency);
  end

  // Dump spacing
  logic [$clog2(DumpSpacing):0] since_dump_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_dump_q <= '1;
    end else if (dump_valid_i) begin
      since_dump_q <= '0;
    end else if (since_dump_q != '1) begin
      since_dump_q <= since_dump_q + 1'b1;
    end
  end

  a_dump_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_i |-> (int'(since_dump_q) >= DumpSpacing - 1))
  else $error("bz_sync: dumps closer than %0d cycles", DumpSpacing);

  a_dump_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_i |-> int'(dump_i.channel) < NumChans)
  else $error("bz_sync: dump for channel %0d", dump_i.channel);

  // Fixed latency from the dump
  logic [MaxLatency:1] dump_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_seen_q <= '0;
    end else begin
      dump_seen_q <= {dump_seen_q[MaxLatency-1:1], dump_valid_i};
    end
  end

  a_cmd_latency :
  assert property (@(posedge clk_i) disable iff (in_reset) cmd_valid_o |-> dump_seen_q[CmdLatency])
  else $error("bz_sync: command not %0d cycles after its dump", CmdLatency);

  a_symbol_latency :
  assert property (@(posedge clk_i) disable iff (in_reset)
    symbol_valid_o |-> dump_seen_q[SymbolLatency])
  else $error("bz_sync: symbol not %0d cycles after its dump", SymbolLatency);

  a_jobs_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) job_valid_i |=> !job_valid_i);

  // The registered flags agree with the job they came from
  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_snoop_check
    a_snoop_flags :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (relength[chan] == (settings_hit[chan] && (job_length[chan] != length_q[chan])))
      && (touch[chan] == (start_hit[chan] || stop_hit[chan] || relength[chan])))
    else $error("bz_sync: snoop flags of channel %0d disagree with the job", chan);
  end

  a_cmd_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) cmd_valid_o |=> !cmd_valid_o);

  a_cmd_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    cmd_valid_o |-> int'(cmd_o.channel) < NumChans);

  // A channel's state is never in flight twice
  logic [NumChans-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      if (write_valid_q) begin
        in_flight_q[write_channel_q] <= 1'b0;
      end
      if (read_accept) begin
        in_flight_q[read_channel] <= 1'b1;
      end
    end
  end

  a_one_dump_in_flight :
  assert property (@(posedge clk_i) disable iff (in_reset)
    read_accept |-> !in_flight_q[read_channel])
  else $error("bz_sync: two dumps of channel %0d in flight", read_channel);

  a_lost_only_from_synced :
  assert property (@(posedge clk_i) disable iff (in_reset)
    sync_lost_o |-> cmd_valid_o && (cmd_o.op == SYNC_OP_UNSYNC));
`endif

endmodule

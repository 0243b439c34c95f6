// Front-end testbench of the sample input and block buffer, with the bench as scheduler
`timescale 1ps / 1ps

module tb_front;
  import bz_pkg::*;

  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
  localparam int unsigned Ring = Cfg.ring_blocks;
  localparam int unsigned FifoDepth = Cfg.sample_fifo_depth;
  localparam int unsigned BlockSamples = Cfg.samples_per_block;
  localparam int unsigned BlankDepth = 8;
  localparam int unsigned SaturatedGap = 65535;
  // The timer starts on the third sample-clock edge after the later of the
  // TIMER_EN write and the release of the FIFO read side's close, because
  // both cross two synchronizer stages. Its first period therefore counts the
  // samples accepted from the fourth edge on. A change on a clock edge may be
  // taken one edge later, which StartSlack allows.
  localparam int unsigned StartEdges = 3;
  localparam int unsigned StartSlack = 1;
  localparam int unsigned CoreHalf = 833;

  // Model flags, same values as bz_front_model.h
  localparam int FlagErased = 'h01;
  localparam int FlagEpoch = 'h02;
  localparam int FlagSync = 'h04;
  localparam int FlagTimeLost = 'h08;
  localparam int FlagSlotValid = 'h10;
  localparam int FlagLost = 'h20;

  localparam int CntSampleCount = 0;
  localparam int CntOffset = 1;
  localparam int CntPrevOffset = 2;
  localparam int CntSwitchIndex = 3;
  localparam int CntDropped = 4;
  localparam int CntGapEvents = 5;
  localparam int CntBlanked = 6;
  localparam int CntEpochs = 7;
  localparam int CntSyncArmed = 8;
  localparam int CntTimeLost = 9;
  localparam int CntLostBlocks = 10;
  localparam int CntOccupancy = 11;
  localparam int CntHistI = 16;
  localparam int CntHistQ = 32;
  localparam int CntEvents = 48;

  localparam int EventKinds = 7;
  localparam int EventSyncUnarmed = 2;
  localparam int EventSyncDone = 3;

  // Reference model
  import "DPI-C" function chandle bz_fm_new(input int ring_blocks);
  import "DPI-C" function void bz_fm_core_reset(input chandle handle);
  import "DPI-C" function void bz_fm_set_cfg(
    input chandle handle,
    input int dc_enable,
    input int dc_shift,
    input int blank_enable,
    input int blank_threshold,
    input int blank_pre,
    input int blank_hold,
    input longint unsigned sync_value
  );
  import "DPI-C" function void bz_fm_set_agc_window(
    input chandle handle,
    input int window
  );
  import "DPI-C" function void bz_fm_sync_cmd(
    input chandle handle,
    input int arm,
    input int disarm
  );
  import "DPI-C" function void bz_fm_sample(
    input chandle handle,
    input int i,
    input int q,
    input int start,
    input int cont
  );
  import "DPI-C" function void bz_fm_gap(
    input chandle handle,
    input int count,
    input int saturated,
    input int epoch,
    input int epoch_pos,
    input int epoch_sync,
    input int first_cont
  );
  import "DPI-C" function void bz_fm_gap_lost(
    input chandle handle,
    input int count,
    input int saturated,
    input int epoch,
    input int epoch_pos,
    input int epoch_sync,
    input int first_cont,
    input int epoch_lost
  );
  import "DPI-C" function void bz_fm_sample_reset(input chandle handle);
  import "DPI-C" function int bz_fm_pop_beat(
    input chandle handle,
    output longint unsigned index,
    output int i,
    output int q,
    output int after_break
  );
  import "DPI-C" function int bz_fm_pop_desc(
    input chandle handle,
    output longint unsigned block,
    output int count,
    output int flags,
    output int epoch_offset
  );
  import "DPI-C" function longint unsigned bz_fm_counter(
    input chandle handle,
    input int which
  );
  import "DPI-C" function int bz_fm_bb_beat(
    input chandle handle,
    input longint unsigned index,
    input int recent_release
  );
  import "DPI-C" function void bz_fm_bb_desc(
    input chandle handle,
    input longint unsigned block,
    input int count,
    input int flags,
    input int epoch_offset
  );
  import "DPI-C" function int bz_fm_bb_release(
    input chandle handle,
    input int slot
  );
  import "DPI-C" function int bz_fm_bb_pop_desc(
    input chandle handle,
    output longint unsigned block,
    output int count,
    output int flags,
    output int epoch_offset,
    output int slot
  );
  import "DPI-C" function int bz_fm_bb_oldest(input chandle handle);
  import "DPI-C" function int bz_fm_blank_fill(input chandle handle);
  import "DPI-C" function void bz_fm_mark_reset(input chandle handle);
  import "DPI-C" function int bz_fm_mark_edge(
    input chandle handle,
    input int accepted,
    input int strobe,
    output int start,
    output int cont
  );

  chandle model;
  chandle marker;

  // Clocks and resets

  logic clk = 1'b0;
  logic sample_clk = 1'b0;
  int core_half = CoreHalf;
  int sample_half = 8 * CoreHalf;
  bit core_stopped;

  always begin
    #(core_half);
    if (!core_stopped || clk) clk = ~clk;
  end

  always begin
    #(sample_half);
    sample_clk = ~sample_clk;
  end

  logic rst_n_raw;
  logic sample_rst_n_raw;
  logic rst_n;
  logic sample_rst_n;

  bz_rst_sync u_core_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n_raw),
      .rst_no(rst_n)
  );

  bz_rst_sync u_sample_rst_sync (
      .clk_i (sample_clk),
      .rst_ni(sample_rst_n_raw),
      .rst_no(sample_rst_n)
  );

  // Units under test

  logic                sample_valid;
  logic          [3:0] sample_i;
  logic          [3:0] sample_q;
  logic                epoch_in;
  logic                epoch_out;
  bz_si_cfg_t          cfg;
  bz_si_cmd_t          cmd;
  bz_si_status_t       status;
  bz_si_event_t        si_event;
  logic                beat_valid;
  bz_beat_t            beat;
  logic                si_desc_valid;
  bz_blk_desc_t        si_desc;
  logic                bb_desc_valid;
  bz_blk_desc_t        bb_desc;
  logic                rd_en;
  bz_slot_t            rd_slot;
  logic          [4:0] rd_word;
  bz_iq_pair_t         rd_data;
  logic                release_en;
  bz_slot_t            release_slot;
  bz_bb_status_t       bb_status;
  logic                lost_event;

  bz_sample_in #(
      .Cfg(Cfg)
  ) u_sample_in (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .epoch_i       (epoch_in),
      .epoch_o       (epoch_out),
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .cmd_i         (cmd),
      .status_o      (status),
      .event_o       (si_event),
      .beat_valid_o  (beat_valid),
      .beat_o        (beat),
      .desc_valid_o  (si_desc_valid),
      .desc_o        (si_desc)
  );

  bz_block_buf #(
      .Cfg(Cfg)
  ) u_block_buf (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .beat_valid_i  (beat_valid),
      .beat_i        (beat),
      .desc_valid_i  (si_desc_valid),
      .desc_i        (si_desc),
      .desc_valid_o  (bb_desc_valid),
      .desc_o        (bb_desc),
      .rd_en_i       (rd_en),
      .rd_slot_i     (rd_slot),
      .rd_word_i     (rd_word),
      .rd_data_o     (rd_data),
      .release_i     (release_en),
      .release_slot_i(release_slot),
      .status_o      (bb_status),
      .lost_event_o  (lost_event)
  );

  // Error reporting

  string test_name;
  int unsigned seed;
  int errors;
  bit verbose;

  function automatic void fail(string what);
    $display("ERROR: [%0t] test %s seed=%0d: %s", $time, test_name, seed, what);
    errors++;
    if (errors >= 10) $fatal(1, "ERROR: too many mismatches");
  endfunction

  // Records kept by the scoreboard

  typedef struct {
    longint unsigned seq;
    logic [3:0] i;
    logic [3:0] q;
    bit mark;
    bit start;
    bit cont;
    bit anchor;
    realtime accepted_at;
  } sent_t;

  typedef struct {
    longint unsigned index;
    logic [3:0] i;
    logic [3:0] q;
    bit after_break;
    longint unsigned cycle;
    realtime at;
  } dut_beat_t;

  typedef struct {
    longint unsigned block;
    int count;
    int flags;
    int epoch_offset;
    int slot;
  } desc_rec_t;

  typedef enum int {
    BbBeat,
    BbDesc,
    BbRelease
  } bb_kind_e;

  typedef struct {
    bb_kind_e kind;
    longint unsigned index;
    desc_rec_t desc;
    longint unsigned cycle;
  } bb_input_t;

  sent_t sent_q[$];
  longint unsigned sent_total;
  dut_beat_t reveal_q[$];
  dut_beat_t compare_q[$];
  dut_beat_t model_beat_q[$];
  desc_rec_t si_desc_q[$];
  desc_rec_t model_desc_q[$];
  desc_rec_t bb_desc_q[$];
  desc_rec_t model_bb_q[$];
  bb_input_t bb_input_q[$];
  int unsigned gap_q[$];

  longint unsigned core_cycle;
  longint unsigned reveal_index;
  longint unsigned entries_fed;
  longint unsigned last_dropped;
  longint unsigned gap_wait_cycles;
  longint unsigned last_gap_first_seq;
  int unsigned gaps_fed;
  int unsigned flagged_beats;
  int unsigned flagged_needed;
  int unsigned gap_epochs;
  int unsigned gap_epochs_open;
  int unsigned lost_with_epoch;
  int unsigned dut_events[EventKinds];
  int unsigned dut_lost_events;
  int unsigned epoch_descriptors;
  longint unsigned desc_end;

  // Reset boundaries
  bit pending_sample_reset;
  longint unsigned sample_reset_seq;
  bit pending_core_reset;
  longint unsigned core_reset_seq;
  bit pattern_mode;

  // Data kept for block reads, by internal index
  logic [7:0] beat_data[longint unsigned];
  longint unsigned last_beat_cycle[longint unsigned];

  // Latency figures
  realtime sample_latency_min = 1.0e30;
  realtime sample_latency_max;
  realtime sample_latency_sum;
  longint unsigned sample_latency_count;
  longint unsigned desc_latency_min = 64'hFFFF_FFFF;
  longint unsigned desc_latency_max;
  longint unsigned bb_desc_latency_min = 64'hFFFF_FFFF;
  longint unsigned bb_desc_latency_max;

  function automatic logic [7:0] pattern_of(longint unsigned seq);
    return seq[7:0];
  endfunction

  function automatic desc_rec_t desc_from(bz_blk_desc_t d);
    desc_rec_t r;
    r.block = d.block;
    r.count = int'(d.count);
    r.flags = (d.erased ? FlagErased : 0) | (d.epoch ? FlagEpoch : 0) | (d.sync ? FlagSync : 0) |
        (d.time_lost ? FlagTimeLost : 0) | (d.slot_valid ? FlagSlotValid : 0) |
        (d.lost ? FlagLost : 0);
    r.epoch_offset = int'(d.epoch_offset);
    r.slot = int'(d.slot);
    return r;
  endfunction

  function automatic string desc_text(desc_rec_t d);
    return $sformatf(
        "block=%0d count=%0d erased=%0d epoch=%0d offset=%0d sync=%0d time_lost=%0d slot_valid=%0d slot=%0d lost=%0d",
        d.block,
        d.count,
        (d.flags & FlagErased) != 0,
        (d.flags & FlagEpoch) != 0,
        d.epoch_offset,
        (d.flags & FlagSync) != 0,
        (d.flags & FlagTimeLost) != 0,
        (d.flags & FlagSlotValid) != 0,
        d.slot,
        (d.flags & FlagLost) != 0
    );
  endfunction

  function automatic bit same_desc(desc_rec_t expected, desc_rec_t seen, bit with_slot);
    if (expected.block != seen.block || expected.count != seen.count) return 0;
    if (expected.flags != seen.flags) return 0;
    if ((expected.flags & FlagEpoch) != 0 && expected.epoch_offset != seen.epoch_offset) return 0;
    if (with_slot && (expected.flags & FlagSlotValid) != 0 && expected.slot != seen.slot) return 0;
    return 1;
  endfunction

  // Model output against what the units did

  function automatic void drain_model();
    longint unsigned index;
    int i;
    int q;
    int after_break;
    int count;
    int flags;
    int offset;
    dut_beat_t b;
    desc_rec_t d;

    while (bz_fm_pop_beat(
        model, index, i, q, after_break
    ) != 0) begin
      b.index = index;
      b.i = i[3:0];
      b.q = q[3:0];
      b.after_break = after_break != 0;
      model_beat_q.push_back(b);
    end
    while (model_beat_q.size() > 0 && compare_q.size() > 0) begin
      dut_beat_t expected = model_beat_q.pop_front();
      dut_beat_t seen = compare_q.pop_front();
      if (expected.index != seen.index || expected.i != seen.i || expected.q != seen.q
          || expected.after_break != seen.after_break)
        fail($sformatf(
             "beat: expected index=%0d i=%0d q=%0d break=%0d, seen index=%0d i=%0d q=%0d break=%0d",
             expected.index,
             $signed(
                 expected.i
             ),
             $signed(
                 expected.q
             ),
             expected.after_break,
             seen.index,
             $signed(
                 seen.i
             ),
             $signed(
                 seen.q
             ),
             seen.after_break
             ));
      else if (seen.after_break) flagged_beats++;
    end

    while (bz_fm_pop_desc(
        model, index, count, flags, offset
    ) != 0) begin
      d.block = index;
      d.count = count;
      d.flags = flags;
      d.epoch_offset = offset;
      d.slot = 0;
      model_desc_q.push_back(d);
    end
    while (model_desc_q.size() > 0 && si_desc_q.size() > 0) begin
      desc_rec_t expected = model_desc_q.pop_front();
      desc_rec_t seen = si_desc_q.pop_front();
      if (verbose) $display("[%0t] descriptor %s", $time, desc_text(seen));
      if (!same_desc(expected, seen, 0))
        fail($sformatf(
             "sample input descriptor: expected %s, seen %s", desc_text(expected), desc_text(seen)
             ));
    end
  endfunction

  // Gap entry built from the samples the bench knows were dropped
  function automatic void feed_gap(int unsigned count);
    bit saturated = count >= SaturatedGap;
    sent_t dropped[$];
    int epoch_pos = -1;
    int starts = 0;
    int epoch_sync;

    if (saturated) begin
      while (sent_q.size() > 0 && !sent_q[0].anchor) dropped.push_back(sent_q.pop_front());
      if (sent_q.size() == 0) fail("saturated gap without a marked restart sample");
      if (dropped.size() < count)
        fail($sformatf(
             "saturated gap: only %0d samples were sent before the restart", dropped.size()));
    end else begin
      if (sent_q.size() < count) begin
        fail($sformatf(
             "gap of %0d samples at index %0d, only %0d accepted samples left",
             count,
             reveal_index,
             sent_q.size()
             ));
        return;
      end
      repeat (count) dropped.push_back(sent_q.pop_front());
    end

    if (dropped.size() == 0) return;
    last_gap_first_seq = dropped[0].seq;
    foreach (dropped[k]) begin
      if (!dropped[k].start) continue;
      starts++;
      if (epoch_pos < 0 && k < SaturatedGap) epoch_pos = k;
    end
    epoch_sync = -1;
    if (epoch_pos >= 0 && epoch_pos + 1 < dropped.size()) epoch_sync = dropped[epoch_pos+1].mark;
    if (epoch_pos >= 0) gap_epochs++;
    if (epoch_pos >= 0 && epoch_sync < 0) gap_epochs_open++;

    if (verbose)
      $display(
          "[%0t] gap of %0d at index %0d, epoch %0d at %0d sync %0d, first_cont %0d, starts %0d",
          $time,
          count,
          reveal_index,
          epoch_pos >= 0,
          epoch_pos,
          epoch_sync,
          dropped[0].cont,
          starts
      );
    bz_fm_gap_lost(model, int'(count), int'(saturated), int'(epoch_pos >= 0),
                   epoch_pos < 0 ? 0 : epoch_pos, epoch_sync, int'(dropped[0].cont),
                   int'(starts > 1));
    reveal_index += count;
    entries_fed++;
    gaps_fed++;
  endfunction

  function automatic void feed_sample(sent_t s);
    if (verbose && s.mark)
      $display(
          "[%0t] marked sample at index %0d, start %0d cont %0d",
          $time,
          reveal_index,
          s.start,
          s.cont
      );
    bz_fm_sample(model, int'(s.i), int'(s.q), int'(s.start), int'(s.cont));
    reveal_index++;
    entries_fed++;
  endfunction

  // Drop bench samples that never became entries after a reset, up to the
  // one that matches the beat seen
  function automatic bit skip_to_match(longint unsigned boundary, logic [7:0] seen);
    int skipped = 0;
    if (!pattern_mode) begin
      while (sent_q.size() > 0 && sent_q[0].seq < boundary) void'(sent_q.pop_front());
      return 1;
    end
    while (sent_q.size() > 0 && (sent_q[0].seq < boundary || pattern_of(
        sent_q[0].seq
    ) != seen)) begin
      void'(sent_q.pop_front());
      skipped++;
      if (skipped > 200) break;
    end
    if (sent_q.size() == 0 || skipped > 200) begin
      fail($sformatf("no accepted sample after the reset matches the beat data 0x%02x", seen));
      return 0;
    end
    return 1;
  endfunction

  // Learn entries from the beat indices and feed them to the model
  function automatic void reveal();
    while (reveal_q.size() > 0) begin
      dut_beat_t b = reveal_q[0];
      logic [7:0] seen = {b.i, b.q};

      if (b.index < reveal_index) begin
        void'(reveal_q.pop_front());
        continue;
      end

      if (pending_core_reset) begin
        if (b.index != 0) fail($sformatf("first beat after a core reset has index %0d", b.index));
        if (!skip_to_match(core_reset_seq, seen)) return;
        pending_core_reset   = 0;
        pending_sample_reset = 0;
      end

      if (b.index > reveal_index) begin
        longint unsigned jump = b.index - reveal_index;
        longint unsigned sum = 0;
        int used = 0;
        while (used < gap_q.size() && sum < jump) begin
          sum += gap_q[used];
          used++;
        end
        if (sum < jump) begin
          gap_wait_cycles++;
          if (gap_wait_cycles > 2000)
            fail($sformatf(
                 "beat index jumps by %0d at index %0d, DROPPED_SAMPLES shows %0d",
                 jump,
                 reveal_index,
                 sum
                 ));
          return;
        end
        gap_wait_cycles = 0;
        if (sum != jump)
          fail($sformatf(
               "beat index jumps by %0d at index %0d, gap counts add up to %0d",
               jump,
               reveal_index,
               sum
               ));
        repeat (used) feed_gap(gap_q.pop_front());
        drain_model();
        continue;
      end

      if (pending_sample_reset && sent_q.size() > 0 &&
          (sent_q[0].seq >= sample_reset_seq || pattern_of(
              sent_q[0].seq
          ) != seen)) begin
        bz_fm_sample_reset(model);
        if (!skip_to_match(sample_reset_seq, seen)) return;
        pending_sample_reset = 0;
      end

      if (sent_q.size() == 0) begin
        fail($sformatf("beat index %0d without an accepted sample left", b.index));
        void'(reveal_q.pop_front());
        continue;
      end

      begin
        sent_t   s = sent_q.pop_front();
        realtime latency = b.at - s.accepted_at;
        if (core_half == CoreHalf) begin
          if (latency < sample_latency_min) sample_latency_min = latency;
          if (latency > sample_latency_max) sample_latency_max = latency;
          sample_latency_sum += latency;
          sample_latency_count++;
        end
        feed_sample(s);
      end
      void'(reveal_q.pop_front());
      drain_model();
    end
  endfunction

  // Block buffer model, fed in cycle order. A release issued for a cycle is
  // queued ahead of the beats of that cycle because it makes room for a block
  // that starts in the same cycle.

  function automatic void drain_bb_model();
    longint unsigned block;
    int count;
    int flags;
    int offset;
    int slot;
    desc_rec_t d;

    while (bz_fm_bb_pop_desc(
        model, block, count, flags, offset, slot
    ) != 0) begin
      d.block = block;
      d.count = count;
      d.flags = flags;
      d.epoch_offset = offset;
      d.slot = slot;
      model_bb_q.push_back(d);
    end
    while (model_bb_q.size() > 0 && bb_desc_q.size() > 0) begin
      desc_rec_t expected = model_bb_q.pop_front();
      desc_rec_t seen = bb_desc_q.pop_front();
      if (verbose) $display("[%0t] ring descriptor %s", $time, desc_text(seen));
      if (!same_desc(expected, seen, 1))
        fail($sformatf(
             "block buffer descriptor: expected %s, seen %s", desc_text(expected), desc_text(seen)
             ));
    end
  endfunction

  function automatic void feed_bb();
    while (bb_input_q.size() > 0) begin
      bb_input_t in = bb_input_q.pop_front();
      if (in.kind == BbRelease) begin
        if (bz_fm_bb_oldest(model) != in.desc.slot)
          fail($sformatf(
               "release of slot %0d, the oldest held slot is %0d",
               in.desc.slot,
               bz_fm_bb_oldest(
                   model
               )
               ));
        void'(bz_fm_bb_release(model, in.desc.slot));
      end else if (in.kind == BbDesc) begin
        bz_fm_bb_desc(model, in.desc.block, in.desc.count, in.desc.flags, in.desc.epoch_offset);
      end else begin
        int result = bz_fm_bb_beat(model, in.index, 0);
        if (verbose && in.index % BlockSamples == 0)
          $display("[%0t] block %0d starts: %0d", $time, in.index / BlockSamples, result);
      end
      drain_bb_model();
    end
  endfunction

  // Scheduler played by the bench

  desc_rec_t schedule_q[$];
  int scheduler_delay_max = 20;
  int scheduler_pause_pct = 0;
  int scheduler_pause_max = 4000;
  bit scheduler_busy;
  int scheduler_wait;
  int scheduler_word;
  desc_rec_t scheduler_desc;
  longint unsigned blocks_read;

  always @(negedge clk) begin
    if (!rst_n) begin
      rd_en <= 1'b0;
      rd_slot <= '0;
      rd_word <= '0;
      release_en <= 1'b0;
      release_slot <= '0;
      scheduler_busy = 0;
      schedule_q.delete();
    end else begin
      release_en <= 1'b0;

      // data of the word requested one cycle ago
      if (scheduler_busy && scheduler_word > 0 && scheduler_word <= BlockSamples / 2) begin
        automatic
        longint unsigned
        base = scheduler_desc.block * BlockSamples + 2 * (scheduler_word - 1);
        automatic logic [7:0] even_seen = {rd_data.even.i, rd_data.even.q};
        automatic logic [7:0] odd_seen = {rd_data.odd.i, rd_data.odd.q};
        if (!beat_data.exists(base) || !beat_data.exists(base + 1))
          fail($sformatf(
               "read of block %0d word %0d: no beat was seen for it",
               scheduler_desc.block,
               scheduler_word - 1
               ));
        else if (beat_data[base] != even_seen || beat_data[base+1] != odd_seen)
          fail($sformatf(
               "read of slot %0d word %0d (block %0d): expected %02x %02x, seen %02x %02x",
               scheduler_desc.slot,
               scheduler_word - 1,
               scheduler_desc.block,
               beat_data[base],
               beat_data[base+1],
               even_seen,
               odd_seen
               ));
      end

      if (!scheduler_busy && schedule_q.size() > 0) begin
        scheduler_desc = schedule_q.pop_front();
        scheduler_busy = 1;
        scheduler_word = 0;
        scheduler_wait = $urandom_range(scheduler_delay_max, 0);
        if ($urandom_range(99, 0) < scheduler_pause_pct)
          scheduler_wait += $urandom_range(scheduler_pause_max, scheduler_pause_max / 4);
      end

      rd_en <= 1'b0;
      if (scheduler_busy) begin
        if (scheduler_wait > 0) begin
          scheduler_wait--;
        end else if (scheduler_word < BlockSamples / 2) begin
          rd_en   <= 1'b1;
          rd_slot <= bz_slot_t'(scheduler_desc.slot);
          rd_word <= 5'(scheduler_word);
          scheduler_word++;
        end else begin
          for (int k = 0; k < BlockSamples; k++) begin
            automatic longint unsigned index = scheduler_desc.block * BlockSamples + k;
            if (beat_data.exists(index)) beat_data.delete(index);
          end
          release_en   <= 1'b1;
          release_slot <= bz_slot_t'(scheduler_desc.slot);
          bb_input_q.push_back('{BbRelease, 0, '{slot: scheduler_desc.slot, default: 0},
                               core_cycle + 1});
          blocks_read++;
          scheduler_busy = 0;
        end
      end
    end
  end

  // Core-side monitors

  function automatic void clear_core_side();
    bz_fm_core_reset(model);
    reveal_q.delete();
    compare_q.delete();
    model_beat_q.delete();
    si_desc_q.delete();
    model_desc_q.delete();
    bb_desc_q.delete();
    model_bb_q.delete();
    bb_input_q.delete();
    gap_q.delete();
    beat_data.delete();
    last_beat_cycle.delete();
    reveal_index = 0;
    entries_fed = 0;
    last_dropped = 0;
    gap_wait_cycles = 0;
    foreach (dut_events[k]) dut_events[k] = 0;
    dut_lost_events = 0;
    desc_end = 0;
    pending_core_reset = 1;
    core_reset_seq = sent_total;
  endfunction

  always @(posedge clk) begin
    core_cycle++;
    if (!rst_n) begin
      clear_core_side();
      core_closed = 1;
    end else begin
      // gap counts from DROPPED_SAMPLES steps
      if (64'(status.dropped_samples) != last_dropped) begin
        if (64'(status.dropped_samples) < last_dropped)
          fail($sformatf(
               "DROPPED_SAMPLES went back from %0d to %0d", last_dropped, status.dropped_samples));
        else gap_q.push_back(int'(64'(status.dropped_samples) - last_dropped));
        last_dropped = 64'(status.dropped_samples);
      end

      for (int k = 0; k < EventKinds; k++) if (si_event[k]) dut_events[k]++;
      if (verbose && (si_event != '0 || lost_event))
        $display(
            "[%0t] events 0x%02x lost %0d, index %0d",
            $time,
            si_event,
            lost_event,
            status.sample_count
        );
      if (beat_valid && beat.index % BlockSamples == BlockSamples - 1)
        last_beat_cycle[beat.index] = core_cycle;
      if (lost_event) dut_lost_events++;

      if (si_desc_valid) begin
        automatic desc_rec_t d = desc_from(si_desc);
        if (si_desc.slot_valid || si_desc.lost || si_desc.slot != 0)
          fail($sformatf("sample input descriptor with slot fields set: %s", desc_text(d)));
        if (d.count == 1 && !(d.flags & FlagErased) && last_beat_cycle.exists(
                d.block * BlockSamples + BlockSamples - 1
            )) begin
          automatic
          longint unsigned
          wait_cycles = core_cycle - last_beat_cycle[d.block*BlockSamples+BlockSamples-1];
          if (wait_cycles < desc_latency_min) desc_latency_min = wait_cycles;
          if (wait_cycles > desc_latency_max) desc_latency_max = wait_cycles;
        end
        if (d.block + d.count > desc_end) desc_end = d.block + d.count;
        if (si_desc.epoch) epoch_descriptors++;
        si_desc_q.push_back(d);
        bb_input_q.push_back('{BbDesc, 0, d, core_cycle});
      end

      if (beat_valid) begin
        automatic dut_beat_t b;
        b.index = beat.index;
        b.i = beat.iq.i;
        b.q = beat.iq.q;
        b.after_break = beat.after_break;
        b.cycle = core_cycle;
        b.at = $realtime;
        if (beat.index / BlockSamples > desc_end)
          fail($sformatf(
               "beat %0d of block %0d before the descriptor of block %0d",
               beat.index,
               beat.index / BlockSamples,
               desc_end
               ));
        reveal_q.push_back(b);
        compare_q.push_back(b);
        beat_data[b.index] = {b.i, b.q};
        bb_input_q.push_back('{BbBeat, b.index, '{default: 0}, core_cycle});
      end

      if (bb_desc_valid) begin
        automatic desc_rec_t d = desc_from(bb_desc);
        if (d.count == 1 && last_beat_cycle.exists(d.block * BlockSamples + BlockSamples - 1)) begin
          automatic
          longint unsigned
          wait_cycles = core_cycle - last_beat_cycle[d.block*BlockSamples+BlockSamples-1];
          if (wait_cycles < bb_desc_latency_min) bb_desc_latency_min = wait_cycles;
          if (wait_cycles > bb_desc_latency_max) bb_desc_latency_max = wait_cycles;
          last_beat_cycle.delete(d.block * BlockSamples + BlockSamples - 1);
        end
        if (bb_desc.slot_valid && (bb_desc.erased || bb_desc.lost))
          fail($sformatf("slot_valid with erased or lost: %s", desc_text(d)));
        if (bb_desc.lost && bb_desc.epoch) lost_with_epoch++;
        bb_desc_q.push_back(d);
        if (bb_desc.slot_valid) schedule_q.push_back(d);
        else
          for (longint unsigned k = 0; k < longint'(d.count) * BlockSamples; k++)
          if (beat_data.exists(d.block * BlockSamples + k))
            beat_data.delete(d.block * BlockSamples + k);
      end

      reveal();
      feed_bb();
    end
  end

  // Sample domain: stimulus

  typedef enum int {
    DriveIdle,
    DriveRandom,
    DriveBurst,
    DriveSlow
  } drive_mode_e;

  drive_mode_e drive_mode = DriveIdle;
  int valid_pct = 100;
  int burst_left;
  int slow_left;
  int slow_phase;
  bit random_epochs;
  int epoch_spacing_min = 130;
  int epoch_spacing_max = 400;
  int epoch_width_left;
  longint unsigned next_epoch_seq;
  longint unsigned strobe_seq[$];
  int strobe_width[$];
  bit first_edge_valid;
  bit anchor_next;
  bit epoch_internal;

  always @(negedge sample_clk) begin
    automatic bit valid = 0;
    automatic bit strobe = 0;

    case (drive_mode)
      DriveRandom: valid = $urandom_range(99, 0) < valid_pct;
      DriveBurst: begin
        valid = burst_left > 0;
        if (burst_left > 0) burst_left--;
      end
      DriveSlow: begin
        slow_phase++;
        valid = slow_left > 0 && slow_phase % 4 == 0;
        if (valid) slow_left--;
      end
      default: valid = 0;
    endcase
    if (first_edge_valid && sample_rst_n) begin
      valid = 1;
      first_edge_valid = 0;
    end

    // external epoch strobes
    if (!epoch_internal) begin
      if (epoch_width_left > 0) begin
        strobe = 1;
        epoch_width_left--;
      end else if (random_epochs && drive_mode == DriveRandom && sent_total >= next_epoch_seq) begin
        automatic int width = $urandom_range(9, 0) < 6 ? 1 : ($urandom_range(1, 0) ? 2 : 3);
        strobe = 1;
        epoch_width_left = width - 1;
        next_epoch_seq = sent_total + $urandom_range(epoch_spacing_max, epoch_spacing_min);
      end else if (valid && strobe_seq.size() > 0 && strobe_seq[0] == sent_total) begin
        strobe = 1;
        epoch_width_left = strobe_width[0] - 1;
        void'(strobe_seq.pop_front());
        void'(strobe_width.pop_front());
      end
    end

    sample_valid <= valid;
    if (pattern_mode) {sample_i, sample_q} <= pattern_of(sent_total);
    else {sample_i, sample_q} <= 8'($urandom);
    epoch_in <= strobe;
  end

  // Sample domain: accepted samples, marks and the epoch timer

  int timer_period = 75000;
  bit timer_on;
  bit timer_first;
  longint unsigned timer_count;
  longint unsigned timer_change_edge;
  longint unsigned sample_edge;
  int epoch_width;
  int epoch_rises;
  int double_epochs;
  bit epoch_prev;
  bit accepted_prev;
  int start_late;
  bit core_closed;

  function automatic void restart_timer_model();
    timer_first = 1;
    timer_count = 0;
    start_late = 0;
    timer_change_edge = sample_edge;
  endfunction

  longint unsigned close_release_edge;

  // After a core reset the write side keeps the timer stopped until it sees
  // the read side's close drop. FIFO_OPEN sets in that cycle after a core
  // reset alone, but later while a clear of a sample-domain reset is still
  // running, so we watch the close itself.
  always @(negedge u_sample_in.u_fifo.u_read_clear.close_o) begin
    if (core_closed && timer_on && timer_first) restart_timer_model();
    core_closed = 0;
    close_release_edge = sample_edge;
  end

  always @(posedge sample_clk) begin
    automatic bit accepted = sample_valid && sample_rst_n;
    automatic bit strobe = epoch_internal ? epoch_out : epoch_in;
    automatic int start;
    automatic int cont;
    sample_edge++;

    if (!sample_rst_n) begin
      bz_fm_mark_reset(marker);
      // At power-up the synchronized reset may start low with no falling edge, so
      // flops only take their reset value at the first clock edge.
      if (epoch_out && sample_edge > 1) fail("epoch_o high while the sample domain is in reset");
      if (!pending_sample_reset || sent_total < sample_reset_seq) begin
        pending_sample_reset = 1;
        sample_reset_seq = sent_total;
      end
      restart_timer_model();
      epoch_width = 0;
    end else begin
      automatic int marked = bz_fm_mark_edge(marker, int'(accepted), int'(strobe), start, cont);
      if (accepted) begin
        automatic sent_t s;
        s.seq = sent_total;
        s.i = sample_i;
        s.q = sample_q;
        s.mark = marked != 0;
        s.start = start != 0;
        s.cont = cont != 0;
        s.anchor = anchor_next;
        s.accepted_at = $realtime;
        anchor_next = 0;
        sent_q.push_back(s);
        sent_total++;
      end

      // epoch timer
      if (epoch_out && !epoch_prev) begin
        if (!timer_on && sample_edge > timer_change_edge + 8)
          fail("epoch_o rises while the timer is stopped");
        if (!accepted_prev) fail("epoch_o rises after an edge without an accepted sample");
        if (timer_first) begin
          if (timer_count < timer_period || timer_count > timer_period + start_late)
            fail($sformatf(
                 "first epoch after the timer start at %0d samples, period %0d",
                 timer_count,
                 timer_period
                 ));
        end else if (timer_count != timer_period) begin
          fail($sformatf("epoch after %0d samples, period %0d", timer_count, timer_period));
        end
        timer_first = 0;
        timer_count = 0;
        epoch_rises++;
      end
      if (epoch_out) begin
        epoch_width++;
      end else if (epoch_width > 0) begin
        if (epoch_width > 2) fail($sformatf("epoch_o high for %0d cycles", epoch_width));
        if (epoch_width == 2) double_epochs++;
        epoch_width = 0;
      end
      if (accepted) begin
        automatic longint unsigned since = sample_edge - timer_change_edge;
        if (!timer_first || since > StartEdges) timer_count++;
        if (timer_first && since > StartEdges && since <= StartEdges + StartSlack) start_late++;
      end
    end
    epoch_prev = epoch_out;
    accepted_prev = accepted;
  end

  // Watchdog
  longint unsigned watchdog_cycles = 40_000_000;
  always @(posedge sample_clk)
    if (sample_edge > watchdog_cycles / 4)
      $fatal(1, "ERROR: watchdog after %0d sample cycles", sample_edge);

  always @(posedge clk)
    if (core_cycle > watchdog_cycles)
      $fatal(1, "ERROR: watchdog after %0d core cycles", core_cycle);

  // Test helpers

  task automatic core_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic sample_cycles(int n);
    repeat (n) @(negedge sample_clk);
  endtask

  task automatic set_ratio(real ratio);
    core_half   = CoreHalf;
    sample_half = int'(ratio * CoreHalf);
  endtask

  task automatic run_samples(int n);
    longint unsigned target = sent_total + n;
    drive_mode = DriveRandom;
    while (sent_total < target) sample_cycles(1);
    drive_mode = DriveIdle;
  endtask

  task automatic send_burst(int n);
    burst_left = n;
    drive_mode = DriveBurst;
    while (burst_left > 0) sample_cycles(1);
    sample_cycles(1);
    drive_mode = DriveIdle;
  endtask

  task automatic send_slow(int n);
    slow_left  = n;
    slow_phase = 0;
    drive_mode = DriveSlow;
    while (slow_left > 0) sample_cycles(1);
    sample_cycles(1);
    drive_mode = DriveIdle;
  endtask

  task automatic pulse_cmd(bit arm, bit disarm, bit send, bit agc_restart);
    @(negedge clk);
    cmd.sync_arm = arm;
    cmd.sync_disarm = disarm;
    cmd.sync_send = send;
    cmd.agc_restart = agc_restart;
    @(negedge clk);
    cmd = '0;
  endtask

  function automatic void apply_cfg_to_model();
    bz_fm_set_cfg(model, int'(cfg.dc_enable), int'(cfg.dc_shift), int'(cfg.blank_enable),
                  int'(cfg.blank_threshold), int'(cfg.blank_pre), int'(cfg.blank_hold),
                  cfg.sync_value);
  endfunction

  task automatic set_processing(bit dc_enable, int dc_shift, bit blank_enable, int threshold,
                                int pre, int hold);
    @(negedge clk);
    cfg.dc_enable = dc_enable;
    cfg.dc_shift = 4'(dc_shift);
    cfg.blank_enable = blank_enable;
    cfg.blank_threshold = 4'(threshold);
    cfg.blank_pre = 3'(pre);
    cfg.blank_hold = 8'(hold);
    apply_cfg_to_model();
  endtask

  task automatic set_agc_window(int window);
    @(negedge clk);
    cfg.agc_window  = 24'(window);
    cmd.agc_restart = 1'b1;
    bz_fm_set_agc_window(model, window);
    @(negedge clk);
    cmd = '0;
  endtask

  task automatic sync_cmd(bit arm, bit disarm);
    pulse_cmd(arm, disarm, 0, 0);
    bz_fm_sync_cmd(model, int'(arm), int'(disarm));
  endtask

  task automatic set_sync_value(longint unsigned value);
    @(negedge clk);
    cfg.sync_value = value;
    apply_cfg_to_model();
  endtask

  task automatic random_processing();
    int threshold = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(8, 1);
    set_processing($urandom_range(1, 0), $urandom_range(15, 0), $urandom_range(1, 0), threshold,
                   $urandom_range(7, 0), $urandom_range(3, 0) == 0 ? 0 : $urandom_range(255, 0));
  endtask

  task automatic random_agc();
    int pick = $urandom_range(3, 0);
    set_agc_window(pick == 0 ? 0 : (pick == 1 ? $urandom_range(20, 1) : $urandom_range(600, 50)));
  endtask

  function automatic void expect_counter(string name, longint unsigned seen, int which);
    longint unsigned expected = bz_fm_counter(model, which);
    if (seen != expected) fail($sformatf("%s: expected %0d, seen %0d", name, expected, seen));
  endfunction

  // Let everything settle, then compare the whole state with the model
  task automatic quiesce_body();
    int delay_saved = scheduler_delay_max;
    int pause_saved = scheduler_pause_pct;
    longint unsigned count;
    int fill;

    if (verbose) $display("[%0t] settle and check", $time);
    drive_mode = DriveIdle;
    sample_cycles(FifoDepth + 16);
    core_cycles(200);

    // a slow tail that can't overflow fills the blanker with known samples
    send_slow(BlankDepth + 2);
    sample_cycles(16);
    core_cycles(200);

    scheduler_delay_max = 0;
    scheduler_pause_pct = 0;

    reveal();
    count = status.sample_count;
    if (count > reveal_index) begin
      longint unsigned jump = count - reveal_index;
      longint unsigned sum = 0;
      int used = 0;
      while (used < gap_q.size() && sum < jump) begin
        sum += gap_q[used];
        used++;
      end
      if (sum != jump)
        fail($sformatf(
             "SAMPLE_COUNT is %0d after index %0d, gap counts add up to %0d",
             count,
             reveal_index,
             sum
             ));
      repeat (used) feed_gap(gap_q.pop_front());
    end
    if (gap_q.size() != 0)
      fail($sformatf("%0d gap counts never showed in the beats", gap_q.size()));

    if (pending_core_reset || pending_sample_reset)
      fail("a reset boundary was not seen in the beats before the check");
    fill = sent_q.size();
    if (entries_fed + fill >= BlankDepth && fill != BlankDepth)
      fail($sformatf("%0d accepted samples wait in the core side, expected %0d", fill, BlankDepth));
    while (sent_q.size() > 0) feed_sample(sent_q.pop_front());
    drain_model();
    if (entries_fed >= BlankDepth && bz_fm_blank_fill(model) != BlankDepth)
      fail($sformatf("model blanker holds %0d entries", bz_fm_blank_fill(model)));

    // block buffer and scheduler
    core_cycles(4);
    while (scheduler_busy || schedule_q.size() > 0) core_cycles(1);
    core_cycles(8);
    drain_bb_model();

    if (compare_q.size() != 0 || model_beat_q.size() != 0)
      fail($sformatf(
           "beats left unmatched: %0d seen, %0d expected", compare_q.size(), model_beat_q.size()));
    if (si_desc_q.size() != 0 || model_desc_q.size() != 0)
      fail($sformatf(
           "sample input descriptors left unmatched: %0d seen, %0d expected",
           si_desc_q.size(),
           model_desc_q.size()
           ));
    if (bb_desc_q.size() != 0 || model_bb_q.size() != 0 || bb_input_q.size() != 0)
      fail($sformatf(
           "block buffer descriptors left unmatched: %0d seen, %0d expected",
           bb_desc_q.size(),
           model_bb_q.size()
           ));

    // status against the model
    expect_counter("SAMPLE_COUNT", status.sample_count, CntSampleCount);
    expect_counter("INDEX_OFFSET", status.time_base.offset, CntOffset);
    expect_counter("PREV_OFFSET", status.time_base.prev_offset, CntPrevOffset);
    expect_counter("SYNC_INDEX", status.time_base.switch_index, CntSwitchIndex);
    expect_counter("DROPPED_SAMPLES", 64'(status.dropped_samples), CntDropped);
    expect_counter("GAP_EVENTS", 64'(status.gap_events), CntGapEvents);
    expect_counter("BLANKED_SAMPLES", 64'(status.blanked_samples), CntBlanked);
    expect_counter("EPOCHS", 64'(status.epoch_count), CntEpochs);
    expect_counter("SYNC_ARMED", 64'(status.sync_armed), CntSyncArmed);
    expect_counter("TIME_LOST", 64'(status.time_lost), CntTimeLost);
    expect_counter("LOST_BLOCKS", 64'(bb_status.lost_blocks), CntLostBlocks);
    expect_counter("OCCUPANCY", 64'(bb_status.occupancy), CntOccupancy);
    expect_counter("lost_event_o pulses", 64'(dut_lost_events), CntLostBlocks);
    for (int k = 0; k < HistBins; k++) begin
      expect_counter($sformatf("HIST_I[%0d]", k), 64'(status.hist_i[k]), CntHistI + k);
      expect_counter($sformatf("HIST_Q[%0d]", k), 64'(status.hist_q[k]), CntHistQ + k);
    end
    if (!status.fifo_open) fail("FIFO_OPEN is low after the traffic settled");
    if (status.timer_running != timer_on)
      fail($sformatf(
           "TIMER_RUNNING is %0d, the timer is %s",
           status.timer_running,
           timer_on ? "enabled" : "disabled"
           ));

    for (int k = 0; k < EventKinds; k++) begin
      longint unsigned expected = bz_fm_counter(model, CntEvents + k);
      if (dut_events[k] != expected)
        fail($sformatf("event bit %0d pulses: expected %0d, seen %0d", k, expected, dut_events[k]));
    end

    scheduler_delay_max = delay_saved;
    scheduler_pause_pct = pause_saved;
  endtask

  // One instance of the check body keeps the generated model small
  bit quiesce_request;
  bit quiesce_done;

  task automatic quiesce();
    quiesce_request = 1;
    wait (quiesce_done);
    quiesce_done = 0;
  endtask

  initial
    forever begin
      wait (quiesce_request);
      quiesce_request = 0;
      quiesce_body();
      quiesce_done = 1;
    end

  // The timer counts on until a cleared enable has crossed, so a stop keeps
  // the model's count and an epoch in that time must still fall on the period.
  task automatic set_timer(bit enable);
    @(negedge clk);
    cfg.timer_enable = enable;
    timer_on = enable;
    if (enable) restart_timer_model();
    else timer_change_edge = sample_edge;
  endtask

  task automatic set_period(int period, bit internal);
    // the period and INTERNAL only change while the timer is stopped
    if (status.timer_running) fail("timer still running when its period changes");
    @(negedge clk);
    cfg.timer_period = 32'(period);
    cfg.epoch_internal = internal;
    timer_period = period;
    sample_cycles(4);
    epoch_internal = internal;
  endtask

  task automatic wait_timer_state(bit running);
    int waited = 0;
    while (status.timer_running != running) begin
      core_cycles(1);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("TIMER_RUNNING does not become %0d", running));
        break;
      end
    end
  endtask

  task automatic sample_reset(int edges);
    @(negedge sample_clk);
    sample_rst_n_raw = 1'b0;
    sample_cycles(edges);
    sample_rst_n_raw = 1'b1;
    first_edge_valid = 1;
  endtask

  task automatic core_reset(int cycles);
    @(negedge clk);
    rst_n_raw = 1'b0;
    core_cycles(cycles);
    rst_n_raw = 1'b1;

    // a cfg and cmd change on the first core cycle out of reset
    while (!rst_n) @(negedge clk);
    cfg.agc_window = 24'(37);
    cmd.agc_restart = 1'b1;
    cmd.sync_arm = 1'b1;
    bz_fm_set_agc_window(model, 37);
    bz_fm_sync_cmd(model, 1, 0);
    @(negedge clk);
    cmd = '0;
  endtask

  // Tests

  task automatic test_random(real ratio, int segments, int samples);
    set_ratio(ratio);
    random_epochs = 1;
    scheduler_pause_pct = 5;
    repeat (segments) begin
      random_processing();
      random_agc();
      valid_pct = $urandom_range(100, 30);
      run_samples(samples);
      quiesce();
    end
  endtask

  task automatic test_stall();
    set_ratio(8.0);
    random_epochs = 1;
    valid_pct = 100;
    random_processing();
    random_agc();
    run_samples(2000);

    // the core clock runs slower than the sample clock for a while
    core_half = sample_half * 3 / 2;
    run_samples(3000);
    core_half = CoreHalf;
    run_samples(2000);
    quiesce();

    core_half = sample_half * 5 / 4;
    random_processing();
    run_samples(4000);
    core_half = CoreHalf;
    run_samples(1000);
    quiesce();
  endtask

  task automatic test_gaps();
    longint unsigned base;

    set_ratio(8.0);
    set_processing(1, 5, 1, 7, 2, 4);
    set_agc_window(100);

    // ordinary overflow with dense epochs
    random_epochs = 1;
    epoch_spacing_min = 130;
    epoch_spacing_max = 160;
    set_ratio(0.8);
    valid_pct = 100;
    run_samples(4000);
    set_ratio(8.0);
    quiesce();

    // keep the next epochs at least 128 samples away from the random ones
    random_epochs = 0;
    run_samples(200);
    sample_cycles(FifoDepth + 16);

    // known full FIFO: the core clock is held, so exactly FifoDepth entries fit
    set_sync_value(64'h0000_00FF_0000_0000);
    sync_cmd(1, 0);
    core_stopped = 1;
    sample_cycles(1);
    base = sent_total;
    strobe_seq = '{base + FifoDepth - 1, base + FifoDepth + 130, base + FifoDepth + 270};
    strobe_width = '{2, 2, 3};
    send_burst(FifoDepth + 420);
    core_stopped = 0;
    sample_cycles(32);
    quiesce();
    if (last_gap_first_seq != base + FifoDepth)
      fail($sformatf(
           "first dropped sample is number %0d of the burst, expected %0d",
           last_gap_first_seq - base,
           FifoDepth
           ));

    // an epoch on the last dropped samples of a gap
    core_stopped = 1;
    sample_cycles(1);
    base = sent_total;
    strobe_seq = '{base + FifoDepth + 200};
    strobe_width = '{2};
    send_burst(FifoDepth + 202);
    core_stopped = 0;
    send_burst(40);
    quiesce();

    // saturated gap
    core_stopped = 1;
    sample_cycles(1);
    send_burst(SaturatedGap + FifoDepth + 300);
    core_stopped = 0;
    sample_cycles(200);
    anchor_next = 1;
    run_samples(500);
    quiesce();
    if (!status.time_lost) fail("TIME_LOST is clear after a saturated gap");

    // a time sync clears TIME_LOST
    set_sync_value(64'h0123_4567_89AB_CDEF);
    sync_cmd(1, 0);
    base = sent_total;
    strobe_seq = '{base + 100};
    strobe_width = '{2};
    send_burst(300);
    quiesce();
    if (status.time_lost) fail("TIME_LOST is still set after a time sync");
  endtask

  task automatic test_processing();
    set_ratio(9.7);
    random_epochs = 1;
    valid_pct = 90;

    // threshold 0 blanks every sample
    set_processing(0, 0, 1, 0, 3, 0);
    set_agc_window(64);
    run_samples(700);
    quiesce();

    // PRE and HOLD at their limits
    set_processing(1, 0, 1, 6, 7, 255);
    run_samples(1500);
    quiesce();
    set_processing(1, 15, 1, 8, 0, 0);
    run_samples(1500);
    quiesce();

    // small DC shifts from a zero estimate, where halves are rounded
    for (int shift = 1; shift <= 3; shift++) begin
      set_processing(0, 0, 0, 0, 0, 0);
      run_samples(50);
      quiesce();
      set_processing(1, shift, 0, 0, 0, 0);
      run_samples(400);
      quiesce();
    end

    // rare triggers, so the hold count runs out between them
    set_processing(0, 0, 1, 8, 2, 5);
    run_samples(1500);
    quiesce();

    repeat (10) begin
      random_processing();
      random_agc();
      valid_pct = $urandom_range(100, 40);
      run_samples($urandom_range(1500, 300));
      quiesce();
    end

    // window 0 stops counting
    set_agc_window(0);
    run_samples(500);
    quiesce();
  endtask

  task automatic test_timer();
    longint unsigned value;

    set_ratio(8.0);
    valid_pct = 75;
    set_processing(0, 0, 0, 0, 0, 0);

    // internal loop
    set_period(150, 1);
    set_timer(1);
    wait_timer_state(1);
    run_samples(1200);
    quiesce();

    // unarmed sync epoch
    pulse_cmd(0, 0, 1, 0);
    core_cycles(40);
    if (!status.sync_send_pending) fail("SYNC_SEND_PENDING is low after a send");
    run_samples(400);
    if (status.sync_send_pending) fail("SYNC_SEND_PENDING is still set after the epoch");
    quiesce();

    // armed: offset arithmetic, with a second send while the first is pending
    value = {$urandom, $urandom};
    set_sync_value(value);
    sync_cmd(1, 0);
    core_cycles(4);
    if (!status.sync_armed) fail("SYNC_ARMED is low after arming");
    pulse_cmd(0, 0, 1, 0);
    core_cycles(8);
    pulse_cmd(0, 0, 1, 0);
    run_samples(400);
    quiesce();

    // arm then disarm, and both in one write
    set_sync_value(64'hFFFF_FFFF_FFFF_FF00);
    sync_cmd(1, 0);
    sync_cmd(0, 1);
    pulse_cmd(0, 0, 1, 0);
    run_samples(400);
    quiesce();
    sync_cmd(1, 1);
    pulse_cmd(0, 0, 1, 0);
    run_samples(400);
    quiesce();

    // second applied sync, 65,536 samples later, moves the offset again
    sync_cmd(1, 0);
    valid_pct = 100;
    run_samples(66000);
    pulse_cmd(0, 0, 1, 0);
    run_samples(400);
    quiesce();

    // stop, change the period and mode, start again
    set_timer(0);
    wait_timer_state(0);
    valid_pct = 80;
    run_samples(600);
    quiesce();
    set_period(128, 0);
    set_timer(1);
    wait_timer_state(1);
    run_samples(1000);
    quiesce();
    set_timer(0);
    wait_timer_state(0);
    set_period(211, 1);
    set_timer(1);
    wait_timer_state(1);
    run_samples(1500);
    quiesce();

    // one two-cycle strobe per send that was not already pending
    if (double_epochs != 5)
      fail($sformatf("two-cycle epoch strobes: expected 5, seen %0d", double_epochs));
    if (dut_events[EventSyncDone] != 2)
      fail($sformatf("SYNC_DONE pulses: expected 2, seen %0d", dut_events[EventSyncDone]));
  endtask

  task automatic test_sample_reset(int edges);
    set_ratio(8.0);
    pattern_mode = 1;
    valid_pct = 85;
    set_processing(0, 0, 0, 0, 0, 0);
    set_agc_window(50);
    set_period(170, 1);
    set_timer(1);
    repeat (4) begin
      drive_mode = DriveRandom;
      sample_cycles($urandom_range(300, 60));
      sample_reset(edges);
      run_samples($urandom_range(300, 100));
      quiesce();
      if (!status.time_lost) fail("TIME_LOST is clear after a sample-domain reset");
    end
  endtask

  task automatic test_core_reset();
    set_ratio(8.0);
    pattern_mode = 1;
    valid_pct = 85;
    set_processing(0, 0, 0, 0, 0, 0);
    random_epochs = 1;
    repeat (3) begin
      drive_mode = DriveRandom;
      sample_cycles($urandom_range(400, 100));
      core_reset($urandom_range(30, 1));
      run_samples($urandom_range(400, 150));
      quiesce();
    end
  endtask

  // A core reset alone while the timer runs with a period above the reset
  // value of EPOCH_PERIOD. The bench plays the host register file, whose
  // EPOCH_PERIOD and TIMER_EN take their reset values with the core.
  task automatic test_timer_core_reset();
    localparam int Period = 75031;
    localparam int ResetPeriod = 75000;
    int rises;

    set_ratio(8.0);
    pattern_mode = 1;
    valid_pct = 100;
    set_processing(0, 0, 0, 0, 0, 0);
    set_period(Period, 0);
    set_timer(1);
    wait_timer_state(1);

    // one whole period, then stop the count three samples short of the reset value
    drive_mode = DriveRandom;
    while (epoch_rises == 0) sample_cycles(1);
    while (timer_count != ResetPeriod - 2) sample_cycles(1);
    rises = epoch_rises;

    @(negedge clk);
    rst_n_raw = 1'b0;
    cfg.timer_enable = 1'b0;
    cfg.timer_period = 32'(ResetPeriod);
    core_cycles(20);
    rst_n_raw = 1'b1;
    while (!rst_n) @(negedge clk);

    // the timer keeps its grid until the cleared enable stops it
    sample_cycles(8);
    if (epoch_rises != rises)
      fail($sformatf("%0d epochs after the core reset, none due", epoch_rises - rises));
    if (timer_count < ResetPeriod)
      fail($sformatf("the count reached only %0d after the core reset", timer_count));
    timer_on = 0;
    timer_change_edge = sample_edge;
    run_samples(400);
    quiesce();

    // a new period is taken at the next start
    set_period(150, 0);
    set_timer(1);
    wait_timer_state(1);
    run_samples(800);
    quiesce();
    if (epoch_rises < rises + 4)
      fail($sformatf("%0d epochs after the restart with period 150", epoch_rises - rises));
  endtask

  // Sync sends around resets of one domain. The bench plays the host register
  // file, so TIMER_EN and EPOCH_PERIOD take their reset values at the instant
  // the core reset pin falls. The input is kept at a sample on every edge, so
  // sample edges and accepted samples count alike.
  localparam int SendPeriod = 670;
  localparam int SweepTrials = 12;

  int tail_epochs;
  int tail_sync_epochs;

  function automatic void expect_send_pending(bit expected, string when);
    if (status.sync_send_pending != expected)
      fail($sformatf(
           "SYNC_SEND_PENDING %s: expected %0d, seen %0d", when, expected, status.sync_send_pending
           ));
  endfunction

  task automatic start_timer(int period);
    wait_timer_state(0);
    set_period(period, 0);
    set_timer(1);
    wait_timer_state(1);
  endtask

  task automatic stop_and_check();
    drive_mode = DriveIdle;
    set_timer(0);
    wait_timer_state(0);
    quiesce();
    drive_mode = DriveRandom;
  endtask

  // A send taken at the next clock edge, unlike pulse_cmd, which waits one
  // cycle first
  task automatic send_now();
    cmd.sync_send = 1'b1;
    @(negedge clk);
    cmd = '0;
  endtask

  // Core reset pin low for length sample-clock cycles, or core cycles
  task automatic core_reset_fall();
    rst_n_raw = 1'b0;
    cfg.timer_enable = 1'b0;
    cfg.timer_period = 32'd75000;
    timer_on = 0;
    timer_change_edge = sample_edge;
  endtask

  task automatic core_reset_release();
    rst_n_raw = 1'b1;
    while (!rst_n) @(negedge clk);
  endtask

  task automatic core_reset_cleared(int length, bit core_clock = 0);
    core_reset_fall();
    if (core_clock) core_cycles(length);
    else sample_cycles(length);
    core_reset_release();
  endtask

  task automatic send_pending();
    pulse_cmd(0, 0, 1, 0);
    core_cycles(8);
    expect_send_pending(1, "after the send");
  endtask

  task automatic wait_count(int count);
    while (timer_count < count) sample_cycles(1);
  endtask

  // Strobes on epoch_o, measured at the falling sample-clock edges
  task automatic check_strobes(string when, bit sync_first, int strobes, int period = SendPeriod);
    longint unsigned last_rise = 0;
    for (int k = 0; k < strobes; k++) begin
      int edges = 2 * period;
      int width = 0;
      int expected = k == 0 && sync_first ? 2 : 1;
      longint unsigned rise;
      while (!epoch_out && edges > 0) begin
        sample_cycles(1);
        edges--;
      end
      if (!epoch_out) begin
        fail($sformatf(
             "%s: strobe %0d of %0d expected within %0d samples, none seen",
             when,
             k + 1,
             strobes,
             2 * period
             ));
        return;
      end
      rise = sample_edge;
      while (epoch_out && width < 4) begin
        width++;
        sample_cycles(1);
      end
      if (width != expected)
        fail($sformatf(
             "%s: strobe %0d expected %0d sample cycle(s) high, seen %0d",
             when,
             k + 1,
             expected,
             width
             ));
      if (k > 0 && rise - last_rise != period)
        fail($sformatf(
             "%s: strobe %0d expected %0d samples after the one before, seen %0d",
             when,
             k + 1,
             period,
             rise - last_rise
             ));
      last_rise = rise;
    end
  endtask

  task automatic test_send_core_reset();
    int count;
    string when;

    set_ratio(8.0);
    pattern_mode = 1;
    valid_pct = 100;
    set_processing(0, 0, 0, 0, 0, 0);
    drive_mode = DriveRandom;

    // send pending when the core reset falls
    repeat (2) begin
      count = $urandom_range(SendPeriod - 40, 40);
      start_timer(SendPeriod);
      sample_cycles(3);
      send_pending();
      wait_count(count);
      #($urandom_range(2 * sample_half - 1, 0));
      core_reset_cleared(12);
      expect_send_pending(0, "after the core reset");
      start_timer(SendPeriod);
      when = $sformatf("restart without a send, reset at count %0d", count);
      check_strobes(when, 0, 3);
      expect_send_pending(0, "after the restart");
      stop_and_check();
    end

    // send still crossing to the sample clock when the core reset falls
    for (int lead = 0; lead <= 10; lead++) begin
      count = $urandom_range(SendPeriod - 40, 40);
      start_timer(SendPeriod);
      wait_count(count);
      core_cycles($urandom_range(7, 0));
      pulse_cmd(0, 0, 1, 0);
      core_cycles(lead);
      core_reset_cleared(12);
      expect_send_pending(0, "after the core reset");
      start_timer(SendPeriod);
      when = $sformatf("restart without a send, send %0d core cycles before the reset", lead);
      check_strobes(when, 0, 3);
      stop_and_check();
    end

    // send while the FIFO is still closed after the core reset, then in the
    // first cycle it is open, each with or without an older send cut by the reset
    for (int open = 0; open < 2; open++) begin
      bit older = $urandom_range(1, 0);
      count = $urandom_range(SendPeriod - 40, 40);
      start_timer(SendPeriod);
      if (older) pulse_cmd(0, 0, 1, 0);
      wait_count(count);
      #($urandom_range(2 * sample_half - 1, 0));
      core_reset_cleared(12);
      if (open) begin
        while (!status.fifo_open) @(negedge clk);
      end else begin
        core_cycles($urandom_range(6, 0));
        if (status.fifo_open)
          fail("FIFO_OPEN: expected 0 at the send after the core reset, seen 1");
      end
      send_now();
      core_cycles(8);
      expect_send_pending(1, "after the send");
      start_timer(SendPeriod);
      when = $sformatf(
          "send %s after the core reset, older send %0d",
          open ? "in the first open cycle" : "before the FIFO opens",
          older
      );
      check_strobes(when, 1, 3);
      expect_send_pending(0, "after the sync epoch");
      stop_and_check();
    end

    // send pending across a sample-domain reset alone
    repeat (2) begin
      int edges = $urandom_range(20, 1);
      count = $urandom_range(SendPeriod - 40, 40);
      start_timer(SendPeriod);
      sample_cycles(3);
      send_pending();
      wait_count(count);
      sample_reset(edges);
      expect_send_pending(1, "after the sample-domain reset");
      when = $sformatf("sample-domain reset of %0d edges with a send pending", edges);
      check_strobes(when, 1, 3);
      expect_send_pending(0, "after the sync epoch");
      stop_and_check();
    end

    // second core reset just after the FIFO opens on a send given while closed
    for (int trial = 0; trial < SweepTrials; trial++) begin
      int delay = (trial * 40_000 + $urandom_range(39_999, 0)) / SweepTrials;
      int length = $urandom_range(10, 1);
      core_reset_cleared(.length($urandom_range(20, 2)), .core_clock(1));
      core_cycles($urandom_range(6, 0));
      if (status.fifo_open) fail("FIFO_OPEN: expected 0 at the send after the core reset, seen 1");
      send_now();
      while (!status.fifo_open) @(negedge clk);
      #(delay);
      core_reset_cleared(.length(length), .core_clock(1));
      expect_send_pending(0, "after the second core reset");
      start_timer(SendPeriod);
      when = $sformatf(
          "restart without a send, second core reset of %0d cycles %0d ps after FIFO_OPEN",
          length,
          delay
      );
      check_strobes(when, 0, 3);
      expect_send_pending(0, "after the restart");
      stop_and_check();
    end

    // short sample-domain reset just after a handover, then a core reset
    for (int trial = 0; trial < SweepTrials; trial++) begin
      int edges = $urandom_range(3, 1);
      int gap = 2 + trial % 6;
      int delay = $urandom_range(2 * sample_half - 1, 0);
      start_timer(SendPeriod);
      wait_count($urandom_range(SendPeriod - 40, 40));
      pulse_cmd(0, 0, 1, 0);
      #(delay);
      sample_reset(edges);
      expect_send_pending(1, "after the sample-domain reset");
      sample_cycles(gap);
      #($urandom_range(2 * sample_half - 1, 0));
      core_reset_cleared(.length($urandom_range(10, 1)), .core_clock(1));
      expect_send_pending(0, "after the core reset");
      start_timer(SendPeriod);
      when = {
        $sformatf(
            "restart without a send, sample reset of %0d edges %0d ps after the send, ",
            edges,
            delay
        ),
        $sformatf("core reset %0d sample cycles after it", gap)
      };
      check_strobes(when, 0, 3);
      expect_send_pending(0, "after the restart");
      stop_and_check();
    end

    // sync epoch in the tail of a short core reset, then a new send
    for (int trial = 0; trial < SweepTrials; trial++) begin
      int shortfall = 1 + trial % 3;
      int length = $urandom_range(20, 2);
      int lead = $urandom_range(24, 1);
      int rises;
      int doubles;
      bit dropped = 0;
      start_timer(SendPeriod);
      rises = epoch_rises;
      while (epoch_rises == rises) sample_cycles(1);
      send_pending();

      // Let the pin fall anywhere in the sample cycle that holds the short count,
      // clear of both of its edges.
      wait_count(SendPeriod - shortfall - 1);
      #(sample_half + 1 + $urandom_range(2 * sample_half - 2, 0));
      rises   = epoch_rises;
      doubles = double_epochs;
      core_reset_cleared(.length(length), .core_clock(1));
      core_cycles(lead - 1);
      send_now();
      when = $sformatf(
          "send %0d core cycles after a core reset of %0d cycles at %0d samples short",
          lead,
          length,
          shortfall
      );
      repeat (120) begin
        if (!status.sync_send_pending && !dropped) begin
          fail($sformatf("%s: SYNC_SEND_PENDING dropped before the timer restart", when));
          dropped = 1;
        end
        core_cycles(1);
      end
      if (epoch_rises != rises) tail_epochs++;
      if (double_epochs != doubles) tail_sync_epochs++;

      start_timer(SendPeriod);
      check_strobes(when, 1, 3);
      expect_send_pending(0, "after the sync epoch");
      stop_and_check();
    end
    $display("epochs in the tail of a core reset: %0d, of them sync epochs %0d", tail_epochs,
             tail_sync_epochs);
    if (tail_sync_epochs == 0) fail("no sync epoch went out in the tail of a core reset");
  endtask

  // Stops that meet a due epoch with a send pending. The write of
  // EPOCH_CTRL = 0 moves by one core cycle per trial through a window of
  // StopLead samples before the wrap edge to StopTrail after it, and it takes
  // effect three sample edges later. Each stop either lets the sync epoch out
  // whole or holds the send for the first epoch of the next start.
  localparam int StopPeriod = 130;
  localparam int StopLead = 8;
  localparam int StopTrail = 4;

  task automatic test_timer_stop_send();
    real ratios[2] = '{8.0, 9.7};
    int held_before = 0;
    int held_cut = 0;
    int sent = 0;

    pattern_mode = 1;
    valid_pct = 100;
    set_processing(0, 0, 0, 0, 0, 0);

    foreach (ratios[r]) begin
      for (int internal = 0; internal < 2; internal++) begin
        int cycles = int'($ceil((StopLead + StopTrail) * ratios[r]));
        int rises_before = epoch_rises;
        int doubles_before = double_epochs;
        int epochs_before = epoch_descriptors;
        int syncs_before = dut_events[EventSyncUnarmed];
        bit held = 0;

        drive_mode = DriveIdle;
        wait_timer_state(0);
        set_ratio(ratios[r]);
        set_period(StopPeriod, internal);
        drive_mode = DriveRandom;

        for (int delay = 0; delay <= cycles; delay++) begin
          string when = $sformatf(
              "ratio %0.1f, INTERNAL %0d, stop %0d core cycles into the window",
              ratios[r],
              internal,
              delay
          );
          int rises;
          int doubles;

          // the first epoch of a start carries the send held by the last stop
          set_timer(1);
          wait_timer_state(1);
          rises   = epoch_rises;
          doubles = double_epochs;
          while (epoch_rises == rises) sample_cycles(1);
          sample_cycles(3);
          if ((double_epochs != doubles) != held)
            fail($sformatf(
                 "%s: first epoch after the restart %0d sample cycle(s) high, expected %0d",
                 when,
                 double_epochs != doubles ? 2 : 1,
                 held ? 2 : 1
                 ));
          core_cycles(40);
          expect_send_pending(0, {"after the first epoch, ", when});

          send_pending();
          wait_count(StopPeriod - StopLead);
          rises   = epoch_rises;
          doubles = double_epochs;
          core_cycles(delay);
          set_timer(0);
          wait_timer_state(0);
          sample_cycles(4);
          core_cycles(40);

          if (epoch_rises - rises > 1)
            fail($sformatf("%s: %0d epochs after the stop", when, epoch_rises - rises));
          held = double_epochs == doubles;
          if (!held) sent++;
          else if (epoch_rises != rises) held_cut++;
          else held_before++;
          expect_send_pending(held, {"after the stop, ", when});

          // stopped for up to a period, with nothing on epoch_o
          rises = epoch_rises;
          sample_cycles($urandom_range(StopPeriod, 16));
          if (epoch_rises != rises) fail($sformatf("%s: epoch while the timer is stopped", when));
          expect_send_pending(held, {"at the restart, ", when});
        end

        // the last held send goes out at one more start
        if (held) begin
          set_timer(1);
          wait_timer_state(1);
          check_strobes($sformatf("restart after the last stop at ratio %0.1f", ratios[r]), 1, 1,
                        StopPeriod);
          core_cycles(40);
          expect_send_pending(0, "after the last sync epoch");
          set_timer(0);
          wait_timer_state(0);
        end
        run_samples(2 * BlockSamples);
        quiesce();

        // With INTERNAL set, each strobe marks the samples behind it, so every
        // epoch shows in a descriptor and every sync epoch, unarmed, raises
        // SYNC_UNARMED. Without it, epoch_i stays low and no epoch is seen.
        if (internal) begin
          if (epoch_descriptors - epochs_before != epoch_rises - rises_before)
            fail($sformatf(
                 "ratio %0.1f: %0d descriptors with an epoch for %0d strobes",
                 ratios[r],
                 epoch_descriptors - epochs_before,
                 epoch_rises - rises_before
                 ));
          if (dut_events[EventSyncUnarmed] - syncs_before != double_epochs - doubles_before)
            fail($sformatf(
                 "ratio %0.1f: %0d SYNC_UNARMED pulses for %0d two-cycle strobes",
                 ratios[r],
                 dut_events[EventSyncUnarmed] - syncs_before,
                 double_epochs - doubles_before
                 ));
        end else if (epoch_descriptors != epochs_before) begin
          fail($sformatf(
               "ratio %0.1f: %0d descriptors with an epoch, epoch_i stayed low",
               ratios[r],
               epoch_descriptors - epochs_before
               ));
        end
      end
    end

    $display("stops: send held before the epoch %0d, held at a cut epoch %0d, sent %0d",
             held_before, held_cut, sent);
    if (held_before == 0 || held_cut == 0 || sent == 0)
      fail("the stops did not reach every place against the due epoch");
  endtask

  // Core resets of a few core cycles while the timer runs, each followed by
  // TIMER_EN three core cycles after the core leaves reset. The bench plays
  // the host register file, so EPOCH_PERIOD takes its reset value with the
  // pin. The old count would wrap about 209 samples after the reset, so a
  // wait of ShortBound samples tells a stopped timer from one that runs on,
  // and one start waits out the whole reset period.
  localparam int ShortPeriod = 419;
  localparam int ShortResetPeriod = 75000;
  localparam int ShortNewPeriod = 300;
  localparam int ShortPhases = 16;
  localparam int ShortBound = 450;

  int short_resets;
  longint unsigned short_delay_min = 64'hFFFF_FFFF;
  longint unsigned short_delay_max;

  // Each phase sits in the middle of its sixteenth of the sample period,
  // clear of every clock edge at a ratio of 8.
  task automatic short_reset_case(int length, int phase, bit new_period, bit full);
    string when = $sformatf(
        "core reset of %0d cycles at phase %0d/%0d, ratio %0.1f",
        length,
        phase,
        ShortPhases,
        real'(sample_half) / CoreHalf
    );
    int expected = new_period ? ShortNewPeriod : ShortResetPeriod;
    int bound = full ? expected + 64 : ShortBound;
    int rises;
    longint unsigned rise_edge;
    longint unsigned reset_edge;

    if (new_period) when = {when, ", period written first"};
    start_timer(ShortPeriod);
    wait_count(ShortPeriod / 2);
    @(posedge sample_clk);
    #((2 * phase + 1) * sample_half / ShortPhases);
    rises = epoch_rises;
    reset_edge = sample_edge;

    core_reset_fall();
    timer_period = ShortResetPeriod;
    #(length * 2 * core_half);
    rise_edge = sample_edge;
    short_resets++;
    core_reset_release();

    // TIMER_RUNNING restarts from 0 with the core, so a host can write the
    // period in the first cycle out of reset
    if (new_period) begin
      @(negedge clk);
      if (status.timer_running) fail($sformatf("%s: TIMER_RUNNING set at the period write", when));
      cfg.timer_period = 32'(ShortNewPeriod);
      timer_period = ShortNewPeriod;
      core_cycles(1);
    end else begin
      core_cycles(2);
    end
    set_timer(1);

    while (sample_edge < reset_edge + bound && epoch_rises == rises) sample_cycles(1);
    if (close_release_edge > rise_edge) begin
      if (close_release_edge - rise_edge < short_delay_min)
        short_delay_min = close_release_edge - rise_edge;
      if (close_release_edge - rise_edge > short_delay_max)
        short_delay_max = close_release_edge - rise_edge;
    end else begin
      fail($sformatf("%s: the FIFO's close did not drop after the reset", when));
    end

    if (new_period || full) begin
      if (epoch_rises != rises + 1)
        fail($sformatf(
             "%s: %0d epochs within %0d samples of the reset, expected 1",
             when,
             epoch_rises - rises,
             bound
             ));
    end else if (epoch_rises != rises) begin
      fail($sformatf(
           "%s: epoch %0d samples after the reset, none due before %0d",
           when,
           sample_edge - reset_edge,
           expected
           ));
    end
    stop_and_check();
  endtask

  task automatic test_timer_short_reset();
    set_ratio(8.0);
    pattern_mode = 1;
    valid_pct = 100;
    set_processing(0, 0, 0, 0, 0, 0);
    drive_mode = DriveRandom;

    for (int length = 1; length <= 3; length++)
      for (int phase = 0; phase < ShortPhases; phase++)
        for (int new_period = 0; new_period < 2; new_period++)
          short_reset_case(length, phase, new_period, 0);

    // the start rule at another ratio, where the phase drifts
    set_ratio(9.7);
    for (int length = 1; length <= 3; length++)
      for (int phase = 0; phase < ShortPhases; phase += 2) short_reset_case(length, phase, 1, 0);

    set_ratio(8.0);
    short_reset_case(1, 0, 0, 1);

    $display("FIFO close dropped %0d to %0d sample edges after the core reset pin rose",
             short_delay_min, short_delay_max);
  endtask

  task automatic test_ring_full();
    set_ratio(8.0);
    random_epochs = 1;
    epoch_spacing_min = 130;
    epoch_spacing_max = 140;
    valid_pct = 100;
    set_processing(0, 0, 0, 0, 0, 0);
    scheduler_delay_max = 200;
    scheduler_pause_pct = 30;
    scheduler_pause_max = 6000;
    run_samples(6000);
    quiesce();
    if (bb_status.lost_blocks == 0) fail("the ring never filled, no block was lost");
    if (lost_with_epoch == 0) fail("no lost block carried an epoch");
    scheduler_pause_pct = 60;
    scheduler_pause_max = 12000;
    set_ratio(0.9);
    run_samples(3000);
    set_ratio(8.0);
    quiesce();
  endtask

  // Main

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rand_r8";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    model = bz_fm_new(Ring);
    marker = bz_fm_new(Ring);

    cfg = '0;
    cfg.timer_period = 32'd75000;
    cmd = '0;
    // a falling edge on both reset pins, whatever their random start value
    rst_n_raw = 1'b1;
    sample_rst_n_raw = 1'b1;
    #1;
    rst_n_raw = 1'b0;
    sample_rst_n_raw = 1'b0;
    sample_valid = 1'b0;
    epoch_in = 1'b0;
    rd_en = 1'b0;
    release_en = 1'b0;
    sample_cycles(4);
    core_cycles(4);
    sample_rst_n_raw = 1'b1;
    sample_cycles(10);
    rst_n_raw = 1'b1;
    sample_cycles(4);
    core_cycles(20);
    while (!status.fifo_open) core_cycles(1);
    apply_cfg_to_model();

    case (test_name)
      "rand_r8": test_random(8.0, 6, 1500);
      "rand_r9p7": test_random(9.7, 6, 1500);
      "rand_r20": test_random(20.0, 4, 1200);
      "rand_fast": test_random(0.8, 6, 2500);
      "stall": test_stall();
      "gaps": test_gaps();
      "processing": test_processing();
      "timer": test_timer();
      "reset_sample_short": test_sample_reset(1);
      "reset_sample_long": test_sample_reset(60);
      "reset_core": test_core_reset();
      "timer_core_reset": test_timer_core_reset();
      "send_core_reset": test_send_core_reset();
      "timer_stop_send": test_timer_stop_send();
      "timer_short_reset": test_timer_short_reset();
      "ring_full": test_ring_full();
      default: $fatal(1, "ERROR: unknown test %s", test_name);
    endcase

    // Beats after a break: the first one, one per reset, and some after gaps
    case (test_name)
      "gaps": flagged_needed = 3;
      "reset_sample_short", "reset_sample_long": flagged_needed = 5;
      "reset_core": flagged_needed = 4;
      "timer_core_reset": flagged_needed = 2;
      "send_core_reset": flagged_needed = 54;
      "timer_short_reset": flagged_needed = 1 + short_resets;
      default: flagged_needed = 1;
    endcase
    $display("beats after a break %0d, the test needs %0d", flagged_beats, flagged_needed);
    if (flagged_beats < flagged_needed) fail("too few beats after a break matched the model");

    if (blocks_read == 0) fail("no block was read from the ring");
    if (timer_on && epoch_rises == 0) fail("the timer ran but epoch_o never rose");

    $display("latency sample to beat: min %0.1f ns, max %0.1f ns, mean %0.1f ns (%0d samples)",
             sample_latency_min / 1000.0, sample_latency_max / 1000.0,
             sample_latency_count ? sample_latency_sum / sample_latency_count / 1000.0 : 0.0,
             sample_latency_count);
    $display(
        "latency last beat to descriptor: sample input %0d to %0d cycles, block buffer %0d to %0d cycles",
        desc_latency_min, desc_latency_max, bb_desc_latency_min, bb_desc_latency_max);
    $display("epochs from the timer: %0d, two-cycle strobes %0d", epoch_rises, double_epochs);
    $display("gaps %0d, with an epoch %0d, epoch on the last dropped sample %0d, lost blocks %0d",
             gaps_fed, gap_epochs, gap_epochs_open, bb_status.lost_blocks);

    if (errors != 0) $fatal(1, "ERROR: %0d mismatches", errors);
    $display("TEST PASSED front %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule

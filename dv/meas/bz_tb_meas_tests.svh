// Rounds and tests of tb_meas, included in the testbench module

localparam int unsigned JobStart = 4;
localparam int unsigned CaptureDelay = 8;
localparam int unsigned RoundEndCycle = JobStart + SlotCycles * SlotsPerRound + 20;
localparam int unsigned RoundSpacing = 512;
localparam int unsigned RoundContexts = 4;

typedef struct {
  bit              epoch;
  bit              lost;
  bit              sync;
  bit              coasted;
  longint unsigned block;
  longint unsigned epoch_index;
  int unsigned     record_number;
  longint unsigned desc_cycle;
  int unsigned     drain_cycle;
  longint unsigned drain_at;
  capture_t        captures[NumChans];
  bit              dumps[NumChans];
  longint unsigned dump_index[NumChans];
  int unsigned     update_cycle[NumChans];
} round_t;

round_t          rounds[RoundContexts];
int unsigned     round_count;
longint unsigned next_block;
bit              last_had_epoch;

// Drain delay after the round end; above the spacing the next round's updates
// arrive before this round's drain
int unsigned     drain_delay_min = 120;
int unsigned     drain_delay_max = 120;
int unsigned     lost_toggle_percent = 0;
int unsigned     close_toggle_percent = 0;

// TIME_LOST is held for some cycles around every drain, where records close
function automatic void toggle_time_lost();
  foreach (rounds[k])
    if (rounds[k].drain_at + 16 > cycle && rounds[k].drain_at < cycle + 16) return;
  time_lost = !time_lost;
endfunction

// Random channel starts and stops between rounds
function automatic void churn_channels(int unsigned percent);
  for (int unsigned c = 0; c < NumChans; c++) begin
    if (chance(percent)) begin
      chan_active[c] = !chan_active[c];
      if (chan_active[c]) chan_generation[c] = chan_generation[c] + 1;
    end
  end
endfunction

function automatic bz_slot_job_t make_job(int unsigned channel, longint unsigned block,
                                          bit coasted, bit epoch, int unsigned offset);
  bz_slot_job_t j;
  j = {$bits(bz_slot_job_t) / 32 + 1{rand32()}};
  j.mode = !chan_active[channel] ? SLOT_IDLE : coasted ? SLOT_COAST : SLOT_TRACK;
  j.channel = channel;
  j.block = block;
  j.start = 1'b0;
  j.stop = 1'b0;
  j.epoch = epoch;
  j.epoch_offset = offset;
  j.ctx.active = chan_active[channel];
  j.ctx.generation = chan_generation[channel];
  return j;
endfunction

// Drain pulses, one per request, from one process because round tails overlap
int unsigned drain_pending;

always @(posedge clk) begin
  drain <= drain_pending > 0;
  if (drain_pending > 0) drain_pending--;
end

// TIME_LOST flips for exactly the cycle that carries the drain, so the record
// that closes there must hold the flipped value while its beats go out
int unsigned close_toggles;
int unsigned close_toggle_records;
bit          flip_back;

always @(negedge clk) begin
  if (flip_back) begin
    time_lost = !time_lost;
    flip_back = 1'b0;
  end else if (drain && close_toggles > 0) begin
    time_lost = !time_lost;
    flip_back = 1'b1;
    close_toggles--;
  end
end

// Loop updates of the round's dumps and the drain, which may overlap the next round
task automatic round_tail(int unsigned index);
  int unsigned drain_cycle = rounds[index].drain_cycle;
  for (int unsigned t = 1; t <= drain_cycle; t++) begin
    @(posedge clk);
    for (int unsigned c = 0; c < NumChans; c++) begin
      if (rounds[index].dumps[c] && t == rounds[index].update_cycle[c]) begin
        set_status(c, rounds[index].dump_index[c]);
        if (rounds[index].epoch && rounds[index].dump_index[c] <= rounds[index].epoch_index)
          late_updates_in++;
      end
    end
    if (t == drain_cycle) begin
      bit flip_at_close = chance(close_toggle_percent);
      drain_pending++;
      if (flip_at_close) close_toggles++;
      if (rounds[index].epoch && !rounds[index].lost) begin
        record_t record;
        record = build_record(rounds[index].epoch_index, rounds[index].record_number,
                              rounds[index].sync, rounds[index].coasted, rounds[index].captures);
        record.desc_cycle = rounds[index].desc_cycle;
        record.block = rounds[index].block;
        if (flip_at_close) begin
          record.beats[1][42] = !time_lost;
          close_toggle_records++;
        end
        expected.push_back(record);
      end
    end
  end
endtask

// One round for one block: descriptor, twelve slot jobs, captures at the epoch and
// the round end. Its loop updates and drain run on in round_tail.
task automatic run_round(bit epoch, bit sync, bit coasted);
  int unsigned index = round_count % RoundContexts;
  longint unsigned block = next_block;
  int unsigned offset = dr5_layout ? 40 : urange(0, BlockSamples - 1);
  int unsigned drain_cycle = RoundEndCycle + urange(drain_delay_min, drain_delay_max);
  int unsigned toggle_cycle = urange(JobStart, RoundEndCycle);
  bit stopped_at_epoch[NumChans];

  round_count++;
  rounds[index].epoch = epoch;
  rounds[index].lost = 1'b0;
  rounds[index].sync = epoch && sync;
  rounds[index].coasted = 1'b0;
  for (int unsigned c = 0; c < NumChans; c++) if (chan_active[c]) rounds[index].coasted = coasted;
  rounds[index].block = block;
  rounds[index].epoch_index = block * BlockSamples + offset;
  rounds[index].drain_cycle = drain_cycle;
  foreach (rounds[index].captures[c]) rounds[index].captures[c].valid = 1'b0;

  // dumps of this block, each with its loop update after the channel's slot
  for (int unsigned c = 0; c < NumChans; c++) begin
    int unsigned slot = c % SlotsPerRound;
    int unsigned earliest = JobStart + SlotCycles * slot + 40;
    rounds[index].dumps[c] = chan_active[c] && chance(dump_percent);
    rounds[index].dump_index[c] = block * BlockSamples + urange(1, BlockSamples - 1);
    // Slots 0 and 11 dump at offset 10, before the epoch at 40, slots 5 and 6 on
    // the epoch sample and just after it, and the rest at 50 or not at all.
    if (dr5_layout) begin
      rounds[index].dumps[c] = chan_active[c] &&
          (slot == 0 || slot == SlotsPerRound - 1 || slot == 5 || slot == 6 || chance(50));
      rounds[index].dump_index[c] = block * BlockSamples +
          (slot == 0 || slot == SlotsPerRound - 1 ? 10 : slot == 5 ? 40 : slot == 6 ? 41 : 50);
    end
    rounds[index].update_cycle[c] = earliest + urange(0, drain_cycle - 10 - earliest);
    stopped_at_epoch[c] = chance(5);
  end

  // a sync moves the offset at the epoch, before the block's descriptor
  if (epoch && sync) begin
    time_base.prev_offset  = time_base.offset;
    time_base.offset       = rand64();
    time_base.switch_index = rounds[index].epoch_index;
  end
  if (chance(3)) toggle_time_lost();

  @(posedge clk);
  desc_valid <= 1'b1;
  desc <= '{block: block, count: 1, slot_valid: 1'b1, slot: 3'(block), erased: 1'b0,
            lost: 1'b0, epoch: epoch, epoch_offset: offset, sync: epoch && sync, time_lost: 1'b0};
  rounds[index].drain_at = cycle + drain_cycle;
  if (epoch) begin
    rounds[index].record_number = formed;
    formed++;
    rounds[index].desc_cycle = cycle;
  end
  fork
    round_tail(index);
  join_none

  for (int unsigned t = 1; t < RoundSpacing; t++) begin
    @(posedge clk);
    desc_valid <= 1'b0;
    job_valid <= 1'b0;
    round_end <= 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) latch_valid[s] <= 1'b0;

    // the record buffer is taken at the first job, and an epoch that finds it taken is lost
    if (epoch && t == JobStart) begin
      if (buffer_busy) begin
        rounds[index].lost = 1'b1;
        lost_count++;
      end else begin
        buffer_busy = 1'b1;
      end
    end

    if (t >= JobStart && t < JobStart + SlotCycles * SlotsPerRound &&
        (t - JobStart) % SlotCycles == 0) begin
      int unsigned slot = (t - JobStart) / SlotCycles;
      job_valid <= 1'b1;
      for (int unsigned s = 0; s < NumSlices; s++)
        job[s] <= make_job(s * SlotsPerRound + slot, block, coasted, epoch, offset);
    end

    if (epoch && t >= JobStart + CaptureDelay &&
        t < JobStart + CaptureDelay + SlotCycles * SlotsPerRound &&
        (t - JobStart - CaptureDelay) % SlotCycles == 0) begin
      int unsigned slot = (t - JobStart - CaptureDelay) / SlotCycles;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        int unsigned c = s * SlotsPerRound + slot;
        if (chan_active[c]) begin
          bz_latch_t l;
          l = {$bits(bz_latch_t) / 32 + 1{rand32()}};
          l.nco.phase = rand32();
          l.nco.rate = rand32();
          l.nco.cycles = rand32();
          l.nco.period = rand32();
          l.nco.fraction = {rand32(), rand32()};
          l.nco.code_rate = {rand32(), rand32()};
          l.channel = c;
          l.generation = chan_generation[c];
          l.active = !stopped_at_epoch[c];
          l.block = block;
          l.offset = offset;
          latch_valid[s] <= 1'b1;
          latch[s] <= l;
          rounds[index].captures[c] = '{valid: 1'b1, latch: l};
        end
      end
    end

    // TIME_LOST may change between the epoch and the close
    if (t == toggle_cycle && chance(lost_toggle_percent)) toggle_time_lost();
    if (t == RoundEndCycle) round_end <= 1'b1;
  end
  next_block++;
  last_had_epoch = epoch;
endtask

task automatic run_rounds(int unsigned rounds);
  for (int unsigned r = 0; r < rounds; r++) begin
    bit epoch = !last_had_epoch && chance(epoch_percent);
    churn_channels(4);
    run_round(epoch, chance(sync_percent), chance(coast_percent));
  end
endtask

task automatic wait_records();
  int unsigned waited = 0;
  repeat (RoundSpacing) @(posedge clk);
  while (expected.size() > 0 && waited < 20_000) begin
    @(posedge clk);
    waited++;
  end
  if (expected.size() > 0) fail($sformatf("%0d records never left", expected.size()));
  repeat (20) @(posedge clk);
  if (beats_seen != 0) fail($sformatf("%0d beats of an extra record", beats_seen));
endtask

task automatic check_count();
  logic [31:0] data;
  logic slverr;
  u_apb.read(32'h604, data, slverr);
  if (slverr !== 1'b0 || data !== lost_count)
    fail($sformatf("MEAS_LOST reads 0x%08h (PSLVERR %b), %0d epochs lost", data, slverr,
                   lost_count));
  u_apb.read(32'h600, data, slverr);
  if (slverr !== 1'b0 || data !== formed - lost_count)
    fail($sformatf("MEAS_RECORDS reads 0x%08h (PSLVERR %b), %0d records closed", data, slverr,
                   formed - lost_count));
endtask

task automatic setup_channels(int unsigned active_percent);
  for (int unsigned c = 0; c < NumChans; c++) begin
    chan_active[c] = chance(active_percent);
    chan_generation[c] = rand32();
  end
  next_block = rand64() >> 12;
  last_had_epoch = 1'b0;
endtask

task automatic test_regs();
  logic [31:0] data;
  logic slverr;
  check_count();
  u_apb.read(32'h604, data, slverr);
  if (slverr !== 1'b0 || data !== 0)
    fail($sformatf("MEAS_LOST reads 0x%08h (PSLVERR %b) after reset", data, slverr));
  u_apb.write(32'h604, 32'h1, 4'hF, slverr);
  if (slverr !== 1'b1) fail("write to MEAS_LOST: no PSLVERR");
  for (logic [31:0] addr = 32'h608; addr < 32'h700; addr += 4) begin
    u_apb.read(addr, data, slverr);
    if (slverr !== 1'b1 || data !== 0)
      fail($sformatf("read 0x%03h: 0x%08h PSLVERR %b, expected 0 with PSLVERR", addr, data,
                     slverr));
    u_apb.write(addr, rand32(), 4'hF, slverr);
    if (slverr !== 1'b1) fail($sformatf("write 0x%03h: no PSLVERR", addr));
  end
  u_apb.write(32'h600, 32'h1234, 4'hF, slverr);
  if (slverr !== 1'b1) fail("write to MEAS_RECORDS: no PSLVERR");
  setup_channels(80);
  epoch_percent = 60;
  run_rounds(12);
  wait_records();
  check_count();
  u_apb.read(32'h602, data, slverr);
  if (data !== formed - lost_count) fail("MEAS_RECORDS read with paddr[1:0] set");
endtask

task automatic run_test();
  case (test_name)
    "regs": test_regs();
    "basic": begin
      setup_channels(80);
      coast_percent = 0;
      sync_percent = 0;
      run_rounds(40);
    end
    "backpressure": begin
      setup_channels(70);
      ready_percent = 25;
      epoch_percent = 50;
      run_rounds(40);
    end
    "dr5": begin
      setup_channels(90);
      dr5_layout = 1'b1;
      epoch_percent = 100;
      run_rounds(30);
    end
    "coast_sync": begin
      setup_channels(60);
      coast_percent = 50;
      sync_percent = 50;
      epoch_percent = 70;
      run_rounds(40);
    end
    "overlap": begin
      setup_channels(80);
      drain_delay_min = 100;
      drain_delay_max = 300;
      lost_toggle_percent = 30;
      epoch_percent = 60;
      sync_percent = 20;
      run_rounds(50);
    end
    // A record held by the DMA keeps the buffer, so the next epoch is lost
    "lost": begin
      setup_channels(80);
      check_latency = 1'b0;
      repeat (3) begin
        ready_percent = 0;
        run_round(1'b1, 1'b0, 1'b0);
        run_round(1'b0, 1'b0, 1'b0);
        run_round(1'b1, chance(50), 1'b0);
        run_round(1'b0, 1'b0, 1'b0);
        ready_percent = 100;
        repeat (2) run_round(1'b0, 1'b0, 1'b0);
      end
      if (lost_count != 3) fail($sformatf("%0d epochs lost by the model, 3 planned", lost_count));
    end
    "lost_at_close": begin
      setup_channels(80);
      epoch_percent = 60;
      close_toggle_percent = 50;
      run_rounds(40);
      wait_records();
      if (close_toggle_records < 4)
        fail($sformatf("TIME_LOST changed at only %0d record closes", close_toggle_records));
      if (close_toggles != 0)
        fail($sformatf("%0d TIME_LOST changes never met a drain", close_toggles));
    end
    "random": begin
      setup_channels(urange(20, 100));
      ready_percent = urange(40, 100);
      epoch_percent = 40;
      coast_percent = 20;
      sync_percent = 20;
      run_rounds(60);
    end
    default: fail($sformatf("unknown test %s", test_name));
  endcase
  wait_records();
  check_count();
endtask

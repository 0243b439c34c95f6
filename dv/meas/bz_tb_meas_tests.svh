// Rounds and tests of tb_meas, included in the testbench module

localparam int unsigned JobStart = 4;
localparam int unsigned CaptureDelay = 8;
localparam int unsigned RoundEndCycle = JobStart + SlotCycles * SlotsPerRound + 20;
localparam int unsigned DrainCycle = RoundEndCycle + 120;
localparam int unsigned RoundLength = DrainCycle + 40;

longint unsigned next_block;
bit              last_had_epoch;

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

// One round for one block: descriptor, twelve slot jobs, captures at the epoch,
// loop updates of the block's dumps, round end and drain.
task automatic run_round(bit epoch, bit sync, bit coasted);
  longint unsigned block = next_block;
  int unsigned offset = urange(0, BlockSamples - 1);
  longint unsigned epoch_index;
  capture_t captures[NumChans];
  longint unsigned update_cycle[NumChans];
  longint unsigned dump_index[NumChans];
  bit dumps[NumChans];
  int unsigned record_number;
  longint unsigned desc_cycle;
  bit stopped_at_epoch[NumChans];

  if (dr5_layout) offset = 40;
  epoch_index = block * BlockSamples + offset;
  foreach (captures[c]) captures[c].valid = 1'b0;

  // dumps of this block, each with its loop update some time after the channel's slot
  for (int unsigned c = 0; c < NumChans; c++) begin
    int unsigned slot = c % SlotsPerRound;
    dumps[c] = chan_active[c] && chance(dump_percent);
    dump_index[c] = block * BlockSamples + urange(1, BlockSamples - 1);
    if (dr5_layout) begin
      dumps[c] = chan_active[c] && (slot == 0 || slot == SlotsPerRound - 1 || chance(50));
      dump_index[c] = block * BlockSamples + (slot == 0 || slot == SlotsPerRound - 1 ? 10 : 50);
    end
    update_cycle[c] = JobStart + SlotCycles * slot + 40 + urange(0, DrainCycle - 50 -
                                                                  (JobStart + SlotCycles * slot + 40));
    stopped_at_epoch[c] = chance(5);
  end

  // a sync moves the offset at the epoch, before the block's descriptor
  if (epoch && sync) begin
    time_base.prev_offset  = time_base.offset;
    time_base.offset       = rand64();
    time_base.switch_index = epoch_index;
  end
  if (chance(3)) time_lost = !time_lost;

  @(posedge clk);
  desc_valid <= 1'b1;
  desc <= '{block: block, count: 1, slot_valid: 1'b1, slot: 3'(block), erased: 1'b0,
            lost: 1'b0, epoch: epoch, epoch_offset: offset, sync: epoch && sync, time_lost: 1'b0};
  if (epoch) begin
    record_number = formed;
    formed++;
    desc_cycle = cycle;
  end

  for (int unsigned t = 0; t < RoundLength; t++) begin
    @(posedge clk);
    desc_valid <= 1'b0;
    job_valid <= 1'b0;
    round_end <= 1'b0;
    drain <= 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) latch_valid[s] <= 1'b0;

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
          captures[c] = '{valid: 1'b1, latch: l};
        end
      end
    end

    for (int unsigned c = 0; c < NumChans; c++) begin
      if (dumps[c] && t == update_cycle[c]) begin
        set_status(c, dump_index[c]);
        if (epoch && dump_index[c] <= epoch_index) late_updates_in++;
      end
    end

    if (t == RoundEndCycle) round_end <= 1'b1;
    if (t == DrainCycle) begin
      drain <= 1'b1;
      if (epoch) begin
        record_t record;
        record = build_record(epoch_index, record_number, epoch && sync, coasted, captures);
        record.desc_cycle = desc_cycle;
        record.block = block;
        expected.push_back(record);
      end
    end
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
  u_apb.read(32'h600, data, slverr);
  if (slverr !== 1'b0 || data !== formed)
    fail($sformatf("MEAS_RECORDS reads 0x%08h (PSLVERR %b), %0d records formed", data, slverr,
                   formed));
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
  for (logic [31:0] addr = 32'h604; addr < 32'h700; addr += 4) begin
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
  if (data !== formed) fail("MEAS_RECORDS read with paddr[1:0] set");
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
    "random": begin
      setup_channels(urange(20, 100));
      ready_percent = urange(20, 100);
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

// Tests of tb_dma, included in the testbench module

// Ring bases far apart, so the rings never overlap at any size
function automatic void pick_bases(output longint unsigned base[NumRings]);
  longint unsigned high = rand64() & 64'hFFFF_FE00_0000_0000;
  base[0] = high | (64'(rand32()) & 64'h0FFF_FFF0);
  base[1] = base[0] ^ 64'h0000_0080_0000_0000;
  base[2] = base[0] ^ 64'h0000_0100_0000_0000;
endfunction

function automatic int unsigned pick_channel();
  int unsigned channel = urange(0, NumChans - 1);
  if (chance(80)) repeat (4) if (!chan_enable[channel]) channel = urange(0, NumChans - 1);
  return channel;
endfunction

task automatic start_rings(longint unsigned base[NumRings], int unsigned size[NumRings]);
  for (int unsigned r = 0; r < NumRings; r++) begin
    configure_ring(r, base[r], size[r]);
    enable_ring(r);
  end
endtask

// One record at a time, each resolved before the next, so every fate is known
task automatic settle_dump(bz_dump_t d);
  fate_e fate = chan_enable[d.channel] ? settled_fate(DumpRing) : FateAny;
  int unsigned written_before = written_count[DumpRing];
  int unsigned drops_before = drop_pulses;
  int unsigned waited = 0;
  send_dump(d, fate);
  while (waited < 4000) begin
    @(posedge clk);
    waited++;
    if (fate == FateWrite && written_count[DumpRing] != written_before) break;
    if (fate == FateDrop && drop_pulses != drops_before) break;
    if (fate == FateAny && waited > 200) break;
  end
  if (fate == FateWrite && written_count[DumpRing] == written_before)
    fail($sformatf("dump record for channel %0d not written within %0d cycles", d.channel,
                   waited));
  if (fate == FateDrop && drop_pulses == drops_before)
    fail($sformatf("no RECORD_DROPPED for a dump record that found ring 0 %s",
                   !ring_enabled[DumpRing] ? "disabled" :
                   ring_stopped[DumpRing] ? "stopped" : "full"));
  if (fate == FateAny && drop_pulses != drops_before)
    fail($sformatf("RECORD_DROPPED for a dump of disabled channel %0d", d.channel));
  repeat (PulseLatency) @(posedge clk);
  if (drop_pulses > drops_before + (fate == FateDrop))
    fail("more than one RECORD_DROPPED for one record");
endtask

task automatic settle_symbol(bz_symbol_t y);
  fate_e fate = settled_fate(SymbolRing);
  int unsigned written_before = written_count[SymbolRing];
  int unsigned drops_before = drop_pulses;
  int unsigned waited = 0;
  send_symbol(y, fate);
  while (waited < 4000) begin
    @(posedge clk);
    waited++;
    if (fate == FateWrite && written_count[SymbolRing] != written_before) break;
    if (fate == FateDrop && drop_pulses != drops_before) break;
  end
  if (fate == FateWrite && written_count[SymbolRing] == written_before)
    fail($sformatf("symbol record for channel %0d not written within %0d cycles", y.channel,
                   waited));
  if (fate == FateDrop && drop_pulses == drops_before)
    fail($sformatf("no RECORD_DROPPED for a symbol record that found ring 2 %s",
                   !ring_enabled[SymbolRing] ? "disabled" :
                   ring_stopped[SymbolRing] ? "stopped" : "full"));
  repeat (PulseLatency) @(posedge clk);
  if (drop_pulses > drops_before + (fate == FateDrop))
    fail("more than one RECORD_DROPPED for one record");
endtask

task automatic settle_meas(int unsigned gap_percent);
  fate_e fate = settled_fate(MeasRing);
  int unsigned written_before = written_count[MeasRing];
  int unsigned drops_before = drop_pulses;
  int unsigned waited = 0;
  send_meas(gap_percent, fate);
  while (waited < 6000) begin
    @(posedge clk);
    waited++;
    if (fate == FateWrite && written_count[MeasRing] != written_before) break;
    if (fate == FateDrop && drop_pulses != drops_before) break;
  end
  if (fate == FateWrite && written_count[MeasRing] == written_before)
    fail($sformatf("measurement record not written within %0d cycles of its last beat", waited));
  if (fate == FateDrop && drop_pulses == drops_before)
    fail($sformatf("no RECORD_DROPPED for a measurement record that found ring 1 %s",
                   !ring_enabled[MeasRing] ? "disabled" :
                   ring_stopped[MeasRing] ? "stopped" : "full"));
  repeat (PulseLatency) @(posedge clk);
  if (drop_pulses > drops_before + (fate == FateDrop))
    fail("more than one RECORD_DROPPED for one record");
endtask

task automatic maybe_sync();
  if (time_base.switch_index + 70_000 < sample_now) time_sync();
endtask

// Every burst addressed so far has its response
task automatic wait_bursts_done();
  int unsigned issued;
  int unsigned waited = 0;
  repeat (10) @(posedge clk);
  issued = u_mem.aw_count;
  while (u_mem.b_count < issued && waited < 50_000) begin
    @(posedge clk);
    waited++;
  end
  if (u_mem.b_count < issued) fail("bursts still without a response after 50,000 cycles");
  repeat (2) @(posedge clk);
endtask

// Start a new count of drops, as after a test phase
task automatic restart_accounting();
  int unsigned drops[NumRings];
  read_drops(drops);
  for (int unsigned r = 0; r < NumRings; r++) begin
    drops_at_start[r] = drops[r];
    unwritten[r] = 0;
    unsure[r] = 0;
  end
  drop_pulses = 0;
endtask

// Random traffic on every ring, with the host freeing slots and optional chaos
int unsigned dumps_left;
int unsigned meas_left;
int unsigned symbols_left;

function automatic bit traffic_left();
  return dumps_left > 0 || meas_left > 0 || symbols_left > 0;
endfunction

task automatic run_traffic(int unsigned dumps, int unsigned meas, int unsigned dump_gap_max,
                           int unsigned meas_gap_percent, int unsigned meas_space_max,
                           int unsigned host_wait_max, bit host, bit chaos,
                           int unsigned symbols = 0, int unsigned symbol_gap_max = 40);
  dumps_left = dumps;
  meas_left  = meas;
  symbols_left = symbols;
  fork
    begin
      while (dumps_left > 0 && !abort) begin
        send_dump(random_dump(pick_channel()));
        repeat (urange(0, dump_gap_max - 8)) @(posedge clk);
        dumps_left--;
      end
      dumps_left = 0;
    end
    begin
      while (symbols_left > 0 && !abort) begin
        send_symbol(random_symbol());
        repeat (urange(0, symbol_gap_max - 8)) @(posedge clk);
        symbols_left--;
      end
      symbols_left = 0;
    end
    begin
      while (meas_left > 0 && !abort) begin
        repeat (urange(0, meas_space_max)) @(posedge clk);
        send_meas(meas_gap_percent);
        meas_left--;
      end
      meas_left = 0;
    end
    begin
      while (traffic_left() && !abort) begin
        @(posedge clk);
        if (chance(2)) maybe_sync();
      end
    end
    begin
      while (traffic_left() && host && !abort) begin
        repeat (urange(1, host_wait_max)) @(posedge clk);
        for (int unsigned r = 0; r < NumRings; r++) host_consume(r, chance(50));
        if (chaos && chance(4)) begin
          case (urange(0, 2))
            0: set_chan_enable({rand32(), rand32()} | (chance(50) ? 48'hFFFF_FFFF_FFFF : 48'h0));
            1: begin
              int unsigned r = urange(0, NumRings - 1);
              disable_ring(r);
              repeat (urange(0, 300)) @(posedge clk);
              wait_bursts_done();
              enable_ring(r);
            end
            default: begin
              int unsigned r = urange(0, NumRings - 1);
              if (ring_enabled[r] && u_mem.pending_errors() == 0) begin
                u_mem.inject_error_in(ring_base[r], ring_base[r] +
                                      ring_size[r] * record_bytes(r),
                                      chance(50) ? RespSlvErr : RespDecErr);
              end
            end
          endcase
        end
        // restart a stopped ring some time later
        for (int unsigned r = 0; r < NumRings; r++) begin
          if (ring_stopped[r] && chance(20)) begin
            disable_ring(r);
            wait_bursts_done();
            enable_ring(r);
          end
        end
      end
    end
  join

  // drain, freeing every slot so that waiting records can go
  if (!abort) begin
    repeat (20) begin
      repeat (100) @(posedge clk);
      for (int unsigned r = 0; r < NumRings; r++) host_consume(r, 1'b1);
    end
    wait_quiet();
    for (int unsigned r = 0; r < NumRings; r++) host_consume(r, 1'b1);
  end
endtask

task automatic open_rings(int unsigned size_low, int unsigned size_high);
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  for (int unsigned r = 0; r < NumRings; r++) size[r] = urange(size_low, size_high);
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
endtask

// Registers: reset values, widths, strobes and PSLVERR cases
task automatic test_regs();
  logic [31:0] data;
  reg_expect(RegChanEnLo, 0, "DUMP_CHAN_EN_LO after reset");
  reg_expect(RegChanEnHi, 0, "DUMP_CHAN_EN_HI after reset");
  // every register resets to 0 but RING_SIZE, which resets to 2, and
  // RING_STATUS, whose DRAINED bit reads 1
  for (int unsigned r = 0; r < NumRings; r++)
    for (logic [31:0] offset = RegRingBaseLo; offset <= RegRingDrops; offset += 4)
      reg_expect(ring_reg(r, offset), offset == RegRingSize ? 2 : offset == RegRingStatus ? 4 : 0,
                 $sformatf("ring %0d register 0x%03h after reset", r, ring_reg(r, offset)));

  // unmapped words
  for (logic [31:0] addr = 32'h708; addr < 32'h800; addr += 4) begin
    if (addr >= 32'h720 && addr < 32'h780) continue;
    reg_read(addr, data, 1'b1);
    reg_write(addr, rand32(), 1'b1);
  end

  // read-only registers refuse writes
  for (int unsigned r = 0; r < NumRings; r++) begin
    reg_write(ring_reg(r, RegRingWrPtr), 32'h1, 1'b1);
    reg_write(ring_reg(r, RegRingStatus), 32'h3, 1'b1);
    reg_write(ring_reg(r, RegRingDrops), 32'h5, 1'b1);
    reg_expect(ring_reg(r, RegRingWrPtr), 0, "WR_PTR after a refused write");
    reg_expect(ring_reg(r, RegRingStatus), 4, "STATUS after a refused write");
    reg_expect(ring_reg(r, RegRingDrops), 0, "DROPS after a refused write");
  end

  // widths
  reg_write(RegChanEnLo, 32'hFFFF_FFFF);
  reg_expect(RegChanEnLo, 32'hFFFF_FFFF, "DUMP_CHAN_EN_LO");
  reg_write(RegChanEnHi, 32'hFFFF_FFFF);
  reg_expect(RegChanEnHi, 32'h0000_FFFF, "DUMP_CHAN_EN_HI");
  for (int unsigned r = 0; r < NumRings; r++) begin
    reg_write(ring_reg(r, RegRingBaseLo), 32'hFFFF_FFFF);
    reg_expect(ring_reg(r, RegRingBaseLo), 32'hFFFF_FFF0, "RING_BASE_LO");
    reg_write(ring_reg(r, RegRingBaseHi), 32'hFFFF_FFFF);
    reg_expect(ring_reg(r, RegRingBaseHi), 32'hFFFF_FFFF, "RING_BASE_HI");
    reg_write(ring_reg(r, RegRingSize), 32'hFFFF_FFFF);
    reg_expect(ring_reg(r, RegRingSize), 32'h0000_FFFF, "RING_SIZE");
    reg_write(ring_reg(r, RegRingCtrl), 32'hFFFF_FFFE);
    reg_expect(ring_reg(r, RegRingCtrl), 32'h0, "RING_CTRL");
    reg_write(ring_reg(r, RegRingRdPtr), 32'h0000_FFFE);
    reg_expect(ring_reg(r, RegRingRdPtr), 32'h0000_FFFE, "RING_RD_PTR");
  end

  // byte strobes
  reg_write(RegChanEnLo, 32'h1234_5678);
  reg_write(RegChanEnLo, 32'hAABB_CCDD, 1'b0, 4'b0101);
  reg_expect(RegChanEnLo, 32'h12BB_56DD, "DUMP_CHAN_EN_LO after a strobed write");
  reg_write(ring_reg(1, RegRingBaseHi), 32'h0);
  reg_write(ring_reg(1, RegRingBaseHi), 32'hA5A5_A5A5, 1'b0, 4'b1000);
  reg_expect(ring_reg(1, RegRingBaseHi), 32'hA500_0000, "RING_BASE_HI after a strobed write");
  reg_write(ring_reg(0, RegRingBaseLo), 32'h0);
  reg_write(ring_reg(0, RegRingBaseLo), 32'h1234_567F, 1'b0, 4'b0001);
  reg_expect(ring_reg(0, RegRingBaseLo), 32'h0000_0070, "RING_BASE_LO after a strobed write");

  // RING_SIZE below 2 after the strobes
  reg_write(ring_reg(0, RegRingSize), 32'h0000_0000, 1'b0, 4'b0010);
  reg_expect(ring_reg(0, RegRingSize), 32'h0000_00FF, "RING_SIZE after clearing byte 1");
  reg_write(ring_reg(0, RegRingSize), 32'h0000_0105, 1'b0, 4'b0001);
  reg_expect(ring_reg(0, RegRingSize), 32'h0000_0005, "RING_SIZE after writing byte 0 only");
  reg_write(ring_reg(0, RegRingSize), 32'h0000_0100, 1'b1, 4'b0001);
  reg_write(ring_reg(0, RegRingSize), 32'h0000_00FF);
  reg_write(ring_reg(0, RegRingSize), 32'h0000_0001, 1'b1);
  reg_write(ring_reg(0, RegRingSize), 32'h0000_0000, 1'b1);
  reg_write(ring_reg(0, RegRingSize), 32'h0001_0001, 1'b1);
  reg_expect(ring_reg(0, RegRingSize), 32'h0000_00FF, "RING_SIZE after refused writes");
  reg_write(ring_reg(0, RegRingSize), 32'h0000_0100);
  reg_write(ring_reg(0, RegRingSize), 32'h0000_0000, 1'b1, 4'b0010);
  reg_expect(ring_reg(0, RegRingSize), 32'h0000_0100, "RING_SIZE after a strobed write to 0");
  reg_write(ring_reg(1, RegRingSize), 32'h2);
  reg_expect(ring_reg(1, RegRingSize), 32'h2, "RING_SIZE of 2");

  // RD_PTR at or above SIZE
  for (int unsigned r = 0; r < NumRings; r++) begin
    reg_write(ring_reg(r, RegRingSize), 32'd10);
    reg_write(ring_reg(r, RegRingRdPtr), 32'd9);
    reg_write(ring_reg(r, RegRingRdPtr), 32'd10, 1'b1);
    reg_write(ring_reg(r, RegRingRdPtr), 32'hFFFF, 1'b1);
    reg_expect(ring_reg(r, RegRingRdPtr), 32'd9, "RD_PTR after refused writes");
  end

  // BASE and SIZE are fixed while the ring is enabled
  for (int unsigned r = 0; r < NumRings; r++) begin
    reg_write(ring_reg(r, RegRingBaseLo), 32'h0001_0000);
    reg_write(ring_reg(r, RegRingBaseHi), 32'h0000_0002 + r);
    reg_write(ring_reg(r, RegRingCtrl), 32'h1);
    reg_expect(ring_reg(r, RegRingCtrl), 32'h1, "RING_CTRL enabled");
    reg_expect(ring_reg(r, RegRingRdPtr), 0, "RD_PTR after enabling");
    reg_expect(ring_reg(r, RegRingWrPtr), 0, "WR_PTR after enabling");
    reg_expect(ring_reg(r, RegRingStatus), 0, "STATUS after enabling");
    reg_write(ring_reg(r, RegRingBaseLo), 32'h0002_0000, 1'b1);
    reg_write(ring_reg(r, RegRingBaseHi), 32'h0000_0007, 1'b1);
    reg_write(ring_reg(r, RegRingSize), 32'd20, 1'b1);
    reg_expect(ring_reg(r, RegRingBaseLo), 32'h0001_0000, "RING_BASE_LO while enabled");
    reg_expect(ring_reg(r, RegRingBaseHi), 32'h0000_0002 + r, "RING_BASE_HI while enabled");
    reg_expect(ring_reg(r, RegRingSize), 32'd10, "RING_SIZE while enabled");
    reg_write(ring_reg(r, RegRingRdPtr), 32'd3);
    reg_expect(ring_reg(r, RegRingRdPtr), 32'd3, "RD_PTR while enabled");
    reg_write(ring_reg(r, RegRingCtrl), 32'h0);
    reg_expect(ring_reg(r, RegRingCtrl), 32'h0, "RING_CTRL disabled");
    reg_write(ring_reg(r, RegRingSize), 32'd20);
    reg_expect(ring_reg(r, RegRingSize), 32'd20, "RING_SIZE after disabling");
  end

  // paddr[1:0] is ignored
  reg_write(RegChanEnLo, 32'hCAFE_F00D);
  reg_expect(RegChanEnLo | 32'h3, 32'hCAFE_F00D, "DUMP_CHAN_EN_LO read at byte 3");
  reg_write(RegChanEnHi | 32'h2, 32'h0000_BEEF);
  reg_expect(RegChanEnHi, 32'h0000_BEEF, "DUMP_CHAN_EN_HI written at byte 2");

  if (drop_pulses != 0 || written_pulses != 0 || error_pulses != 0)
    fail("event pulses without traffic");
endtask

// Dumps one at a time on an always-ready bus, every fate known
task automatic test_dump_basic();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{urange(4, 12), 4, 4};
  set_chan_enable({rand32(), rand32()} | 48'h8000_0000_0001);
  start_rings(base, size);
  u_mem.set_always_ready();
  repeat (60) begin
    if (chance(10)) maybe_sync();
    settle_dump(random_dump(chance(70) ? pick_channel() : urange(0, NumChans - 1)));
    if (chance(40)) host_consume(DumpRing, chance(60));
    if (chance(10)) check_wr_ptr(DumpRing);
  end
  // back to back at the minimum spacing, ring big enough for all of them
  wait_quiet();
  for (int unsigned r = 0; r < NumRings; r++) host_consume(r, 1'b1);
  disable_ring(DumpRing);
  configure_ring(DumpRing, base[DumpRing], 64);
  enable_ring(DumpRing);
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  repeat (40) send_dump(random_dump(urange(0, NumChans - 1)), FateWrite);
  final_checks(1'b1);
endtask

// Measurement records one at a time, with source gaps
task automatic test_meas_basic();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{4, urange(3, 9), 4};
  start_rings(base, size);
  u_mem.set_always_ready();
  repeat (24) begin
    settle_meas(chance(50) ? 20 : 0);
    if (chance(50)) host_consume(MeasRing, chance(50));
    check_wr_ptr(MeasRing);
  end
  u_mem.set_random();
  repeat (12) begin
    settle_meas(chance(50) ? 20 : 0);
    host_consume(MeasRing, 1'b1);
  end
  final_checks(1'b1);
endtask

// Ring full with a late host, then drops until the host frees slots
task automatic test_ring_full();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  logic [31:0] data;
  pick_bases(base);
  size = '{4, 3, 4};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  u_mem.set_always_ready();
  for (int unsigned round = 0; round < 4; round++) begin
    repeat (6) settle_dump(random_dump(urange(0, NumChans - 1)));
    repeat (4) settle_meas(10);
    for (int unsigned r = DumpRing; r <= MeasRing; r++) begin
      reg_expect(ring_reg(r, RegRingStatus), 32'h2, $sformatf("ring %0d STATUS when full", r));
      check_wr_ptr(r);
    end
    // free one slot, then the rest
    move_rd_ptr(DumpRing, (rd_ptr[DumpRing] + 1) % size[DumpRing]);
    reg_expect(ring_reg(DumpRing, RegRingStatus), 32'h0, "ring 0 STATUS after freeing a slot");
    settle_dump(random_dump(urange(0, NumChans - 1)));
    settle_dump(random_dump(urange(0, NumChans - 1)));
    host_consume(DumpRing, 1'b1);
    host_consume(MeasRing, round % 2 == 0);
  end
  reg_read(ring_reg(DumpRing, RegRingDrops), data);
  if (data == 0) fail("ring 0 DROPS still 0 after the ring was full");
  final_checks(1'b1);
endtask

// Disabled rings and channels
task automatic test_disabled();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{8, 4, 4};
  u_mem.set_always_ready();
  set_chan_enable(48'h0);
  repeat (4) settle_dump(random_dump(urange(0, NumChans - 1)));
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  repeat (4) settle_dump(random_dump(urange(0, NumChans - 1)));
  repeat (3) settle_meas(0);
  start_rings(base, size);
  for (int unsigned k = 0; k < 12; k++) begin
    logic [47:0] mask = {rand32(), rand32()};
    set_chan_enable(mask);
    repeat (4) settle_dump(random_dump(urange(0, NumChans - 1)));
    if (k == 5) disable_ring(MeasRing);
    if (k == 8) enable_ring(MeasRing);
    settle_meas(0);
    host_consume(DumpRing, 1'b1);
    host_consume(MeasRing, 1'b1);
  end
  final_checks(1'b1);
endtask

// A response other than OKAY stops its ring until the host restarts it
task automatic test_axi_error();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  logic [31:0] data;
  pick_bases(base);
  size = '{16, 8, 4};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  u_mem.set_random();
  for (int unsigned round = 0; round < 3; round++) begin
    int unsigned ring = round % 2;
    repeat (3) settle_dump(random_dump(urange(0, NumChans - 1)));
    settle_meas(0);
    host_consume(DumpRing, 1'b1);
    host_consume(MeasRing, 1'b1);

    // fail one burst in the middle of the next record of the ring
    begin
      longint unsigned slot_addr = ring_base[ring] + wr_ptr(ring) * record_bytes(ring);
      longint unsigned low = slot_addr + (ring == MeasRing ? 16 * urange(1, 90) : 0);
      u_mem.inject_error_in(low, slot_addr + record_bytes(ring),
                            round == 1 ? RespDecErr : RespSlvErr);
    end
    if (ring == DumpRing) send_dump(random_dump(urange(0, NumChans - 1)));
    else send_meas(0);
    wait_quiet();
    if (!ring_stopped[ring]) fail($sformatf("ring %0d saw no error response", ring));
    reg_expect(ring_reg(ring, RegRingStatus), {30'h0, ring_full(ring), 1'b1},
               $sformatf("ring %0d STATUS after an error", ring));
    check_wr_ptr(ring);

    // the stopped ring drops, the other one carries on
    repeat (2) settle_dump(random_dump(urange(0, NumChans - 1)));
    settle_meas(0);
    repeat (2) settle_dump(random_dump(urange(0, NumChans - 1)));

    disable_ring(ring);
    status_expect(ring, 2'b00, $sformatf("ring %0d STATUS after disabling", ring));
    enable_ring(ring);
    reg_expect(ring_reg(ring, RegRingWrPtr), 0, "WR_PTR after re-enabling");
    reg_expect(ring_reg(ring, RegRingRdPtr), 0, "RD_PTR after re-enabling");
    repeat (3) settle_dump(random_dump(urange(0, NumChans - 1)));
    settle_meas(0);
  end
  reg_read(ring_reg(DumpRing, RegRingDrops), data);
  final_checks(1'b0);
endtask

// A disable with bursts outstanding completes them without moving WR_PTR
task automatic test_disable_mid();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{8, 6, 4};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  for (int unsigned round = 0; round < 6; round++) begin
    int unsigned ring = round % 2;
    int unsigned aw_before;
    u_mem.set_heavy_backpressure();
    aw_before = u_mem.aw_count;
    fork
      begin
        if (ring == MeasRing) send_meas(0);
        else repeat (3) send_dump(random_dump(urange(0, NumChans - 1)));
      end
      begin
        int unsigned waited = 0;
        while (u_mem.aw_count < aw_before + (ring == MeasRing ? 3 : 1) && waited < 20000) begin
          @(posedge clk);
          waited++;
        end
        disable_ring(ring);
      end
    join
    wait_quiet();
    wait_bursts_done();
    check_wr_ptr(ring);
    u_mem.set_random();
    enable_ring(ring);
    repeat (2) settle_dump(random_dump(urange(0, NumChans - 1)));
    settle_meas(0);
    host_consume(DumpRing, 1'b1);
    host_consume(MeasRing, 1'b1);
  end
  final_checks(1'b0);
endtask

// Dump records queued behind a stalled bus when ring 0 is disabled, or in odd
// rounds when the burst at the head of the queue ends with SLVERR
task automatic test_disable_queue();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{16, 4, 4};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  for (int unsigned round = 0; round < 6; round++) begin
    bit by_error = round % 2 == 1;
    u_mem.set_always_ready();
    repeat (2) settle_dump(random_dump(urange(0, NumChans - 1)));
    if (by_error)
      u_mem.inject_error_in(ring_base[DumpRing], ring_base[DumpRing] +
                            ring_size[DumpRing] * record_bytes(DumpRing), RespSlvErr);
    u_mem.aw_ready_percent = 0;
    u_mem.w_ready_percent = 0;
    repeat (urange(2, 7)) send_dump(random_dump(urange(0, NumChans - 1)));
    repeat (urange(10, 40)) @(posedge clk);
    if (!by_error) disable_ring(DumpRing);
    repeat (20) @(posedge clk);
    u_mem.set_always_ready();
    wait_bursts_done();
    wait_quiet();
    if (by_error && !ring_stopped[DumpRing]) fail("ring 0 did not stop on SLVERR");
    disable_ring(DumpRing);
    enable_ring(DumpRing);
  end
  repeat (2) settle_dump(random_dump(urange(0, NumChans - 1)));
  final_checks(1'b0);
endtask

// A measurement record that arrives while the previous one is still far from
// written is dropped, and one that arrives after it is written is taken.
task automatic test_meas_busy();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  int unsigned busy_drops = 0;
  pick_bases(base);
  size = '{4, 32, 4};
  start_rings(base, size);
  for (int unsigned round = 0; round < 8; round++) begin
    int unsigned first_beat = u_mem.w_count;
    int unsigned written_before;
    int unsigned drops_before;
    int unsigned beats_left;
    if (round % 2 == 0) u_mem.set_heavy_backpressure();
    else u_mem.set_random();
    send_meas(0, FateWrite);
    beats_left = MeasBeats - (u_mem.w_count - first_beat);
    written_before = written_count[MeasRing];
    drops_before = drop_pulses;
    send_meas(0, beats_left > 16 ? FateDrop : FateAny);
    wait_quiet();
    if (beats_left > 16) begin
      busy_drops++;
      if (drop_pulses == drops_before)
        fail($sformatf("measurement record taken while %0d beats of the previous one were unwritten",
                       beats_left));
    end
    u_mem.set_always_ready();
    settle_meas(0);
    host_consume(MeasRing, 1'b1);
  end
  $display("records arriving with more than a burst of the previous one unwritten: %0d",
           busy_drops);
  final_checks(1'b1);
endtask

// Measurement bursts overtake waiting dump records
task automatic test_priority();
  open_rings(200, 400);
  u_mem.set_random();
  u_mem.b_delay_max = 30;
  run_traffic(900, 14, 8, 0, 400, 300, 1'b1, 1'b0, 600, 12);
  final_checks(1'b0);
endtask

// Records that straddle 4 KB boundaries
task automatic test_boundary();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  longint unsigned page = (rand64() & 64'h0000_FFFF_FFFF_F000) | 64'h1000;
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  for (int unsigned round = 0; round < 4; round++) begin
    base[0] = page + 64'h10_0000 - 16 * urange(1, 6);
    base[1] = page + 64'h20_0000 - 16 * (round == 0 ? 1 : urange(1, 97));
    base[2] = page + 64'h30_0000 - 16 * (round == 0 ? 1 : urange(1, 3));
    size = '{urange(50, 90), urange(4, 12), urange(100, 300)};
    start_rings(base, size);
    if (round % 2 == 0) u_mem.set_always_ready();
    else u_mem.set_random();
    run_traffic(150, 12, 30, 10, 300, 200, 1'b1, 1'b0, 300, 16);
    final_checks(1'b0);
    for (int unsigned r = 0; r < NumRings; r++) disable_ring(r);
    restart_accounting();
    page += 64'h40_0000;
  end
  if (straddles == 0) fail("no burst fell in a slot that straddles 4 KB");
endtask

task automatic test_random(bit chaos);
  open_rings(2, 40);
  u_mem.set_random();
  run_traffic(600, 16, 40, 15, 1500, 400, 1'b1, chaos, 600, 40);
  final_checks(1'b0);
endtask

task automatic test_heavy();
  open_rings(3, 24);
  u_mem.set_heavy_backpressure();
  run_traffic(300, 8, 20, 5, 800, 600, 1'b1, 1'b0, 300, 20);
  final_checks(1'b0);
endtask

// Reset in the middle of traffic, then an access in the first cycle after it
task automatic test_reset_mid();
  logic [31:0] data;
  logic slverr;
  for (int unsigned round = 0; round < 3; round++) begin
    int unsigned waited = 0;
    open_rings(4, 30);
    u_mem.set_random();
    fork
      run_traffic(400, 10, 20, 10, 300, 200, 1'b0, 1'b0, 400, 20);
      begin
        repeat (urange(200, 3000)) @(posedge clk);
        while (!(axi_req.aw_valid || axi_req.w_valid) && waited < 10000) begin
          @(posedge clk);
          waited++;
        end
        #(ClockPeriod / 3);
        rst_n = 1'b0;
        abort = 1'b1;
      end
    join
    dump_valid <= 1'b0;
    symbol_valid <= 1'b0;
    repeat (urange(2, 8)) @(posedge clk);
    #1 rst_n = 1'b1;
    u_mem.done_log.delete();
    u_mem.error_range_low.delete();
    u_mem.error_range_high.delete();
    u_mem.error_range_resp.delete();
    reset_model();
    abort = 1'b0;

    // setup phase in the first cycle out of reset
    u_apb.start_now = 1'b1;
    u_apb.read(RegChanEnLo, data, slverr);
    if (slverr !== 1'b0 || data !== 32'h0)
      fail($sformatf("first read after reset: 0x%08h PSLVERR %b, expected 0", data, slverr));
    for (int unsigned r = 0; r < NumRings; r++) begin
      reg_expect(ring_reg(r, RegRingCtrl), 0, "RING_CTRL after reset");
      reg_expect(ring_reg(r, RegRingWrPtr), 0, "WR_PTR after reset");
      reg_expect(ring_reg(r, RegRingDrops), 0, "DROPS after reset");
      reg_expect(ring_reg(r, RegRingStatus), 4, "STATUS after reset");
    end
  end
  open_rings(4, 30);
  run_traffic(200, 6, 20, 10, 300, 200, 1'b1, 1'b0, 200, 20);
  final_checks(1'b0);
endtask

// Symbols one at a time on an always-ready bus, then at the minimum spacing
task automatic test_symbol_basic();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{4, 4, urange(3, 12)};
  start_rings(base, size);
  u_mem.set_always_ready();
  repeat (60) begin
    if (chance(10)) maybe_sync();
    settle_symbol(random_symbol());
    if (chance(40)) host_consume(SymbolRing, chance(60));
    if (chance(10)) check_wr_ptr(SymbolRing);
  end
  wait_quiet();
  host_consume(SymbolRing, 1'b1);
  disable_ring(SymbolRing);
  configure_ring(SymbolRing, base[SymbolRing], 64);
  enable_ring(SymbolRing);
  u_mem.set_random();
  repeat (40) send_symbol(random_symbol(), FateWrite);
  final_checks(1'b1);
endtask

// Ring 2 full with a late host, and disabled
task automatic test_symbol_full();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  logic [31:0] data;
  pick_bases(base);
  size = '{4, 4, 3};
  start_rings(base, size);
  u_mem.set_always_ready();
  for (int unsigned round = 0; round < 4; round++) begin
    repeat (5) settle_symbol(random_symbol());
    reg_expect(ring_reg(SymbolRing, RegRingStatus), 32'h2, "ring 2 STATUS when full");
    check_wr_ptr(SymbolRing);
    move_rd_ptr(SymbolRing, (rd_ptr[SymbolRing] + 1) % size[SymbolRing]);
    reg_expect(ring_reg(SymbolRing, RegRingStatus), 32'h0, "ring 2 STATUS after freeing a slot");
    repeat (2) settle_symbol(random_symbol());
    host_consume(SymbolRing, 1'b1);
  end
  disable_ring(SymbolRing);
  repeat (3) settle_symbol(random_symbol());
  enable_ring(SymbolRing);
  repeat (2) settle_symbol(random_symbol());
  reg_read(ring_reg(SymbolRing, RegRingDrops), data);
  if (data == 0) fail("ring 2 DROPS still 0 after the ring was full");
  final_checks(1'b1);
endtask

// Symbols arriving at the minimum spacing behind a stalled bus fill the FIFO
// of eight and the rest are dropped
task automatic test_symbol_fifo();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  int unsigned sent = 16;
  pick_bases(base);
  size = '{4, 4, 64};
  start_rings(base, size);
  for (int unsigned round = 0; round < 3; round++) begin
    int unsigned written_before = written_count[SymbolRing];
    int unsigned written;
    u_mem.aw_ready_percent = 0;
    u_mem.w_ready_percent = 0;
    repeat (sent) send_symbol(random_symbol());
    repeat (urange(10, 200)) @(posedge clk);
    u_mem.set_always_ready();
    wait_quiet();
    written = written_count[SymbolRing] - written_before;
    // eight in the FIFO, and at most two more already on their way to the bus
    if (written < 8 || written > 10)
      fail($sformatf("%0d of %0d symbols behind a stalled bus written, expected 8 to 10",
                     written, sent));
    host_consume(SymbolRing, 1'b1);
  end
  final_checks(1'b1);
endtask

// A response other than OKAY stops ring 2 until the host restarts it, and
// rings 0 and 1 carry on
task automatic test_symbol_error();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{16, 8, 16};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  u_mem.set_random();
  for (int unsigned round = 0; round < 3; round++) begin
    repeat (3) settle_symbol(random_symbol());
    settle_dump(random_dump(urange(0, NumChans - 1)));
    host_consume(SymbolRing, 1'b1);
    host_consume(DumpRing, 1'b1);
    begin
      longint unsigned slot_addr = ring_base[SymbolRing] + wr_ptr(SymbolRing) * record_bytes(
          SymbolRing);
      u_mem.inject_error_in(slot_addr, slot_addr + record_bytes(SymbolRing),
                            round == 1 ? RespDecErr : RespSlvErr);
    end
    send_symbol(random_symbol());
    wait_quiet();
    if (!ring_stopped[SymbolRing]) fail("ring 2 saw no error response");
    reg_expect(ring_reg(SymbolRing, RegRingStatus), {30'h0, ring_full(SymbolRing), 1'b1},
               "ring 2 STATUS after an error");
    check_wr_ptr(SymbolRing);
    repeat (3) settle_symbol(random_symbol());
    settle_dump(random_dump(urange(0, NumChans - 1)));
    settle_meas(0);
    disable_ring(SymbolRing);
    status_expect(SymbolRing, 2'b00, "ring 2 STATUS after disabling");
    enable_ring(SymbolRing);
    repeat (3) settle_symbol(random_symbol());
    host_consume(MeasRing, 1'b1);
  end
  final_checks(1'b0);
endtask

// Dump and symbol records waiting behind a stalled bus go out by turns
task automatic test_turns();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  int unsigned records = 6;
  pick_bases(base);
  base[DumpRing] &= ~64'hFFF;
  base[SymbolRing] &= ~64'hFFF;
  size = '{32, 4, 32};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned seen[$];
    u_mem.aw_ready_percent = 0;
    u_mem.w_ready_percent = 0;
    aw_rings.delete();
    fork
      repeat (records) send_dump(random_dump(urange(0, NumChans - 1)), FateWrite);
      begin
        repeat (urange(0, 5)) @(posedge clk);
        repeat (records) send_symbol(random_symbol(), FateWrite);
      end
    join
    repeat (urange(10, 100)) @(posedge clk);
    if (round % 2 == 0) u_mem.set_always_ready();
    else u_mem.set_random();
    wait_quiet();
    seen = aw_rings;
    if (seen.size() != 2 * records)
      fail($sformatf("%0d bursts for %0d dump and %0d symbol records", seen.size(), records,
                     records));
    for (int unsigned k = 1; k < seen.size(); k++)
      if (seen[k] == seen[k-1])
        fail($sformatf("bursts %0d and %0d both of ring %0d while the other ring waited", k - 1,
                       k, seen[k]));
    host_consume(DumpRing, 1'b1);
    host_consume(SymbolRing, 1'b1);
  end
  final_checks(1'b1);
endtask

// Memory that answers each burst 300 to 900 cycles after its last beat
function automatic void slow_memory();
  u_mem.aw_ready_percent = 100;
  u_mem.w_ready_percent = 100;
  u_mem.b_delay_min = 300;
  u_mem.b_delay_max = 900;
  u_mem.b_hold_percent = 0;
endfunction

// Records into one ring until at least `bursts` of its bursts are addressed
task automatic fill_bursts(int unsigned ring, int unsigned bursts);
  int unsigned aw_before = u_mem.aw_count;
  int unsigned waited = 0;
  fork
    begin
      case (ring)
        DumpRing: repeat (4) send_dump(random_dump(urange(0, NumChans - 1)));
        MeasRing: send_meas(0);
        default: repeat (4) send_symbol(random_symbol());
      endcase
    end
    begin
      while (u_mem.aw_count < aw_before + bursts && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
    end
  join_any
  while (u_mem.aw_count < aw_before + bursts && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (u_mem.aw_count < aw_before + bursts)
    fail($sformatf("ring %0d: only %0d bursts addressed", ring, u_mem.aw_count - aw_before));
endtask

// Poll RING_STATUS until DRAINED reads 1. The monitor checks every read to the
// cycle; here each read must also agree with its FULL and ERROR bits.
task automatic poll_drained(int unsigned ring, output int unsigned zeros);
  logic [31:0] data;
  zeros = 0;
  for (int unsigned k = 0; k < 2000; k++) begin
    reg_read(ring_reg(ring, RegRingStatus), data);
    if (data[0] !== 1'b0) fail($sformatf("ring %0d ERROR set while disabled", ring));
    if (data[2]) begin
      // the monitor takes the last read at the same edge
      repeat (2) @(posedge clk);
      return;
    end
    zeros++;
  end
  fail($sformatf("ring %0d DRAINED still 0 after 2,000 reads", ring));
endtask

// DRAINED after a disable with bursts outstanding on a slow memory, for every
// ring, and once with an enable and a second disable before the responses
task automatic test_drained();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  int unsigned waits_before;
  int unsigned edges_before;
  pick_bases(base);
  size = '{16, 8, 16};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  for (int unsigned round = 0; round < 6; round++) begin
    int unsigned ring = round % NumRings;
    int unsigned zeros;
    slow_memory();
    waits_before = drained_waits;
    edges_before = drained_edges;
    fill_bursts(ring, 2);
    disable_ring(ring);
    if (round >= NumRings) begin
      // A new session under the old bursts, with no records sent meanwhile
      repeat (urange(1, 40)) @(posedge clk);
      reg_write(ring_reg(ring, RegRingCtrl), 32'h1);
      repeat (urange(1, 40)) @(posedge clk);
      reg_write(ring_reg(ring, RegRingCtrl), 32'h0);
    end
    poll_drained(ring, zeros);
    if (zeros == 0) fail($sformatf("ring %0d read DRAINED at once with bursts outstanding", ring));
    if (drained_waits == waits_before) fail("no read saw a disabled ring still draining");
    if (drained_edges == edges_before) fail("no read within four cycles after the last response");
    wait_quiet();
    // the host may move the ring now
    configure_ring(ring, base[ring] ^ 64'h0000_0000_0001_0000, size[ring]);
    u_mem.set_random();
    enable_ring(ring);
    case (ring)
      DumpRing: repeat (2) settle_dump(random_dump(urange(0, NumChans - 1)));
      MeasRing: settle_meas(0);
      default: repeat (2) settle_symbol(random_symbol());
    endcase
    host_consume(ring, 1'b1);
  end
  final_checks(1'b0);
endtask

// Error responses and DRAINED: one that comes back after the disable sets no
// ERROR and still ends its burst, one that stops an enabled ring leaves the
// bit at 0 until the disable
task automatic test_drained_error();
  longint unsigned base[NumRings];
  int unsigned size[NumRings];
  pick_bases(base);
  size = '{16, 8, 16};
  set_chan_enable(48'hFFFF_FFFF_FFFF);
  start_rings(base, size);
  for (int unsigned round = 0; round < 6; round++) begin
    int unsigned ring = round % NumRings;
    int unsigned zeros;
    int unsigned errors_before = error_bursts;
    longint unsigned slot_addr = ring_base[ring] + wr_ptr(ring) * record_bytes(ring);
    u_mem.inject_error_in(slot_addr, slot_addr + record_bytes(ring),
                          round % 2 == 0 ? RespSlvErr : RespDecErr);
    if (round < NumRings) begin
      // the error response comes back after the disable
      slow_memory();
      fill_bursts(ring, 1);
      disable_ring(ring);
      poll_drained(ring, zeros);
      if (zeros == 0) fail($sformatf("ring %0d read DRAINED at once with bursts outstanding", ring));
    end else begin
      // the error stops the enabled ring first
      u_mem.set_random();
      fill_bursts(ring, 1);
      wait_quiet();
      if (!ring_stopped[ring]) fail($sformatf("ring %0d saw no error response", ring));
      status_expect(ring, {ring_full(ring), 1'b1}, $sformatf("ring %0d STATUS after an error", ring));
      slow_memory();
      disable_ring(ring);
      poll_drained(ring, zeros);
    end
    wait_quiet();
    if (error_bursts == errors_before) fail($sformatf("ring %0d: no error response came back", ring));
    u_mem.set_random();
    enable_ring(ring);
    case (ring)
      DumpRing: repeat (2) settle_dump(random_dump(urange(0, NumChans - 1)));
      MeasRing: settle_meas(0);
      default: repeat (2) settle_symbol(random_symbol());
    endcase
    host_consume(ring, 1'b1);
  end
  final_checks(1'b0);
endtask

task automatic run_test();
  case (test_name)
    "regs": test_regs();
    "dump_basic": test_dump_basic();
    "meas_basic": test_meas_basic();
    "ring_full": test_ring_full();
    "disabled": test_disabled();
    "axi_error": test_axi_error();
    "disable_mid": test_disable_mid();
    "disable_queue": test_disable_queue();
    "meas_busy": test_meas_busy();
    "priority": test_priority();
    "boundary": test_boundary();
    "random": test_random(1'b0);
    "chaos": test_random(1'b1);
    "heavy": test_heavy();
    "reset_mid": test_reset_mid();
    "symbol_basic": test_symbol_basic();
    "symbol_full": test_symbol_full();
    "symbol_fifo": test_symbol_fifo();
    "symbol_error": test_symbol_error();
    "turns": test_turns();
    "drained": test_drained();
    "drained_error": test_drained_error();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask

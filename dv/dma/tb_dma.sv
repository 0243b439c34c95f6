// Testbench of bz_dma against a record packing model and a ring scoreboard

module tb_dma;
  import bz_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned NumRings = 3;
  localparam int unsigned NumChans = 48;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned DumpBeats = 6;
  localparam int unsigned MeasBeats = 98;
  localparam int unsigned SymbolBeats = 2;
  localparam int unsigned DumpRing = 0;
  localparam int unsigned MeasRing = 1;
  localparam int unsigned SymbolRing = 2;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  // Register map
  localparam logic [31:0] RegBase = 32'h0000_0700;
  localparam logic [31:0] RegChanEnLo = 32'h700;
  localparam logic [31:0] RegChanEnHi = 32'h704;
  localparam logic [31:0] RegRingBaseLo = 32'h720;
  localparam logic [31:0] RegRingBaseHi = 32'h724;
  localparam logic [31:0] RegRingSize = 32'h728;
  localparam logic [31:0] RegRingCtrl = 32'h72C;
  localparam logic [31:0] RegRingWrPtr = 32'h730;
  localparam logic [31:0] RegRingRdPtr = 32'h734;
  localparam logic [31:0] RegRingStatus = 32'h738;
  localparam logic [31:0] RegRingDrops = 32'h73C;
  localparam logic [31:0] RingStride = 32'h20;

  // A pulse may trail the bus event that causes it by this many cycles
  localparam longint unsigned PulseLatency = 8;

  // A WR_PTR read may miss completions this recent
  localparam longint unsigned PointerLag = 8;

  typedef logic [127:0] beat_t;

  typedef enum int {
    FateAny,
    FateWrite,
    FateDrop
  } fate_e;

  typedef struct {
    int unsigned     number;
    beat_t           beats[];
    longint unsigned arrive_cycle;
    bit              gapless;
    fate_e           fate;
    string           info;
  } record_t;

  typedef struct {
    bit [MeasBeats-1:0] done;
    bit                 orphan;
    longint unsigned    first_aw_cycle;
    longint unsigned    last_aw_cycle;
  } slot_t;

  typedef bz_tb_axi_pkg::bz_tb_burst_t burst_t;

  // Test selection
  string           test_name;
  int unsigned     seed;
  int unsigned     error_count;

  // DUT connections
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  logic            dump_valid;
  bz_dump_t        dump;
  logic            symbol_valid;
  bz_symbol_t      symbol;
  bz_time_base_t   time_base;
  logic            meas_valid;
  logic    [127:0] meas_beat;
  logic            meas_first;
  logic            meas_last;
  logic            meas_ready;
  bz_axi_req_t     axi_req;
  bz_axi_rsp_t     axi_rsp;
  bz_apb_req_t     apb_req;
  bz_apb_rsp_t     apb_rsp;
  logic            meas_written;
  logic            record_dropped;
  logic            axi_error;

  bz_dma #(
      .Cfg      (BZ_CFG_DEFAULT),
      .apb_req_t(bz_apb_req_t),
      .apb_rsp_t(bz_apb_rsp_t),
      .axi_req_t(bz_axi_req_t),
      .axi_rsp_t(bz_axi_rsp_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dump_valid_i    (dump_valid),
      .dump_i          (dump),
      .symbol_valid_i  (symbol_valid),
      .symbol_i        (symbol),
      .time_base_i     (time_base),
      .meas_valid_i    (meas_valid),
      .meas_beat_i     (meas_beat),
      .meas_first_i    (meas_first),
      .meas_last_i     (meas_last),
      .meas_ready_o    (meas_ready),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .meas_written_o  (meas_written),
      .record_dropped_o(record_dropped),
      .axi_error_o     (axi_error)
  );

  bz_tb_axi_mem #(
      .axi_req_t(bz_axi_req_t),
      .axi_rsp_t(bz_axi_rsp_t)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  bz_tb_apb_master #(
      .apb_req_t(bz_apb_req_t),
      .apb_rsp_t(bz_apb_rsp_t)
  ) u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  function automatic void fail(string what);
    error_count++;
    $display("ERROR: cycle %0d: %s", u_mem.cycle, what);
  endfunction

  // Clock and watchdog
  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    if (u_mem.cycle > WatchdogCycles)
      $fatal(1, "ERROR: watchdog expired after %0d cycles in %s", u_mem.cycle, test_name);
  end

  // Test random numbers, seeded from +seed
  int unsigned rng = 1;

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic longint unsigned rand64();
    return {rand32(), rand32()};
  endfunction

  `include "bz_tb_dma_score.svh"

  // Host access helpers
  function automatic logic [31:0] ring_reg(int unsigned ring, logic [31:0] offset);
    return offset + ring * RingStride;
  endfunction

  task automatic reg_write(logic [31:0] addr, logic [31:0] data, bit expect_error = 1'b0,
                           logic [3:0] strb = 4'hF);
    logic slverr;
    u_apb.write(addr, data, strb, slverr);
    if (slverr !== expect_error)
      fail($sformatf("write 0x%03h = 0x%08h strb %b: PSLVERR %b, expected %b", addr, data,
                     strb, slverr, expect_error));
  endtask

  task automatic reg_read(logic [31:0] addr, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic slverr;
    u_apb.read(addr, data, slverr);
    if (slverr !== expect_error)
      fail($sformatf("read 0x%03h: PSLVERR %b, expected %b", addr, slverr, expect_error));
    if (slverr === 1'b1 && data !== '0)
      fail($sformatf("failed read 0x%03h returned 0x%08h, expected 0", addr, data));
  endtask

  task automatic reg_expect(logic [31:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  // FULL and ERROR of RING_STATUS; the monitor checks DRAINED on every read
  task automatic status_expect(int unsigned ring, logic [1:0] expected, string what);
    logic [31:0] data;
    reg_read(ring_reg(ring, RegRingStatus), data);
    if (data[1:0] !== expected || data[31:3] !== '0)
      fail($sformatf("%s reads 0x%08h, expected FULL and ERROR %b", what, data, expected));
  endtask

  task automatic set_chan_enable(logic [47:0] value);
    dump_hold = 1'b1;
    repeat (2) @(posedge clk);
    reg_write(RegChanEnLo, value[31:0]);
    reg_write(RegChanEnHi, {16'h0, value[47:32]});
    chan_enable = value;
    repeat (2) @(posedge clk);
    dump_hold = 1'b0;
  endtask

  task automatic configure_ring(int unsigned ring, longint unsigned base, int unsigned size);
    reg_write(ring_reg(ring, RegRingBaseLo), base[31:0]);
    reg_write(ring_reg(ring, RegRingBaseHi), base[63:32]);
    reg_write(ring_reg(ring, RegRingSize), size);
    ring_base[ring] = base;
    ring_size[ring] = size;
  endtask

  task automatic enable_ring(int unsigned ring);
    reg_write(ring_reg(ring, RegRingCtrl), 32'h1);
    ring_enabled[ring] = 1'b1;
    ring_stopped[ring] = 1'b0;
    rd_ptr[ring] = 0;
    completed[ring] = 0;
    completion_cycle[ring].delete();
    slots[ring].delete();
  endtask

  task automatic disable_ring(int unsigned ring);
    reg_write(ring_reg(ring, RegRingCtrl), 32'h0);
    if (ring_enabled[ring] && !ring_stopped[ring]) mark_unsure(ring, u_apb.done_cycle);
    ring_enabled[ring] = 1'b0;
    ring_stopped[ring] = 1'b0;
  endtask

  // WR_PTR may trail the bus by a few cycles but never run ahead of it
  task automatic check_wr_ptr(int unsigned ring);
    logic [31:0] data;
    int unsigned low = 0;
    bit matched = 1'b0;
    reg_read(ring_reg(ring, RegRingWrPtr), data);
    wrptr_checks++;
    foreach (completion_cycle[ring][k])
      if (completion_cycle[ring][k] + PointerLag <= u_apb.done_cycle) low = k + 1;
    for (int unsigned n = low; n <= completed[ring]; n++)
      if (data == n % ring_size[ring]) matched = 1'b1;
    if (!matched)
      fail($sformatf("ring %0d WR_PTR reads %0d, expected %0d records complete (%0d to %0d) mod %0d",
                     ring, data, completed[ring], low, completed[ring], ring_size[ring]));
  endtask

  task automatic move_rd_ptr(int unsigned ring, int unsigned value);
    reg_write(ring_reg(ring, RegRingRdPtr), value);
    rd_ptr[ring] = value;
  endtask

  // Host reads WR_PTR and frees some or all of the written slots
  task automatic host_consume(int unsigned ring, bit all);
    logic [31:0] data;
    int unsigned used;
    if (!ring_enabled[ring]) return;
    check_wr_ptr(ring);
    reg_read(ring_reg(ring, RegRingWrPtr), data);
    used = (data[15:0] + ring_size[ring] - rd_ptr[ring]) % ring_size[ring];
    if (used == 0) return;
    move_rd_ptr(ring, (rd_ptr[ring] + (all ? used : urange(1, used))) % ring_size[ring]);
  endtask

  // Time base: the sample index runs on, and a sync moves the offset at an index
  // already passed, so dumps of earlier samples keep the previous offset.
  longint unsigned sample_now;
  longint unsigned last_sync_cycle;
  int unsigned     sync_percent_per_mille;

  task automatic time_sync();
    bz_time_base_t next = time_base;
    next.prev_offset  = time_base.offset;
    next.offset       = rand64();
    next.switch_index = sample_now;
    time_base <= next;
    last_sync_cycle = u_mem.cycle;
  endtask

  always @(posedge clk) begin
    sample_now <= sample_now + urange(64, 128);
  end

  // Dump source
  function automatic bz_dump_t random_dump(int unsigned channel);
    bz_dump_t d;
    longint unsigned lag;
    d.channel             = channel;
    d.generation          = rand32();
    d.settings_generation = rand32();
    d.data_end            = rand32();
    d.pilot_end           = rand32();
    d.data_length         = rand32();
    d.pilot_length        = rand32();
    d.data_wiped          = rand32();
    d.pilot_wiped         = rand32();
    d.coasted             = rand32();
    d.end_coasted         = rand32();
    d.period              = rand32();
    foreach (d.sums[k]) begin
      d.sums[k].i = rand32();
      d.sums[k].q = rand32();
    end
    lag = urange(1, 4000);
    d.end_index = sample_now - lag;
    if (chance(40) && time_base.switch_index + 8 < sample_now) begin
      d.end_index = time_base.switch_index + urange(0, 6) - 3;
      time_switch_near++;
    end
    return d;
  endfunction

  task automatic send_dump(bz_dump_t d, fate_e fate = FateAny);
    record_t record;
    while (dump_hold) @(posedge clk);
    dump_valid <= 1'b1;
    dump       <= d;
    @(posedge clk);
    dump_valid <= 1'b0;
    dump       <= ~d;
    dumps_offered++;
    if (chan_enable[d.channel]) begin
      record.number = offered_count[DumpRing]++;
      pack_dump(d, time_base, record.beats);
      record.arrive_cycle = u_mem.cycle;
      record.gapless = 1'b1;
      record.fate = fate;
      record.info = $sformatf(", end_index 0x%0h, offset 0x%0h, previous 0x%0h, switch 0x%0h",
                              d.end_index, time_base.offset, time_base.prev_offset,
                              time_base.switch_index);
      offered[DumpRing].push_back(record);
    end
    repeat (7) @(posedge clk);
  endtask

  // Symbol source
  function automatic bz_symbol_t random_symbol();
    bz_symbol_t y;
    y.channel    = urange(0, NumChans - 1);
    y.generation = rand32();
    y.polarity   = rand32();
    y.coasted    = rand32();
    y.count      = rand32();
    y.i          = rand32();
    y.q          = rand32();
    y.end_index  = sample_now - urange(1, 4000);
    if (chance(40) && time_base.switch_index + 8 < sample_now) begin
      y.end_index = time_base.switch_index + urange(0, 6) - 3;
      time_switch_near++;
    end
    return y;
  endfunction

  task automatic send_symbol(bz_symbol_t y, fate_e fate = FateAny);
    record_t record;
    while (symbol_hold) @(posedge clk);
    symbol_valid <= 1'b1;
    symbol       <= y;
    @(posedge clk);
    symbol_valid <= 1'b0;
    symbol       <= ~y;
    symbols_offered++;
    record.number = offered_count[SymbolRing]++;
    pack_symbol(y, time_base, record.beats);
    record.arrive_cycle = u_mem.cycle;
    record.gapless = 1'b1;
    record.fate = fate;
    record.info = $sformatf(", end_index 0x%0h, offset 0x%0h, previous 0x%0h, switch 0x%0h",
                            y.end_index, time_base.offset, time_base.prev_offset,
                            time_base.switch_index);
    offered[SymbolRing].push_back(record);
    repeat (7) @(posedge clk);
  endtask

  // Cycle in which the first beat of the current measurement record was first valid
  longint unsigned meas_arrival;
  bit              meas_waiting;

  always @(posedge clk) begin
    if (meas_valid && meas_first && !meas_waiting) begin
      meas_arrival <= u_mem.cycle;
      meas_waiting <= 1'b1;
    end
    if (meas_valid && meas_first && meas_ready) meas_waiting <= 1'b0;
  end

  // Measurement source: 98 beats with first and last, optional gaps between beats.
  // One clocked driver presents the queued beats, so that records can follow each
  // other with no idle cycle.
  typedef struct {
    beat_t       data;
    bit          first;
    bit          last;
    int unsigned gap;
  } meas_item_t;

  meas_item_t  meas_items[$];
  int unsigned meas_taken;
  int unsigned meas_stalled;

  always @(posedge clk) begin
    if (abort || !rst_n) begin
      meas_items.delete();
      meas_valid <= 1'b0;
      meas_first <= 1'b0;
      meas_last  <= 1'b0;
      meas_stalled = 0;
    end else begin
      automatic bit holding = meas_valid && !meas_ready;
      if (meas_valid && meas_ready) begin
        void'(meas_items.pop_front());
        meas_taken++;
      end
      meas_stalled = holding ? meas_stalled + 1 : 0;
      if (meas_stalled > 20000) begin
        fail($sformatf("measurement beat waited %0d cycles for meas_ready", meas_stalled));
        $fatal(1, "ERROR: measurement stream stalled");
      end
      if (!holding) begin
        if (meas_items.size() > 0 && meas_items[0].gap > 0) begin
          meas_items[0].gap--;
          meas_valid <= 1'b0;
        end else if (meas_items.size() > 0) begin
          meas_valid <= 1'b1;
          meas_beat  <= meas_items[0].data;
          meas_first <= meas_items[0].first;
          meas_last  <= meas_items[0].last;
        end else begin
          meas_valid <= 1'b0;
          meas_first <= 1'b0;
          meas_last  <= 1'b0;
          meas_beat  <= {rand32(), rand32(), rand32(), rand32()};
        end
      end
    end
  end

  task automatic send_meas(int unsigned gap_percent, fate_e fate = FateAny);
    record_t record;
    int unsigned target;
    record.number = offered_count[MeasRing]++;
    record.beats = new[MeasBeats];
    foreach (record.beats[k]) record.beats[k] = {rand32(), rand32(), rand32(), rand32()};
    record.gapless = 1'b1;
    record.fate = fate;
    meas_offered++;
    for (int unsigned k = 0; k < MeasBeats; k++) begin
      int unsigned gap = (k > 0 && chance(gap_percent)) ? urange(1, 6) : 0;
      if (gap > 0) record.gapless = 1'b0;
      meas_items.push_back('{data: record.beats[k], first: k == 0, last: k == MeasBeats - 1,
                             gap: gap});
    end
    target = meas_taken + meas_items.size();
    while (meas_taken < target && !abort) @(posedge clk);
    record.arrive_cycle = meas_arrival;
    if (!abort) offered[MeasRing].push_back(record);
  endtask

  // Wait until the bus has been idle for a while
  task automatic wait_quiet(int unsigned cycles = 400);
    int unsigned quiet = 0;
    longint unsigned start = u_mem.cycle;
    while (quiet < cycles) begin
      @(posedge clk);
      if (axi_req.aw_valid || axi_req.w_valid || !u_mem.idle()) quiet = 0;
      else quiet++;
      if (u_mem.cycle - start > 400_000) begin
        fail("bus never went quiet");
        return;
      end
    end
  endtask

  task automatic read_drops(output int unsigned drops[NumRings]);
    logic [31:0] data;
    for (int unsigned r = 0; r < NumRings; r++) begin
      reg_read(ring_reg(r, RegRingDrops), data);
      drops[r] = data;
    end
  endtask

  // Closing accounting: offered records are written or dropped, and drops are counted
  task automatic final_checks(bit exact);
    int unsigned drops[NumRings];
    int unsigned total = 0;
    wait_quiet();
    repeat (PulseLatency + 2) @(posedge clk);
    read_drops(drops);
    for (int unsigned r = 0; r < NumRings; r++) begin
      int unsigned counted = drops[r] - drops_at_start[r];
      while (offered[r].size() > 0) begin
        record_t record = offered[r].pop_front();
        unwritten[r]++;
        if (record.fate == FateWrite)
          fail($sformatf("ring %0d record %0d was never written", r, record.number));
      end
      if (counted > unwritten[r] || counted + (exact ? 0 : unsure[r]) < unwritten[r])
        fail($sformatf("ring %0d DROPS rose by %0d, %0d records unwritten (%0d in flight at a stop)",
                       r, counted, unwritten[r], unsure[r]));
      total += counted;
      if (ring_enabled[r]) begin
        check_wr_ptr(r);
        reg_expect(ring_reg(r, RegRingStatus), {30'h0, ring_full(r), ring_stopped[r]},
                   $sformatf("ring %0d STATUS", r));
      end
      $display("ring %0d: %0d offered, %0d written, %0d unwritten, DROPS +%0d", r,
               offered_count[r], written_count[r], unwritten[r], counted);
    end
    // Drops at the arrival and at the FIFO head of a dump and of a symbol, and
    // of a measurement record, may share a cycle and so a pulse.
    if (drop_pulses > total || 5 * drop_pulses < total)
      fail($sformatf("%0d RECORD_DROPPED pulses, DROPS rose by %0d", drop_pulses, total));
    if (drop_pulses != total)
      $display("%0d RECORD_DROPPED pulses for %0d drops", drop_pulses, total);
    if (written_pulses < meas_completions || written_pulses > meas_completions + meas_orphans)
      fail($sformatf("%0d MEAS_WRITTEN pulses for %0d measurement records written", written_pulses,
                     meas_completions));
    if (error_pulses != error_bursts)
      fail($sformatf("%0d AXI_ERROR pulses for %0d error responses", error_pulses, error_bursts));
  endtask

  `include "bz_tb_dma_tests.svh"

  initial begin
    dump_valid = 1'b0;
    dump = '0;
    symbol_valid = 1'b0;
    symbol = '0;
    symbol_hold = 1'b0;
    meas_valid = 1'b0;
    meas_beat = '0;
    meas_first = 1'b0;
    meas_last = 1'b0;
    dump_hold = 1'b0;
    meas_waiting = 1'b0;
    abort = 1'b0;
    sample_now = 64'h0000_0123_4560_0000;
    time_base = '{offset: 64'h0, prev_offset: 64'h0, switch_index: 64'h0};
    reset_model();

    if (!$value$plusargs("test=%s", test_name)) test_name = "dump_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng = seed * 32'h2545_F491 + 32'h9E37_79B9;
    if (rng == 0) rng = 1;
    u_mem.set_seed(seed ^ 32'h5A5A_0F0F);
    sample_now = rand64() >> 4;
    time_base = '{offset: rand64(), prev_offset: rand64(), switch_index: sample_now - 100_000};

    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    run_test();

    error_count += u_mem.errors + u_apb.errors;
    u_mem.report();
    $display("dumps %0d, measurement records %0d, symbols %0d, priority checks %0d, WR_PTR checks %0d",
             dumps_offered, meas_offered, symbols_offered, priority_checked, wrptr_checks);
    $display("bursts in straddling slots %0d, dumps at a time switch %0d, APB waits max %0d",
             straddles, time_switch_near, u_apb.waited_max);
    $display("DRAINED checked on %0d reads, %0d while draining, %0d just after a last response",
             drained_checks, drained_waits, drained_edges);
    if (error_count == 0) $display("TEST PASSED dma %s seed=%0d", test_name, seed);
    else $display("ERROR: %0d errors in dma %s seed=%0d", error_count, test_name, seed);
    $finish;
  end
endmodule

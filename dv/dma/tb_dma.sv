// Testbench of bz_dma against a record packing model and a ring scoreboard

module tb_dma;
  import bz_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned NumRings = 2;
  localparam int unsigned NumChans = 48;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned DumpBeats = 6;
  localparam int unsigned MeasBeats = 98;
  localparam int unsigned DumpRing = 0;
  localparam int unsigned MeasRing = 1;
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

  // Record packing
  function automatic longint unsigned reported(longint unsigned index, bz_time_base_t base);
    return index >= base.switch_index ? index + base.offset : index + base.prev_offset;
  endfunction

  function automatic void pack_dump(bz_dump_t d, bz_time_base_t base, ref beat_t beats[]);
    beats = new[DumpBeats];
    foreach (beats[k]) beats[k] = '0;
    beats[0][5:0]    = d.channel;
    beats[0][11:8]   = d.generation;
    beats[0][12]     = d.data_end;
    beats[0][13]     = d.pilot_end;
    beats[0][20:16]  = d.data_length;
    beats[0][28:24]  = d.pilot_length;
    beats[0][29]     = d.data_wiped;
    beats[0][30]     = d.pilot_wiped;
    beats[0][31]     = d.end_coasted;
    beats[0][39:32]  = d.coasted;
    beats[0][47:40]  = d.settings_generation;
    beats[0][127:64] = reported(d.end_index, base);
    beats[1][31:0]   = d.period;
    beats[1][95:64]  = d.sums[TAP_NOISE].i;
    beats[1][127:96] = d.sums[TAP_NOISE].q;
    for (int unsigned j = 0; j < 4; j++) begin
      beats[2+j][31:0]   = d.sums[2*j].i;
      beats[2+j][63:32]  = d.sums[2*j].q;
      beats[2+j][95:64]  = d.sums[2*j+1].i;
      beats[2+j][127:96] = d.sums[2*j+1].q;
    end
  endfunction

  // Ring model
  longint unsigned ring_base       [NumRings];
  int unsigned     ring_size       [NumRings];
  bit              ring_enabled    [NumRings];
  bit              ring_stopped    [NumRings];
  int unsigned     rd_ptr          [NumRings];
  int unsigned     completed       [NumRings];
  longint unsigned completion_cycle[NumRings] [$];
  slot_t           slots           [NumRings] [int unsigned];
  record_t         offered         [NumRings] [$];
  int unsigned     offered_count   [NumRings];
  int unsigned     written_count   [NumRings];
  int unsigned     unwritten       [NumRings];
  int unsigned     unsure          [NumRings];
  int unsigned     drops_at_start  [NumRings];
  longint unsigned stop_cycle      [NumRings];
  logic    [47:0]  chan_enable;
  bit              dump_hold;
  bit              abort;
  bit              trace;

  // Event pulse accounting
  int unsigned     drop_pulses;
  int unsigned     written_pulses;
  int unsigned     error_pulses;
  int unsigned     meas_completions;
  int unsigned     meas_orphans;
  int unsigned     error_bursts;
  longint unsigned meas_deadline   [$];
  longint unsigned error_deadline  [$];

  // Coverage
  int unsigned     dumps_offered;
  int unsigned     meas_offered;
  int unsigned     straddles;
  int unsigned     priority_checked;
  int unsigned     wrptr_checks;
  int unsigned     time_switch_near;

  // Recent dump bursts, for the measurement priority rule
  burst_t          dump_bursts     [$];

  function automatic longint unsigned record_bytes(int unsigned ring);
    return ring == MeasRing ? MeasBeats * BeatBytes : DumpBeats * BeatBytes;
  endfunction

  function automatic int unsigned record_beats(int unsigned ring);
    return ring == MeasRing ? MeasBeats : DumpBeats;
  endfunction

  function automatic bit [MeasBeats-1:0] beat_mask(int unsigned ring);
    return ring == MeasRing ? '1 : MeasBeats'((1 << DumpBeats) - 1);
  endfunction

  function automatic bit in_ring(int unsigned ring, longint unsigned addr);
    return ring_size[ring] != 0 && addr >= ring_base[ring] &&
        addr - ring_base[ring] < longint'(ring_size[ring]) * record_bytes(ring);
  endfunction

  function automatic bit ring_full(int unsigned ring);
    return (completed[ring] % ring_size[ring] + 1) % ring_size[ring] == rd_ptr[ring];
  endfunction

  function automatic int unsigned wr_ptr(int unsigned ring);
    return ring_size[ring] == 0 ? 0 : completed[ring] % ring_size[ring];
  endfunction

  // Fate of a record arriving now, when nothing else is in flight
  function automatic fate_e settled_fate(int unsigned ring);
    if (!ring_enabled[ring] || ring_stopped[ring] || ring_full(ring)) return FateDrop;
    return FateWrite;
  endfunction

  function automatic void reset_model();
    for (int unsigned r = 0; r < NumRings; r++) begin
      ring_base[r] = 0;
      ring_size[r] = 0;
      ring_enabled[r] = 1'b0;
      ring_stopped[r] = 1'b0;
      rd_ptr[r] = 0;
      completed[r] = 0;
      completion_cycle[r].delete();
      slots[r].delete();
      offered[r].delete();
      offered_count[r] = 0;
      written_count[r] = 0;
      unwritten[r] = 0;
      unsure[r] = 0;
      drops_at_start[r] = 0;
      stop_cycle[r] = 0;
    end
    chan_enable = '0;
    drop_pulses = 0;
    written_pulses = 0;
    error_pulses = 0;
    meas_completions = 0;
    meas_orphans = 0;
    error_bursts = 0;
    meas_deadline.delete();
    error_deadline.delete();
    dump_bursts.delete();
  endfunction

  // A record with a burst under way when its ring stops or is disabled may end
  // uncounted, as may a measurement record that is already streaming. A record
  // with no burst yet is dropped and counted.
  function automatic void mark_unsure(int unsigned ring, longint unsigned cycle);
    unsure[ring] += slots[ring].num() + (ring == MeasRing);
    foreach (slots[ring][k]) slots[ring][k].orphan = 1'b1;
    stop_cycle[ring] = cycle;
  endfunction

  function automatic string beat_diff(int unsigned ring, longint unsigned slot_addr,
                                      record_t expected);
    for (int unsigned k = 0; k < record_beats(ring); k++) begin
      beat_t seen = u_mem.read_beat(slot_addr + k * BeatBytes);
      if (seen !== expected.beats[k])
        return $sformatf("beat %0d expected %032h seen %032h", k, expected.beats[k], seen);
    end
    return "same";
  endfunction

  // Priority: a dump burst may start during a waiting measurement record only if it
  // had begun (address valid or data moving) by the cycle after the record arrived.
  function automatic void check_priority(record_t record, slot_t slot);
    longint unsigned window_end = record.gapless ? slot.last_aw_cycle : slot.first_aw_cycle;
    longint unsigned begun = record.arrive_cycle + 1;
    priority_checked++;
    foreach (dump_bursts[k]) begin
      burst_t burst = dump_bursts[k];
      if (burst.aw_cycle > record.arrive_cycle && burst.aw_cycle < window_end &&
          burst.valid_cycle > begun && burst.w_first_cycle > begun)
        fail($sformatf(
             "dump burst at 0x%0h (address valid at %0d) started after measurement record %0d arrived at %0d, before its bursts (%0d to %0d)",
             burst.addr, burst.valid_cycle, record.number, record.arrive_cycle,
             slot.first_aw_cycle, slot.last_aw_cycle));
    end
  endfunction

  // A slot whose every beat has its response is a complete record
  function automatic void complete_record(int unsigned ring, int unsigned slot_index,
                                          longint unsigned cycle);
    longint unsigned slot_addr = ring_base[ring] + slot_index * record_bytes(ring);
    slot_t slot = slots[ring][slot_index];
    int found = -1;
    slots[ring].delete(slot_index);

    if (slot.orphan) begin
      if (ring == MeasRing) meas_orphans++;
      return;
    end
    if (slot_index != wr_ptr(ring))
      fail($sformatf("ring %0d: record completed in slot %0d, WR_PTR is %0d", ring, slot_index,
                     wr_ptr(ring)));
    foreach (offered[ring][k]) begin
      bit same = 1'b1;
      for (int unsigned b = 0; b < record_beats(ring); b++) begin
        if (u_mem.read_beat(slot_addr + b * BeatBytes) !== offered[ring][k].beats[b]) begin
          same = 1'b0;
          break;
        end
      end
      if (same) begin
        found = k;
        break;
      end
    end
    if (found < 0) begin
      if (offered[ring].size() > 0)
        fail($sformatf("ring %0d slot %0d at 0x%0h matches no offered record, against the oldest (%0d%s): %s",
                       ring, slot_index, slot_addr, offered[ring][0].number,
                       offered[ring][0].info, beat_diff(ring, slot_addr, offered[ring][0])));
      else fail($sformatf("ring %0d slot %0d written with no record offered", ring, slot_index));
    end else begin
      for (int k = 0; k < found; k++) begin
        record_t skipped = offered[ring].pop_front();
        unwritten[ring]++;
        if (skipped.fate == FateWrite)
          fail($sformatf("ring %0d record %0d was not written", ring, skipped.number));
      end
      begin
        record_t record = offered[ring].pop_front();
        if (record.fate == FateDrop)
          fail($sformatf("ring %0d record %0d was written, expected a drop", ring,
                         record.number));
        if (ring == MeasRing) check_priority(record, slot);
      end
    end
    written_count[ring]++;
    completed[ring]++;
    completion_cycle[ring].push_back(cycle);
    if (ring == MeasRing) begin
      meas_completions++;
      meas_deadline.push_back(cycle + PulseLatency);
    end
  endfunction

  // Bus monitor: every finished burst lands in one slot of one ring
  function automatic void take_burst(burst_t burst);
    int ring = -1;
    longint unsigned bytes = burst.beats * BeatBytes;
    int unsigned slot_index;
    longint unsigned slot_addr;
    int unsigned first_beat;

    for (int unsigned r = 0; r < NumRings; r++) if (in_ring(r, burst.addr)) ring = r;
    if (ring < 0) begin
      fail($sformatf("burst at 0x%0h of %0d beats outside both rings", burst.addr,
                     burst.beats));
      return;
    end
    slot_index = (burst.addr - ring_base[ring]) / record_bytes(ring);
    slot_addr  = ring_base[ring] + slot_index * record_bytes(ring);
    first_beat = (burst.addr - slot_addr) / BeatBytes;
    if (burst.addr + bytes > slot_addr + record_bytes(ring)) begin
      fail($sformatf("ring %0d burst at 0x%0h of %0d beats runs past slot %0d", ring,
                     burst.addr, burst.beats, slot_index));
      return;
    end
    if ((burst.addr / 4096) != (slot_addr / 4096) ||
        (slot_addr + record_bytes(ring) - 1) / 4096 != slot_addr / 4096)
      straddles++;
    if (ring == DumpRing) begin
      dump_bursts.push_back(burst);
      while (dump_bursts.size() > 256) void'(dump_bursts.pop_front());
    end

    if (!slots[ring].exists(slot_index)) begin
      fail($sformatf("ring %0d: response for slot %0d with no address seen", ring, slot_index));
      slots[ring][slot_index] = '{done: '0, orphan: 1'b1, first_aw_cycle: burst.aw_cycle,
                                  last_aw_cycle: burst.aw_cycle};
    end
    if (burst.aw_cycle < slots[ring][slot_index].first_aw_cycle)
      slots[ring][slot_index].first_aw_cycle = burst.aw_cycle;
    if (burst.aw_cycle > slots[ring][slot_index].last_aw_cycle)
      slots[ring][slot_index].last_aw_cycle = burst.aw_cycle;

    if (burst.resp != RespOkay) begin
      error_bursts++;
      error_deadline.push_back(burst.b_cycle + PulseLatency);
      if (!ring_stopped[ring] && ring_enabled[ring]) begin
        ring_stopped[ring] = 1'b1;
        mark_unsure(ring, burst.b_cycle);
      end
      slots[ring][slot_index].orphan = 1'b1;
      return;
    end
    for (int unsigned b = first_beat; b < first_beat + burst.beats; b++) begin
      if (slots[ring][slot_index].done[b])
        fail($sformatf("ring %0d slot %0d beat %0d written twice", ring, slot_index, b));
      slots[ring][slot_index].done[b] = 1'b1;
    end
    if ((slots[ring][slot_index].done & beat_mask(ring)) == beat_mask(ring))
      complete_record(ring, slot_index, burst.b_cycle);
  endfunction

  // Address handshake: the slot's record is under way. Never write the slot before
  // RD_PTR, and start no burst into a ring some cycles after it was disabled.
  longint unsigned aw_valid_rise;
  bit              aw_waiting;

  always @(posedge clk) begin
    if (rst_n && axi_req.aw_valid && !aw_waiting) aw_valid_rise = u_mem.cycle;
    aw_waiting <= rst_n && axi_req.aw_valid && !axi_rsp.aw_ready;
    if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (in_ring(r, axi_req.aw.addr)) begin
          automatic int unsigned slot_index = (axi_req.aw.addr - ring_base[r]) / record_bytes(r);
          if (ring_enabled[r] && !ring_stopped[r] && (slot_index + 1) % ring_size[r] == rd_ptr[r])
            fail($sformatf("ring %0d: burst into slot %0d while RD_PTR is %0d (ring full)", r,
                           slot_index, rd_ptr[r]));
          if ((!ring_enabled[r] || ring_stopped[r]) && aw_valid_rise > stop_cycle[r] + 2)
            fail($sformatf("ring %0d: burst at 0x%0h started at cycle %0d, after the ring %s at %0d",
                           r, axi_req.aw.addr, aw_valid_rise,
                           ring_stopped[r] ? "stopped" : "was disabled", stop_cycle[r]));
          if (!slots[r].exists(slot_index)) begin
            slots[r][slot_index] = '{done: '0, orphan: ring_stopped[r] || !ring_enabled[r],
                                     first_aw_cycle: u_mem.cycle, last_aw_cycle: u_mem.cycle};
            if (ring_stopped[r] || !ring_enabled[r]) unsure[r]++;
          end
        end
      end
    end
  end

  // Event pulses against the bus
  always @(posedge clk) begin
    if (rst_n) begin
      while (u_mem.done_log.size() > 0) take_burst(u_mem.done_log.pop_front());
      if (record_dropped) drop_pulses++;
      if (trace && record_dropped) $display("trace %0d: RECORD_DROPPED", u_mem.cycle);
      if (trace && dump_valid) $display("trace %0d: dump channel %0d", u_mem.cycle, dump.channel);
      if (trace && axi_req.aw_valid && axi_rsp.aw_ready)
        $display("trace %0d: AW 0x%0h len %0d", u_mem.cycle, axi_req.aw.addr, axi_req.aw.len);
      if (trace && axi_rsp.b_valid && axi_req.b_ready)
        $display("trace %0d: B %0d", u_mem.cycle, axi_rsp.b.resp);
      if (trace && meas_valid && meas_ready && meas_first)
        $display("trace %0d: measurement record", u_mem.cycle);
      if (trace && meas_valid && meas_first && !meas_waiting)
        $display("trace %0d: measurement record presented", u_mem.cycle);
      if (trace && apb_req.psel && apb_req.penable && apb_rsp.pready)
        $display("trace %0d: APB %s 0x%03h 0x%08h%s", u_mem.cycle, apb_req.pwrite ? "write" : "read",
                 apb_req.paddr, apb_req.pwrite ? apb_req.pwdata : apb_rsp.prdata,
                 apb_rsp.pslverr ? " PSLVERR" : "");
      if (meas_written) written_pulses++;
      if (axi_error) error_pulses++;
      if (written_pulses > meas_completions + meas_orphans + 1)
        fail($sformatf("MEAS_WRITTEN pulse %0d with %0d measurement records complete",
                       written_pulses, meas_completions));
      if (error_pulses > error_bursts + 1)
        fail($sformatf("AXI_ERROR pulse %0d with %0d error responses", error_pulses,
                       error_bursts));
      while (meas_deadline.size() > 0 && meas_deadline[0] < u_mem.cycle) begin
        void'(meas_deadline.pop_front());
        if (written_pulses < meas_completions - meas_deadline.size())
          fail($sformatf("no MEAS_WRITTEN pulse within %0d cycles of record %0d's last response",
                         PulseLatency, meas_completions - meas_deadline.size()));
      end
      while (error_deadline.size() > 0 && error_deadline[0] < u_mem.cycle) begin
        void'(error_deadline.pop_front());
        if (error_pulses < error_bursts - error_deadline.size())
          fail($sformatf("no AXI_ERROR pulse within %0d cycles of an error response",
                         PulseLatency));
      end
    end
  end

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
    // Drops at a dump's arrival, at the dump FIFO's head and of a measurement record
    // may share a cycle and so a pulse.
    if (drop_pulses > total || 3 * drop_pulses < total)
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
    $display("dumps %0d, measurement records %0d, priority checks %0d, WR_PTR checks %0d",
             dumps_offered, meas_offered, priority_checked, wrptr_checks);
    $display("bursts in straddling slots %0d, dumps at a time switch %0d, APB waits max %0d",
             straddles, time_switch_near, u_apb.waited_max);
    if (error_count == 0) $display("TEST PASSED dma %s seed=%0d", test_name, seed);
    else $display("ERROR: %0d errors in dma %s seed=%0d", error_count, test_name, seed);
    $finish;
  end
endmodule

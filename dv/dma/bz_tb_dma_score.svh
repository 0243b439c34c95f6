// Record packing, ring model and bus scoreboard of tb_dma, included in the testbench module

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

function automatic void pack_symbol(bz_symbol_t y, bz_time_base_t base, ref beat_t beats[]);
  beats = new[SymbolBeats];
  foreach (beats[k]) beats[k] = '0;
  beats[0][63:0]   = reported(y.end_index, base);
  beats[0][127:64] = y.end_index;
  beats[1][31:0]   = y.i;
  beats[1][63:32]  = y.q;
  beats[1][69:64]  = y.channel;
  beats[1][75:72]  = y.generation;
  beats[1][76]     = y.polarity;
  beats[1][77]     = y.coasted;
  beats[1][95:80]  = y.count;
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
bit              symbol_hold;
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
int unsigned     symbols_offered;
int unsigned     straddles;
int unsigned     priority_checked;
int unsigned     wrptr_checks;
int unsigned     time_switch_near;

// Recent dump and symbol bursts, for the measurement priority rule
burst_t          dump_bursts     [$];

// Ring of every burst address in bus order, for the turns of rings 0 and 2
int unsigned     aw_rings        [$];

function automatic int unsigned record_beats(int unsigned ring);
  return ring == MeasRing ? MeasBeats : ring == SymbolRing ? SymbolBeats : DumpBeats;
endfunction

function automatic longint unsigned record_bytes(int unsigned ring);
  return record_beats(ring) * BeatBytes;
endfunction

function automatic bit [MeasBeats-1:0] beat_mask(int unsigned ring);
  return ring == MeasRing ? '1 : MeasBeats'((1 << record_beats(ring)) - 1);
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
  aw_rings.delete();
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

// Priority: a dump or symbol burst may start during a waiting measurement record only if it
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
           "dump or symbol burst at 0x%0h (address valid at %0d) started after measurement record %0d arrived at %0d, before its bursts (%0d to %0d)",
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
    fail($sformatf("burst at 0x%0h of %0d beats outside every ring", burst.addr,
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
  if (ring != MeasRing) begin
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
        aw_rings.push_back(r);
        if (aw_rings.size() > 4096) void'(aw_rings.pop_front());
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

// RING_STATUS.DRAINED, cycle by cycle from the bus and the APB transfers. A
// burst counts from the first cycle of its AWVALID through the cycle of its
// response handshake, ENABLE changes in the PREADY cycle of a RING_CTRL
// write, and a read returns the cycle before its PREADY. Every STATUS read
// is checked against it.
bit              drain_enable    [NumRings];
int unsigned     drain_count     [NumRings];
bit              drained_last    [NumRings];
int unsigned     drain_order     [$];
bit              drain_aw_held;
longint unsigned drain_last_b    [NumRings];
int unsigned     drained_checks;
int unsigned     drained_waits;
int unsigned     drained_edges;
int unsigned     drain_owner;

always @(posedge clk) begin
  if (!rst_n) begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      drain_enable[r] = 1'b0;
      drain_count[r]  = 0;
      drained_last[r] = 1'b1;
    end
    drain_order.delete();
    drain_aw_held = 1'b0;
  end else begin
    if (apb_req.psel && apb_req.penable && apb_rsp.pready && !apb_rsp.pslverr) begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (apb_req.paddr[11:0] == 12'(ring_reg(r, RegRingStatus)) && !apb_req.pwrite) begin
          drained_checks++;
          if (apb_rsp.prdata[2] !== drained_last[r])
            fail($sformatf("ring %0d STATUS.DRAINED reads %b, expected %b (%0d bursts, %s)", r,
                           apb_rsp.prdata[2], drained_last[r], drain_count[r],
                           drain_enable[r] ? "enabled" : "disabled"));
          if (!drain_enable[r] && !drained_last[r]) drained_waits++;
          if (drained_last[r] && drain_last_b[r] + 5 >= u_mem.cycle) drained_edges++;
        end
        if (apb_req.paddr[11:0] == 12'(ring_reg(r, RegRingCtrl)) && apb_req.pwrite
            && apb_req.pstrb[0])
          drain_enable[r] = apb_req.pwdata[0];
      end
    end
    if (axi_req.aw_valid && !drain_aw_held) begin
      drain_owner = NumRings;
      for (int unsigned r = 0; r < NumRings; r++)
        if (in_ring(r, axi_req.aw.addr)) drain_owner = r;
      drain_order.push_back(drain_owner);
      if (drain_owner < NumRings) drain_count[drain_owner]++;
    end
    for (int unsigned r = 0; r < NumRings; r++)
      drained_last[r] = !drain_enable[r] && drain_count[r] == 0;
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      if (drain_order.size() == 0) begin
        fail("write response with no burst in the DRAINED monitor");
      end else begin
        drain_owner = drain_order.pop_front();
        if (drain_owner < NumRings) begin
          drain_count[drain_owner]--;
          drain_last_b[drain_owner] = u_mem.cycle;
        end
      end
    end
    drain_aw_held = axi_req.aw_valid && !axi_rsp.aw_ready;
  end
end

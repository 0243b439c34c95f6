// Loop, measurement and DMA registers and measurement records at the top, included in tb_top

import "DPI-C" function int bz_regs_header_loop_offset(string name);

// Register table entries
function automatic void add_unit_regs();
  add_reg("LOOP_UPDATES", RegLoopUpdates, AccessRo, '0, '1);
  add_reg("LOOP_HELD", RegLoopHeld, AccessRo, '0, '1);
  add_reg("LOOP_LOCK_LOST", RegLoopLockLost, AccessRo, '0, '1);
  add_reg("MEAS_RECORDS", RegMeasRecords, AccessRo, '0, '1);
  add_reg("MEAS_LOST", RegMeasLost, AccessRo, '0, '1);
  add_reg("DUMP_CHAN_EN_LO", RegDumpChanEnLo, AccessRw, '0, '1);
  add_reg("DUMP_CHAN_EN_HI", RegDumpChanEnHi, AccessRw, '0, 32'h0000_FFFF);
  add_reg("SYNCED_LO", 32'h0000_0800, AccessRo, '0, '1);
  add_reg("SYNCED_HI", 32'h0000_0804, AccessRo, '0, 32'h0000_FFFF);
  add_reg("SYNC_ERROR", 32'h0000_0808, AccessRo, '0, 32'h0000_0001);
  for (int k = 0; k < NumRings; k++) begin
    string ring = $sformatf("RING%0d_", k);
    add_reg({ring, "BASE_LO"}, ring_reg(k, RingBaseLo), AccessRw, '0, 32'hFFFF_FFF0);
    add_reg({ring, "BASE_HI"}, ring_reg(k, RingBaseHi), AccessRw, '0, '1);
    add_reg({ring, "SIZE"}, ring_reg(k, RingSize), AccessRw, RingSizeReset, 32'h0000_FFFF);
    add_reg({ring, "CTRL"}, ring_reg(k, RingCtrl), AccessRw, '0, 32'h0000_0001);
    add_reg({ring, "WR_PTR"}, ring_reg(k, RingWrPtr), AccessRo, '0, 32'h0000_FFFF);
    add_reg({ring, "RD_PTR"}, ring_reg(k, RingRdPtr), AccessRw, '0, 32'h0000_FFFF);
    add_reg({ring, "STATUS"}, ring_reg(k, RingStatus), AccessRo, 32'h0000_0004, 32'h0000_0007);
    add_reg({ring, "DROPS"}, ring_reg(k, RingDrops), AccessRo, '0, '1);
  end

  // one channel's loop block
  loop_table.push_back('{"LOOP_CTRL", 'h00, AccessRw, '0, 32'h007F_FFFF});
  loop_table.push_back('{"PLL_K1", 'h04, AccessRw, '0, 32'h1F01_FFFF});
  loop_table.push_back('{"PLL_K2", 'h08, AccessRw, '0, 32'h1F01_FFFF});
  loop_table.push_back('{"PLL_K3", 'h0C, AccessRw, '0, 32'h1F01_FFFF});
  loop_table.push_back('{"FLL_K1", 'h10, AccessRw, '0, 32'h1F01_FFFF});
  loop_table.push_back('{"FLL_K2", 'h14, AccessRw, '0, 32'h1F01_FFFF});
  loop_table.push_back('{"DLL_K1", 'h18, AccessRw, '0, 32'h1F01_FFFF});
  loop_table.push_back('{"DLL_K2", 'h1C, AccessRw, '0, 32'h1F01_FFFF});
  loop_table.push_back('{"AID_RATIO", 'h20, AccessRw, '0, 32'h0003_FFFF});
  loop_table.push_back('{"EXT_AIDING", 'h24, AccessRw, '0, '1});
  loop_table.push_back('{"LOCK_THRESH", 'h28, AccessRw, '0, '1});
  loop_table.push_back('{"CN0_THRESH", LoopCn0Thresh, AccessRw, '0, 32'h0000_FFFF});
  loop_table.push_back('{"LOOP_STATUS", LoopStatus, AccessRo, '0, 32'hFFFF_0007});
  loop_table.push_back('{"LOOP_RATE", 'h34, AccessRo, '0, '1});
  loop_table.push_back('{"LOOP_CODE_RATE_LO", 'h38, AccessRo, '0, '1});
  loop_table.push_back('{"LOOP_CODE_RATE_HI", LoopCodeRateHi, AccessRo, '0, 32'h0000_00FF});
endfunction

function automatic logic [31:0] ring_reg(int ring, logic [31:0] register);
  return RegRingBase + RingStride * ring + register;
endfunction

function automatic logic [31:0] loop_addr(int channel, logic [31:0] register);
  return LoopChanBase + LoopChanStride * channel + register;
endfunction

function automatic bit is_ring_reg(logic [31:0] offset, logic [31:0] register);
  for (int k = 0; k < NumRings; k++) if (offset == ring_reg(k, register)) return 1'b1;
  return 1'b0;
endfunction

// Keep the rings disabled, SIZE at 2 or more and RD_PTR below the reset SIZE
function automatic logic [31:0] legal_unit_pattern(logic [31:0] offset, logic [31:0] pattern);
  if (is_ring_reg(offset, RingCtrl)) pattern[0] = 1'b0;
  if (is_ring_reg(offset, RingSize) && pattern[15:0] < 2) pattern[1] = 1'b1;
  if (is_ring_reg(offset, RingRdPtr)) pattern[15:1] = '0;
  return pattern;
endfunction

function automatic bit unit_write_legal(logic [31:0] offset, logic [31:0] value);
  if (is_ring_reg(offset, RingCtrl)) return !value[0];
  if (is_ring_reg(offset, RingSize)) return value[15:0] >= 2;
  if (is_ring_reg(offset, RingRdPtr)) return value[15:0] < RingSizeReset;
  return 1'b1;
endfunction

// LOOP_STATUS has no written reset value. A cleared channel state reads 0,
// a state set up as after a STOP reads CN0 = -32768, and both are taken.
function automatic bit loop_reset_ok(reg_spec_t spec, logic [31:0] value);
  if (spec.offset == LoopStatus) return value === 32'h0 || value === 32'h8000_0000;
  return value === spec.reset;
endfunction

task automatic check_unit_header();
  foreach (loop_table[k]) begin
    int offset = bz_regs_header_loop_offset(loop_table[k].name);
    if (offset < 0)
      fail($sformatf("register header: loop register %s not found", loop_table[k].name));
    else
      check_eq($sformatf("register header: offset of loop register %s", loop_table[k].name),
               32'(offset), loop_table[k].offset);
  end
  for (int c = 0; c < NumChannels; c++) begin
    check_eq($sformatf("register header: BZ_LOOP_CHAN_OFFSET(%0d, LOOP_CTRL)", c),
             bz_regs_header_address(3, c, int'(LoopCtrl)), loop_addr(c, LoopCtrl));
    check_eq($sformatf("register header: BZ_LOOP_CHAN_OFFSET(%0d, LOOP_STATUS)", c),
             bz_regs_header_address(3, c, int'(LoopStatus)), loop_addr(c, LoopStatus));
  end

  check_header_field("IRQ_LOCK_LOST", 1 << IrqLockLost);
  check_header_field("IRQ_MEAS_WRITTEN", 1 << IrqMeasWritten);
  check_header_field("IRQ_RECORD_DROPPED", 1 << IrqRecordDropped);
  check_header_field("IRQ_AXI_ERROR", 1 << IrqAxiError);
  check_header_constant("IRQ_MEAS", 1 << IrqMeasWritten);
  check_header_constant("LOOP_CHAN_BASE", LoopChanBase);
  check_header_constant("LOOP_CHAN_STRIDE", LoopChanStride);
  check_header_constant("LOOP_CHAN_SIZE", LoopChanStride * NumChannels);
  check_header_field("LOOP_CTRL_ENABLE", 'h0000_0001);
  check_header_field("LOOP_CTRL_PILOT", 'h0000_0002);
  check_header_field("LOOP_CTRL_CODE_DISC", 'h0000_000C);
  check_header_field("LOOP_CTRL_PLL_THIRD", 'h0000_0010);
  check_header_field("LOOP_CTRL_FLL_EN", 'h0000_0020);
  check_header_field("LOOP_CTRL_DLL_SECOND", 'h0000_0040);
  check_header_field("LOOP_CTRL_CARRIER_AIDING", 'h0000_0080);
  check_header_field("LOOP_CTRL_LOCK_K", 'h0000_0F00);
  check_header_field("LOOP_CTRL_CN0_K", 'h0000_F000);
  check_header_field("LOOP_CTRL_CN0_M", 'h0003_0000);
  check_header_field("LOOP_CTRL_CN0_BIT", 'h007C_0000);
  check_header_constant("CODE_DISC_EARLY_LATE", 0);
  check_header_constant("CODE_DISC_HRC", 1);
  check_header_constant("CODE_DISC_DOT", 2);
  check_header_field("LOOP_GAIN", 'h0001_FFFF);
  check_header_field("LOOP_GAIN_EXP", 'h1F00_0000);
  check_header_field("LOOP_AID_RATIO", 'h0003_FFFF);
  check_header_field("LOOP_LOCK_THRESH_PHASE", 'h0000_FFFF);
  check_header_field("LOOP_LOCK_THRESH_FREQ", 'hFFFF_0000);
  check_header_field("LOOP_CN0_THRESH", 'h0000_FFFF);
  check_header_field("LOOP_STATUS_PHASE_LOCK", 'h0000_0001);
  check_header_field("LOOP_STATUS_FREQ_LOCK", 'h0000_0002);
  check_header_field("LOOP_STATUS_CODE_LOCK", 'h0000_0004);
  check_header_field("LOOP_STATUS_CN0", 'hFFFF_0000);
  check_header_field("LOOP_CODE_RATE_HI", 'h0000_00FF);
  check_header_constant("DUMP_CHAN_EN_HI_MASK", 'h0000_FFFF);
  check_header_constant("RING_DUMP", RingDump);
  check_header_constant("RING_MEAS", RingMeas);
  check_header_constant("NUM_RINGS", NumRings);
  check_header_constant("RING_STRIDE", RingStride);
  check_header_constant("RING_BASE_LO_MASK", 'hFFFF_FFF0);
  check_header_field("RING_SIZE", 'h0000_FFFF);
  check_header_constant("RING_SIZE_RESET", RingSizeReset);
  check_header_constant("RING_SIZE_MIN", 2);
  check_header_field("RING_CTRL_ENABLE", 'h0000_0001);
  check_header_field("RING_PTR", 'h0000_FFFF);
  check_header_field("RING_STATUS_ERROR", 'h0000_0001);
  check_header_field("RING_STATUS_FULL", 'h0000_0002);
  check_header_field("RING_STATUS_DRAINED", 'h0000_0004);
  check_header_constant("RING_STATUS_RESET", 'h0000_0004);
  check_header_constant("RECORD_BEAT_BYTES", 16);
  check_header_constant("MEAS_RECORD_BYTES", MeasRecordBytes);
  check_header_constant("DUMP_RECORD_BYTES", 96);
  check_header_constant("MEAS_HEADER_CHANNELS_SHIFT", 32);
  check_header_constant("MEAS_HEADER_SYNC_SHIFT", 40);
  check_header_constant("MEAS_HEADER_COASTED_SHIFT", 41);
  check_header_constant("MEAS_HEADER_TIME_LOST_SHIFT", 42);
  check_header_constant("MEAS_CHAN_VALID_SHIFT", 120);
  check_header_constant("MEAS_CHAN_PHASE_LOCK_SHIFT", 121);
  check_header_constant("MEAS_CHAN_FREQ_LOCK_SHIFT", 122);
  check_header_constant("MEAS_CHAN_CODE_LOCK_SHIFT", 123);
  check_header_constant("MEAS_CHAN_GENERATION_SHIFT", 124);
endtask

// IRQ_STATUS bits 11 to 14 while no channel runs and no ring is enabled: a
// record can only be dropped, and RECORD_DROPPED follows the DROPS counters
task automatic record_irq_bits(int inst, ref logic [31:0] expected_irq);
  logic [31:0] drops[NumRings];
  for (int k = 0; k < NumRings; k++) reg_read(inst, ring_reg(k, RingDrops), drops[k]);
  expected_irq[IrqLockLost] = 1'b0;
  expected_irq[IrqMeasWritten] = 1'b0;
  expected_irq[IrqRecordDropped] = drops[RingDump] != 0 || drops[RingMeas] != 0;
  expected_irq[IrqAxiError] = 1'b0;
endtask

task automatic wait_reg_at_least(int inst, logic [31:0] addr, logic [31:0] value, int limit,
                                 string what);
  logic [31:0] data;
  for (int tries = 0; tries < limit; tries++) begin
    reg_read(inst, addr, data);
    if (data >= value) return;
    core_wait(inst, 50);
  end
  fail($sformatf("instance %0d: %s: 0x%03h reads %0d, expected %0d or more", inst, what, addr,
                 data, value));
endtask

// Every epoch of the stream forms a record, and the disabled ring drops it
task automatic check_dropped_records(int inst);
  int epochs = 0;
  foreach (descs[inst][k]) epochs += descs[inst][k].epoch;
  wait_reg_at_least(inst, RegMeasRecords, epochs, 200, "MEAS_RECORDS");
  expect_reg(inst, RegMeasRecords, epochs, "MEAS_RECORDS, one per epoch descriptor");
  expect_reg(inst, RegMeasLost, 0, "MEAS_LOST");
  expect_reg(inst, ring_reg(RingMeas, RingDrops), epochs, "RING1_DROPS with the ring disabled");
  expect_reg(inst, ring_reg(RingDump, RingDrops), 0, "RING0_DROPS with no channel");
  expect_reg(inst, ring_reg(RingMeas, RingWrPtr), 0, "RING1_WR_PTR with the ring disabled");
  if (irq_meas[inst] !== 1'b0) fail("irq_meas_o high with the measurement ring disabled");
endtask

task automatic test_unit_regs();
  int          channels[$] = '{0, 23, NumChannels - 1};
  int          pending = $urandom_range(NumChannels - 1);
  int          other = (pending + $urandom_range(NumChannels - 1, 1)) % NumChannels;
  logic [31:0] data, status;
  logic [31:0] stored[int];
  logic [31:0] aiding[NumChannels];
  logic        slverr;

  watchdog_limit = 3_000_000;
  reset_all(2'b01);

  // reset values of every loop block
  for (int c = 0; c < NumChannels; c++) begin
    foreach (loop_table[k]) begin
      reg_read(0, loop_addr(c, loop_table[k].offset), data);
      if (!loop_reset_ok(loop_table[k], data))
        fail($sformatf("channel %0d %s after reset: 0x%08h", c, loop_table[k].name, data));
    end
  end

  // staged words keep their fields, status words refuse writes
  channels.push_back($urandom_range(NumChannels - 2, 1));
  foreach (channels[i]) begin
    int c = channels[i];
    foreach (loop_table[k]) begin
      logic [31:0] patterns[4];
      logic [31:0] previous;
      if (loop_table[k].access != AccessRw) begin
        reg_read(0, loop_addr(c, loop_table[k].offset), previous);
        expect_write_error(0, loop_addr(c, loop_table[k].offset), 32'($urandom), 4'hF,
                           $sformatf("RO %s", loop_table[k].name));
        expect_reg(0, loop_addr(c, loop_table[k].offset), previous, $sformatf(
                   "channel %0d %s after a refused write", c, loop_table[k].name));
        continue;
      end
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'($urandom), 32'($urandom)};
      foreach (patterns[p]) begin
        reg_write(0, loop_addr(c, loop_table[k].offset), patterns[p]);
        expect_reg(0, loop_addr(c, loop_table[k].offset), patterns[p] & loop_table[k].mask,
                   $sformatf("channel %0d %s after writing 0x%08h", c, loop_table[k].name,
                             patterns[p]));
      end
      for (int trial = 0; trial < 4; trial++) begin
        logic [31:0] old_value, wdata, expected;
        logic [3:0] strb = (trial == 0) ? 4'b0000 : 4'($urandom);
        reg_read(0, loop_addr(c, loop_table[k].offset), old_value);
        wdata = $urandom;
        expected = ((old_value & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) &
            loop_table[k].mask;
        apb_write(0, loop_addr(c, loop_table[k].offset), wdata, strb, slverr);
        if (slverr) fail($sformatf("channel %0d %s: strobed write gave PSLVERR", c,
                                   loop_table[k].name));
        expect_reg(0, loop_addr(c, loop_table[k].offset), expected, $sformatf(
                   "channel %0d %s after write 0x%08h strb=%04b over 0x%08h", c,
                   loop_table[k].name, wdata, strb, old_value));
      end
    end
  end

  // every channel decodes its own block
  for (int c = 0; c < NumChannels; c++) begin
    aiding[c] = $urandom;
    reg_write(0, loop_addr(c, 'h24), aiding[c]);
  end
  for (int c = 0; c < NumChannels; c++)
    expect_reg(0, loop_addr(c, 'h24), aiding[c], $sformatf("channel %0d EXT_AIDING", c));

  // blocks of channels 48 to 63
  for (int c = NumChannels; c < 64; c++) begin
    logic [31:0] words[3] = '{32'h00, 32'h3C, 32'(4 * $urandom_range(15))};
    foreach (words[w]) begin
      expect_read_error(0, loop_addr(c, words[w]), "loop block past channel 47");
      expect_write_error(0, loop_addr(c, words[w]), 32'($urandom), 4'hF,
                         "loop block past channel 47");
    end
  end
  for (int c = 0; c < NumChannels; c++)
    expect_reg(0, loop_addr(c, 'h24), aiding[c], $sformatf(
               "channel %0d EXT_AIDING after the unmapped writes", c));

  // staged words are refused while the channel's command is pending
  start_samples(90);
  begin
    logic [31:0] rounds;
    int tries = 0;
    do begin
      core_wait(0, 200);
      reg_read(0, RegRounds, rounds);
      tries++;
    end while (rounds < 4 && tries < 100);
  end
  program_channel(pending);
  foreach (loop_table[k]) begin
    reg_read(0, loop_addr(pending, loop_table[k].offset), data);
    stored[k] = data;
  end
  command_ahead(pending, OpStart, 40);
  foreach (loop_table[k]) begin
    logic [31:0] value = $urandom;
    logic [ 3:0] strb;
    if (loop_table[k].access != AccessRw) begin
      reg_read(0, loop_addr(pending, loop_table[k].offset), data);
      continue;
    end
    expect_write_error(0, loop_addr(pending, loop_table[k].offset), value, 4'hF, $sformatf(
                       "channel %0d %s while PENDING", pending, loop_table[k].name));
    do strb = 4'($urandom); while (strb == 4'hF || strb == 4'h0);
    expect_write_error(0, loop_addr(pending, loop_table[k].offset), ~value, strb, $sformatf(
                       "channel %0d %s while PENDING, strobes %04b", pending,
                       loop_table[k].name, strb));
  end
  still_pending(pending, "the refused loop writes");
  foreach (stored[k])
    expect_reg(0, loop_addr(pending, loop_table[k].offset), stored[k], $sformatf(
               "channel %0d %s after refused writes", pending, loop_table[k].name));
  reg_write(0, loop_addr(other, 'h24), 32'h2468_ACE0);
  expect_reg(0, loop_addr(other, 'h24), 32'h2468_ACE0, $sformatf(
             "channel %0d EXT_AIDING while channel %0d is pending", other, pending));
  still_pending(pending, "the loop write to another channel");
  wait_chan(pending, 1'b1, 1'b0, 400, "START applied", status);
  reg_write(0, loop_addr(pending, 'h24), 32'h1357_9BDF);
  expect_reg(0, loop_addr(pending, 'h24), 32'h1357_9BDF, $sformatf(
             "channel %0d EXT_AIDING after the START applied", pending));
  command_ahead(pending, OpStop, 4);
  wait_chan(pending, 1'b0, 1'b0, 400, "STOP applied", status);
  stop_samples();
  core_wait(0, 2000);

  // ring write rules, for each ring with the other one enabled
  for (int k = 0; k < NumRings; k++) begin
    int other_ring = (k + 1) % NumRings;
    reg_write(0, ring_reg(other_ring, RingCtrl), 32'h1);
    expect_write_error(0, ring_reg(k, RingSize), 0, 4'hF, "RING_SIZE of 0");
    expect_write_error(0, ring_reg(k, RingSize), 1, 4'hF, "RING_SIZE of 1");
    expect_write_error(0, ring_reg(k, RingSize), 32'h0001_0001, 4'hF, "RING_SIZE of 0x10001");
    expect_reg(0, ring_reg(k, RingSize), RingSizeReset, "RING_SIZE after refused writes");
    reg_write(0, ring_reg(k, RingSize), 65535);
    expect_reg(0, ring_reg(k, RingSize), 65535, "RING_SIZE of 65535");
    reg_write(0, ring_reg(k, RingSize), 5);
    expect_write_error(0, ring_reg(k, RingRdPtr), 5, 4'hF, "RING_RD_PTR equal to SIZE");
    expect_write_error(0, ring_reg(k, RingRdPtr), 32'h0000_8003, 4'hF, "RING_RD_PTR above SIZE");
    reg_write(0, ring_reg(k, RingRdPtr), 4);
    expect_reg(0, ring_reg(k, RingRdPtr), 4, "RING_RD_PTR of SIZE - 1");
    reg_write(0, ring_reg(k, RingBaseLo), 32'hFFFF_FFFF);
    reg_write(0, ring_reg(k, RingBaseHi), 32'h0000_00A5);

    // enabling clears both pointers and locks BASE and SIZE
    reg_write(0, ring_reg(k, RingCtrl), 32'h1);
    expect_reg(0, ring_reg(k, RingRdPtr), 0, "RING_RD_PTR after enabling");
    expect_reg(0, ring_reg(k, RingWrPtr), 0, "RING_WR_PTR after enabling");
    expect_reg(0, ring_reg(k, RingStatus), 0, "RING_STATUS after enabling");
    expect_write_error(0, ring_reg(k, RingBaseLo), 32'h1000, 4'hF, "RING_BASE_LO while enabled");
    expect_write_error(0, ring_reg(k, RingBaseHi), 32'h1, 4'hF, "RING_BASE_HI while enabled");
    expect_write_error(0, ring_reg(k, RingSize), 9, 4'hF, "RING_SIZE while enabled");
    expect_write_error(0, ring_reg(k, RingSize), 9, 4'h0, "RING_SIZE while enabled, no strobes");
    expect_write_error(0, ring_reg(k, RingRdPtr), 6, 4'hF, "RING_RD_PTR above SIZE while enabled");
    reg_write(0, ring_reg(k, RingRdPtr), 3);
    expect_reg(0, ring_reg(k, RingRdPtr), 3, "RING_RD_PTR written while enabled");
    expect_reg(0, ring_reg(k, RingBaseLo), 32'hFFFF_FFF0, "RING_BASE_LO after refused write");
    expect_reg(0, ring_reg(k, RingBaseHi), 32'h0000_00A5, "RING_BASE_HI after refused write");
    expect_reg(0, ring_reg(k, RingSize), 5, "RING_SIZE after refused write");

    // disabled again, BASE and SIZE take writes
    reg_write(0, ring_reg(k, RingCtrl), 32'h0);
    reg_write(0, ring_reg(k, RingSize), 7);
    expect_reg(0, ring_reg(k, RingSize), 7, "RING_SIZE after disabling");
    reg_write(0, ring_reg(k, RingBaseLo), 32'h0000_1230);
    expect_reg(0, ring_reg(k, RingBaseLo), 32'h0000_1230, "RING_BASE_LO after disabling");
    reg_write(0, ring_reg(k, RingBaseHi), 0);
    reg_write(0, ring_reg(k, RingRdPtr), 0);
    reg_write(0, ring_reg(k, RingSize), RingSizeReset);
    reg_write(0, ring_reg(k, RingBaseLo), 0);
    reg_write(0, ring_reg(other_ring, RingCtrl), 32'h0);
  end
  reg_read(0, RegIrqStatus, data);
  check_eq("IRQ_STATUS bits 12 to 14 after the ring register checks",
           data[IrqAxiError:IrqMeasWritten], 3'b000);
endtask

// ---------------------------------------------------------------------------
// Measurement records in memory

// Core cycle of each memory model at every sample edge, indexed like sample_edges
longint unsigned edge_mem_cycle[Instances][$];

always @(posedge sample_clk) begin
  edge_mem_cycle[0].push_back(u_mem.cycle);
  edge_mem_cycle[1].push_back(u_mem_peer.cycle);
end

// First rise of irq_meas_o after a point set by the test, in memory cycles
longint irq_meas_rise[Instances] = '{-1, -1};
always @(posedge core_clk[0]) if (irq_meas[0] && irq_meas_rise[0] < 0) irq_meas_rise[0] = u_mem.cycle;
always @(posedge core_clk[1])
  if (irq_meas[1] && irq_meas_rise[1] < 0) irq_meas_rise[1] = u_mem_peer.cycle;

typedef struct {
  longint          edge_at;
  longint          sample;
  bit              sync;
} epoch_mark_t;

typedef struct {
  longint unsigned index;
  longint unsigned reported;
  int unsigned     number;
  bit              sync;
  longint          edge_at;
} meas_expect_t;

// One record's writes as the memory answered them
typedef struct {
  longint unsigned addr;
  longint unsigned aw_cycle;
  longint unsigned b_cycle;
  int              beats;
  bit              error;
} record_write_t;

record_write_t record_writes[Instances][$];
int            log_position [Instances];

function automatic logic [127:0] memory_beat(int inst, longint unsigned addr);
  return inst == 0 ? u_mem.read_beat(addr) : u_mem_peer.read_beat(addr);
endfunction

function automatic int memory_log_size(int inst);
  return inst == 0 ? u_mem.done_log.size() : u_mem_peer.done_log.size();
endfunction

function automatic bz_tb_axi_pkg::bz_tb_burst_t memory_log(int inst, int k);
  return inst == 0 ? u_mem.done_log[k] : u_mem_peer.done_log[k];
endfunction

// Groups the answered bursts into records. A burst at the start of a slot
// opens a record, every other burst must follow the last one.
function automatic void gather_record_writes(int inst, longint unsigned base, int slots);
  while (log_position[inst] < memory_log_size(inst)) begin
    bz_tb_axi_pkg::bz_tb_burst_t burst = memory_log(inst, log_position[inst]);
    longint unsigned offset = burst.addr - base;
    log_position[inst]++;
    if (burst.addr < base || offset >= longint'(slots) * MeasRecordBytes) begin
      fail($sformatf("instance %0d: burst at 0x%0h outside the ring at 0x%0h of %0d slots", inst,
                     burst.addr, base, slots));
      continue;
    end
    if (offset % MeasRecordBytes == 0) begin
      record_writes[inst].push_back('{burst.addr, burst.aw_cycle, 0, 0, 0});
    end else if (record_writes[inst].size() == 0 ||
                 burst.addr != record_writes[inst][$].addr + 16 * record_writes[inst][$].beats) begin
      fail($sformatf("instance %0d: burst at 0x%0h does not follow the record's last burst", inst,
                     burst.addr));
      continue;
    end
    record_writes[inst][$].beats += burst.beats;
    record_writes[inst][$].b_cycle = burst.b_cycle;
    if (burst.resp != 2'b00) record_writes[inst][$].error = 1'b1;
    if (record_writes[inst][$].beats > MeasRecordBeats)
      fail($sformatf("instance %0d: record at 0x%0h written with %0d beats", inst,
                     record_writes[inst][$].addr, record_writes[inst][$].beats));
  end
endfunction

// Epoch starts in the sample stream from first_edge on, by accepted sample
function automatic void decode_epochs(int inst, int first_edge, output epoch_mark_t marks[$]);
  chandle decoder = bz_fm_new(int'(BZ_CFG_DEFAULT.ring_blocks));
  longint sample = 0;
  marks.delete();
  bz_fm_mark_reset(decoder);
  for (int e = first_edge; e < sample_edges.size(); e++) begin
    logic rst_n = inst == 0 ? sample_edges[e].rst_n_master : sample_edges[e].rst_n_peer;
    bit accepted = sample_edges[e].valid && rst_n;
    int start = 0, cont = 0;
    void'(bz_fm_mark_edge(decoder, int'(accepted), int'(sample_edges[e].epoch), start, cont));
    if (accepted) begin
      if (start) marks.push_back('{e, sample, 1'b0});
      else if (cont && marks.size() > 0 && marks[$].sample == sample - 1) marks[$].sync = 1'b1;
      sample++;
    end
  end
  bz_fm_free(decoder);
endfunction

// Records expected since the core's reset. Index 0 is accepted sample
// first_sample, the first sync epoch at or after sync_edge applies
// sync_value, and only epochs below index_limit have closed blocks.
function automatic void expected_records(int inst, int first_edge, longint first_sample,
                                         longint sync_edge, logic [63:0] sync_value,
                                         longint unsigned index_limit,
                                         output meas_expect_t records[$]);
  epoch_mark_t marks[$];
  longint unsigned sync_index = '1;
  records.delete();
  decode_epochs(inst, first_edge, marks);
  foreach (marks[k]) begin
    meas_expect_t record;
    if (marks[k].sample < first_sample) continue;
    record.index = marks[k].sample - first_sample;
    if (record.index >= index_limit) break;
    record.sync = sync_edge >= 0 && marks[k].sync && marks[k].edge_at >= sync_edge &&
        sync_index == '1;
    if (record.sync) sync_index = record.index;
    record.reported = (sync_index != '1 && record.index >= sync_index) ?
        record.index + (sync_value - sync_index) : record.index;
    record.number = records.size();
    record.edge_at = marks[k].edge_at;
    records.push_back(record);
  end
endfunction

// Header beats of one record slot
function automatic void check_meas_header(int inst, longint unsigned addr, meas_expect_t expected,
                                          bit time_lost, string what);
  logic [127:0] header = '0;
  header[31:0] = expected.number;
  header[39:32] = 8'(NumChannels);
  header[40] = expected.sync;
  header[42] = time_lost;
  if (memory_beat(inst, addr) !== {expected.index, expected.reported} ||
      memory_beat(inst, addr + 16) !== header)
    fail($sformatf(
         "instance %0d: %s at 0x%0h: expected index %0d reported 0x%0h header 0x%0h, seen beat 0 0x%032h beat 1 0x%032h",
         inst, what, addr, expected.index, expected.reported, header, memory_beat(inst, addr),
         memory_beat(inst, addr + 16)));
endfunction

// One record slot in memory: header as expected, every channel beat 0
function automatic void check_meas_record(int inst, longint unsigned addr, meas_expect_t expected,
                                          bit time_lost, string what);
  logic [127:0] beat;
  int nonzero = 0;
  check_meas_header(inst, addr, expected, time_lost, what);
  for (int b = 2; b < MeasRecordBeats; b++) begin
    beat = memory_beat(inst, addr + 16 * b);
    if (beat !== '0) begin
      if (nonzero == 0)
        fail($sformatf("instance %0d: %s at 0x%0h: channel beat %0d is 0x%032h, expected 0", inst,
                       what, addr, b, beat));
      nonzero++;
    end
  end
endfunction

function automatic int find_record(meas_expect_t records[$], longint unsigned index);
  foreach (records[k]) if (records[k].index == index) return k;
  return -1;
endfunction

// Latency of a written record from its epoch sample's FIFO write
function automatic longint record_latency(int inst, record_write_t written, meas_expect_t expected);
  return longint'(written.b_cycle) - longint'(edge_mem_cycle[inst][expected.edge_at]);
endfunction

task automatic ring_setup(int inst, int ring, logic [63:0] base, int slots);
  reg_write(inst, ring_reg(ring, RingBaseLo), base[31:0]);
  reg_write(inst, ring_reg(ring, RingBaseHi), base[63:32]);
  reg_write(inst, ring_reg(ring, RingSize), slots);
  reg_write(inst, ring_reg(ring, RingCtrl), 32'h1);
endtask

function automatic logic [63:0] random_base();
  logic [63:0] base = {32'($urandom), 32'($urandom)};
  base[63:40] = '0;
  base[3:0] = '0;
  return base;
endfunction

// Memory model in place of the responder. Profile 0 is the slowest memory
// for which the 4,096-cycle bound is given (data taken every cycle, each
// burst answered within 900 cycles of its last beat), profile 1 is heavier.
bit latency_bound[Instances];

task automatic use_memory(int inst, int profile);
  axi_use_memory[inst] = 1'b1;
  latency_bound[inst]  = profile == 0;
  if (inst == 0) begin
    u_mem.set_seed(seed);
    if (profile == 0) begin
      u_mem.set_always_ready();
      u_mem.b_delay_max = 800;
    end else u_mem.set_heavy_backpressure();
  end else begin
    u_mem_peer.set_seed(seed + 17);
    if (profile == 0) begin
      u_mem_peer.set_always_ready();
      u_mem_peer.b_delay_max = 800;
    end else u_mem_peer.set_heavy_backpressure();
  end
  record_writes[inst].delete();
  log_position[inst] = memory_log_size(inst);
endtask

// Slots below WR_PTR must have all their write responses
task automatic check_wr_ptr(int inst, longint unsigned base, int slots, int first_record);
  logic [31:0] wr_ptr;
  int complete = 0;
  reg_read(inst, ring_reg(RingMeas, RingWrPtr), wr_ptr);
  gather_record_writes(inst, base, slots);
  for (int k = first_record; k < record_writes[inst].size(); k++)
    if (record_writes[inst][k].beats == MeasRecordBeats) complete++;
  if (int'(wr_ptr) > complete)
    fail($sformatf("instance %0d: RING1_WR_PTR %0d with %0d records answered in memory", inst,
                   wr_ptr, complete));
endtask

task automatic test_meas_records();
  chandle      model = bz_fm_new(int'(BZ_CFG_DEFAULT.ring_blocks));
  front_cfg_t  cfg = random_front_cfg();
  logic [63:0] base = random_base();
  int          slots = 40;
  int          blocks = 60;
  int first_edge;
  meas_expect_t expected[$];
  longint      latency_max = 0;
  logic [31:0] data;

  watchdog_limit = 2_000_000;
  reset_all(2'b01);
  use_memory(0, seed % 2 == 0);
  configure_front(0, model, cfg);
  ring_setup(0, RingMeas, base, slots);
  reg_write(0, RegIrqEnable, 32'h1 << IrqMeasWritten);
  reg_write(0, RegSyncCtrl, 32'h1);
  bz_fm_sync_cmd(model, 1, 0);
  wait_status(0, StatusSyncArmed, 1'b1, 20, "arm");
  bz_fm_mark_reset(model);
  irq_meas_rise[0] = -1;

  first_edge = sample_edges.size();
  plan_epochs(first_edge, first_edge + blocks * BlockSamples, 300, 500);
  sample_budget = blocks * BlockSamples + 8;
  start_samples(90);
  while (sample_budget != 0) begin
    check_wr_ptr(0, base, slots, 0);
    core_wait(0, 100);
  end
  stop_samples();
  sample_budget = -1;

  // the stream against the front-end model, then the records
  expected_records(0, first_edge, 0, first_edge, cfg.sync_value, blocks * BlockSamples, expected);
  wait_reg_at_least(0, ring_reg(RingMeas, RingWrPtr), expected.size(), 400, "records written");
  core_wait(0, 100);
  check_wr_ptr(0, base, slots, 0);
  feed_marks_and_samples(model, 0, first_edge, sample_edges.size(), first_edge);
  compare_stream(0, model);
  $display("meas_records: %0d epochs, %0d records in memory", expected.size(),
           record_writes[0].size());
  if (expected.size() < 5 || expected.size() >= slots)
    fail($sformatf("bench: %0d epochs in the stream", expected.size()));
  if (record_writes[0].size() != expected.size())
    fail($sformatf("%0d records written, %0d epochs", record_writes[0].size(), expected.size()));

  foreach (expected[n]) begin
    longint unsigned addr = base + n * MeasRecordBytes;
    check_meas_record(0, addr, expected[n], 1'b0, $sformatf("record %0d", n));
    if (n < record_writes[0].size()) begin
      longint latency = record_latency(0, record_writes[0][n], expected[n]);
      if (record_writes[0][n].addr != addr || record_writes[0][n].beats != MeasRecordBeats ||
          record_writes[0][n].error)
        fail($sformatf("record %0d written at 0x%0h with %0d beats, expected 0x%0h", n,
                       record_writes[0][n].addr, record_writes[0][n].beats, addr));
      if (latency > 4096 && latency_bound[0])
        fail($sformatf("record %0d (index %0d) in memory %0d cycles after its epoch sample", n,
                       expected[n].index, latency));
      if (latency > latency_max) latency_max = latency;
    end
  end
  $display("meas_records: worst latency %0d cycles from the epoch sample's FIFO write%s",
           latency_max, latency_bound[0] ? "" : " (beyond the bound's memory, not checked)");
  u_mem.report();

  // registers and interrupts
  expect_reg(0, ring_reg(RingMeas, RingWrPtr), expected.size(), "RING1_WR_PTR");
  expect_reg(0, ring_reg(RingMeas, RingStatus), 0, "RING1_STATUS");
  expect_reg(0, ring_reg(RingMeas, RingDrops), 0, "RING1_DROPS");
  expect_reg(0, ring_reg(RingDump, RingDrops), 0, "RING0_DROPS");
  expect_reg(0, RegMeasRecords, expected.size(), "MEAS_RECORDS");
  expect_reg(0, RegMeasLost, 0, "MEAS_LOST");
  reg_read(0, RegIrqStatus, data);
  check_eq("IRQ_STATUS bits 11 to 14", data[IrqAxiError:IrqLockLost], 4'b0010);
  if (record_writes[0].size() > 0) begin
    longint first_b = longint'(record_writes[0][0].b_cycle);
    if (irq_meas_rise[0] <= first_b || irq_meas_rise[0] > first_b + 8)
      fail($sformatf("irq_meas_o rose at cycle %0d, first record answered at %0d",
                     irq_meas_rise[0], first_b));
  end
  if (irq_meas[0] !== 1'b1) fail("irq_meas_o low with MEAS_WRITTEN set and enabled");
  if (irq[0] !== 1'b0) fail("irq_o high with only MEAS_WRITTEN enabled");
  reg_write(0, RegIrqEnable, 32'h1 << IrqMeasWritten | 32'h1 << IrqRecordDropped);
  check_irq_line(0, "MEAS_WRITTEN and RECORD_DROPPED enabled");
  reg_write(0, RegIrqStatus, 32'h1 << IrqMeasWritten);
  core_wait(0, 4);
  if (irq_meas[0] !== 1'b0) fail("irq_meas_o high after W1C of MEAS_WRITTEN");
  bz_fm_free(model);
  epoch_plan.delete();
endtask

// A ring of three slots holds two records
task automatic test_meas_ring_full();
  logic [63:0] base = random_base();
  int          slots = 3;
  int first_edge;
  meas_expect_t expected[$];
  logic [31:0] records, drops, drops_again, status, previous;
  int          slot_two, slot_zero;
  logic [127:0] header;

  watchdog_limit = 3_000_000;
  reset_all(2'b01);
  use_memory(0, seed % 2 == 0);
  ring_setup(0, RingMeas, base, slots);
  reg_write(0, RegIrqEnable, 32'h1 << IrqRecordDropped);
  first_edge = sample_edges.size();
  plan_epochs(first_edge, first_edge + 40_000, 300, 500);
  start_samples(90);

  // two records, then drops
  wait_reg_at_least(0, RegMeasRecords, 5, 1000, "records formed");
  do begin
    reg_read(0, ring_reg(RingMeas, RingDrops), drops);
    reg_read(0, RegMeasRecords, records);
    reg_read(0, ring_reg(RingMeas, RingDrops), drops_again);
  end while (drops != drops_again);
  check_eq("RING1_DROPS with the ring full", drops, records - 2);
  expect_reg(0, ring_reg(RingMeas, RingWrPtr), 2, "RING1_WR_PTR with the ring full");
  reg_read(0, ring_reg(RingMeas, RingStatus), status);
  check_eq("RING1_STATUS with the ring full", status, 32'h2);
  reg_read(0, RegIrqStatus, status);
  if (!status[IrqRecordDropped]) fail("RECORD_DROPPED not set with the ring full");
  if (irq[0] !== 1'b1) fail("irq_o low with RECORD_DROPPED set and enabled");
  gather_record_writes(0, base, slots);
  check_eq("records written into a full ring", record_writes[0].size(), 2);
  expected_records(0, first_edge, 0, -1, '0, '1, expected);
  check_meas_record(0, base, expected[0], 1'b0, "record 0");
  check_meas_record(0, base + MeasRecordBytes, expected[1], 1'b0, "record 1");

  // the host frees two slots
  reg_read(0, RegMeasRecords, previous);
  reg_write(0, ring_reg(RingMeas, RingRdPtr), 2);
  wait_reg_at_least(0, RegMeasRecords, previous + 4, 1000, "records after RD_PTR moved");
  stop_samples();
  core_wait(0, 6000);
  expect_reg(0, ring_reg(RingMeas, RingWrPtr), 1, "RING1_WR_PTR after two more records");
  expect_reg(0, ring_reg(RingMeas, RingStatus), 32'h2, "RING1_STATUS full again");
  do begin
    reg_read(0, ring_reg(RingMeas, RingDrops), drops);
    reg_read(0, RegMeasRecords, records);
    reg_read(0, ring_reg(RingMeas, RingDrops), drops_again);
  end while (drops != drops_again);
  check_eq("RING1_DROPS after the second fill", drops, records - 4);
  expect_reg(0, RegMeasLost, 0, "MEAS_LOST");

  expected_records(0, first_edge, 0, -1, '0, '1, expected);
  check_meas_record(0, base + MeasRecordBytes, expected[1], 1'b0, "record 1 at the end");
  gather_record_writes(0, base, slots);
  check_eq("records written in all", record_writes[0].size(), 4);
  header = memory_beat(0, base + 2 * MeasRecordBytes);
  slot_two = find_record(expected, header[127:64]);
  header = memory_beat(0, base);
  slot_zero = find_record(expected, header[127:64]);
  if (slot_two < int'(previous) || slot_zero != slot_two + 1)
    fail($sformatf(
         "after RD_PTR moved with %0d records formed: slot 2 holds epoch %0d, slot 0 epoch %0d",
         previous, slot_two, slot_zero));
  else begin
    check_meas_record(0, base + 2 * MeasRecordBytes, expected[slot_two], 1'b0, "slot 2");
    check_meas_record(0, base, expected[slot_zero], 1'b0, "slot 0 again");
  end
  foreach (record_writes[0][k])
    if (record_writes[0][k].beats != MeasRecordBeats || record_writes[0][k].error)
      fail($sformatf("record write %0d at 0x%0h: %0d beats", k, record_writes[0][k].addr,
                     record_writes[0][k].beats));
  epoch_plan.delete();
endtask

// An error response stops the ring until it is disabled and enabled
task automatic test_meas_axi_error();
  logic [63:0] base = random_base();
  int          slots = 8;
  int first_edge;
  meas_expect_t expected[$];
  logic [31:0] records, drops, drops_again, status;
  longint unsigned error_b = 0;
  int          restart;

  watchdog_limit = 3_000_000;
  reset_all(2'b01);
  use_memory(0, 0);
  ring_setup(0, RingMeas, base, slots);
  reg_write(0, RegIrqEnable, 32'h1 << IrqAxiError);
  if (seed % 2 == 1)
    u_mem.inject_error_in(base + MeasRecordBytes + 512, base + 2 * MeasRecordBytes, 2'b10);
  else u_mem.inject_error_in(base + MeasRecordBytes, base + MeasRecordBytes + 16, 2'b11);
  first_edge = sample_edges.size();
  plan_epochs(first_edge, first_edge + 60_000, 300, 500);
  start_samples(90);

  // record 0 goes through, record 1 meets the error
  wait_reg_at_least(0, ring_reg(RingMeas, RingWrPtr), 1, 1000, "first record");
  reg_write(0, RegIrqStatus, 32'h1 << IrqMeasWritten);
  wait_reg_at_least(0, RegMeasRecords, 5, 1000, "records formed");
  do begin
    reg_read(0, ring_reg(RingMeas, RingDrops), drops);
    reg_read(0, RegMeasRecords, records);
    reg_read(0, ring_reg(RingMeas, RingDrops), drops_again);
  end while (drops != drops_again);
  check_eq("RING1_DROPS after the error", drops, records - 2);
  expect_reg(0, ring_reg(RingMeas, RingWrPtr), 1, "RING1_WR_PTR after the error");
  expect_reg(0, ring_reg(RingMeas, RingStatus), 32'h1, "RING1_STATUS.ERROR");
  reg_read(0, RegIrqStatus, status);
  check_eq("IRQ_STATUS bits 12 to 14 after the error", status[IrqAxiError:IrqMeasWritten], 3'b110);
  if (irq[0] !== 1'b1) fail("irq_o low with AXI_ERROR set and enabled");
  if (u_mem.pending_errors() != 0) fail("bench: the error was not injected");

  // no burst is started after the error response, none reaches a later slot
  gather_record_writes(0, base, slots);
  foreach (record_writes[0][k]) begin
    if (record_writes[0][k].error) error_b = record_writes[0][k].b_cycle;
    if (record_writes[0][k].addr >= base + 2 * MeasRecordBytes)
      fail($sformatf("record written at 0x%0h after the ring stopped", record_writes[0][k].addr));
  end
  check_eq("record writes before the restart", record_writes[0].size(), 2);
  for (int k = 0; k < u_mem.done_log.size(); k++)
    if (error_b != 0 && u_mem.done_log[k].aw_cycle > error_b)
      fail($sformatf("burst at 0x%0h issued at cycle %0d, after the error response at %0d",
                     u_mem.done_log[k].addr, u_mem.done_log[k].aw_cycle, error_b));

  // disable clears ERROR, enable restarts from slot 0
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h0);
  expect_reg(0, ring_reg(RingMeas, RingStatus), 32'h4, "RING1_STATUS after disabling");
  reg_read(0, RegMeasRecords, records);
  restart = record_writes[0].size();
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h1);
  expect_reg(0, ring_reg(RingMeas, RingWrPtr), 0, "RING1_WR_PTR after enabling");
  wait_reg_at_least(0, ring_reg(RingMeas, RingWrPtr), 2, 1000, "records after the restart");
  stop_samples();
  core_wait(0, 6000);
  expected_records(0, first_edge, 0, -1, '0, '1, expected);
  gather_record_writes(0, base, slots);
  for (int k = 0; k < 2; k++) begin
    logic [127:0] header = memory_beat(0, base + k * MeasRecordBytes);
    int n = find_record(expected, header[127:64]);
    if (n < int'(records)) fail($sformatf("slot %0d after the restart holds epoch %0d", k, n));
    else check_meas_record(0, base + k * MeasRecordBytes, expected[n], 1'b0, "after restart");
    if (restart + k >= record_writes[0].size() ||
        record_writes[0][restart+k].beats != MeasRecordBeats)
      fail($sformatf("record %0d after the restart not written whole", k));
  end
  reg_read(0, RegIrqStatus, status);
  if (!status[IrqMeasWritten]) fail("MEAS_WRITTEN not set after the restart");
  epoch_plan.delete();
endtask

// Two instances on one epoch net, armed on either side of an epoch, give
// every epoch after the sync the same reported index
task automatic test_meas_sync_two();
  localparam int Period = 500;
  accepted_t samples[$];
  logic [63:0] base[Instances];
  logic [63:0] value = {32'($urandom), 32'($urandom)};
  int first_edge, send_edge, arm_edge[2];
  int first_sample[Instances];
  int first = seed % 2 == 1 ? 0 : 1;
  meas_expect_t expected[Instances][$];
  longint latency_max = 0;
  int matched = 0;

  watchdog_limit = 6_000_000;
  epoch_from_master = 1'b1;
  reset_all(2'b11);
  for (int inst = 0; inst < Instances; inst++) begin
    use_memory(inst, 0);
    base[inst] = random_base();
  end
  ring_setup(0, RingMeas, base[0], 64);
  reg_write(0, RegEpochPeriod, Period);
  u_epoch_check.period = Period;
  reg_write(0, RegEpochCtrl, 32'h1);
  first_edge = sample_edges.size();
  start_samples(95);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "master timer");

  // the peer restarts, so its internal indices differ from the master's
  sample_wait($urandom_range(200, 900));
  core_reset_alone(1, 20);
  core_wait(1, 4);
  wait_status(1, StatusFifoOpen, 1'b1, 100, "peer FIFO after core reset");
  u_mem_peer.clear_memory();
  ring_setup(1, RingMeas, base[1], 64);
  sample_wait(200);
  collect_accepted(0, first_edge, samples);
  for (int inst = 0; inst < Instances; inst++) begin
    first_sample[inst] = find_in_samples(inst, 0, samples, 0, samples.size() - 64, 48);
    if (beats[inst].size() < 48 || beats[inst][0].index != 0 || first_sample[inst] < 0) begin
      fail($sformatf("instance %0d: first beats not found in the sample stream", inst));
      return;
    end
  end

  // arm one instance before an epoch and the other just after it
  for (int inst = 0; inst < Instances; inst++) begin
    reg_write(inst, RegSyncValueLo, value[31:0]);
    reg_write(inst, RegSyncValueHi, value[63:32]);
  end
  @(posedge epoch_out[0]);
  sample_wait(Period - 40);
  arm_edge[0] = sample_edges.size();
  reg_write(first, RegSyncCtrl, 32'h1);
  @(posedge epoch_out[0]);
  sample_wait(2);
  arm_edge[1] = sample_edges.size();
  reg_write(1 - first, RegSyncCtrl, 32'h1);
  wait_status(0, StatusSyncArmed, 1'b1, 20, "master armed");
  wait_status(1, StatusSyncArmed, 1'b1, 20, "peer armed");
  send_edge = sample_edges.size();
  reg_write(0, RegSyncCtrl, 32'h4);
  wait_status(0, StatusSyncArmed, 1'b0, 3000, "master sync applied");
  wait_status(1, StatusSyncArmed, 1'b0, 100, "peer sync applied");
  sample_wait(4 * Period);
  stop_samples();
  core_wait(0, 8000);

  // records against the decoded epochs, then across the instances
  for (int inst = 0; inst < Instances; inst++) begin
    longint unsigned last_index;
    logic [63:0] count;
    reg_read64(inst, RegSampleCountLo, count);
    last_index = (count / BlockSamples) * BlockSamples;
    expected_records(inst, first_edge, first_sample[inst], send_edge, value, last_index,
                     expected[inst]);
    gather_record_writes(inst, base[inst], 64);
    expect_reg(inst, ring_reg(RingMeas, RingWrPtr), expected[inst].size(), "RING1_WR_PTR");
    expect_reg(inst, ring_reg(RingMeas, RingDrops), 0, "RING1_DROPS");
    expect_reg(inst, RegMeasLost, 0, "MEAS_LOST");
    if (record_writes[inst].size() != expected[inst].size())
      fail($sformatf("instance %0d: %0d records written, %0d expected", inst,
                     record_writes[inst].size(), expected[inst].size()));
    foreach (expected[inst][n]) begin
      check_meas_record(inst, base[inst] + n * MeasRecordBytes, expected[inst][n], 1'b0,
                        $sformatf("record %0d", n));
      if (n < record_writes[inst].size()) begin
        longint latency = record_latency(inst, record_writes[inst][n], expected[inst][n]);
        if (latency > 4096 && latency_bound[inst])
          fail($sformatf("instance %0d record %0d in memory %0d cycles after its epoch sample",
                         inst, n, latency));
        if (latency > latency_max) latency_max = latency;
      end
    end
  end
  foreach (expected[0][n]) begin
    longint unsigned peer_index = expected[0][n].index + first_sample[0] - first_sample[1];
    int m = find_record(expected[1], peer_index);
    logic [127:0] master_beat = memory_beat(0, base[0] + n * MeasRecordBytes);
    logic [127:0] peer_beat;
    if (m < 0 || expected[0][n].edge_at < send_edge) continue;
    peer_beat = memory_beat(1, base[1] + m * MeasRecordBytes);
    begin
      matched++;
      if (master_beat[63:0] !== peer_beat[63:0])
        fail($sformatf("epoch at edge %0d: reported index 0x%0h on the master, 0x%0h on the peer",
                       expected[0][n].edge_at, master_beat[63:0], peer_beat[63:0]));
    end
  end
  if (matched < 3) fail($sformatf("only %0d epochs after the sync in both rings", matched));
  $display("meas_sync_two: %0d records on the master, %0d on the peer, %0d compared, worst latency %0d",
           expected[0].size(), expected[1].size(), matched, latency_max);
endtask

// Core reset while a record is being written, an access in the first cycle after it
task automatic test_meas_reset();
  logic [63:0] base = random_base();
  logic [63:0] base_after = random_base();
  int          slots = 16;
  int first_edge, after_edge, cut;
  int          first_sample;
  accepted_t   samples[$];
  meas_expect_t expected[$];
  logic [31:0] data;
  logic        slverr;
  longint unsigned last_index;
  logic [63:0] count;

  watchdog_limit = 3_000_000;
  reset_all(2'b01);
  use_memory(0, 1);
  ring_setup(0, RingMeas, base, slots);
  first_edge = sample_edges.size();
  plan_epochs(first_edge, first_edge + 80_000, 300, 500);
  start_samples(90);

  // reset in the middle of the second record's data
  cut = $urandom_range(10, 90);
  wait (u_mem.w_count >= MeasRecordBeats + cut);
  core_wait(0, $urandom_range(3));
  if (u_mem.w_count >= 2 * MeasRecordBeats) fail("bench: the second record was already written");
  #($urandom_range(100, 700));
  core_reset_alone(0, $urandom_range(2, 12));
  u_apb.strict_timing = 1'b0;
  u_apb.start_now = 1'b1;
  u_apb.read(RegMeasRecords, data, slverr);
  u_apb.strict_timing = 1'b1;
  if (slverr || data !== 0)
    fail($sformatf("MEAS_RECORDS read in the first cycle after reset: 0x%08h PSLVERR=%0b", data,
                   slverr));
  after_edge = sample_edges.size();
  core_wait(0, 4);
  wait_status(0, StatusFifoOpen, 1'b1, 100, "FIFO after core reset");
  for (int k = 0; k < NumRings; k++) begin
    expect_reg(0, ring_reg(k, RingCtrl), 0, "RING_CTRL after reset");
    expect_reg(0, ring_reg(k, RingWrPtr), 0, "RING_WR_PTR after reset");
    expect_reg(0, ring_reg(k, RingBaseLo), 0, "RING_BASE_LO after reset");
    expect_reg(0, ring_reg(k, RingSize), RingSizeReset, "RING_SIZE after reset");
  end
  if (!u_mem.idle()) fail("memory model still has bursts after the reset");

  // records start again from sequence 0 in a new ring
  record_writes[0].delete();
  log_position[0] = memory_log_size(0);
  ring_setup(0, RingMeas, base_after, slots);
  sample_wait(5000);
  stop_samples();
  core_wait(0, 6000);

  collect_accepted(0, after_edge, samples);
  first_sample = find_in_samples(0, 0, samples, 0, samples.size() - 64, 48);
  if (beats[0].size() < 48 || beats[0][0].index != 0 || first_sample < 0) begin
    fail("first beats after the reset not found in the sample stream");
    return;
  end
  reg_read64(0, RegSampleCountLo, count);
  last_index = (count / BlockSamples) * BlockSamples;
  expected_records(0, after_edge, first_sample, -1, '0, last_index, expected);
  gather_record_writes(0, base_after, slots);
  $display("meas_reset: cut after %0d beats of the second record, %0d records after the reset",
           cut, expected.size());
  if (expected.size() < 3) fail($sformatf("bench: %0d epochs after the reset", expected.size()));
  check_eq("records written after the reset", record_writes[0].size(), expected.size());
  expect_reg(0, ring_reg(RingMeas, RingWrPtr), expected.size(), "RING1_WR_PTR after the reset");
  expect_reg(0, RegMeasRecords, expected.size(), "MEAS_RECORDS after the reset");
  expect_reg(0, ring_reg(RingMeas, RingDrops), 0, "RING1_DROPS after the reset");
  foreach (expected[n])
    check_meas_record(0, base_after + n * MeasRecordBytes, expected[n], 1'b0, $sformatf(
                      "record %0d after the reset", n));
  epoch_plan.delete();
endtask

// A core reset between two beats of a burst while earlier bursts wait for
// their responses. The memory is reset with the core, as an interconnect
// would be. The write valids and BREADY fall with the reset pin and stay low
// through the reset, no beat of the cut burst follows it, and the write
// channels stay idle until the host enables a ring again, which then starts
// from its reset state. A register read lands in the first cycle after the
// reset.
task automatic test_reset_mid_burst();
  logic [63:0]     base = random_base();
  logic [63:0]     base_after = random_base();
  int              slots = 16;
  int              first_edge;
  int              after_edge;
  int              first_sample;
  int              cut_beat;
  int              beats_taken;
  int              hold;
  int unsigned     outstanding_at_cut;
  int unsigned     aw_at_reset;
  int unsigned     w_at_reset;
  longint unsigned waited;
  bit              bready_low;
  accepted_t       samples[$];
  meas_expect_t    expected[$];
  logic [31:0]     data;
  logic            slverr;
  longint unsigned last_index;
  logic [63:0]     count;

  watchdog_limit = 3_000_000;
  reset_all(2'b01);
  use_memory(0, 0);
  ring_setup(0, RingMeas, base, slots);
  first_edge = sample_edges.size();
  plan_epochs(first_edge, first_edge + 80_000, 300, 500);
  start_samples(90);

  // An edge that takes a beat of a burst other than its last, while an
  // earlier burst still waits for its response
  cut_beat = $urandom_range(1, 14);
  beats_taken = 0;
  waited = u_mem.cycle;
  forever begin
    @(posedge core_clk[0]);
    if (axi_req[0].w_valid && axi_rsp[0].w_ready) begin
      beats_taken = axi_req[0].w.last ? 0 : beats_taken + 1;
      if (beats_taken >= cut_beat && u_mem.outstanding >= 2) break;
    end
    if (u_mem.cycle - waited > 400_000) begin
      fail("bench: no burst to cut with a response outstanding");
      return;
    end
  end

  // Reset pin down between that edge and the next
  #($urandom_range(100, 700));
  outstanding_at_cut = u_mem.outstanding;
  aw_at_reset = u_mem.aw_count;
  w_at_reset = u_mem.w_count;
  core_rst_n[0] = 1'b0;
  #1;
  if (axi_req[0].aw_valid !== 1'b0 || axi_req[0].w_valid !== 1'b0 || axi_req[0].b_ready !== 1'b0)
    fail($sformatf("right after the reset pin fell: aw_valid=%0b w_valid=%0b b_ready=%0b",
                   axi_req[0].aw_valid, axi_req[0].w_valid, axi_req[0].b_ready));
  hold = $urandom_range(2, 12);
  for (int k = 0; k < hold; k++) begin
    @(posedge core_clk[0]);
    if (axi_req[0].aw_valid !== 1'b0 || axi_req[0].w_valid !== 1'b0 ||
        axi_req[0].b_ready !== 1'b0)
      fail($sformatf("in reset: aw_valid=%0b w_valid=%0b b_ready=%0b", axi_req[0].aw_valid,
                     axi_req[0].w_valid, axi_req[0].b_ready));
  end
  @(posedge core_clk[0]);
  core_rst_n[0] <= 1'b1;
  beats[0].delete();
  descs[0].delete();
  beat_cycles[0].delete();
  releases[0].delete();

  u_apb.strict_timing = 1'b0;
  u_apb.start_now = 1'b1;
  u_apb.read(ring_reg(RingMeas, RingStatus), data, slverr);
  u_apb.strict_timing = 1'b1;
  if (slverr || data !== 32'h4)
    fail($sformatf("RING1_STATUS read in the first cycle after reset: 0x%08h PSLVERR=%0b", data,
                   slverr));
  after_edge = sample_edges.size();

  // Every ring disabled: nothing on the write channels, BREADY back high
  bready_low = 1'b0;
  fork
    for (int k = 0; k < 400; k++) begin
      @(posedge core_clk[0]);
      if (axi_req[0].aw_valid !== 1'b0 || axi_req[0].w_valid !== 1'b0)
        fail($sformatf("write channel active %0d cycles after the reset with every ring disabled",
                       k));
      if (k >= 4 && axi_req[0].b_ready !== 1'b1) bready_low = 1'b1;
    end
    begin
      core_wait(0, 4);
      wait_status(0, StatusFifoOpen, 1'b1, 100, "FIFO after core reset");
      for (int k = 0; k < NumRings; k++) begin
        expect_reg(0, ring_reg(k, RingCtrl), 0, "RING_CTRL after reset");
        expect_reg(0, ring_reg(k, RingWrPtr), 0, "RING_WR_PTR after reset");
        expect_reg(0, ring_reg(k, RingStatus), 32'h4, "RING_STATUS after reset");
      end
    end
  join
  if (bready_low) fail("BREADY low after the reset");
  if (u_mem.aw_count != aw_at_reset || u_mem.w_count != w_at_reset)
    fail($sformatf("%0d addresses and %0d beats after the reset, before any ring was enabled",
                   u_mem.aw_count - aw_at_reset, u_mem.w_count - w_at_reset));
  if (!u_mem.idle()) fail("memory model still has bursts after the reset");

  // Records start again from sequence 0 in a new ring
  record_writes[0].delete();
  log_position[0] = memory_log_size(0);
  ring_setup(0, RingMeas, base_after, slots);
  sample_wait(5000);
  stop_samples();
  core_wait(0, 6000);

  collect_accepted(0, after_edge, samples);
  first_sample = find_in_samples(0, 0, samples, 0, samples.size() - 64, 48);
  if (beats[0].size() < 48 || beats[0][0].index != 0 || first_sample < 0) begin
    fail("first beats after the reset not found in the sample stream");
    return;
  end
  reg_read64(0, RegSampleCountLo, count);
  last_index = (count / BlockSamples) * BlockSamples;
  expected_records(0, after_edge, first_sample, -1, '0, last_index, expected);
  gather_record_writes(0, base_after, slots);
  $display("reset_mid_burst: cut after beat %0d of a burst, %0d bursts outstanding, %0d records after the reset",
           beats_taken, outstanding_at_cut, expected.size());
  if (outstanding_at_cut < 2)
    fail($sformatf("bench: %0d bursts outstanding at the cut", outstanding_at_cut));
  if (expected.size() < 3) fail($sformatf("bench: %0d epochs after the reset", expected.size()));
  check_eq("records written after the reset", record_writes[0].size(), expected.size());
  expect_reg(0, ring_reg(RingMeas, RingWrPtr), expected.size(), "RING1_WR_PTR after the reset");
  expect_reg(0, RegMeasRecords, expected.size(), "MEAS_RECORDS after the reset");
  expect_reg(0, ring_reg(RingMeas, RingDrops), 0, "RING1_DROPS after the reset");
  foreach (expected[n])
    check_meas_record(0, base_after + n * MeasRecordBytes, expected[n], 1'b0, $sformatf(
                      "record %0d after the reset", n));
  epoch_plan.delete();
endtask

// Tests of the top-level testbench, included in tb_top

function automatic void add_reg(string name, logic [31:0] offset, access_e access,
                                logic [31:0] reset, logic [31:0] mask);
  reg_table.push_back('{name, offset, access, reset, mask});
endfunction

function automatic void build_reg_table();
  add_reg("ID", RegId, AccessRo, IdValue, '1);
  add_reg("VERSION", RegVersion, AccessRo, VersionValue, '1);
  add_reg("CONFIG", RegConfig, AccessRo, ConfigValue, '1);
  add_reg("IRQ_STATUS", RegIrqStatus, AccessW1c, '0, IrqAll);
  add_reg("IRQ_ENABLE", RegIrqEnable, AccessRw, '0, IrqAll);
  add_reg("STATUS", RegStatus, AccessRo, 32'h1, '1);
  add_reg("SI_CTRL", RegSiCtrl, AccessRw, '0, 32'hFF07_F1F1);
  add_reg("AGC_WINDOW", RegAgcWindow, AccessRw, '0, 32'h00FF_FFFF);
  add_reg("EPOCH_CTRL", RegEpochCtrl, AccessRw, '0, 32'h0000_0003);
  add_reg("EPOCH_PERIOD", RegEpochPeriod, AccessRw, EpochPeriodReset, '1);
  add_reg("SYNC_CTRL", RegSyncCtrl, AccessCmd, '0, '0);
  add_reg("SYNC_VALUE_LO", RegSyncValueLo, AccessRw, '0, '1);
  add_reg("SYNC_VALUE_HI", RegSyncValueHi, AccessRw, '0, '1);
  add_reg("SAMPLE_COUNT_LO", RegSampleCountLo, AccessRo, '0, '1);
  add_reg("SAMPLE_COUNT_HI", RegSampleCountHi, AccessRo, '0, '1);
  add_reg("INDEX_OFFSET_LO", RegIndexOffsetLo, AccessRo, '0, '1);
  add_reg("INDEX_OFFSET_HI", RegIndexOffsetHi, AccessRo, '0, '1);
  add_reg("SYNC_INDEX_LO", RegSyncIndexLo, AccessRo, '0, '1);
  add_reg("SYNC_INDEX_HI", RegSyncIndexHi, AccessRo, '0, '1);
  add_reg("PREV_OFFSET_LO", RegPrevOffsetLo, AccessRo, '0, '1);
  add_reg("PREV_OFFSET_HI", RegPrevOffsetHi, AccessRo, '0, '1);
  add_reg("DROPPED_SAMPLES", RegDroppedSamples, AccessRo, '0, '1);
  add_reg("GAP_EVENTS", RegGapEvents, AccessRo, '0, '1);
  add_reg("BLANKED_SAMPLES", RegBlankedSamples, AccessRo, '0, '1);
  add_reg("EPOCHS", RegEpochs, AccessRo, '0, '1);
  for (int k = 0; k < HistBins; k++) begin
    add_reg($sformatf("HIST_I%0d", k), RegHistI + 4 * k, AccessRo, '0, '1);
    add_reg($sformatf("HIST_Q%0d", k), RegHistQ + 4 * k, AccessRo, '0, '1);
  end
  add_reg("BB_STATUS", RegBbStatus, AccessRo, '0, '1);
  add_reg("LOST_BLOCKS", RegLostBlocks, AccessRo, '0, '1);
  add_reg("SCHED_STATUS", RegSchedStatus, AccessRo, '0, 32'h0000_00F3);
  add_reg("ROUND_BLOCK_LO", RegRoundBlockLo, AccessRo, '0, '1);
  add_reg("ROUND_BLOCK_HI", RegRoundBlockHi, AccessRo, '0, '1);
  add_reg("ROUNDS", RegRounds, AccessRo, '0, '1);
  add_reg("COAST_ROUNDS", RegCoastRounds, AccessRo, '0, '1);
  add_reg("ROUND_CYCLES_MAX", RegRoundCyclesMax, AccessRo, '0, '1);
  add_unit_regs();
  add_acq_regs();

  // Shadow registers of one channel, masks from the field tables
  chan_table.push_back('{"CODE", ChanCode, AccessRw, '0, 32'h0003_3FFF});
  chan_table.push_back('{"RAM_BASE", ChanRamBase, AccessRw, '0, 32'h1FFF_1FFF});
  chan_table.push_back('{"DATA_LFSR_TAPS", ChanDataLfsrTaps, AccessRw, '0, '1});
  chan_table.push_back('{"DATA_LFSR_INIT", ChanDataLfsrInit, AccessRw, '0, '1});
  chan_table.push_back('{"PILOT_LFSR_TAPS", ChanPilotLfsrTaps, AccessRw, '0, '1});
  chan_table.push_back('{"PILOT_LFSR_INIT", ChanPilotLfsrInit, AccessRw, '0, '1});
  chan_table.push_back('{"LFSR_STAGES", ChanLfsrStages, AccessRw, '0, 32'h0000_FFFF});
  chan_table.push_back('{"DATA_SUBCARRIER", ChanDataSubcarrier, AccessRw, '0, '1});
  chan_table.push_back('{"PILOT_SUBCARRIER", ChanPilotSubcarrier, AccessRw, '0, '1});
  chan_table.push_back('{"SPACING", ChanSpacing, AccessRw, '0, 32'h007F_7F7F});
  chan_table.push_back('{"CARRIER_RATE", ChanCarrierRate, AccessRw, '0, '1});
  chan_table.push_back('{"CODE_RATE_LO", ChanCodeRateLo, AccessRw, '0, '1});
  chan_table.push_back('{"CODE_RATE_HI", ChanCodeRateHi, AccessRw, '0, 32'h0000_00FF});
  chan_table.push_back('{"CARRIER_PHASE", ChanCarrierPhase, AccessRw, '0, '1});
  chan_table.push_back('{"CODE_CHIP", ChanCodeChip, AccessRw, '0, 32'h0000_3FFF});
  chan_table.push_back('{"CODE_FRACTION", ChanCodeFraction, AccessRw, '0, '1});
  chan_table.push_back('{"INTEGRATION", ChanIntegration, AccessRw, '0, 32'hFFFF_1F1F});
  chan_table.push_back('{"SYNC", ChanSync, AccessRw, '0, 32'h017F_017F});
  chan_table.push_back('{"TARGET_BLOCK", ChanTargetBlock, AccessRw, '0, '1});
  chan_table.push_back('{"COMMAND", ChanCommand, AccessCmd, '0, '0});
  chan_table.push_back('{"STATUS", ChanStatus, AccessRo, '0, 32'h0000_0F73});
  chan_table.push_back('{"DATA_LFSR_STATE", ChanDataLfsrState, AccessRw, '0, '1});
  chan_table.push_back('{"PILOT_LFSR_STATE", ChanPilotLfsrState, AccessRw, '0, '1});
endfunction

// Acquisition engine, masks from its register table
function automatic void add_acq_regs();
  add_reg("ACQ_COMMAND", 'h500, AccessCmd, '0, '0);
  add_reg("ACQ_STATUS", 'h504, AccessRo, '0, 32'h0000_03FF);
  add_reg("ACQ_CAPTURE_CTRL", 'h508, AccessRw, '0, 32'h0000_00F1);
  add_reg("ACQ_CAPTURE_INDEX_LO", 'h50C, AccessRw, '0, '1);
  add_reg("ACQ_CAPTURE_INDEX_HI", 'h510, AccessRw, '0, '1);
  add_reg("ACQ_MIX_RATE", 'h514, AccessRw, '0, '1);
  add_reg("ACQ_DEC_RATE", 'h518, AccessRw, '0, '1);
  add_reg("ACQ_BIN_CENTER", 'h51C, AccessRw, '0, '1);
  add_reg("ACQ_BIN_STEP", 'h520, AccessRw, '0, '1);
  add_reg("ACQ_SEARCH_CTRL", 'h524, AccessRw, '0, 32'h000F_1F3F);
  add_reg("ACQ_EXCLUSION", 'h528, AccessRw, '0, 32'h003F_3FFF);
  add_reg("ACQ_THRESHOLD", 'h52C, AccessRw, '0, '1);
  add_reg("ACQ_CODE_CTRL", 'h530, AccessRw, '0, 32'h3F01_3FFF);
  add_reg("ACQ_CODE_RAM_BASE", 'h534, AccessRw, '0, 32'h0000_1FFF);
  add_reg("ACQ_CODE_LFSR_TAPS", 'h538, AccessRw, '0, '1);
  add_reg("ACQ_CODE_LFSR_INIT", 'h53C, AccessRw, '0, '1);
  add_reg("ACQ_CODE_LFSR_STAGES", 'h540, AccessRw, '0, 32'h0000_00FF);
  add_reg("ACQ_CODE_SUBCARRIER", 'h544, AccessRw, '0, '1);
  add_reg("ACQ_CODE_RATE_LO", 'h548, AccessRw, '0, '1);
  add_reg("ACQ_CODE_RATE_HI", 'h54C, AccessRw, '0, 32'h0000_00FF);
  add_reg("ACQ_CODE_TAG", 'h550, AccessRw, '0, 32'h0000_FFFF);
  add_reg("ACQ_CACHE_CTRL", 'h554, AccessCmd, '0, '0);
  add_reg("ACQ_CACHE_STATUS", 'h558, AccessRo, '0, 32'h0000_0003);
  add_reg("ACQ_CACHE_TAGS", 'h55C, AccessRo, '0, '1);
  add_reg("ACQ_HO_CTRL", 'h560, AccessRw, '0, 32'h00FF_3F01);
  add_reg("ACQ_HO_CARRIER_IF", 'h564, AccessRw, '0, '1);
  add_reg("ACQ_HO_CODE_RATE_LO", 'h568, AccessRw, '0, '1);
  add_reg("ACQ_HO_CODE_RATE_HI", 'h56C, AccessRw, '0, 32'h0000_00FF);
  add_reg("ACQ_HO_AID_RATIO", 'h570, AccessRw, '0, 32'h0003_FFFF);
  add_reg("ACQ_START_INDEX_LO", 'h580, AccessRo, '0, '1);
  add_reg("ACQ_START_INDEX_HI", 'h584, AccessRo, '0, '1);
  add_reg("ACQ_GRID_MEAN", 'h588, AccessRo, '0, '1);
  add_reg("ACQ_SEARCH_CYCLES", 'h58C, AccessRo, '0, '1);
  for (int k = 0; k < 4; k++) begin
    add_reg($sformatf("ACQ_PEAK_VALUE%0d", k), 'h590 + 8 * k, AccessRo, '0, '1);
    add_reg($sformatf("ACQ_PEAK_POS%0d", k), 'h594 + 8 * k, AccessRo, '0, 32'h803F_3FFF);
  end
  add_reg("ACQ_SENT_TARGET", 'h5B0, AccessRo, '0, '1);
  add_reg("ACQ_SENT_CARRIER", 'h5B4, AccessRo, '0, '1);
  add_reg("ACQ_SENT_CODE_RATE_LO", 'h5B8, AccessRo, '0, '1);
  add_reg("ACQ_SENT_CODE_RATE_HI", 'h5BC, AccessRo, '0, 32'h0000_00FF);
  add_reg("ACQ_SENT_CODE_CHIP", 'h5C0, AccessRo, '0, 32'h0000_3FFF);
  add_reg("ACQ_SENT_CODE_FRACTION", 'h5C4, AccessRo, '0, '1);
  add_reg("ACQ_GRID_SUM_LO", 'h5C8, AccessRo, '0, '1);
  add_reg("ACQ_GRID_SUM_HI", 'h5CC, AccessRo, '0, '1);
endfunction

function automatic int find_reg(logic [31:0] offset);
  foreach (reg_table[k]) if (reg_table[k].offset == offset) return k;
  return -1;
endfunction

// Byte address inside the 20-bit window that no register answers
function automatic bit is_unmapped(logic [19:0] addr);
  logic [19:0] word_addr = {addr[19:2], 2'b00};
  if (word_addr >= ShadowBase[19:0] && word_addr < ShadowBase[19:0] + NumChannels * ShadowStride)
    return word_addr % ShadowStride > ChanPilotLfsrState;
  if (word_addr >= PatternBase[19:0] && word_addr < PatternBase[19:0] + NumChannels * PatternStride)
    return 1'b0;
  if (word_addr >= CodeRamBase[19:0] && word_addr < CodeRamBase[19:0] + NumChannels * CodeRamStride)
    return 1'b0;
  if (word_addr >= LoopChanBase[19:0] && word_addr < LoopChanBase[19:0] + NumChannels * LoopChanStride)
    return 1'b0;
  return find_reg({12'h000, word_addr}) < 0;
endfunction

function automatic logic [31:0] chan_addr(int channel, logic [31:0] register);
  return ShadowBase + ShadowStride * channel + register;
endfunction

function automatic logic [31:0] pattern_addr(int channel, int word);
  return PatternBase + PatternStride * channel + 4 * word;
endfunction

function automatic logic [31:0] code_addr(int channel, int word);
  return CodeRamBase + CodeRamStride * channel + 4 * word;
endfunction

task automatic check_rw_unchanged(int inst, logic [31:0] values[int], string what);
  foreach (values[k])
    expect_reg(inst, reg_table[k].offset, values[k], $sformatf("%s %s", reg_table[k].name, what));
endtask

task automatic snapshot_rw(int inst, output logic [31:0] values[int]);
  logic [31:0] data;
  values.delete();
  foreach (reg_table[k]) begin
    if (reg_table[k].access == AccessRw) begin
      reg_read(inst, reg_table[k].offset, data);
      values[k] = data;
    end
  end
endtask

function automatic void check_header_constant(string name, longint expected);
  check_eq($sformatf("register header: %s", name), bz_regs_header_constant(name), expected);
endfunction

// A field's mask, and its shift at the mask's lowest bit
function automatic void check_header_field(string name, logic [31:0] mask);
  int shift = 0;
  while (shift < 31 && !mask[shift]) shift++;
  check_header_constant(name, mask);
  check_header_constant({name, "_SHIFT"}, shift);
endfunction

// Register header against the tables above and the field layout
task automatic check_header();
  int code_words[4] = '{0, 1, 127, CodeRamWords - 1};

  foreach (reg_table[k]) begin
    int offset = bz_regs_header_offset(reg_table[k].name);
    if (offset < 0) fail($sformatf("register header: %s not found", reg_table[k].name));
    else
      check_eq($sformatf("register header: offset of %s", reg_table[k].name), 32'(offset),
               reg_table[k].offset);
  end

  check_header_constant("ID_VALUE", IdValue);
  check_header_constant("VERSION_VALUE", VersionValue);
  check_header_constant("CONFIG_SLICES_MASK", 'h0000_000F);
  check_header_constant("CONFIG_CHANNELS_PER_SLICE_MASK", 'h0000_0FF0);
  check_header_constant("CONFIG_RING_BLOCKS_MASK", 'h000F_F000);
  check_header_constant("CONFIG_SAMPLE_FIFO_DEPTH_MASK", 'h0FF0_0000);
  check_header_constant("IRQ_OVERFLOW", 1 << IrqOverflow);
  check_header_constant("IRQ_TIME_LOST", 1 << IrqTimeLost);
  check_header_constant("IRQ_AGC_DONE", 1 << IrqAgcDone);
  check_header_constant("IRQ_SYNC_DONE", 1 << IrqSyncDone);
  check_header_constant("IRQ_SYNC_UNARMED", 1 << IrqSyncUnarmed);
  check_header_constant("IRQ_EPOCH_LOST", 1 << IrqEpochLost);
  check_header_constant("IRQ_SAMPLE_RESET", 1 << IrqSampleReset);
  check_header_constant("IRQ_BLOCK_LOST", 1 << IrqBlockLost);
  check_header_field("IRQ_CMD_REJECTED", 1 << IrqCmdRejected);
  check_header_field("IRQ_LATE_UPDATE", 1 << IrqLateUpdate);
  check_header_field("IRQ_CHANNEL_STOPPED", 1 << IrqChannelStopped);
  check_header_field("IRQ_SYNC_LOST", 1 << IrqSyncLost);
  check_header_field("IRQ_ACQ_DONE", 1 << IrqAcqDone);
  check_header_constant("IRQ_ALL", IrqAll);
  check_header_constant("STATUS_FIFO_OPEN", 1 << StatusFifoOpen);
  check_header_constant("STATUS_TIME_LOST", 1 << StatusTimeLost);
  check_header_constant("STATUS_SYNC_ARMED", 1 << StatusSyncArmed);
  check_header_constant("STATUS_SYNC_SEND_PENDING", 1 << StatusSendPending);
  check_header_constant("STATUS_TIMER_RUNNING", 1 << StatusTimerRunning);
  check_header_constant("SI_CTRL_DC_EN", 'h0000_0001);
  check_header_constant("SI_CTRL_DC_SHIFT", 'h0000_00F0);
  check_header_constant("SI_CTRL_BLANK_EN", 'h0000_0100);
  check_header_constant("SI_CTRL_BLANK_THRESHOLD", 'h0000_F000);
  check_header_constant("SI_CTRL_BLANK_PRE", 'h0007_0000);
  check_header_constant("SI_CTRL_BLANK_HOLD", 'hFF00_0000);
  check_header_constant("AGC_WINDOW_SAMPLES", 'h00FF_FFFF);
  check_header_constant("EPOCH_CTRL_TIMER_EN", 'h1);
  check_header_constant("EPOCH_CTRL_INTERNAL", 'h2);
  check_header_constant("EPOCH_PERIOD_RESET", EpochPeriodReset);
  check_header_constant("EPOCH_PERIOD_MIN", 128);
  check_header_constant("SYNC_CTRL_ARM", 'h1);
  check_header_constant("SYNC_CTRL_DISARM", 'h2);
  check_header_constant("SYNC_CTRL_SEND", 'h4);
  check_header_constant("BB_STATUS_OCCUPANCY", 'hF);
  check_header_constant("HIST_BINS", HistBins);
  check_header_constant("SCHED_BASE", 'h00300);
  check_header_constant("SCHED_SIZE", 'h00100);
  check_header_field("SCHED_STATUS_LATE_UPDATE", 'h0000_0001);
  check_header_field("SCHED_STATUS_QUEUE_OVERFLOW", 'h0000_0002);
  check_header_field("SCHED_STATUS_QUEUED", 'h0000_00F0);
  check_header_constant("ROUND_CYCLES_LIMIT", 420);
  check_header_constant("LOOP_BASE", 'h00400);
  check_header_constant("LOOP_SIZE", 'h00100);
  check_header_constant("ACQ_BASE", 'h00500);
  check_header_constant("ACQ_SIZE", 'h00100);
  check_header_constant("MEAS_BASE", 'h00600);
  check_header_constant("MEAS_SIZE", 'h00100);
  check_header_constant("DMA_BASE", 'h00700);
  check_header_constant("DMA_SIZE", 'h00100);
  check_header_constant("NUM_CHANNELS", NumChannels);
  check_header_constant("CHAN_SHADOW_BASE", ShadowBase);
  check_header_constant("CHAN_SHADOW_STRIDE", ShadowStride);
  check_header_constant("CHAN_SHADOW_SIZE", ShadowStride * NumChannels);
  check_header_constant("PATTERN_BASE", PatternBase);
  check_header_constant("PATTERN_STRIDE", PatternStride);
  check_header_constant("PATTERN_SIZE", PatternStride * NumChannels);
  check_header_constant("PATTERN_WORDS", PatternWords);
  check_header_constant("PATTERN_DATA_WORD", 0);
  check_header_constant("PATTERN_PILOT_WORD", 4);
  check_header_constant("CODE_RAM_BASE", CodeRamBase);
  check_header_constant("CODE_RAM_STRIDE", CodeRamStride);
  check_header_constant("CODE_RAM_SIZE", CodeRamStride * NumChannels);
  check_header_constant("CODE_RAM_CHIPS", 8192);
  check_header_constant("CODE_RAM_WORDS", CodeRamWords);
  check_header_constant("ADDR_SPAN", 'h100000);

  // Acquisition fields and codes
  check_header_field("ACQ_COMMAND_START", 'h0000_0001);
  check_header_field("ACQ_COMMAND_ABORT", 'h0000_0002);
  check_header_field("ACQ_STATUS_BUSY", 'h0000_0001);
  check_header_field("ACQ_STATUS_PHASE", 'h0000_000E);
  check_header_field("ACQ_STATUS_RESULT", 'h0000_00F0);
  check_header_field("ACQ_STATUS_CACHE_HIT", 'h0000_0100);
  check_header_field("ACQ_STATUS_CACHE_ENTRY", 'h0000_0200);
  check_header_field("ACQ_CAPTURE_CTRL_AT_INDEX", 'h0000_0001);
  check_header_field("ACQ_CAPTURE_CTRL_REQ_SHIFT", 'h0000_00F0);
  check_header_field("ACQ_SEARCH_CTRL_BIN_COUNT", 'h0000_003F);
  check_header_field("ACQ_SEARCH_CTRL_PROD_SHIFT", 'h0000_1F00);
  check_header_field("ACQ_SEARCH_CTRL_POWER_SHIFT", 'h000F_0000);
  check_header_field("ACQ_EXCLUSION_CODE", 'h0000_3FFF);
  check_header_field("ACQ_EXCLUSION_BINS", 'h003F_0000);
  check_header_field("ACQ_THRESHOLD_PEAK_RATIO", 'h0000_FFFF);
  check_header_field("ACQ_THRESHOLD_MEAN_RATIO", 'hFFFF_0000);
  check_header_field("ACQ_CODE_CTRL_CODE_LENGTH", 'h0000_3FFF);
  check_header_field("ACQ_CODE_CTRL_SOURCE_RAM", 'h0001_0000);
  check_header_field("ACQ_CODE_CTRL_CHANNEL", 'h3F00_0000);
  check_header_field("ACQ_CODE_RAM_BASE", 'h0000_1FFF);
  check_header_field("ACQ_CODE_LFSR_A", 'h0000_FFFF);
  check_header_field("ACQ_CODE_LFSR_B", 'hFFFF_0000);
  check_header_field("ACQ_CODE_LFSR_STAGES_A", 'h0000_000F);
  check_header_field("ACQ_CODE_LFSR_STAGES_B", 'h0000_00F0);
  check_header_field("ACQ_CODE_RATE_HI", 'h0000_00FF);
  check_header_field("ACQ_CODE_TAG", 'h0000_FFFF);
  check_header_field("ACQ_CACHE_CTRL_CLEAR_0", 'h0000_0001);
  check_header_field("ACQ_CACHE_CTRL_CLEAR_1", 'h0000_0002);
  check_header_field("ACQ_CACHE_STATUS_VALID_0", 'h0000_0001);
  check_header_field("ACQ_CACHE_STATUS_VALID_1", 'h0000_0002);
  check_header_field("ACQ_CACHE_TAGS_TAG_0", 'h0000_FFFF);
  check_header_field("ACQ_CACHE_TAGS_TAG_1", 'hFFFF_0000);
  check_header_field("ACQ_HO_CTRL_ENABLE", 'h0000_0001);
  check_header_field("ACQ_HO_CTRL_CHANNEL", 'h0000_3F00);
  check_header_field("ACQ_HO_CTRL_LEAD", 'h00FF_0000);
  check_header_field("ACQ_HO_CODE_RATE_HI", 'h0000_00FF);
  check_header_field("ACQ_HO_AID_RATIO", 'h0003_FFFF);
  check_header_field("ACQ_PEAK_POS_TAU", 'h0000_3FFF);
  check_header_field("ACQ_PEAK_POS_BIN", 'h003F_0000);
  check_header_field("ACQ_PEAK_POS_VALID", 'h8000_0000);
  check_header_field("ACQ_SENT_CODE_RATE_HI", 'h0000_00FF);
  check_header_field("ACQ_SENT_CODE_CHIP", 'h0000_3FFF);
  check_header_constant("ACQ_NUM_PEAKS", 4);
  check_header_constant("ACQ_PHASE_IDLE", 0);
  check_header_constant("ACQ_PHASE_WAIT", 1);
  check_header_constant("ACQ_PHASE_CAPTURE", 2);
  check_header_constant("ACQ_PHASE_CODE", 3);
  check_header_constant("ACQ_PHASE_SEARCH", 4);
  check_header_constant("ACQ_PHASE_RESULT", 5);
  check_header_constant("ACQ_PHASE_HANDOFF", 6);
  check_header_constant("ACQ_RESULT_NONE", 0);
  check_header_constant("ACQ_RESULT_PASS", 1);
  check_header_constant("ACQ_RESULT_FAIL", 2);
  check_header_constant("ACQ_RESULT_GAP", 3);
  check_header_constant("ACQ_RESULT_ABORTED", 4);
  check_header_constant("ACQ_RESULT_HO_APPLIED", 5);
  check_header_constant("ACQ_RESULT_HO_LATE", 6);
  check_header_constant("ACQ_RESULT_HO_BUSY", 7);
  check_header_constant("ACQ_RESULT_BAD_CONFIG", 8);
  check_header_constant("ACQ_RESULT_HO_LOST", 9);
  check_header_constant("ACQ_BIN_COUNT_MAX", 41);
  check_header_constant("ACQ_HO_LEAD_MIN", 4);

  // Channel register offsets and the address macros of the three windows
  foreach (chan_table[k]) begin
    int offset = bz_regs_header_chan_offset(chan_table[k].name);
    if (offset < 0)
      fail($sformatf("register header: channel register %s not found", chan_table[k].name));
    else
      check_eq($sformatf("register header: offset of channel register %s", chan_table[k].name),
               32'(offset), chan_table[k].offset);
  end
  for (int c = 0; c < NumChannels; c++) begin
    check_eq($sformatf("register header: BZ_CHAN_OFFSET(%0d, STATUS)", c),
             bz_regs_header_address(0, c, int'(ChanStatus)), chan_addr(c, ChanStatus));
    check_eq($sformatf("register header: BZ_CHAN_OFFSET(%0d, CODE)", c),
             bz_regs_header_address(0, c, int'(ChanCode)), chan_addr(c, ChanCode));
    for (int w = 0; w < PatternWords; w++)
      check_eq($sformatf("register header: BZ_PATTERN_OFFSET(%0d, %0d)", c, w),
               bz_regs_header_address(1, c, w), pattern_addr(c, w));
    foreach (code_words[w])
      check_eq($sformatf("register header: BZ_CODE_RAM_OFFSET(%0d, %0d)", c, code_words[w]),
               bz_regs_header_address(2, c, code_words[w]), code_addr(c, code_words[w]));
  end

  // Channel register fields
  check_header_field("CODE_LENGTH", 'h0000_3FFF);
  check_header_field("CODE_DATA_LFSR", 'h0001_0000);
  check_header_field("CODE_PILOT_LFSR", 'h0002_0000);
  check_header_constant("CODE_LENGTH_MIN", 128);
  check_header_constant("CODE_LENGTH_MAX", 16383);
  check_header_field("RAM_BASE_DATA", 'h0000_1FFF);
  check_header_field("RAM_BASE_PILOT", 'h1FFF_0000);
  check_header_field("LFSR_A", 'h0000_FFFF);
  check_header_field("LFSR_B", 'hFFFF_0000);
  check_header_field("LFSR_STAGES_DATA_A", 'h0000_000F);
  check_header_field("LFSR_STAGES_DATA_B", 'h0000_00F0);
  check_header_field("LFSR_STAGES_PILOT_A", 'h0000_0F00);
  check_header_field("LFSR_STAGES_PILOT_B", 'h0000_F000);
  check_header_constant("SUBCARRIER_BPSK", 'h0000_0000);
  check_header_constant("SUBCARRIER_BOC11", 'hFFFF_0000);
  check_header_field("SPACING_DATA_EL", 'h0000_007F);
  check_header_field("SPACING_PILOT_EL", 'h0000_7F00);
  check_header_field("SPACING_PILOT_WIDE", 'h007F_0000);
  check_header_constant("SPACING_MAX", 64);
  check_header_field("CODE_RATE_HI", 'h0000_00FF);
  check_header_field("CODE_CHIP", 'h0000_3FFF);
  check_header_field("INTEGRATION_DATA_LENGTH", 'h0000_001F);
  check_header_field("INTEGRATION_PILOT_LENGTH", 'h0000_1F00);
  check_header_field("INTEGRATION_DATA_SECONDARY_LENGTH", 'h00FF_0000);
  check_header_field("INTEGRATION_PILOT_SECONDARY_LENGTH", 'hFF00_0000);
  check_header_constant("INTEGRATION_LENGTH_MIN", 1);
  check_header_constant("INTEGRATION_LENGTH_MAX", 20);
  check_header_constant("SECONDARY_LENGTH_MAX", 128);
  check_header_field("SYNC_PILOT_INDEX", 'h0000_007F);
  check_header_field("SYNC_PILOT_POLARITY", 'h0000_0100);
  check_header_field("SYNC_DATA_INDEX", 'h007F_0000);
  check_header_field("SYNC_DATA_POLARITY", 'h0100_0000);
  check_header_field("COMMAND_OPCODE", 'h0000_0007);
  check_header_field("COMMAND_OFFSET", 'h0000_3F00);
  check_header_constant("OPCODE_START", OpStart);
  check_header_constant("OPCODE_STOP", OpStop);
  check_header_constant("OPCODE_SETTINGS", OpSettings);
  check_header_constant("OPCODE_RATES", OpRates);
  check_header_constant("OPCODE_SYNC", OpSync);
  check_header_field("CHAN_STATUS_ACTIVE", 'h0000_0001);
  check_header_field("CHAN_STATUS_PENDING", 'h0000_0002);
  check_header_field("CHAN_STATUS_LAST_RESULT", 'h0000_0070);
  check_header_field("CHAN_STATUS_GENERATION", 'h0000_0F00);
  check_header_constant("RESULT_NONE", ResultNone);
  check_header_constant("RESULT_APPLIED", ResultApplied);
  check_header_constant("RESULT_LATE", ResultLate);
  check_header_constant("RESULT_BUSY", ResultBusy);
  check_header_constant("RESULT_INACTIVE", ResultInactive);
  check_header_constant("RESULT_TIME_LOST", 5);
  check_header_constant("RESULT_START_LOST", 6);
  check_unit_header();
endtask

// Sample driver on and off
task automatic start_samples(int unsigned percent);
  valid_percent = percent;
  sample_run    = 1'b1;
endtask

task automatic stop_samples();
  sample_run = 1'b0;
  sample_wait(2);
endtask

// Sticky-bit trace for the W1C race: agc_done events, completed clears and irq_o
bit trace_on;
bit event_trace[$];
bit clear_trace[$];
bit irq_trace  [$];

always @(posedge core_clk[0]) begin
  if (trace_on) begin
    event_trace.push_back(u_dut.u_host.si_event_i.agc_done);
    clear_trace.push_back(
        apb_req[0].psel && apb_req[0].penable && apb_rsp[0].pready &&
                          apb_req[0].pwrite && apb_req[0].paddr[19:0] == RegIrqStatus[19:0] &&
                          apb_req[0].pstrb[0] && apb_req[0].pwdata[IrqAgcDone]);
    irq_trace.push_back(irq[0]);
  end
end

// Replays the trace with an event delay and a clear delay. Returns 1 if irq_o
// matches every cycle, and counts the cycles where a set and a clear meet.
function automatic bit replay_sticky(int event_delay, int clear_delay, bit set_wins,
                                     output int ties);
  bit sticky = irq_trace[0];
  ties = 0;
  for (int k = 1; k < irq_trace.size(); k++) begin
    bit set_now = k >= event_delay && event_trace[k-event_delay];
    bit clear_now = k >= clear_delay && clear_trace[k-clear_delay];
    if (set_now && clear_now) ties++;
    if (set_wins) sticky = set_now || (sticky && !clear_now);
    else sticky = !clear_now && (set_now || sticky);
    if (sticky != irq_trace[k]) return 1'b0;
  end
  return 1'b1;
endfunction

task automatic check_w1c_race();
  int fits = 0;
  int best_ties = 0;
  int ties;
  bit clear_wins_fits = 1'b0;

  // AGC_DONE every two samples, only this source enabled
  reg_write(0, RegIrqEnable, 32'(1) << IrqAgcDone);
  reg_write(0, RegAgcWindow, 2);
  start_samples(100);
  core_wait(0, 100);

  event_trace.delete();
  clear_trace.delete();
  irq_trace.delete();
  trace_on = 1'b1;
  for (int trial = 0; trial < 300; trial++) begin
    logic slverr;
    core_wait(0, $urandom_range(15));
    apb_write(0, RegIrqStatus, 32'(1) << IrqAgcDone, 4'hF, slverr);
    if (slverr) fail("W1C of IRQ_STATUS gave PSLVERR");
  end
  core_wait(0, 40);
  trace_on = 1'b0;
  stop_samples();
  reg_write(0, RegAgcWindow, 0);

  for (int event_delay = 1; event_delay <= 8; event_delay++) begin
    for (int clear_delay = 1; clear_delay <= 8; clear_delay++) begin
      if (replay_sticky(event_delay, clear_delay, 1'b1, ties)) begin
        fits++;
        if (ties > best_ties) best_ties = ties;
      end
      if (replay_sticky(event_delay, clear_delay, 1'b0, ties) && ties > 0) clear_wins_fits = 1'b1;
    end
  end
  if (fits == 0)
    fail($sformatf(
         "IRQ_STATUS.AGC_DONE: irq_o trace fits no fixed set/clear latency with set winning (clear winning fits: %0b)",
         clear_wins_fits
         ));
  else if (best_ties == 0) fail("IRQ_STATUS.AGC_DONE: no set met a W1C clear in 300 trials");
  else $display("W1C race: %0d coincident set and clear cycles", best_ties);

  reg_write(0, RegIrqStatus, '1);
  reg_write(0, RegIrqEnable, '0);
endtask

// One 64-bit value with both words read from the same snapshot
task automatic expect_reg64(int inst, logic [31:0] addr_lo, logic [63:0] expected, string what);
  logic [63:0] data;
  reg_read64(inst, addr_lo, data);
  check_eq($sformatf("instance %0d: %s", inst, what), data, expected);
endtask

// Arm, send and wait for the time sync on the master timer
task automatic sync_now(int inst, logic [63:0] value);
  reg_write(inst, RegSyncValueLo, value[31:0]);
  reg_write(inst, RegSyncValueHi, value[63:32]);
  reg_write(inst, RegSyncCtrl, 32'h1);
  wait_status(inst, StatusSyncArmed, 1'b1, 20, "arm");
  reg_write(inst, RegSyncCtrl, 32'h4);
  wait_status(inst, StatusSyncArmed, 1'b0, 2000, "sync applied");
endtask

// Exactly one write taken by the unit since the queue was last emptied
function automatic void expect_taken(ref window_write_t writes[$], input int channel,
                                     input int word, input logic [31:0] value, input string what);
  if (writes.size() != 1)
    fail($sformatf("%s write of channel %0d word %0d: %0d writes taken by the unit", what, channel,
                   word, writes.size()));
  else if (writes[0].channel != channel || writes[0].word != word || writes[0].data !== value)
    fail($sformatf(
         "%s write of channel %0d word %0d data 0x%08h: taken as channel %0d word %0d data 0x%08h",
         what, channel, word, value, writes[0].channel, writes[0].word, writes[0].data));
  writes.delete();
endfunction

// Stored shadow registers of every channel, by address
task automatic snapshot_channels(output logic [31:0] values[int]);
  logic [31:0] data;
  values.delete();
  for (int c = 0; c < NumChannels; c++) begin
    foreach (chan_table[k]) begin
      if (chan_table[k].access != AccessRw) continue;
      reg_read(0, chan_addr(c, chan_table[k].offset), data);
      values[int'(chan_addr(c, chan_table[k].offset))] = data;
    end
  end
endtask

task automatic check_channels_unchanged(logic [31:0] values[int], string what);
  foreach (values[addr])
    expect_reg(0, 32'(addr), values[addr], $sformatf("channel register 0x%05h %s", addr, what));
endtask

// Shadow registers, STATUS and COMMAND of a few channels, channel decoding,
// and the routing of pattern and code RAM writes, with no channel active
task automatic check_channel_map();
  int          channels[$] = '{0, 11, 12, 35, NumChannels - 1};
  logic [31:0] data;
  logic        slverr;
  logic [31:0] target[NumChannels];

  // A random channel besides the fixed ones, since a second visit would find
  // the first visit's writes instead of reset values
  begin
    int pick;
    bit taken;
    do begin
      pick = $urandom_range(NumChannels - 2, 1);
      taken = 1'b0;
      foreach (channels[i]) if (channels[i] == pick) taken = 1'b1;
    end while (taken);
    channels.push_back(pick);
  end
  foreach (channels[i]) begin
    int c = channels[i];

    // reset values
    foreach (chan_table[k])
      expect_reg(0, chan_addr(c, chan_table[k].offset), '0, $sformatf(
                 "channel %0d %s after reset", c, chan_table[k].name));

    // bits that stick, reserved bits read 0
    foreach (chan_table[k]) begin
      logic [31:0] patterns[4];
      if (chan_table[k].access != AccessRw) continue;
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'($urandom), 32'($urandom)};
      foreach (patterns[p]) begin
        reg_write(0, chan_addr(c, chan_table[k].offset), patterns[p]);
        expect_reg(0, chan_addr(c, chan_table[k].offset), patterns[p] & chan_table[k].mask,
                   $sformatf("channel %0d %s after writing 0x%08h", c, chan_table[k].name,
                             patterns[p]));
      end
    end

    // byte strobes
    foreach (chan_table[k]) begin
      if (chan_table[k].access != AccessRw) continue;
      for (int trial = 0; trial < 6; trial++) begin
        logic [31:0] old_value, wdata, expected;
        logic [3:0] strb = (trial == 0) ? 4'b0000 : 4'($urandom);
        reg_read(0, chan_addr(c, chan_table[k].offset), old_value);
        wdata = $urandom;
        expected = ((old_value & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) &
            chan_table[k].mask;
        apb_write(0, chan_addr(c, chan_table[k].offset), wdata, strb, slverr);
        if (slverr)
          fail($sformatf("channel %0d %s: strobed write 0x%08h strb=%04b gave PSLVERR", c,
                         chan_table[k].name, wdata, strb));
        expect_reg(0, chan_addr(c, chan_table[k].offset), expected, $sformatf(
                   "channel %0d %s after write 0x%08h strb=%04b over 0x%08h", c,
                   chan_table[k].name, wdata, strb, old_value));
      end
    end

    // STATUS is read-only, COMMAND and the code RAM read 0
    expect_write_error(0, chan_addr(c, ChanStatus), 32'($urandom), 4'hF, "channel STATUS");
    expect_reg(0, chan_addr(c, ChanStatus), '0, $sformatf("channel %0d STATUS", c));
    expect_reg(0, chan_addr(c, ChanCommand), '0, $sformatf("channel %0d COMMAND reads 0", c));
  end

  // every channel decodes its own block
  for (int c = 0; c < NumChannels; c++) begin
    target[c] = $urandom;
    reg_write(0, chan_addr(c, ChanTargetBlock), target[c]);
  end
  for (int c = 0; c < NumChannels; c++)
    expect_reg(0, chan_addr(c, ChanTargetBlock), target[c], $sformatf(
               "channel %0d TARGET_BLOCK", c));

  // pattern and code RAM writes reach their unit with the channel and word
  code_writes.delete();
  pattern_writes.delete();
  for (int c = 0; c < NumChannels; c++) begin
    int word = (c % 2 == 0) ? c % PatternWords : $urandom_range(PatternWords - 1);
    logic [31:0] value = $urandom;
    reg_write(0, pattern_addr(c, word), value);
    expect_taken(pattern_writes, c, word, value, "pattern");

    word = (c % 3 == 0) ? CodeRamWords - 1 : $urandom_range(CodeRamWords - 1);
    value = $urandom;
    reg_write(0, code_addr(c, word), value);
    expect_taken(code_writes, c, word, value, "code RAM");
    expect_reg(0, code_addr(c, word), '0, $sformatf("code RAM of channel %0d reads 0", c));
  end
endtask

task automatic test_reg_map();
  logic [31:0] data;
  logic [31:0] rw_values[int];
  logic [31:0] chan_values[int];
  logic        slverr;
  logic [63:0] offset_first, offset_second, index_first, index_second, value;

  watchdog_limit = 4_000_000;
  reset_all(2'b01);
  check_header();

  // reset values
  foreach (reg_table[k])
    expect_reg(0, reg_table[k].offset, reg_table[k].reset, $sformatf(
               "%s after reset", reg_table[k].name));
  if (irq[0] !== 1'b0) fail("irq_o high after reset");

  // RW bits that stick
  foreach (reg_table[k]) begin
    logic [31:0] patterns[4];
    if (reg_table[k].access != AccessRw) continue;
    patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'($urandom), 32'($urandom)};
    foreach (patterns[p]) begin
      logic [31:0] pattern = patterns[p];
      // keep the timer stopped and the period legal
      if (reg_table[k].offset == RegEpochCtrl) pattern[0] = 1'b0;
      if (reg_table[k].offset == RegEpochPeriod && pattern < 128) pattern = 128 + pattern[7:0];
      pattern = legal_unit_pattern(reg_table[k].offset, pattern);
      reg_write(0, reg_table[k].offset, pattern);
      expect_reg(0, reg_table[k].offset, pattern & reg_table[k].mask, $sformatf(
                 "%s after writing 0x%08h", reg_table[k].name, pattern));
    end
    reg_write(0, reg_table[k].offset, reg_table[k].reset);
  end

  // RO and CMD
  foreach (reg_table[k]) begin
    if (reg_table[k].access == AccessRo) begin
      expect_write_error(0, reg_table[k].offset, 32'($urandom), 4'hF, $sformatf(
                         "RO %s", reg_table[k].name));
      expect_reg(0, reg_table[k].offset, reg_table[k].reset, $sformatf(
                 "%s after refused write", reg_table[k].name));
    end
  end
  expect_reg(0, RegSyncCtrl, '0, "SYNC_CTRL reads 0");

  check_channel_map();

  // unmapped and reserved addresses
  reg_write(0, RegSiCtrl, 32'h5A03_5071);
  reg_write(0, RegIrqEnable, 32'h0000_00A5);
  snapshot_rw(0, rw_values);
  snapshot_channels(chan_values);
  for (logic [19:0] addr = 0; addr < 20'h800; addr += 4) begin
    if (!is_unmapped(addr)) continue;
    expect_read_error(0, 32'(addr), "unmapped");
    expect_write_error(0, 32'(addr), 32'($urandom), 4'hF, "unmapped");
  end

  // words past PILOT_LFSR_STATE in a channel's block
  for (int c = 0; c < NumChannels; c++) begin
    logic [31:0] register = ChanPilotLfsrState + 4 * $urandom_range(1, 9);
    if (c == 0 || c == NumChannels - 1) register = ShadowStride - 4;
    if (!is_unmapped(chan_addr(c, register)))
      fail($sformatf("bench: 0x%05h is not an unmapped address", chan_addr(c, register)));
    expect_read_error(0, chan_addr(c, register), "unmapped channel word");
    expect_write_error(0, chan_addr(c, register), 32'($urandom), 4'hF, "unmapped channel word");
  end

  // the unit ranges are covered above; these are the gaps between and past
  // the tracking and synchronizer windows, channels 48 to 63 included
  begin
    logic [19:0] ranges[9][2] = '{
        '{20'h0080C, 20'h008FC},
        '{20'h00900, 20'h03FFC},
        '{20'h05800, 20'h05FFC},
        '{20'h06600, 20'h067FC},
        '{20'h06800, 20'h07FFC},
        '{20'h08C00, 20'h08FFC},
        '{20'h09600, 20'h0FFFC},
        '{20'h1C000, 20'h1FFFC},
        '{20'h20000, 20'hFFFFC}
    };
    foreach (ranges[r]) begin
      for (int pick = 0; pick < 12; pick++) begin
        logic [19:0] addr;
        if (pick == 0) addr = ranges[r][0];
        else if (pick == 1) addr = ranges[r][1];
        else addr = {20'($urandom_range(ranges[r][1], ranges[r][0]))} & 20'hFFFFC;
        expect_read_error(0, 32'(addr), "reserved");
        expect_write_error(0, 32'(addr), 32'($urandom), 4'hF, "reserved");
      end
    end
  end
  check_rw_unchanged(0, rw_values, "after unmapped writes");
  check_channels_unchanged(chan_values, "after unmapped writes");
  if (code_writes.size() != 0 || pattern_writes.size() != 0)
    fail($sformatf("unmapped writes reached the code RAM (%0d) or the patterns (%0d)",
                   code_writes.size(), pattern_writes.size()));

  // only the low 20 address bits are decoded
  expect_reg(0, 32'h0010_0000 | RegId, IdValue, "ID through an alias above bit 19");
  expect_reg(0, 32'hFFF0_0000 | RegIrqEnable, 32'h0000_00A5, "IRQ_ENABLE through an alias");

  // byte strobes
  foreach (reg_table[k]) begin
    if (reg_table[k].access != AccessRw || reg_table[k].offset == RegEpochCtrl) continue;
    for (int trial = 0; trial < 10; trial++) begin
      logic [31:0] old_value, wdata, expected;
      logic [3:0] strb = (trial == 0) ? 4'b0000 : 4'($urandom);
      reg_read(0, reg_table[k].offset, old_value);
      wdata = $urandom;
      expected = ((old_value & ~strobe_mask(strb)) | (wdata & strobe_mask(strb))) &
          reg_table[k].mask;
      if (reg_table[k].offset == RegEpochPeriod && (expected < 128 || wdata < 128)) continue;
      if (!unit_write_legal(reg_table[k].offset, wdata) ||
          !unit_write_legal(reg_table[k].offset, expected))
        continue;
      apb_write(0, reg_table[k].offset, wdata, strb, slverr);
      if (slverr)
        fail($sformatf(
             "%s: strobed write 0x%08h strb=%04b gave PSLVERR", reg_table[k].name, wdata, strb));
      expect_reg(
          0, reg_table[k].offset, expected, $sformatf(
          "%s after write 0x%08h strb=%04b over 0x%08h", reg_table[k].name, wdata, strb, old_value
          ));
    end
    reg_write(0, reg_table[k].offset, reg_table[k].reset);
  end

  // EPOCH_PERIOD limits with the timer stopped
  expect_write_error(0, RegEpochPeriod, 127, 4'hF, "EPOCH_PERIOD below 128");
  expect_write_error(0, RegEpochPeriod, 0, 4'hF, "EPOCH_PERIOD of 0");
  expect_reg(0, RegEpochPeriod, EpochPeriodReset, "EPOCH_PERIOD after refused writes");
  reg_write(0, RegEpochPeriod, 128);
  expect_reg(0, RegEpochPeriod, 128, "EPOCH_PERIOD of 128");

  // quasi-static rules while the timer runs
  start_samples(100);
  reg_write(0, RegEpochPeriod, 200);
  u_epoch_check.period = 200;
  reg_write(0, RegEpochCtrl, 32'h1);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "timer start");
  expect_write_error(0, RegEpochPeriod, 300, 4'hF, "EPOCH_PERIOD while running");
  expect_write_error(0, RegEpochCtrl, 32'h3, 4'hF, "INTERNAL set while running");
  expect_reg(0, RegEpochCtrl, 32'h1, "EPOCH_CTRL after refused write");
  expect_reg(0, RegEpochPeriod, 200, "EPOCH_PERIOD after refused write");
  sample_wait(450);

  // TIMER_EN clear but TIMER_RUNNING still set: hold the sample clock so
  // that the stop cannot reach the sample domain
  sample_clock_run = 1'b0;
  core_wait(0, 10);
  reg_write(0, RegEpochCtrl, 32'h0);
  core_wait(0, 20);
  expect_reg(0, RegStatus, 32'h1 | (32'h1 << StatusTimerRunning), "STATUS with the stop in flight");
  expect_write_error(0, RegEpochPeriod, 300, 4'hF, "EPOCH_PERIOD while TIMER_RUNNING");
  expect_write_error(0, RegEpochCtrl, 32'h2, 4'hF, "INTERNAL while TIMER_RUNNING");
  sample_clock_run = 1'b1;
  wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stop");
  u_epoch_check.restart();
  reg_write(0, RegEpochPeriod, 300);
  reg_write(0, RegEpochCtrl, 32'h2);
  expect_reg(0, RegEpochCtrl, 32'h2, "INTERNAL with the timer stopped");

  // with INTERNAL set the timer can be started and stopped
  u_epoch_check.period = 300;
  reg_write(0, RegEpochCtrl, 32'h3);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "internal timer start");
  sample_wait(700);
  reg_write(0, RegEpochCtrl, 32'h2);
  wait_status(0, StatusTimerRunning, 1'b0, 100, "internal timer stop");
  u_epoch_check.restart();
  if (u_epoch_check.strobes < 2)
    fail($sformatf("only %0d epoch strobes while the timer ran", u_epoch_check.strobes));

  // SYNC_VALUE is refused while armed, ARM and DISARM in one write disarm
  reg_write(0, RegSyncValueLo, 32'h1234_5678);
  reg_write(0, RegSyncCtrl, 32'h1);
  wait_status(0, StatusSyncArmed, 1'b1, 20, "arm");
  expect_write_error(0, RegSyncValueLo, 32'hDEAD_BEEF, 4'hF, "SYNC_VALUE_LO while armed");
  expect_write_error(0, RegSyncValueHi, 32'hDEAD_BEEF, 4'hF, "SYNC_VALUE_HI while armed");
  expect_reg(0, RegSyncValueLo, 32'h1234_5678, "SYNC_VALUE_LO after refused write");
  expect_reg(0, RegSyncValueHi, 32'h0, "SYNC_VALUE_HI after refused write");
  reg_write(0, RegSyncCtrl, 32'h3);
  wait_status(0, StatusSyncArmed, 1'b0, 20, "ARM with DISARM from armed");
  reg_write(0, RegSyncCtrl, 32'h3);
  core_wait(0, 20);
  expect_reg(0, RegStatus, 32'h1, "STATUS after ARM with DISARM from disarmed");
  reg_write(0, RegSyncValueLo, 32'h0);

  // W1C basics: a zero bit, a cleared strobe and a one
  stop_samples();
  core_wait(0, 200);
  reg_write(0, RegIrqStatus, '1);
  expect_reg(0, RegIrqStatus, 32'h0, "IRQ_STATUS after clearing every bit");
  reg_write(0, RegAgcWindow, 5);
  start_samples(100);
  sample_wait(20);
  stop_samples();
  core_wait(0, 200);
  reg_read(0, RegIrqStatus, data);
  if (!data[IrqAgcDone])
    fail($sformatf("IRQ_STATUS.AGC_DONE not set after AGC windows (IRQ_STATUS=0x%08h)", data));
  reg_write(0, RegIrqStatus, 32'h0);
  expect_reg(0, RegIrqStatus, data, "IRQ_STATUS after writing zero");
  apb_write(0, RegIrqStatus, '1, 4'b1110, slverr);
  expect_reg(0, RegIrqStatus, data, "IRQ_STATUS after a W1C without byte 0");
  reg_write(0, RegIrqEnable, 32'h1 << IrqAgcDone);
  core_wait(0, 4);
  if (irq[0] !== 1'b1) fail("irq_o low with AGC_DONE set and enabled");
  reg_write(0, RegIrqStatus, 32'h1 << IrqAgcDone);
  expect_reg(0, RegIrqStatus, data & ~(32'h1 << IrqAgcDone), "IRQ_STATUS after W1C of AGC_DONE");
  core_wait(0, 4);
  if (irq[0] !== 1'b0) fail("irq_o high after W1C");
  reg_write(0, RegIrqEnable, 32'h0);
  reg_write(0, RegAgcWindow, 0);
  check_w1c_race();

  // 64-bit pairs: each LO read latches its own HI word
  reg_write(0, RegEpochPeriod, 128);
  u_epoch_check.period = 128;
  reg_write(0, RegEpochCtrl, 32'h3);
  start_samples(100);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "timer for syncs");
  value = {32'hA5A5_0001, 32'($urandom)};
  sync_now(0, value);
  reg_read64(0, RegSyncIndexLo, index_first);
  reg_read64(0, RegIndexOffsetLo, offset_first);
  check_eq("first sync: INDEX_OFFSET = SYNC_VALUE - SYNC_INDEX", offset_first, value - index_first);
  expect_reg64(0, RegPrevOffsetLo, 64'h0, "PREV_OFFSET after the first sync");
  if (u_epoch_check.sync_strobes != 1)
    fail($sformatf("%0d sync strobes after one SEND", u_epoch_check.sync_strobes));

  // latch INDEX_OFFSET and SAMPLE_COUNT, then let a second sync change them
  reg_read(0, RegIndexOffsetLo, data);
  reg_read(0, RegSampleCountLo, data);
  sample_wait(66_000);
  value = {32'h5A5A_0002, 32'($urandom)};
  sync_now(0, value);
  expect_reg(0, RegIndexOffsetHi, offset_first[63:32],
             "INDEX_OFFSET_HI latched before the second sync");
  expect_reg(0, RegSampleCountHi, 32'h0, "SAMPLE_COUNT_HI latched before the second sync");
  reg_read64(0, RegSyncIndexLo, index_second);
  if (index_second - index_first < 65_536)
    fail($sformatf("syncs %0d samples apart", index_second - index_first));

  // two pairs interleaved
  reg_read(0, RegPrevOffsetLo, data);
  check_eq("PREV_OFFSET_LO after the second sync", data, offset_first[31:0]);
  reg_read(0, RegIndexOffsetLo, data);
  offset_second = {32'h0, data};
  reg_read(0, RegPrevOffsetHi, data);
  check_eq("PREV_OFFSET_HI read after INDEX_OFFSET_LO", data, offset_first[63:32]);
  reg_read(0, RegIndexOffsetHi, data);
  offset_second[63:32] = data;
  check_eq("second sync: INDEX_OFFSET = SYNC_VALUE - SYNC_INDEX", offset_second,
           value - index_second);
  if (u_epoch_check.sync_strobes != 2)
    fail($sformatf("%0d sync strobes after two SENDs", u_epoch_check.sync_strobes));

  reg_write(0, RegEpochCtrl, 32'h2);
  wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stop");
  stop_samples();
endtask

// Settings shared by the bench and the model
typedef struct {
  logic [31:0] si_ctrl;
  int unsigned agc_window;
  logic [63:0] sync_value;
} front_cfg_t;

function automatic front_cfg_t random_front_cfg();
  front_cfg_t cfg;
  cfg.si_ctrl = '0;
  cfg.si_ctrl[0] = 1'($urandom_range(1));
  cfg.si_ctrl[7:4] = 4'($urandom_range(2, 12));
  cfg.si_ctrl[8] = 1'($urandom_range(1));
  cfg.si_ctrl[15:12] = 4'($urandom_range(6, 8));
  cfg.si_ctrl[18:16] = 3'($urandom);
  cfg.si_ctrl[31:24] = 8'($urandom_range(0, 6));
  cfg.agc_window = $urandom_range(50, 500);
  cfg.sync_value = {32'($urandom), 32'($urandom)};
  return cfg;
endfunction

task automatic configure_front(int inst, chandle model, front_cfg_t cfg);
  reg_write(inst, RegSiCtrl, cfg.si_ctrl);
  reg_write(inst, RegAgcWindow, cfg.agc_window);
  reg_write(inst, RegSyncValueLo, cfg.sync_value[31:0]);
  reg_write(inst, RegSyncValueHi, cfg.sync_value[63:32]);
  bz_fm_core_reset(model);
  bz_fm_set_cfg(model, int'(cfg.si_ctrl[0]), int'(cfg.si_ctrl[7:4]), int'(cfg.si_ctrl[8]),
                int'(cfg.si_ctrl[15:12]), int'(cfg.si_ctrl[18:16]), int'(cfg.si_ctrl[31:24]),
                cfg.sync_value);
  bz_fm_set_agc_window(model, int'(cfg.agc_window));
endtask

// Epoch strobes of one to three edges, gap_min to gap_max edges apart
function automatic void plan_epochs(longint first_edge, longint last_edge, int gap_min,
                                    int gap_max);
  longint edge_at = first_edge + $urandom_range(gap_max, gap_min);
  int strobe = 0;
  while (edge_at < last_edge) begin
    int length = ($urandom_range(9) < 6) ? 1 : ($urandom_range(3) == 0 ? 3 : 2);
    // the first three strobes cover an ordinary, a sync and a long sync epoch
    if (strobe < 3) length = strobe + 1;
    strobe++;
    for (int k = 0; k < length; k++) epoch_plan[edge_at+k] = 1'b1;
    edge_at += $urandom_range(gap_max, gap_min);
  end
endfunction

// Replays the logged sample edges into the model. Accepted samples on edges
// from fifo_edge on reach the FIFO.
function automatic void feed_marks_and_samples(chandle model, int inst, int first_edge,
                                               int last_edge, int fifo_edge);
  for (int e = first_edge; e < last_edge; e++) begin
    sample_edge_t rec = sample_edges[e];
    logic rst_n = inst == 0 ? rec.rst_n_master : rec.rst_n_peer;
    int start = 0, cont = 0;
    bit accepted = rec.valid && rst_n;
    void'(bz_fm_mark_edge(model, int'(accepted), int'(rec.epoch), start, cont));
    if (accepted && e >= fifo_edge)
      bz_fm_sample(model, int'($signed(rec.i)), int'($signed(rec.q)), start, cont);
  end
endfunction

// Core cycle of a beat, or the present cycle past the beats seen
function automatic longint beat_cycle(int inst, int beat);
  return beat < beat_cycles[inst].size() ? beat_cycles[inst][beat] : instance_cycle(inst);
endfunction

// Slot releases up to a core cycle into the ring model, which must find each
// one at the oldest held slot
function automatic void replay_releases(int inst, chandle model, ref int position,
                                        input longint up_to);
  while (position < releases[inst].size() && releases[inst][position].cycle <= up_to) begin
    int slot = releases[inst][position].slot;
    if (bz_fm_bb_oldest(model) != slot)
      fail($sformatf("instance %0d: release of slot %0d, the oldest held slot is %0d", inst, slot,
                     bz_fm_bb_oldest(model)));
    void'(bz_fm_bb_release(model, slot));
    position++;
  end
endfunction

// Beats and descriptors of one instance against the model
task automatic compare_stream(int inst, chandle model);
  longint unsigned index, block;
  int i, q, after_break, count, flags, epoch_offset, slot;
  bz_beat_t expected_beats[$];
  longint unsigned desc_block[$];
  int desc_count[$], desc_flags[$], desc_offset[$];
  int beat_pos = 0;
  int release_pos = 0;

  while (bz_fm_pop_beat(
      model, index, i, q, after_break
  )) begin
    bz_beat_t beat;
    beat.index = index;
    beat.iq.i = 4'(i);
    beat.iq.q = 4'(q);
    beat.after_break = after_break != 0;
    expected_beats.push_back(beat);
  end
  if (expected_beats.size() != beats[inst].size())
    fail($sformatf(
         "instance %0d: %0d beats seen, model gives %0d",
         inst,
         beats[inst].size(),
         expected_beats.size()
         ));
  foreach (beats[inst][k]) begin
    if (k >= expected_beats.size()) break;
    if (beats[inst][k] !== expected_beats[k]) begin
      fail($sformatf(
           "instance %0d: beat %0d: expected index %0d iq %0d/%0d break %0d, seen index %0d iq %0d/%0d break %0d",
           inst,
           k,
           expected_beats[k].index,
           $signed(
               expected_beats[k].iq.i
           ),
           $signed(
               expected_beats[k].iq.q
           ),
           expected_beats[k].after_break,
           beats[inst][k].index,
           $signed(
               beats[inst][k].iq.i
           ),
           $signed(
               beats[inst][k].iq.q
           ),
           beats[inst][k].after_break
           ));
      break;
    end
  end

  // block buffer: beats of a block reach it before the block's descriptor,
  // and the scheduler's releases up to a beat's cycle come before that beat
  while (bz_fm_pop_desc(
      model, block, count, flags, epoch_offset
  )) begin
    while (beat_pos < expected_beats.size() &&
           expected_beats[beat_pos].index < (block + longint'(count)) * BlockSamples) begin
      replay_releases(inst, model, release_pos, beat_cycle(inst, beat_pos));
      void'(bz_fm_bb_beat(model, expected_beats[beat_pos].index, 0));
      beat_pos++;
    end
    bz_fm_bb_desc(model, block, count, flags, epoch_offset);
  end
  while (beat_pos < expected_beats.size()) begin
    replay_releases(inst, model, release_pos, beat_cycle(inst, beat_pos));
    void'(bz_fm_bb_beat(model, expected_beats[beat_pos].index, 0));
    beat_pos++;
  end
  replay_releases(inst, model, release_pos, instance_cycle(inst));

  begin
    int k = 0;
    while (bz_fm_bb_pop_desc(
        model, block, count, flags, epoch_offset, slot
    )) begin
      bz_blk_desc_t expected = '0;
      expected.block = block;
      expected.count = RunCountBits'(count);
      expected.slot_valid = (flags & FmDescSlotValid) != 0;
      expected.slot = expected.slot_valid ? SlotBits'(slot) : '0;
      expected.erased = (flags & FmDescErased) != 0;
      expected.lost = (flags & FmDescLost) != 0;
      expected.epoch = (flags & FmDescEpoch) != 0;
      expected.epoch_offset = expected.epoch ? RunOffsetBits'(epoch_offset) : '0;
      expected.sync = (flags & FmDescSync) != 0;
      expected.time_lost = (flags & FmDescTimeLost) != 0;
      if (k >= descs[inst].size()) begin
        fail($sformatf("instance %0d: descriptor %0d missing, expected %p", inst, k, expected));
        break;
      end
      if (descs[inst][k] !== expected) begin
        fail($sformatf(
             "instance %0d: descriptor %0d: expected %p, seen %p", inst, k, expected, descs[inst][k]
             ));
        break;
      end
      k++;
    end
    if (k < descs[inst].size() && errors == 0)
      fail($sformatf(
           "instance %0d: %0d descriptors seen, model gives %0d", inst, descs[inst].size(), k));
  end
endtask

// Model bit of each IRQ_STATUS source, BLOCK_LOST excluded
function automatic int model_event_bit(int irq_bit);
  return 6 - irq_bit;
endfunction

task automatic compare_registers(int inst, chandle model);
  logic [31:0] data;
  logic [63:0] wide;
  logic [31:0] expected_irq = '0;

  reg_read64(inst, RegSampleCountLo, wide);
  check_eq($sformatf("instance %0d: SAMPLE_COUNT", inst), wide, bz_fm_counter(
           model, FmCntSampleCount));
  reg_read64(inst, RegIndexOffsetLo, wide);
  check_eq($sformatf("instance %0d: INDEX_OFFSET", inst), wide, bz_fm_counter(model, FmCntOffset));
  reg_read64(inst, RegPrevOffsetLo, wide);
  check_eq($sformatf("instance %0d: PREV_OFFSET", inst), wide, bz_fm_counter(model, FmCntPrevOffset
           ));
  reg_read64(inst, RegSyncIndexLo, wide);
  check_eq($sformatf("instance %0d: SYNC_INDEX", inst), wide, bz_fm_counter(model, FmCntSwitchIndex
           ));
  expect_reg(inst, RegDroppedSamples, 32'(bz_fm_counter(model, FmCntDropped)), "DROPPED_SAMPLES");
  expect_reg(inst, RegGapEvents, 32'(bz_fm_counter(model, FmCntGapEvents)), "GAP_EVENTS");
  expect_reg(inst, RegBlankedSamples, 32'(bz_fm_counter(model, FmCntBlanked)), "BLANKED_SAMPLES");
  expect_reg(inst, RegEpochs, 32'(bz_fm_counter(model, FmCntEpochs)), "EPOCHS");
  expect_reg(inst, RegLostBlocks, 32'(bz_fm_counter(model, FmCntLostBlocks)), "LOST_BLOCKS");
  expect_reg(inst, RegBbStatus, 32'(bz_fm_counter(model, FmCntOccupancy)), "BB_STATUS");
  for (int k = 0; k < HistBins; k++) begin
    expect_reg(inst, RegHistI + 4 * k, 32'(bz_fm_counter(model, FmCntHistI + k)), $sformatf(
               "HIST_I[%0d]", k));
    expect_reg(inst, RegHistQ + 4 * k, 32'(bz_fm_counter(model, FmCntHistQ + k)), $sformatf(
               "HIST_Q[%0d]", k));
  end
  reg_read(inst, RegStatus, data);
  check_eq($sformatf("instance %0d: STATUS.SYNC_ARMED", inst), data[StatusSyncArmed], bz_fm_counter(
           model, FmCntSyncArmed) != 0);
  check_eq($sformatf("instance %0d: STATUS.TIME_LOST", inst), data[StatusTimeLost], bz_fm_counter(
           model, FmCntTimeLost) != 0);

  for (int b = 0; b < IrqBlockLost; b++)
    expected_irq[b] = bz_fm_counter(model, FmCntEvents + model_event_bit(b)) != 0;
  expected_irq[IrqBlockLost] = bz_fm_counter(model, FmCntLostBlocks) != 0;
  // no channel runs, so CMD_REJECTED, LATE_UPDATE and CHANNEL_STOPPED stay clear
  record_irq_bits(inst, expected_irq);
  expect_reg(inst, RegIrqStatus, expected_irq, "IRQ_STATUS");
endtask

task automatic check_irq_line(int inst, string what);
  logic [31:0] status, enable;
  reg_read(inst, RegIrqStatus, status);
  reg_read(inst, RegIrqEnable, enable);
  core_wait(inst, 3);
  if (irq_meas[inst] !== (status[IrqMeasWritten] & enable[IrqMeasWritten]))
    fail($sformatf("instance %0d: %s: irq_meas_o=%0b with IRQ_STATUS=0x%04h IRQ_ENABLE=0x%04h",
                   inst, what, irq_meas[inst], status, enable));
  status[IrqMeasWritten] = 1'b0;
  if (irq[inst] !== |(status & enable))
    fail($sformatf(
         "instance %0d: %s: irq_o=%0b with IRQ_STATUS=0x%02h IRQ_ENABLE=0x%02h",
         inst,
         what,
         irq[inst],
         status,
         enable
         ));
endtask

task automatic test_stream();
  chandle     model = bz_fm_new(int'(BZ_CFG_DEFAULT.ring_blocks));
  front_cfg_t cfg = random_front_cfg();
  int first_edge, fifo_edge, last_edge;
  int          slots_taken = 0;
  logic [31:0] enable;

  watchdog_limit = 1_000_000;
  reset_all(2'b01);
  configure_front(0, model, cfg);
  enable = 32'($urandom) & 32'hFF | (32'h1 << IrqBlockLost);
  reg_write(0, RegIrqEnable, enable);

  // armed before the first sync epoch
  reg_write(0, RegSyncCtrl, 32'h1);
  bz_fm_sync_cmd(model, 1, 0);
  wait_status(0, StatusSyncArmed, 1'b1, 20, "arm");
  bz_fm_mark_reset(model);
  first_edge = 0;

  fifo_edge  = sample_edges.size();
  plan_epochs(fifo_edge, fifo_edge + 2400, 300, 500);
  // end eight samples into a block, so the blanker releases whole blocks
  sample_budget = 33 * BlockSamples + 8;
  start_samples(90);
  wait (sample_budget == 0);
  stop_samples();
  sample_budget = -1;
  sample_wait(20);
  core_wait(0, 200);
  last_edge = sample_edges.size();

  $display("stream: SI_CTRL=0x%08h AGC_WINDOW=%0d, %0d beats, %0d descriptors", cfg.si_ctrl,
           cfg.agc_window, beats[0].size(), descs[0].size());
  feed_marks_and_samples(model, 0, first_edge, last_edge, fifo_edge);
  compare_stream(0, model);
  compare_registers(0, model);

  // the scheduler keeps up at this rate: every block holds a slot and has
  // its round, and every slot is released
  begin
    int epochs = 0, syncs = 0;
    logic [31:0] status;
    foreach (descs[0][k]) begin
      epochs += descs[0][k].epoch;
      syncs += descs[0][k].sync;
    end
    reg_read(0, RegIrqStatus, status);
    $display("stream: %0d descriptors with an epoch, %0d with a sync, IRQ_STATUS=0x%02h", epochs,
             syncs, status);
    if (epochs < 3 || syncs != 1)
      fail($sformatf(
           "stream: %0d epochs and %0d applied syncs in the descriptors, expected at least 3 and exactly 1",
           epochs,
           syncs
           ));
  end
  foreach (descs[0][k]) begin
    if (descs[0][k].slot_valid && descs[0][k].count == 1) slots_taken++;
    else fail($sformatf("descriptor %0d does not hold a slot: %p", k, descs[0][k]));
  end
  check_eq("blocks that hold a slot", slots_taken, descs[0].size());
  check_eq("slot releases", releases[0].size(), descs[0].size());
  expect_reg(0, RegBbStatus, 0, "BB_STATUS.OCCUPANCY");
  expect_reg(0, RegLostBlocks, 0, "LOST_BLOCKS");
  expect_reg(0, RegRounds, 32'(descs[0].size()), "ROUNDS, one per descriptor");
  expect_reg(0, RegCoastRounds, 0, "COAST_ROUNDS");
  expect_reg(0, RegSchedStatus, 0, "SCHED_STATUS with the queue empty");
  if (descs[0].size() > 0)
    expect_reg(0, RegRoundBlockLo, descs[0][$].block[31:0], "ROUND_BLOCK_LO of the last block");

  // interrupt line against status and enables
  check_irq_line(0, "after the stream");
  for (int b = 0; b < NumIrqBits; b++) begin
    reg_write(0, RegIrqEnable, 32'h1 << b);
    check_irq_line(0, $sformatf("only enable %0d", b));
  end
  reg_write(0, RegIrqEnable, 32'h1 << IrqBlockLost);
  reg_write(0, RegIrqStatus, 32'h1 << IrqBlockLost);
  check_irq_line(0, "BLOCK_LOST cleared");
  if (irq[0] !== 1'b0) fail("irq_o high after clearing the only enabled source");
  check_dropped_records(0);
  bz_fm_free(model);
endtask

// Accepted samples in order, for the instances' shared input
typedef struct {
  logic [3:0] i;
  logic [3:0] q;
  int         edge_at;
} accepted_t;

function automatic void collect_accepted(int inst, int first_edge, output accepted_t samples[$]);
  samples.delete();
  for (int e = first_edge; e < sample_edges.size(); e++) begin
    logic rst_n = inst == 0 ? sample_edges[e].rst_n_master : sample_edges[e].rst_n_peer;
    if (sample_edges[e].valid && rst_n)
      samples.push_back('{sample_edges[e].i, sample_edges[e].q, e});
  end
endfunction

function automatic bit iq_matches(bz_beat_t beat, accepted_t sample);
  return beat.iq.i == sample.i && beat.iq.q == sample.q;
endfunction

// Position of beats[from] and the following beats in samples, or -1
function automatic int find_in_samples(int inst, int from, accepted_t samples[$], int lowest,
                                       int highest, int length);
  int found = -1;
  for (int g = lowest; g <= highest; g++) begin
    bit match = 1'b1;
    for (int k = 0; k < length && match; k++) begin
      if (from + k >= beats[inst].size() || g + k >= samples.size()) match = 1'b0;
      else match = iq_matches(beats[inst][from+k], samples[g+k]);
    end
    if (match) begin
      if (found >= 0) return -2;
      found = g;
    end
  end
  return found;
endfunction

// Number of the first accepted sample at or after a sample edge
function automatic int sample_at_edge(accepted_t samples[$], int edge_at);
  foreach (samples[g]) if (samples[g].edge_at >= edge_at) return g;
  return -1;
endfunction

// First edge of the last two-edge or longer strobe after first_edge
function automatic int last_sync_strobe(int first_edge);
  int found = -1;
  for (int e = first_edge + 1; e + 1 < sample_edges.size(); e++)
  if (sample_edges[e].epoch && sample_edges[e+1].epoch && !sample_edges[e-1].epoch) found = e;
  return found;
endfunction

task automatic core_reset_alone(int inst, int cycles);
  core_rst_n[inst] = 1'b0;
  core_wait(inst, cycles);
  @(posedge core_clk[inst]);
  core_rst_n[inst] <= 1'b1;
  beats[inst].delete();
  descs[inst].delete();
  beat_cycles[inst].delete();
  releases[inst].delete();
endtask

// The full run takes all four arming cases. The short one takes the peer
// arming first across an epoch and an unarmed peer, which needs one wait of
// 65,536 samples instead of three.
task automatic test_epoch_sync_two(bit full);
  localparam int Period = 1000;
  int scenarios[$];
  accepted_t samples[$];
  int first_edge;
  int first_sample[Instances];

  watchdog_limit = 6_000_000;
  epoch_from_master = 1'b1;
  core_half_ps = '{833, 829};
  reset_all(2'b11);
  reg_write(0, RegEpochPeriod, Period);
  u_epoch_check.period = Period;
  reg_write(0, RegEpochCtrl, 32'h1);
  first_edge = sample_edges.size();
  start_samples(95);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "master timer");

  // restart the peer core so that the two internal indices differ
  sample_wait($urandom_range(200, 900));
  core_reset_alone(1, 20);
  core_wait(1, 4);
  wait_status(1, StatusFifoOpen, 1'b1, 100, "peer FIFO after core reset");
  sample_wait(200);
  for (int inst = 0; inst < Instances; inst++)
    reg_write(inst, RegIrqEnable, 32'h1 << IrqSyncDone | 32'h1 << IrqSyncUnarmed);

  // where index 0 of each instance sits in the shared sample stream
  collect_accepted(0, first_edge, samples);
  for (int inst = 0; inst < Instances; inst++) begin
    first_sample[inst] = find_in_samples(inst, 0, samples, 0, samples.size() - 64, 48);
    if (beats[inst].size() < 48 || beats[inst][0].index != 0 || first_sample[inst] < 0) begin
      fail($sformatf(
           "instance %0d: first beats (%0d) not found in the sample stream (%0d)",
           inst,
           beats[inst].size(),
           first_sample[inst]
           ));
      return;
    end
  end
  $display("epoch_sync_two: index 0 is accepted sample %0d on the master and %0d on the peer",
           first_sample[0], first_sample[1]);

  scenarios = full ? '{0, 1, 2, 3} : '{2, 3};
  foreach (scenarios[n]) begin
    int scenario = scenarios[n];
    logic [63:0] value = {32'($urandom), 32'($urandom)};
    logic [63:0] sync_index[Instances], offset[Instances], count[Instances];
    logic [31:0] status;
    int send_edge, strobe_edge, sync_sample;
    bit peer_armed = scenario != 3;

    for (int inst = 0; inst < Instances; inst++) begin
      reg_write(inst, RegIrqStatus, '1);
      reg_write(inst, RegSyncValueLo, value[31:0]);
      reg_write(inst, RegSyncValueHi, value[63:32]);
    end

    // arming order and position against the epochs
    case (scenario)
      0: begin
        reg_write(0, RegSyncCtrl, 32'h1);
        reg_write(1, RegSyncCtrl, 32'h1);
      end
      1, 2: begin
        int first = scenario == 1 ? 0 : 1;
        @(posedge epoch_out[0]);
        sample_wait(Period - 40);
        reg_write(first, RegSyncCtrl, 32'h1);
        @(posedge epoch_out[0]);
        sample_wait(2);
        reg_write(1 - first, RegSyncCtrl, 32'h1);
      end
      default: reg_write(0, RegSyncCtrl, 32'h1);
    endcase
    wait_status(0, StatusSyncArmed, 1'b1, 20, "master armed");
    if (peer_armed) wait_status(1, StatusSyncArmed, 1'b1, 20, "peer armed");
    reg_read(0, RegIrqStatus, status);
    if (status[IrqSyncUnarmed] || status[IrqSyncDone])
      fail($sformatf(
           "scenario %0d: ordinary epoch while arming raised IRQ_STATUS=0x%02h", scenario, status));

    send_edge = sample_edges.size();
    reg_write(0, RegSyncCtrl, 32'h4);
    wait_status(0, StatusSyncArmed, 1'b0, 3000, "master sync applied");
    wait_status(0, StatusSendPending, 1'b0, 100, "send done");
    if (peer_armed) wait_status(1, StatusSyncArmed, 1'b0, 100, "peer sync applied");
    core_wait(1, 200);

    // the sync epoch starts at the first accepted sample of the double strobe
    strobe_edge = last_sync_strobe(send_edge);
    collect_accepted(0, first_edge, samples);
    sync_sample = sample_at_edge(samples, strobe_edge);
    if (strobe_edge < 0 || sync_sample < 0) begin
      fail($sformatf("scenario %0d: no sync strobe on epoch_o after SEND", scenario));
      continue;
    end

    for (int inst = 0; inst < Instances; inst++) begin
      logic [31:0] irq_status;
      reg_read(inst, RegIrqStatus, irq_status);
      if (inst == 0 || peer_armed) begin
        reg_read64(inst, RegSyncIndexLo, sync_index[inst]);
        reg_read64(inst, RegIndexOffsetLo, offset[inst]);
        check_eq($sformatf("scenario %0d instance %0d: SYNC_INDEX", scenario, inst),
                 sync_index[inst], 64'(sync_sample - first_sample[inst]));
        check_eq($sformatf("scenario %0d instance %0d: INDEX_OFFSET", scenario, inst), offset[inst],
                 value - sync_index[inst]);
        check_eq($sformatf("scenario %0d instance %0d: IRQ_STATUS sync bits", scenario, inst),
                 irq_status[IrqSyncUnarmed:IrqSyncDone], 2'b01);
      end else begin
        check_eq($sformatf("scenario %0d instance %0d: IRQ_STATUS sync bits", scenario, inst),
                 irq_status[IrqSyncUnarmed:IrqSyncDone], 2'b10);
      end
      if (irq[inst] !== 1'b1)
        fail($sformatf("scenario %0d instance %0d: irq_o low", scenario, inst));
    end

    // with the input paused both must give the next sample the same index
    if (peer_armed) begin
      stop_samples();
      core_wait(0, 300);
      for (int inst = 0; inst < Instances; inst++) begin
        reg_read64(inst, RegSampleCountLo, count[inst]);
        reg_read64(inst, RegIndexOffsetLo, offset[inst]);
      end
      check_eq($sformatf(
               "scenario %0d: reported index of the next sample, peer against master", scenario),
               count[1] + offset[1], count[0] + offset[0]);
      start_samples(95);
    end

    // The next time sync must come at least 65,536 samples later. The input
    // runs at full rate for the wait, and the last scenario needs none.
    if (n < scenarios.size() - 1) begin
      start_samples(100);
      sample_wait(66_000);
      start_samples(95);
    end
  end
  if (u_epoch_check.sync_strobes != scenarios.size())
    fail($sformatf(
         "%0d sync strobes for %0d SENDs", u_epoch_check.sync_strobes, scenarios.size()));
  stop_samples();
endtask

task automatic test_resets();
  int id_waits;
  accepted_t samples[$];
  int first_edge, release_edge, first_sample, resume_sample, kept, found;
  logic [31:0] data;
  logic        slverr;
  logic [63:0] count;

  watchdog_limit = 2_000_000;
  reset_all(2'b01);
  first_edge = sample_edges.size();
  reg_write(0, RegEpochPeriod, 300);
  u_epoch_check.period = 300;
  reg_write(0, RegEpochCtrl, 32'h3);
  reg_write(0, RegIrqEnable, 32'hFF);
  start_samples(100);
  sample_wait($urandom_range(600, 900));

  // core reset alone, then a write in the first cycle after the host leaves reset
  core_rst_n[0] = 1'b0;
  core_wait(0, 20);
  @(posedge core_clk[0]);
  core_rst_n[0] <= 1'b1;
  beats[0].delete();
  descs[0].delete();
  beat_cycles[0].delete();
  releases[0].delete();
  release_edge = sample_edges.size();
  @(posedge u_dut.u_host.rst_ni);
  u_apb.start_now = 1'b1;
  u_apb.write(RegSyncValueLo, 32'hC0DE_0001, 4'hF, slverr);
  if (slverr) fail("write in the first cycle after core reset gave PSLVERR");
  expect_reg(0, RegSyncValueLo, 32'hC0DE_0001,
             "SYNC_VALUE_LO written in the first cycle after core reset");
  reg_write(0, RegSyncValueLo, 32'h0);
  foreach (reg_table[k]) begin
    if (reg_table[k].access == AccessRw || reg_table[k].access == AccessW1c)
      expect_reg(0, reg_table[k].offset, reg_table[k].reset, $sformatf(
                 "%s after core reset", reg_table[k].name));
  end
  wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stops with EPOCH_CTRL reset");
  u_epoch_check.restart();
  sample_wait(500);
  stop_samples();
  core_wait(0, 200);

  // counting restarts from 0 with the first sample the FIFO took
  collect_accepted(0, first_edge, samples);
  first_sample =
      find_in_samples(0, 0, samples, sample_at_edge(samples, release_edge), samples.size() - 1, 32);
  if (first_sample < 0) begin
    fail($sformatf("beats after core reset not found in the sample stream (%0d)", first_sample));
  end else begin
    foreach (beats[0][k]) begin
      if (beats[0][k].index != k || !iq_matches(beats[0][k], samples[first_sample+k])) begin
        fail($sformatf(
             "beat %0d after core reset: index %0d, iq %0d/%0d, expected index %0d iq %0d/%0d",
             k,
             beats[0][k].index,
             beats[0][k].iq.i,
             beats[0][k].iq.q,
             k,
             samples[first_sample+k].i,
             samples[first_sample+k].q
             ));
        break;
      end
    end
    check_eq("beats after core reset", beats[0].size(), samples.size() - first_sample - 8);
    reg_read64(0, RegSampleCountLo, count);
    check_eq("SAMPLE_COUNT after core reset", count, beats[0].size());
  end
  expect_reg(0, RegIrqStatus, 32'h0, "IRQ_STATUS after core reset alone");

  // sample-domain reset alone with the timer running
  reg_write(0, RegEpochPeriod, 300);
  reg_write(0, RegEpochCtrl, 32'h3);
  reg_write(0, RegIrqEnable, 32'hFF);
  start_samples(100);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "timer before sample reset");
  sample_wait($urandom_range(700, 1000));
  @(posedge sample_clk);
  sample_rst_n[0] = 1'b0;
  sample_wait(5);
  @(posedge sample_clk);
  sample_rst_n[0] <= 1'b1;
  release_edge = sample_edges.size() + 1;
  wait_status(0, StatusTimerRunning, 1'b1, 200, "timer after sample reset");
  sample_wait(900);
  stop_samples();
  core_wait(0, 200);
  if (u_epoch_check.strobes < 2) fail("no epoch strobes after the sample reset");

  reg_read(0, RegStatus, data);
  if (!data[StatusTimeLost])
    fail($sformatf("STATUS.TIME_LOST clear after sample reset (STATUS=0x%08h)", data));
  reg_read(0, RegIrqStatus, data);
  if (!data[IrqTimeLost] || !data[IrqSampleReset])
    fail($sformatf("IRQ_STATUS=0x%02h after sample reset, TIME_LOST and SAMPLE_RESET expected", data
         ));
  if (irq[0] !== 1'b1) fail("irq_o low after sample reset");

  // index continues, samples in flight are lost
  collect_accepted(0, first_edge, samples);
  resume_sample = sample_at_edge(samples, release_edge);
  found = -1;
  kept = 0;
  while (kept < beats[0].size() && first_sample + kept < samples.size() &&
         samples[first_sample+kept].edge_at < release_edge &&
         iq_matches(
      beats[0][kept], samples[first_sample+kept]
  ))
    kept++;
  for (int back = 0; back < 4 && found < 0 && kept - back > 0; back++) begin
    found = find_in_samples(0, kept - back, samples, resume_sample, resume_sample + 64, 32);
    if (found >= 0) kept -= back;
  end
  if (found < 0) begin
    fail($sformatf("beats after the sample reset not found in the sample stream (kept %0d)", kept));
  end else begin
    $display("resets: %0d beats before the sample reset, stream resumes %0d samples after it",
             kept, found - resume_sample);
    foreach (beats[0][k]) begin
      int g = k < kept ? first_sample + k : found + k - kept;
      if (beats[0][k].index != k || g >= samples.size() || !iq_matches(
              beats[0][k], samples[g]
          )) begin
        fail($sformatf(
             "beat %0d around the sample reset: index %0d, expected index %0d and accepted sample %0d",
             k,
             beats[0][k].index,
             k,
             g
             ));
        break;
      end
    end
    begin
      bit erased_seen = 1'b0;
      foreach (descs[0][d]) begin
        longint unsigned first = descs[0][d].block * BlockSamples;
        longint unsigned last = first + descs[0][d].count * BlockSamples;
        if (descs[0][d].erased && descs[0][d].time_lost && !descs[0][d].slot_valid &&
            (kept >= first && kept < last || kept - 1 >= first && kept - 1 < last))
          erased_seen = 1'b1;
      end
      if (!erased_seen)
        fail($sformatf("no erased descriptor with time_lost around index %0d", kept));
    end
  end

  // both domains: as a core reset
  start_samples(100);
  sample_wait(300);
  #(sample_half_ps / 2);
  sample_rst_n[0] = 1'b0;
  core_rst_n[0]   = 1'b0;
  sample_wait(3);
  sample_rst_n[0] = 1'b1;
  core_wait(0, 10);
  @(posedge core_clk[0]);
  core_rst_n[0] <= 1'b1;
  beats[0].delete();
  descs[0].delete();
  beat_cycles[0].delete();
  releases[0].delete();
  first_edge = sample_edges.size();
  u_epoch_check.restart();
  core_wait(0, 4);
  wait_status(0, StatusFifoOpen, 1'b1, 100, "FIFO after both resets");
  sample_wait(400);
  stop_samples();
  core_wait(0, 200);
  expect_reg(0, RegIrqStatus, 32'h0, "IRQ_STATUS after both resets");
  expect_reg(0, RegStatus, 32'h1, "STATUS after both resets");
  foreach (beats[0][k]) begin
    if (beats[0][k].index != k) begin
      fail($sformatf("beat %0d after both resets has index %0d", k, beats[0][k].index));
      break;
    end
  end
  if (beats[0].size() < 300) fail($sformatf("only %0d beats after both resets", beats[0].size()));

  // an access whose setup phase is the first cycle after the reset pin rises,
  // while the synchronizer still holds the block in reset
  #(core_half_ps[0] / 2);
  core_rst_n[0] = 1'b0;
  core_wait(0, 5);
  @(posedge core_clk[0]);
  core_rst_n[0] <= 1'b1;
  u_apb.strict_timing = 1'b0;
  u_apb.start_now = 1'b1;
  u_apb.read(RegId, data, slverr);
  u_apb.strict_timing = 1'b1;
  id_waits = u_apb.done_waited;
  if (slverr || data !== IdValue)
    fail($sformatf(
         "read of ID in the first cycle after the reset pin rises: expected 0x%08h without PSLVERR, seen 0x%08h PSLVERR=%0b",
         IdValue,
         data,
         slverr
         ));

  // the same for the scheduler registers and the channel window, which read 0
  // after the reset and end in the same cycle as the ID read
  $display("resets: read with its setup in reset took %0d wait states", id_waits);
  begin
    logic [31:0] addrs[4] = '{RegSchedStatus, chan_addr(3, ChanStatus), chan_addr(3, ChanCode),
                              chan_addr(3, ChanTargetBlock)};
    foreach (addrs[k]) begin
      bit write = k == 3;
      #(core_half_ps[0] / 2);
      core_rst_n[0] = 1'b0;
      core_wait(0, 5);
      @(posedge core_clk[0]);
      core_rst_n[0] <= 1'b1;
      u_apb.strict_timing = 1'b0;
      u_apb.start_now = 1'b1;
      if (write) u_apb.write(addrs[k], 32'hC0DE_0003, 4'hF, slverr);
      else u_apb.read(addrs[k], data, slverr);
      u_apb.strict_timing = 1'b1;
      if (slverr || (!write && data !== '0))
        fail($sformatf(
             "%s 0x%05h in the first cycle after the reset pin rises: PSLVERR=%0b data 0x%08h",
             write ? "write of" : "read of", addrs[k], slverr, data));
      if (!write && u_apb.done_waited != id_waits)
        fail($sformatf("read of 0x%05h with its setup in reset: %0d wait states, ID took %0d",
                       addrs[k], u_apb.done_waited, id_waits));
    end
    expect_reg(0, chan_addr(3, ChanTargetBlock), 32'hC0DE_0003,
               "TARGET_BLOCK written in the first cycle after the reset pin rises");
  end
endtask

// Strobes of the master's epoch_o while a test watches it. timer_count is
// the number of accepted samples since the last strobe rose, the rising
// edge's own sample included, so it equals the timer's count.
bit          timer_watch;
int          timer_strobes;
int          timer_high;
int          timer_unknown;
int unsigned timer_count;
int unsigned timer_intervals   [$];
int unsigned timer_widths      [$];
longint      timer_strobe_edges[$];
bit          timer_last;

always @(posedge sample_clk) begin
  if (timer_watch) begin
    if ($isunknown(epoch_out[0])) begin
      if (timer_unknown == 0) fail($sformatf("epoch_o is X at sample edge %0d", sample_edge_count));
      timer_unknown++;
    end else if (epoch_out[0] && !timer_last) begin
      timer_intervals.push_back(timer_count);
      timer_widths.push_back(0);
      timer_strobe_edges.push_back(sample_edge_count);
      timer_strobes++;
      timer_count = 0;
    end
    if (epoch_out[0] === 1'b1) begin
      timer_high++;
      timer_widths[timer_widths.size()-1]++;
    end
    if (sample_valid && sample_rst_n[0]) timer_count++;
    timer_last = epoch_out[0] === 1'b1;
  end
end

function automatic void timer_watch_start();
  timer_strobes = 0;
  timer_high = 0;
  timer_unknown = 0;
  timer_intervals.delete();
  timer_widths.delete();
  timer_strobe_edges.delete();
  timer_last  = 1'b0;
  timer_watch = 1'b1;
endfunction

task automatic wait_strobes(int count, int edges, string what);
  for (int k = 0; k < edges && timer_strobes < count; k++) @(posedge sample_clk);
  if (timer_strobes < count)
    fail($sformatf("%s: %0d epoch strobes within %0d sample edges, expected %0d", what,
                   timer_strobes, edges, count));
endtask

// Core reset alone in the middle of the sample cycle in which the count
// stands at count, held for hold core cycles, with an access in the first
// cycle after it. That access is a SYNC_CTRL.SEND if send is set, and
// IRQ_ENABLE otherwise. Returns the strobes and high edges seen before the
// reset.
task automatic timer_core_reset(int unsigned count, output int strobes, output int high,
                                input int unsigned hold = 20, input bit send = 1'b0);
  logic        slverr;
  logic [31:0] status;
  wait (timer_count == count);
  #(sample_half_ps);
  core_rst_n[0] = 1'b0;
  strobes = timer_strobes;
  high = timer_high;
  $display("timer_core_reset: core reset at count %0d, sample edge %0d", timer_count,
           sample_edge_count);
  core_wait(0, hold);
  @(posedge core_clk[0]);
  core_rst_n[0] <= 1'b1;
  beats[0].delete();
  descs[0].delete();
  beat_cycles[0].delete();
  releases[0].delete();

  @(posedge u_dut.u_host.rst_ni);
  u_apb.start_now = 1'b1;
  if (send) begin
    u_apb.write(RegSyncCtrl, 32'h4, 4'hF, slverr);
    if (slverr) fail("SEND in the first cycle after the core reset gave PSLVERR");
    reg_read(0, RegStatus, status);
    if (status[StatusFifoOpen] || !status[StatusSendPending])
      fail($sformatf(
           "SEND in the first cycle after the core reset: FIFO_OPEN %0b and SYNC_SEND_PENDING %0b, expected 0 and 1",
           status[StatusFifoOpen],
           status[StatusSendPending]
           ));
  end else begin
    u_apb.write(RegIrqEnable, 32'h0000_00A5, 4'hF, slverr);
    if (slverr) fail("write in the first cycle after the core reset gave PSLVERR");
    expect_reg(0, RegIrqEnable, 32'h0000_00A5, "IRQ_ENABLE written in the first cycle after reset");
  end
  expect_reg(0, RegEpochCtrl, 32'h0, "EPOCH_CTRL after the core reset");
  expect_reg(0, RegEpochPeriod, EpochPeriodReset, "EPOCH_PERIOD after the core reset");
  wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stops with EPOCH_CTRL reset");
endtask

// Timer enabled on a new period: the first strobe one period after the
// enable has crossed, then two more a period apart
task automatic timer_restart(int unsigned period);
  int     strobes;
  longint enable_edge;
  reg_write(0, RegEpochPeriod, period);
  u_epoch_check.period = period;
  u_epoch_check.restart();
  strobes = timer_strobes;
  reg_write(0, RegEpochCtrl, 32'h1);
  enable_edge = sample_edge_count;
  wait_status(0, StatusTimerRunning, 1'b1, 100, "timer start");
  wait_strobes(strobes + 3, 4 * period + 100, $sformatf("period %0d", period));
  if (timer_strobes >= strobes + 3) begin
    longint first = timer_strobe_edges[strobes] - enable_edge;
    $display("timer_core_reset: period %0d, first strobe %0d sample edges after the enable, then %0d and %0d",
             period, first, timer_intervals[strobes+1], timer_intervals[strobes+2]);
    if (first < period || first > period + 16)
      fail($sformatf("first strobe %0d sample edges after the enable, period %0d", first, period));
    for (int k = 1; k < 3; k++)
      check_eq($sformatf("accepted samples between strobes %0d and %0d with period %0d", k - 1, k,
                         period), timer_intervals[strobes+k], period);
  end
endtask

task automatic test_timer_core_reset();
  int unsigned period = 75031;
  int unsigned short_period = 500;
  int unsigned short_gaps[2] = '{3, 5};
  int strobes, high;

  watchdog_limit = 600_000;
  reset_all(2'b01);
  timer_watch_start();
  start_samples(100);
  reg_write(0, RegEpochPeriod, period);
  u_epoch_check.period = period;
  u_epoch_check.restart();
  reg_write(0, RegEpochCtrl, 32'h1);
  wait_status(0, StatusTimerRunning, 1'b1, 100, "timer start");

  // The core clock runs at 100 MHz through the long count to keep the run
  // short. The timer counts in the sample domain, so only the samples just
  // before the reset need the real core clock.
  core_half_ps[0] = 5000;
  wait_strobes(1, period + 100, "first period");
  wait (timer_count == EpochPeriodReset - 1000);
  core_half_ps[0] = 833;

  // The timer counts on for a few edges with the period it started with, so
  // a reset two samples short of EPOCH_PERIOD's reset value gives no strobe.
  timer_core_reset(EpochPeriodReset - 2, strobes, high);
  sample_wait(period - EpochPeriodReset + 200);
  if (timer_strobes != strobes)
    fail($sformatf(
         "%0d epoch strobes after the core reset at count %0d, the first %0d accepted samples after the last, none due",
         timer_strobes - strobes, EpochPeriodReset - 2, timer_intervals[strobes]));
  if (timer_high != high)
    fail($sformatf("epoch_o high on %0d sample edges after the core reset", timer_high - high));

  // The timer stops three or four edges after the reset: a count three short
  // of the period still reaches it, one five short does not.
  foreach (short_gaps[k]) begin
    bit due = short_gaps[k] <= 3;
    timer_restart(short_period);
    timer_core_reset(short_period - short_gaps[k], strobes, high);
    sample_wait(2 * short_period);
    if (timer_strobes != strobes + due || timer_high != high + due)
      fail($sformatf(
           "%0d epoch strobes and %0d high edges after the core reset at count %0d, %0d due",
           timer_strobes - strobes, timer_high - high, short_period - short_gaps[k], due));
    else if (due)
      check_eq("accepted samples before the strobe after the core reset",
               timer_intervals[strobes], short_period);
  end

  timer_restart(300);
  reg_write(0, RegEpochCtrl, 32'h0);
  wait_status(0, StatusTimerRunning, 1'b0, 100, "timer stop");
  stop_samples();
  timer_watch = 1'b0;
  if (timer_unknown != 0) fail($sformatf("epoch_o was X on %0d sample edges", timer_unknown));
endtask

task automatic test_overflow();
  chandle     model = bz_fm_new(int'(BZ_CFG_DEFAULT.ring_blocks));
  front_cfg_t cfg;
  accepted_t  samples                                             [$];
  int start_marks[$], cont_marks[$];
  int first_edge, fifo_edge, jumps = 0;
  longint        dropped = 0;
  logic   [31:0] data;
  logic          queue_overflow;

  watchdog_limit = 2_000_000;
  core_half_ps   = '{5000, 5000};
  sample_half_ps = 3333;
  reset_all(2'b01);
  cfg.si_ctrl = '0;
  cfg.agc_window = 0;
  cfg.sync_value = '0;
  configure_front(0, model, cfg);
  reg_write(0, RegIrqEnable, 32'h1 << IrqOverflow);
  bz_fm_mark_reset(model);
  first_edge = 0;
  fifo_edge  = sample_edges.size();

  // full-rate bursts overflow, the sparse parts let the core catch up
  plan_epochs(fifo_edge, fifo_edge + 8000, 1600, 1900);
  for (int burst = 0; burst < 5; burst++) begin
    start_samples(100);
    sample_wait($urandom_range(150, 400));
    start_samples(10);
    sample_wait(1200);
  end
  stop_samples();
  core_wait(0, 100);

  collect_accepted(0, fifo_edge, samples);
  foreach (beats[0][k]) begin
    if (k > 0 && beats[0][k].index <= beats[0][k-1].index) begin
      fail($sformatf("beat %0d: index %0d after %0d", k, beats[0][k].index, beats[0][k-1].index));
      break;
    end
    if (beats[0][k].index >= samples.size() || !iq_matches(
            beats[0][k], samples[beats[0][k].index]
        )) begin
      fail($sformatf(
           "beat %0d: index %0d does not carry accepted sample %0d",
           k,
           beats[0][k].index,
           beats[0][k].index
           ));
      break;
    end
    if (k > 0 && beats[0][k].index != beats[0][k-1].index + 1) begin
      jumps++;
      dropped += beats[0][k].index - beats[0][k-1].index - 1;
    end
  end
  $display("overflow: %0d samples, %0d beats, %0d gaps, %0d dropped", samples.size(),
           beats[0].size(), jumps, dropped);
  if (jumps == 0) fail("the FIFO never overflowed");
  if (beats[0].size() == 0 || beats[0][0].index != 0) fail("first beat is not index 0");
  expect_reg(0, RegDroppedSamples, 32'(dropped), "DROPPED_SAMPLES against the beat indices");
  reg_read(0, RegGapEvents, data);
  if (data < jumps || data > dropped)
    fail($sformatf(
         "GAP_EVENTS=%0d with %0d index jumps and %0d dropped samples", data, jumps, dropped));
  else if (data == jumps) begin
    // one gap entry per jump: the model rebuilds the whole stream
    for (int e = first_edge; e < sample_edges.size(); e++) begin
      int start = 0, cont = 0;
      bit accepted = sample_edges[e].valid && sample_edges[e].rst_n_master;
      void'(bz_fm_mark_edge(model, int'(accepted), int'(sample_edges[e].epoch), start, cont));
      if (accepted && e >= fifo_edge) begin
        start_marks.push_back(start);
        cont_marks.push_back(cont);
      end
    end
    foreach (beats[0][k]) begin
      longint unsigned index = beats[0][k].index;
      longint unsigned gap_first = k == 0 ? 0 : beats[0][k-1].index + 1;
      if (index > gap_first) begin
        int epoch_pos = -1;
        int epoch_sync = 0;
        for (longint unsigned g = gap_first; g < index; g++) begin
          if (start_marks[g] != 0 && epoch_pos < 0) epoch_pos = int'(g - gap_first);
        end
        if (epoch_pos >= 0) epoch_sync = cont_marks[gap_first+epoch_pos+1];
        bz_fm_gap(model, int'(index - gap_first), 0, int'(epoch_pos >= 0),
                  epoch_pos < 0 ? 0 : epoch_pos, epoch_sync, cont_marks[gap_first]);
      end
      bz_fm_sample(model, int'($signed(samples[index].i)), int'($signed(samples[index].q)),
                   start_marks[index], cont_marks[index]);
    end
    // the samples still waiting in the blanker
    for (longint unsigned g = beats[0][$].index + 1; g < samples.size(); g++)
    bz_fm_sample(model, int'($signed(samples[g].i)), int'($signed(samples[g].q)), start_marks[g],
                 cont_marks[g]);
    compare_stream(0, model);
    compare_registers(0, model);
  end else begin
    $display("overflow: %0d gap entries for %0d index jumps, model comparison skipped", data,
             jumps);
  end
  reg_read(0, RegIrqStatus, data);
  if (!data[IrqOverflow]) fail($sformatf("IRQ_STATUS.OVERFLOW clear (0x%02h)", data));
  if (irq[0] !== 1'b1) fail("irq_o low with OVERFLOW enabled");

  // the bursts can outrun the rounds, and SCHED_STATUS shows the scheduler's
  // sticky drop flag
  reg_read(0, RegSchedStatus, data);
  queue_overflow = data[1];
  $display("overflow: SCHED_STATUS=0x%02h after the bursts", data);
  if (queue_overflow !== u_dut.sched_status.queue_overflow)
    fail($sformatf("SCHED_STATUS.QUEUE_OVERFLOW=%0b, the scheduler shows %0b", queue_overflow,
                   u_dut.sched_status.queue_overflow));

  // a held core clock saturates the gap count
  begin
    logic [31:0] dropped_before, gaps_before, status;
    int beats_before = beats[0].size();
    reg_read(0, RegDroppedSamples, dropped_before);
    reg_read(0, RegGapEvents, gaps_before);
    reg_write(0, RegIrqStatus, '1);
    start_samples(100);
    core_clock_run[0] = 1'b0;
    sample_wait(70_000);
    start_samples(5);
    core_clock_run[0] = 1'b1;
    sample_wait(3000);
    stop_samples();
    core_wait(0, 100);
    reg_read(0, RegStatus, status);
    if (!status[StatusTimeLost])
      fail($sformatf("STATUS.TIME_LOST clear after a saturated gap (0x%08h)", status));
    reg_read(0, RegIrqStatus, status);
    if (!status[IrqTimeLost] || !status[IrqOverflow])
      fail($sformatf(
           "IRQ_STATUS=0x%02h after a saturated gap, TIME_LOST and OVERFLOW expected", status));
    begin
      longint held_dropped = 0;
      int held_jumps = 0;
      bit saturated_seen = 1'b0;
      bit run_seen = 1'b0;

      // a short gap can follow the saturated one before any sample gets through
      for (int k = beats_before; k < beats[0].size(); k++) begin
        longint unsigned step = beats[0][k].index - beats[0][k-1].index;
        if (step > 1) begin
          held_jumps++;
          held_dropped += step - 1;
        end
        if (step >= 65_536) saturated_seen = 1'b1;
      end
      $display("overflow: held clock gave %0d index jumps and %0d dropped samples", held_jumps,
               held_dropped);
      if (!saturated_seen)
        fail("no index jump of at least 65535 dropped samples after the held core clock");
      reg_read(0, RegDroppedSamples, data);
      check_eq("DROPPED_SAMPLES after the held core clock", data - dropped_before, held_dropped);
      reg_read(0, RegGapEvents, data);
      // every gap entry besides the saturated one drops at least one sample
      if (data - gaps_before < held_jumps || data - gaps_before > 1 + held_dropped - 65_535)
        fail($sformatf(
             "GAP_EVENTS rose by %0d for %0d index jumps after the held core clock",
             data - gaps_before,
             held_jumps
             ));
      foreach (descs[0][d])
      if (descs[0][d].erased && descs[0][d].time_lost && descs[0][d].count >= 1000) run_seen = 1'b1;
      if (!run_seen) fail("no erased run of descriptors with time_lost for the saturated gap");
    end
  end
  reg_read(0, RegSchedStatus, data);
  if (queue_overflow && !data[1]) fail("SCHED_STATUS.QUEUE_OVERFLOW did not stay set");
  if (data[1] !== u_dut.sched_status.queue_overflow)
    fail($sformatf("SCHED_STATUS.QUEUE_OVERFLOW=%0b at the end, the scheduler shows %0b", data[1],
                   u_dut.sched_status.queue_overflow));
  bz_fm_free(model);
endtask

// Top-level testbench of bz_gnss_top


module tb_top;
  import bz_pkg::*;

  // Model of the front end
  import "DPI-C" function chandle bz_fm_new(int ring_blocks);
  import "DPI-C" function void bz_fm_free(chandle handle);
  import "DPI-C" function void bz_fm_core_reset(chandle handle);
  import "DPI-C" function void bz_fm_set_cfg(
    chandle handle,
    int dc_enable,
    int dc_shift,
    int blank_enable,
    int blank_threshold,
    int blank_pre,
    int blank_hold,
    longint unsigned sync_value
  );
  import "DPI-C" function void bz_fm_set_agc_window(
    chandle handle,
    int window
  );
  import "DPI-C" function void bz_fm_sync_cmd(
    chandle handle,
    int arm,
    int disarm
  );
  import "DPI-C" function void bz_fm_sample(
    chandle handle,
    int i,
    int q,
    int start,
    int cont
  );
  import "DPI-C" function void bz_fm_gap(
    chandle handle,
    int count,
    int saturated,
    int epoch,
    int epoch_pos,
    int epoch_sync,
    int first_cont
  );
  import "DPI-C" function int bz_fm_pop_beat(
    chandle handle,
    output longint unsigned index,
    output int i,
    output int q,
    output int after_break
  );
  import "DPI-C" function int bz_fm_pop_desc(
    chandle handle,
    output longint unsigned block,
    output int count,
    output int flags,
    output int epoch_offset
  );
  import "DPI-C" function longint unsigned bz_fm_counter(
    chandle handle,
    int which
  );
  import "DPI-C" function int bz_fm_bb_beat(
    chandle handle,
    longint unsigned index,
    int recent_release
  );
  import "DPI-C" function int bz_fm_bb_release(
    chandle handle,
    int slot
  );
  import "DPI-C" function int bz_fm_bb_oldest(chandle handle);
  import "DPI-C" function void bz_fm_bb_desc(
    chandle handle,
    longint unsigned block,
    int count,
    int flags,
    int epoch_offset
  );
  import "DPI-C" function int bz_fm_bb_pop_desc(
    chandle handle,
    output longint unsigned block,
    output int count,
    output int flags,
    output int epoch_offset,
    output int slot
  );
  import "DPI-C" function void bz_fm_mark_reset(chandle handle);
  import "DPI-C" function int bz_fm_mark_edge(
    chandle handle,
    int accepted,
    int strobe,
    output int start,
    output int cont
  );

  // Register header offsets, looked up by name
  import "DPI-C" function int bz_regs_header_offset(string name);
  import "DPI-C" function longint bz_regs_header_constant(string name);
  import "DPI-C" function int bz_regs_header_chan_offset(string name);
  import "DPI-C" function longint bz_regs_header_address(
    int kind,
    int channel,
    int word
  );

  localparam int FmDescErased = 'h01;
  localparam int FmDescEpoch = 'h02;
  localparam int FmDescSync = 'h04;
  localparam int FmDescTimeLost = 'h08;
  localparam int FmDescSlotValid = 'h10;
  localparam int FmDescLost = 'h20;

  localparam int FmCntSampleCount = 0;
  localparam int FmCntOffset = 1;
  localparam int FmCntPrevOffset = 2;
  localparam int FmCntSwitchIndex = 3;
  localparam int FmCntDropped = 4;
  localparam int FmCntGapEvents = 5;
  localparam int FmCntBlanked = 6;
  localparam int FmCntEpochs = 7;
  localparam int FmCntSyncArmed = 8;
  localparam int FmCntTimeLost = 9;
  localparam int FmCntLostBlocks = 10;
  localparam int FmCntOccupancy = 11;
  localparam int FmCntHistI = 16;
  localparam int FmCntHistQ = 32;
  localparam int FmCntEvents = 48;

  // Register map
  localparam logic [31:0] RegId = 'h000;
  localparam logic [31:0] RegVersion = 'h004;
  localparam logic [31:0] RegConfig = 'h008;
  localparam logic [31:0] RegIrqStatus = 'h010;
  localparam logic [31:0] RegIrqEnable = 'h014;
  localparam logic [31:0] RegStatus = 'h020;
  localparam logic [31:0] RegSiCtrl = 'h100;
  localparam logic [31:0] RegAgcWindow = 'h104;
  localparam logic [31:0] RegEpochCtrl = 'h108;
  localparam logic [31:0] RegEpochPeriod = 'h10C;
  localparam logic [31:0] RegSyncCtrl = 'h110;
  localparam logic [31:0] RegSyncValueLo = 'h114;
  localparam logic [31:0] RegSyncValueHi = 'h118;
  localparam logic [31:0] RegSampleCountLo = 'h120;
  localparam logic [31:0] RegSampleCountHi = 'h124;
  localparam logic [31:0] RegIndexOffsetLo = 'h128;
  localparam logic [31:0] RegIndexOffsetHi = 'h12C;
  localparam logic [31:0] RegSyncIndexLo = 'h130;
  localparam logic [31:0] RegSyncIndexHi = 'h134;
  localparam logic [31:0] RegPrevOffsetLo = 'h138;
  localparam logic [31:0] RegPrevOffsetHi = 'h13C;
  localparam logic [31:0] RegDroppedSamples = 'h140;
  localparam logic [31:0] RegGapEvents = 'h144;
  localparam logic [31:0] RegBlankedSamples = 'h148;
  localparam logic [31:0] RegEpochs = 'h14C;
  localparam logic [31:0] RegHistI = 'h180;
  localparam logic [31:0] RegHistQ = 'h1C0;
  localparam logic [31:0] RegBbStatus = 'h200;
  localparam logic [31:0] RegLostBlocks = 'h204;
  localparam logic [31:0] RegSchedStatus = 'h300;
  localparam logic [31:0] RegRoundBlockLo = 'h304;
  localparam logic [31:0] RegRoundBlockHi = 'h308;
  localparam logic [31:0] RegRounds = 'h30C;
  localparam logic [31:0] RegCoastRounds = 'h310;
  localparam logic [31:0] RegRoundCyclesMax = 'h314;
  localparam logic [31:0] RegLoopUpdates = 'h400;
  localparam logic [31:0] RegLoopHeld = 'h404;
  localparam logic [31:0] RegLoopLockLost = 'h408;
  localparam logic [31:0] RegMeasRecords = 'h600;
  localparam logic [31:0] RegMeasLost = 'h604;
  localparam logic [31:0] RegDumpChanEnLo = 'h700;
  localparam logic [31:0] RegDumpChanEnHi = 'h704;
  localparam logic [31:0] RegRingBase = 'h720;

  // Rings of the record DMA, registers counted from the ring's BASE_LO
  localparam int NumRings = 3;
  localparam int RingDump = 0;
  localparam int RingMeas = 1;
  localparam logic [31:0] RingStride = 'h20;
  localparam logic [31:0] RingBaseLo = 'h00;
  localparam logic [31:0] RingBaseHi = 'h04;
  localparam logic [31:0] RingSize = 'h08;
  localparam logic [31:0] RingCtrl = 'h0C;
  localparam logic [31:0] RingWrPtr = 'h10;
  localparam logic [31:0] RingRdPtr = 'h14;
  localparam logic [31:0] RingStatus = 'h18;
  localparam logic [31:0] RingDrops = 'h1C;
  localparam int RingSizeReset = 2;
  localparam int MeasRecordBeats = 98;
  localparam int MeasRecordBytes = 16 * MeasRecordBeats;

  // Channel loop blocks
  localparam logic [31:0] LoopChanBase = 'h08000;
  localparam logic [31:0] LoopChanStride = 'h40;
  localparam logic [31:0] LoopCtrl = 'h00;
  localparam logic [31:0] LoopCn0Thresh = 'h2C;
  localparam logic [31:0] LoopStatus = 'h30;
  localparam logic [31:0] LoopCodeRateHi = 'h3C;

  // Tracking windows
  localparam int NumChannels = BZ_CFG_DEFAULT.num_slices * BZ_CFG_DEFAULT.chans_per_slice;
  localparam logic [31:0] ShadowBase = 'h04000;
  localparam logic [31:0] ShadowStride = 'h80;
  localparam logic [31:0] PatternBase = 'h06000;
  localparam logic [31:0] PatternStride = 'h20;
  localparam int PatternWords = 8;
  localparam logic [31:0] CodeRamBase = 'h10000;
  localparam logic [31:0] CodeRamStride = 'h400;
  localparam int CodeRamWords = BZ_CFG_DEFAULT.code_ram_chips / 32;

  // Shadow register offsets inside a channel's block
  localparam logic [31:0] ChanCode = 'h00;
  localparam logic [31:0] ChanRamBase = 'h04;
  localparam logic [31:0] ChanDataLfsrTaps = 'h08;
  localparam logic [31:0] ChanDataLfsrInit = 'h0C;
  localparam logic [31:0] ChanPilotLfsrTaps = 'h10;
  localparam logic [31:0] ChanPilotLfsrInit = 'h14;
  localparam logic [31:0] ChanLfsrStages = 'h18;
  localparam logic [31:0] ChanDataSubcarrier = 'h1C;
  localparam logic [31:0] ChanPilotSubcarrier = 'h20;
  localparam logic [31:0] ChanSpacing = 'h24;
  localparam logic [31:0] ChanCarrierRate = 'h28;
  localparam logic [31:0] ChanCodeRateLo = 'h2C;
  localparam logic [31:0] ChanCodeRateHi = 'h30;
  localparam logic [31:0] ChanCarrierPhase = 'h34;
  localparam logic [31:0] ChanCodeChip = 'h38;
  localparam logic [31:0] ChanCodeFraction = 'h3C;
  localparam logic [31:0] ChanIntegration = 'h40;
  localparam logic [31:0] ChanSync = 'h44;
  localparam logic [31:0] ChanTargetBlock = 'h48;
  localparam logic [31:0] ChanCommand = 'h4C;
  localparam logic [31:0] ChanStatus = 'h50;
  localparam logic [31:0] ChanDataLfsrState = 'h54;
  localparam logic [31:0] ChanPilotLfsrState = 'h58;

  localparam int OpStart = 1;
  localparam int OpStop = 2;
  localparam int OpSettings = 3;
  localparam int OpRates = 4;
  localparam int OpSync = 5;

  localparam int ResultNone = 0;
  localparam int ResultApplied = 1;
  localparam int ResultLate = 2;
  localparam int ResultBusy = 3;
  localparam int ResultInactive = 4;

  localparam int IrqOverflow = 0;
  localparam int IrqTimeLost = 1;
  localparam int IrqAgcDone = 2;
  localparam int IrqSyncDone = 3;
  localparam int IrqSyncUnarmed = 4;
  localparam int IrqEpochLost = 5;
  localparam int IrqSampleReset = 6;
  localparam int IrqBlockLost = 7;
  localparam int IrqCmdRejected = 8;
  localparam int IrqLateUpdate = 9;
  localparam int IrqChannelStopped = 10;
  localparam int IrqLockLost = 11;
  localparam int IrqMeasWritten = 12;
  localparam int IrqRecordDropped = 13;
  localparam int IrqAxiError = 14;
  localparam int IrqSyncLost = 15;
  localparam int IrqAcqDone = 16;
  localparam int NumIrqBits = 17;
  localparam logic [31:0] IrqAll = 32'h0001_FFFF;

  localparam int StatusFifoOpen = 0;
  localparam int StatusTimeLost = 1;
  localparam int StatusSyncArmed = 2;
  localparam int StatusSendPending = 3;
  localparam int StatusTimerRunning = 4;

  localparam logic [31:0] IdValue = 32'h425A_4753;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam logic [31:0] ConfigValue = {
    4'd0,
    8'(BZ_CFG_DEFAULT.sample_fifo_depth),
    8'(BZ_CFG_DEFAULT.ring_blocks),
    8'(BZ_CFG_DEFAULT.chans_per_slice),
    4'(BZ_CFG_DEFAULT.num_slices)
  };
  localparam logic [31:0] EpochPeriodReset = 32'd75000;

  localparam int Instances = 2;
  localparam int BlockSamples = 64;

  typedef enum int {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessCmd
  } access_e;

  typedef struct {
    string           name;
    logic [31:0]     offset;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_spec_t;

  reg_spec_t reg_table[$];
  reg_spec_t chan_table[$];
  reg_spec_t loop_table[$];

  // Clocks and resets. The peer's core clock stays stopped until a test
  // resets the peer, since most tests leave it in its power-on reset.
  int unsigned core_half_ps[Instances] = '{833, 829};
  int unsigned sample_half_ps = 6666;
  bit core_clock_run[Instances] = '{1'b1, 1'b0};
  bit sample_clock_run = 1'b1;

  logic sample_clk = 1'b0;
  logic core_clk[Instances];
  logic sample_rst_n[Instances];
  logic core_rst_n[Instances];

  initial begin
    forever begin
      #(sample_half_ps);
      if (sample_clock_run || sample_clk) sample_clk = ~sample_clk;
    end
  end

  for (genvar inst = 0; inst < Instances; inst++) begin : g_core_clock
    initial begin
      core_clk[inst] = 1'b0;
      #(inst * 311);
      forever begin
        #(core_half_ps[inst]);
        if (core_clock_run[inst] || core_clk[inst]) core_clk[inst] = ~core_clk[inst];
      end
    end
  end

  // Sample inputs, shared by both instances
  logic       sample_valid;
  logic [3:0] sample_i;
  logic [3:0] sample_q;
  logic       bench_epoch;
  logic       epoch_out         [Instances];
  logic       epoch_net;
  bit         epoch_from_master;

  assign epoch_net = epoch_from_master ? epoch_out[0] : bench_epoch;

  // Devices under test
  bz_apb_req_t apb_req [Instances];
  bz_apb_rsp_t apb_rsp [Instances];
  bz_axi_req_t axi_req [Instances];
  bz_axi_rsp_t axi_rsp [Instances];
  bz_axi_rsp_t responder_rsp[Instances];
  bz_axi_rsp_t memory_rsp[Instances];

  // Memory model in place of the responder for the record tests, which
  // also allows write traffic out of reset. An unused model sees an idle
  // request, so it does not check the random state of the first edges.
  bit axi_use_memory[Instances] = '{1'b0, 1'b0};
  logic        irq     [Instances];
  logic        irq_meas[Instances];

  bz_gnss_top u_dut (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n[0]),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .epoch_i       (epoch_net),
      .epoch_o       (epoch_out[0]),
      .clk_i         (core_clk[0]),
      .rst_ni        (core_rst_n[0]),
      .apb_req_i     (apb_req[0]),
      .apb_rsp_o     (apb_rsp[0]),
      .axi_req_o     (axi_req[0]),
      .axi_rsp_i     (axi_rsp[0]),
      .irq_meas_o    (irq_meas[0]),
      .irq_o         (irq[0])
  );

  bz_gnss_top u_peer (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n[1]),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .epoch_i       (epoch_net),
      .epoch_o       (epoch_out[1]),
      .clk_i         (core_clk[1]),
      .rst_ni        (core_rst_n[1]),
      .apb_req_i     (apb_req[1]),
      .apb_rsp_o     (apb_rsp[1]),
      .axi_req_o     (axi_req[1]),
      .axi_rsp_i     (axi_rsp[1]),
      .irq_meas_o    (irq_meas[1]),
      .irq_o         (irq[1])
  );

  bz_tb_apb_driver u_apb (
      .clk_i (core_clk[0]),
      .rst_ni(core_rst_n[0]),
      .req_o (apb_req[0]),
      .rsp_i (apb_rsp[0])
  );

  bz_tb_apb_driver u_apb_peer (
      .clk_i (core_clk[1]),
      .rst_ni(core_rst_n[1]),
      .req_o (apb_req[1]),
      .rsp_i (apb_rsp[1])
  );

  bz_tb_axi_responder u_axi (
      .clk_i (core_clk[0]),
      .rst_ni(core_rst_n[0] && !axi_use_memory[0]),
      .req_i (axi_req[0]),
      .rsp_o (responder_rsp[0])
  );

  bz_tb_axi_responder u_axi_peer (
      .clk_i (core_clk[1]),
      .rst_ni(core_rst_n[1] && !axi_use_memory[1]),
      .req_i (axi_req[1]),
      .rsp_o (responder_rsp[1])
  );

  bz_tb_axi_mem u_mem (
      .clk_i (core_clk[0]),
      .rst_ni(core_rst_n[0]),
      .req_i (axi_use_memory[0] ? axi_req[0] : '0),
      .rsp_o (memory_rsp[0])
  );

  bz_tb_axi_mem u_mem_peer (
      .clk_i (core_clk[1]),
      .rst_ni(core_rst_n[1]),
      .req_i (axi_use_memory[1] ? axi_req[1] : '0),
      .rsp_o (memory_rsp[1])
  );

  for (genvar inst = 0; inst < Instances; inst++) begin : g_axi_select
    assign axi_rsp[inst] = axi_use_memory[inst] ? memory_rsp[inst] : responder_rsp[inst];
  end

  bz_tb_epoch_check u_epoch_check (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n[0]),
      .sample_valid_i(sample_valid),
      .epoch_o_i     (epoch_out[0])
  );

  bz_tb_epoch_check u_epoch_check_peer (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n[1]),
      .sample_valid_i(sample_valid),
      .epoch_o_i     (epoch_out[1])
  );

  // Bookkeeping
  string       test_name;
  int unsigned seed;
  int unsigned errors;
  longint      core_cycles;
  longint      watchdog_limit = 2_000_000;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s", what);
  endfunction

  function automatic void check_eq(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  // Watchdog on the master's core clock
  always @(posedge core_clk[0]) begin
    core_cycles <= core_cycles + 1;
    if (core_cycles > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", core_cycles);
  end

  // Test point monitors
  bz_beat_t     beats[Instances][$];
  bz_blk_desc_t descs[Instances][$];

  always @(posedge core_clk[0]) begin
    if (core_rst_n[0] && u_dut.u_sample_in.beat_valid_o)
      beats[0].push_back(u_dut.u_sample_in.beat_o);
    if (core_rst_n[0] && u_dut.u_block_buf.desc_valid_o)
      descs[0].push_back(u_dut.u_block_buf.desc_o);
  end

  // Block buffer releases by the scheduler, with the core cycle of each beat
  // and release, so that the ring model sees them in cycle order
  typedef struct {
    longint cycle;
    int     slot;
  } release_t;

  longint   beat_cycles[Instances][$];
  release_t releases   [Instances][$];
  longint   master_cycle;
  longint   peer_cycle;

  always @(posedge core_clk[0]) begin
    master_cycle <= master_cycle + 1;
    if (core_rst_n[0] && u_dut.u_sample_in.beat_valid_o) beat_cycles[0].push_back(master_cycle);
    if (core_rst_n[0] && u_dut.u_block_buf.release_i)
      releases[0].push_back('{master_cycle, int'(u_dut.u_block_buf.release_slot_i)});
  end

  always @(posedge core_clk[1]) begin
    peer_cycle <= peer_cycle + 1;
    if (core_rst_n[1] && u_peer.u_sample_in.beat_valid_o) beat_cycles[1].push_back(peer_cycle);
    if (core_rst_n[1] && u_peer.u_block_buf.release_i)
      releases[1].push_back('{peer_cycle, int'(u_peer.u_block_buf.release_slot_i)});
  end

  function automatic longint instance_cycle(int inst);
    return inst == 0 ? master_cycle : peer_cycle;
  endfunction

  // Writes taken by the code RAM of each slice and by the pattern store
  typedef struct {
    int          channel;
    int          word;
    logic [31:0] data;
  } window_write_t;

  window_write_t code_writes   [$];
  window_write_t pattern_writes[$];

  always @(posedge core_clk[0]) begin
    if (core_rst_n[0]) begin
      for (int s = 0; s < BZ_CFG_DEFAULT.num_slices; s++) begin
        if (u_dut.code_write_valid[s] && u_dut.code_write_ready[s])
          code_writes.push_back('{int'(u_dut.code_write.channel), int'(u_dut.code_write.word),
                                u_dut.code_write.data});
      end
      if (u_dut.pattern_write_valid && u_dut.pattern_write_ready)
        pattern_writes.push_back('{int'(u_dut.pattern_write.channel),
                                   int'(u_dut.pattern_write.word), u_dut.pattern_write.data});
    end
  end

  always @(posedge core_clk[1]) begin
    if (core_rst_n[1] && u_peer.u_sample_in.beat_valid_o)
      beats[1].push_back(u_peer.u_sample_in.beat_o);
    if (core_rst_n[1] && u_peer.u_block_buf.desc_valid_o)
      descs[1].push_back(u_peer.u_block_buf.desc_o);
  end

  // Reset behaviour of the outputs
  for (genvar inst = 0; inst < Instances; inst++) begin : g_reset_check
    // the first edge after power-on may still show the random initial state
    bit powered;

    always @(posedge core_clk[inst]) begin
      if (!powered) begin
        powered <= 1'b1;
      end else if (!core_rst_n[inst]) begin
        if (apb_rsp[inst].pready !== 1'b0)
          fail($sformatf("instance %0d: PREADY high during core reset (t=%0t)", inst, $time));
        if (axi_req[inst].aw_valid !== 1'b0 || axi_req[inst].w_valid !== 1'b0 ||
            axi_req[inst].ar_valid !== 1'b0)
          fail($sformatf("instance %0d: AXI valid high during core reset", inst));
      end else if (!axi_use_memory[inst]) begin
        // b_ready may be low while nothing is outstanding
        if (axi_req[inst].aw_valid || axi_req[inst].w_valid)
          fail($sformatf(
               "instance %0d: AXI write channels not idle (aw_valid=%0b w_valid=%0b)",
               inst,
               axi_req[inst].aw_valid,
               axi_req[inst].w_valid
               ));
        if (irq_meas[inst] !== 1'b0) fail($sformatf("instance %0d: irq_meas_o high", inst));
      end
    end
  end

  // Sample edges as the instances see them
  typedef struct packed {
    logic       valid;
    logic [3:0] i;
    logic [3:0] q;
    logic       epoch;
    logic       rst_n_master;
    logic       rst_n_peer;
  } sample_edge_t;

  sample_edge_t sample_edges      [$];
  longint       sample_edge_count;

  always @(posedge sample_clk) begin
    sample_edges.push_back('{sample_valid, sample_i, sample_q, epoch_net, sample_rst_n[0],
                           sample_rst_n[1]});
    sample_edge_count <= sample_edge_count + 1;
  end

  // Sample driver. Epoch strobes come from epoch_plan, indexed by sample edge.
  int unsigned valid_percent;
  bit          sample_run;
  int          sample_budget = -1;
  bit          epoch_plan         [longint];

  always @(posedge sample_clk) begin
    if (sample_run && sample_budget != 0) begin
      logic valid;
      valid = 1'($urandom_range(99) < valid_percent);
      if (valid && sample_budget > 0) sample_budget--;
      sample_valid <= valid;
      sample_i     <= 4'($urandom);
      sample_q     <= 4'($urandom);
    end else begin
      sample_valid <= 1'b0;
    end
    bench_epoch <= epoch_plan.exists(sample_edge_count + 1);
  end

  // Setup phases that follow a PREADY with no idle cycle
  longint apb_back_to_back;
  bit     apb_ended;

  always @(posedge core_clk[0]) begin
    if (apb_req[0].psel && !apb_req[0].penable && apb_ended) apb_back_to_back <= apb_back_to_back + 1;
    apb_ended <= apb_req[0].psel && apb_req[0].penable && apb_rsp[0].pready;
  end

  // Small helpers
  task automatic core_wait(int inst, int cycles);
    repeat (cycles) @(posedge core_clk[inst]);
  endtask

  task automatic sample_wait(int edges);
    repeat (edges) @(posedge sample_clk);
  endtask

  task automatic apb_write(int inst, logic [31:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic slverr);
    if (inst == 0) u_apb.write(addr, data, strb, slverr);
    else u_apb_peer.write(addr, data, strb, slverr);
  endtask

  task automatic apb_read(int inst, logic [31:0] addr, output logic [31:0] data,
                          output logic slverr);
    if (inst == 0) u_apb.read(addr, data, slverr);
    else u_apb_peer.read(addr, data, slverr);
  endtask

  task automatic reg_write(int inst, logic [31:0] addr, logic [31:0] data);
    logic slverr;
    apb_write(inst, addr, data, 4'hF, slverr);
    if (slverr)
      fail($sformatf("instance %0d: write 0x%08h to 0x%03h: unexpected PSLVERR", inst, data, addr));
  endtask

  task automatic reg_read(int inst, logic [31:0] addr, output logic [31:0] data);
    logic slverr;
    apb_read(inst, addr, data, slverr);
    if (slverr) fail($sformatf("instance %0d: read of 0x%03h: unexpected PSLVERR", inst, addr));
  endtask

  task automatic reg_read64(int inst, logic [31:0] addr_lo, output logic [63:0] data);
    logic [31:0] low, high;
    reg_read(inst, addr_lo, low);
    reg_read(inst, addr_lo + 4, high);
    data = {high, low};
  endtask

  task automatic expect_reg(int inst, logic [31:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(inst, addr, data);
    check_eq($sformatf("instance %0d: %s (0x%03h)", inst, what, addr), data, expected);
  endtask

  task automatic expect_write_error(int inst, logic [31:0] addr, logic [31:0] data,
                                    logic [3:0] strb, string what);
    logic slverr;
    apb_write(inst, addr, data, strb, slverr);
    if (!slverr)
      fail($sformatf(
           "instance %0d: %s: write 0x%08h to 0x%05h gave no PSLVERR", inst, what, data, addr));
  endtask

  task automatic expect_read_error(int inst, logic [31:0] addr, string what);
    logic [31:0] data;
    logic        slverr;
    apb_read(inst, addr, data, slverr);
    if (!slverr)
      fail($sformatf("instance %0d: %s: read of 0x%05h gave no PSLVERR", inst, what, addr));
    if (data !== '0)
      fail($sformatf(
           "instance %0d: %s: failed read of 0x%05h returned 0x%08h", inst, what, addr, data));
  endtask

  task automatic wait_status(int inst, int bit_index, logic value, int limit, string what);
    logic [31:0] status;
    int tries = 0;
    do begin
      reg_read(inst, RegStatus, status);
      tries++;
      if (tries > limit) begin
        fail($sformatf(
             "instance %0d: %s: STATUS[%0d] did not become %0b (STATUS=0x%08h)",
             inst,
             what,
             bit_index,
             value,
             status
             ));
        return;
      end
    end while (status[bit_index] !== value);
  endtask

  // Reset both domains of the selected instances. The sample domain leaves
  // reset first, so the core sees no sample-domain reset afterwards.
  task automatic reset_all(bit [Instances-1:0] which);
    for (int inst = 0; inst < Instances; inst++) begin
      if (which[inst]) begin
        sample_rst_n[inst]   = 1'b0;
        core_rst_n[inst]     = 1'b0;
        core_clock_run[inst] = 1'b1;
      end
    end
    sample_wait(4);
    for (int inst = 0; inst < Instances; inst++) if (which[inst]) sample_rst_n[inst] = 1'b1;
    sample_wait(4);
    for (int inst = 0; inst < Instances; inst++) begin
      if (which[inst]) begin
        @(posedge core_clk[inst]);
        core_rst_n[inst] <= 1'b1;
        beats[inst].delete();
        descs[inst].delete();
        beat_cycles[inst].delete();
        releases[inst].delete();
      end
    end
    for (int inst = 0; inst < Instances; inst++) begin
      if (which[inst]) begin
        core_wait(inst, 4);
        wait_status(inst, StatusFifoOpen, 1'b1, 100, "FIFO after reset");
      end
    end
  endtask

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  `include "bz_tb_top_tests.svh"
  `include "bz_tb_top_window_tests.svh"
  `include "bz_tb_top_host_tests.svh"
  `include "bz_tb_top_timer_tests.svh"
  `include "bz_tb_top_records_tests.svh"
  `include "bz_tb_top_meas_status_tests.svh"
  `include "bz_tb_top_sr4_tests.svh"
  `include "bz_tb_top_drained_tests.svh"
  `include "bz_tb_top_apb_tests.svh"

  // Without a part, every test is built in
`ifndef TB_PART
  `define TB_PART_REGS
  `define TB_PART_SYNC
  `define TB_PART_WINDOW
  `define TB_PART_HOST
  `define TB_PART_RECORDS
`endif

  initial begin
    sample_valid = 1'b0;
    sample_i = '0;
    sample_q = '0;
    bench_epoch = 1'b0;
    // power-on reset with a falling edge on every reset pin
    for (int inst = 0; inst < Instances; inst++) begin
      sample_rst_n[inst] = 1'b1;
      core_rst_n[inst]   = 1'b1;
    end
    #1;
    for (int inst = 0; inst < Instances; inst++) begin
      sample_rst_n[inst] = 1'b0;
      core_rst_n[inst]   = 1'b0;
    end

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_reg_table();

    // Each part of dv/top/parts.list is built as a model of its own. With
    // every test in one initial process, verilating takes about half an hour.
    case (test_name)
`ifdef TB_PART_REGS
      "reg_map": test_reg_map();
      "stream": test_stream();
      "resets": test_resets();
      "timer_core_reset": test_timer_core_reset();
      "send_core_reset": test_send_core_reset();
      "timer_stop_send": test_timer_stop_send();
      "timer_short_reset": test_timer_short_reset();
      "overflow": test_overflow();
      "apb_back_to_back": test_apb_back_to_back();
`endif
`ifdef TB_PART_SYNC
      "epoch_sync_two": test_epoch_sync_two(1'b0);
      "epoch_sync_two_full": test_epoch_sync_two(1'b1);
`endif
`ifdef TB_PART_WINDOW
      "shadow_lock": test_shadow_lock();
      "cmd_busy": test_cmd_busy();
      "code_lock": test_code_lock();
      "pattern_lock": test_pattern_lock();
      "window_time": test_window_time();
      "wo_reads": test_wo_reads();
`endif
`ifdef TB_PART_HOST
      "window_strobes": test_window_strobes();
      "pattern_start": test_pattern_start();
      "send_reset": test_send_reset();
`endif
`ifdef TB_PART_RECORDS
      "unit_regs": test_unit_regs();
      "meas_records": test_meas_records();
      "meas_ring_full": test_meas_ring_full();
      "meas_axi_error": test_meas_axi_error();
      "meas_sync_two": test_meas_sync_two();
      "meas_reset": test_meas_reset();
      "meas_time_lost": test_meas_time_lost();
      "ring_drained": test_ring_drained();
      "reset_mid_burst": test_reset_mid_burst();
      "meas_status_start": test_meas_status_start();
`endif
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (u_apb.window_accesses > 0)
      $display("window accesses: %0d, longest PREADY low %0d cycles (%s 0x%05h), %0d for a read",
               u_apb.window_accesses, u_apb.window_waited_max,
               u_apb.window_waited_max_write ? "write" : "read", u_apb.window_waited_max_addr,
               u_apb.window_read_waited_max);
    errors += u_apb.errors + u_apb_peer.errors + u_axi.errors + u_axi_peer.errors +
        u_epoch_check.errors + u_epoch_check_peer.errors + u_mem.errors + u_mem_peer.errors;
    if (errors != 0) $fatal(1, "%0d errors in top %s seed=%0d", errors, test_name, seed);
    $display("TEST PASSED top %s seed=%0d", test_name, seed);
    $finish;
  end
endmodule

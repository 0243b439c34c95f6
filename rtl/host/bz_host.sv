// Host interface: APB4 registers, tracking windows and interrupts.
// The address picks one register block in the setup phase and only that
// block sees PSEL. The loop processor, the acquisition engine, the
// measurement latch, the record DMA and the synchronizer keep their own
// register blocks behind ports of this module, and we pass them the request
// through a register, so they see each phase one cycle late. Idle blocks
// drive a zero response, so the responses are simply ORed.
module bz_host
  import bz_pkg::*;
  import bz_acq_pkg::bz_acq_handoff_t;
  import bz_acq_pkg::bz_acq_handoff_result_t;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    parameter int unsigned QueueBits = 5,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output bz_si_cfg_t    si_cfg_o,
    output bz_si_cmd_t    si_cmd_o,
    input  bz_si_status_t si_status_i,
    input  bz_si_event_t  si_event_i,
    input  bz_bb_status_t bb_status_i,
    input  logic          bb_lost_event_i,

    output logic            cmd_valid_o,
    output bz_chan_cmd_t    cmd_o,
    input  bz_chan_status_t chan_status_i   [NumChans],
    input  logic            chan_synced_i   [NumChans],
    input  logic            chan_sync_lost_i[NumChans],

    input  logic                shadow_rd_en_i,
    input  logic [ChanBits-1:0] shadow_rd_channel_i,
    input  logic [         4:0] shadow_rd_word_i,
    output logic [        31:0] shadow_rd_data_o,

    output logic              pattern_write_valid_o,
    output bz_pattern_write_t pattern_write_o,
    input  logic              pattern_write_ready_i,
    input  logic              pattern_busy_i       [NumChans],

    output logic           code_write_valid_o[Cfg.num_slices],
    output bz_code_write_t code_write_o,
    input  logic           code_write_ready_i[Cfg.num_slices],

    input logic                        sched_late_update_i,
    input logic                        sched_queue_overflow_i,
    input logic        [QueueBits-1:0] sched_queued_i,
    input bz_index_t                   sched_round_block_i,
    input bz_counter_t                 sched_rounds_i,
    input bz_counter_t                 sched_coast_rounds_i,
    input bz_counter_t                 sched_round_cycles_max_i,

    input logic cmd_rejected_i,
    input logic late_update_i,
    input logic channel_stopped_i,
    input logic lock_lost_i,
    input logic meas_written_i,
    input logic record_dropped_i,
    input logic axi_error_i,
    input logic sync_lost_i,
    input logic acq_done_i,

    input  logic                   handoff_valid_i,
    output logic                   handoff_ready_o,
    input  bz_acq_handoff_t        handoff_i,
    input  logic                   handoff_cancel_i,
    output logic                   handoff_result_valid_o,
    output bz_acq_handoff_result_t handoff_result_o,

    output apb_req_t loop_apb_req_o,
    input  apb_rsp_t loop_apb_rsp_i,
    output apb_req_t acq_apb_req_o,
    input  apb_rsp_t acq_apb_rsp_i,
    output apb_req_t meas_apb_req_o,
    input  apb_rsp_t meas_apb_rsp_i,
    output apb_req_t dma_apb_req_o,
    input  apb_rsp_t dma_apb_rsp_i,
    output apb_req_t sync_apb_req_o,
    input  apb_rsp_t sync_apb_rsp_i,

    output logic irq_o,
    output logic irq_meas_o
);

  localparam int unsigned NumIrqSources = 17;
  localparam int unsigned AddrBits = 20;

  // Area bases
  localparam logic [AddrBits-1:0] SchedBase = 20'h00300;
  localparam logic [AddrBits-1:0] LoopBase = 20'h00400;
  localparam logic [AddrBits-1:0] AcqBase = 20'h00500;
  localparam logic [AddrBits-1:0] MeasBase = 20'h00600;
  localparam logic [AddrBits-1:0] DmaBase = 20'h00700;
  localparam logic [AddrBits-1:0] SyncBase = 20'h00800;
  localparam logic [AddrBits-1:0] SyncChanBase = 20'h09000;
  localparam logic [AddrBits-1:0] LoopChanBase = 20'h08000;
  localparam logic [AddrBits-1:0] ShadowBase = 20'h04000;
  localparam logic [AddrBits-1:0] PatternBase = 20'h06000;
  localparam logic [AddrBits-1:0] CodeBase = 20'h10000;

  typedef enum logic [3:0] {
    AREA_REGS,
    AREA_SCHED,
    AREA_CHAN,
    AREA_LOOP,
    AREA_ACQ,
    AREA_MEAS,
    AREA_DMA,
    AREA_SYNC
  } area_e;

  area_e                        area;
  logic     [     AddrBits-1:8] paddr;

  apb_req_t                     regs_req;
  apb_req_t                     sched_req;
  apb_req_t                     chan_req;
  apb_rsp_t                     regs_rsp;
  apb_rsp_t                     sched_rsp;
  apb_rsp_t                     chan_rsp;

  logic                         forward_select;
  logic                         forward_ready;
  apb_req_t                     forward_q;
  area_e                        forward_area_q;

  logic     [NumIrqSources-1:0] irq_status;
  logic     [NumIrqSources-1:0] irq_enable;
  logic     [NumIrqSources-1:0] irq_clear;
  logic                         irq_enable_we;
  logic     [NumIrqSources-1:0] irq_enable_wdata;

  // Address areas: scheduler registers, the channel, pattern and code RAM
  // windows, the loop, acquisition, measurement, DMA and synchronizer blocks,
  // and the front-end register file for everything else
  assign paddr = apb_req_i.paddr[AddrBits-1:8];

  always_comb begin
    area = AREA_REGS;
    if (paddr[AddrBits-1:8] == SchedBase[AddrBits-1:8]) begin
      area = AREA_SCHED;
    end else if (paddr[AddrBits-1:13] == ShadowBase[AddrBits-1:13]
                 || paddr[AddrBits-1:11] == PatternBase[AddrBits-1:11]
                 || paddr[AddrBits-1:16] == CodeBase[AddrBits-1:16]) begin
      area = AREA_CHAN;
    end else if (paddr[AddrBits-1:8] == LoopBase[AddrBits-1:8]
                 || paddr[AddrBits-1:12] == LoopChanBase[AddrBits-1:12]) begin
      area = AREA_LOOP;
    end else if (paddr[AddrBits-1:8] == AcqBase[AddrBits-1:8]) begin
      area = AREA_ACQ;
    end else if (paddr[AddrBits-1:8] == MeasBase[AddrBits-1:8]) begin
      area = AREA_MEAS;
    end else if (paddr[AddrBits-1:8] == DmaBase[AddrBits-1:8]) begin
      area = AREA_DMA;
    end else if (paddr[AddrBits-1:8] == SyncBase[AddrBits-1:8]
                 || paddr[AddrBits-1:12] == SyncChanBase[AddrBits-1:12]) begin
      area = AREA_SYNC;
    end
  end

  always_comb begin
    regs_req = apb_req_i;
    sched_req = apb_req_i;
    chan_req = apb_req_i;
    regs_req.psel = apb_req_i.psel && (area == AREA_REGS);
    sched_req.psel = apb_req_i.psel && (area == AREA_SCHED);
    chan_req.psel = apb_req_i.psel && (area == AREA_CHAN);
  end

  // Forwarded requests
  // The unit's PREADY ends the manager's transfer in the same cycle, while the
  // register still holds that transfer's access phase. We clear PSEL and
  // PENABLE on that edge, or the unit would start a second access on the old
  // request.
  assign forward_select = !(area inside {AREA_REGS, AREA_SCHED, AREA_CHAN});
  assign forward_ready = loop_apb_rsp_i.pready || acq_apb_rsp_i.pready || meas_apb_rsp_i.pready
      || dma_apb_rsp_i.pready || sync_apb_rsp_i.pready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= '0;
      forward_area_q <= AREA_REGS;
    end else if (forward_ready) begin
      forward_q.psel <= 1'b0;
      forward_q.penable <= 1'b0;
    end else begin
      forward_q <= apb_req_i;
      forward_q.psel <= apb_req_i.psel && forward_select;
      forward_q.penable <= apb_req_i.psel && apb_req_i.penable && forward_select;
      forward_area_q <= area;
    end
  end

  always_comb begin
    loop_apb_req_o = forward_q;
    acq_apb_req_o = forward_q;
    meas_apb_req_o = forward_q;
    dma_apb_req_o = forward_q;
    sync_apb_req_o = forward_q;
    loop_apb_req_o.psel = forward_q.psel && (forward_area_q == AREA_LOOP);
    acq_apb_req_o.psel = forward_q.psel && (forward_area_q == AREA_ACQ);
    meas_apb_req_o.psel = forward_q.psel && (forward_area_q == AREA_MEAS);
    dma_apb_req_o.psel = forward_q.psel && (forward_area_q == AREA_DMA);
    sync_apb_req_o.psel = forward_q.psel && (forward_area_q == AREA_SYNC);
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = regs_rsp.pready || sched_rsp.pready || chan_rsp.pready
        || loop_apb_rsp_i.pready || acq_apb_rsp_i.pready || meas_apb_rsp_i.pready
        || dma_apb_rsp_i.pready || sync_apb_rsp_i.pready;
    apb_rsp_o.pslverr = regs_rsp.pslverr || sched_rsp.pslverr || chan_rsp.pslverr
        || loop_apb_rsp_i.pslverr || acq_apb_rsp_i.pslverr || meas_apb_rsp_i.pslverr
        || dma_apb_rsp_i.pslverr || sync_apb_rsp_i.pslverr;
    apb_rsp_o.prdata = regs_rsp.prdata | sched_rsp.prdata | chan_rsp.prdata
        | loop_apb_rsp_i.prdata | acq_apb_rsp_i.prdata | meas_apb_rsp_i.prdata
        | dma_apb_rsp_i.prdata | sync_apb_rsp_i.prdata;
  end

  bz_host_regs #(
      .Cfg          (Cfg),
      .apb_req_t    (apb_req_t),
      .apb_rsp_t    (apb_rsp_t),
      .NumIrqSources(NumIrqSources)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (regs_req),
      .apb_rsp_o      (regs_rsp),
      .si_cfg_o       (si_cfg_o),
      .si_cmd_o       (si_cmd_o),
      .si_status_i    (si_status_i),
      .bb_status_i    (bb_status_i),
      .irq_status_i   (irq_status),
      .irq_enable_i   (irq_enable),
      .irq_clear_o    (irq_clear),
      .irq_enable_we_o(irq_enable_we),
      .irq_enable_o   (irq_enable_wdata)
  );

  bz_host_sched #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .QueueBits(QueueBits)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (sched_req),
      .apb_rsp_o         (sched_rsp),
      .late_update_i     (sched_late_update_i),
      .queue_overflow_i  (sched_queue_overflow_i),
      .queued_i          (sched_queued_i),
      .round_block_i     (sched_round_block_i),
      .rounds_i          (sched_rounds_i),
      .coast_rounds_i    (sched_coast_rounds_i),
      .round_cycles_max_i(sched_round_cycles_max_i)
  );

  bz_host_chan #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_chan (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .apb_req_i             (chan_req),
      .apb_rsp_o             (chan_rsp),
      .cmd_valid_o           (cmd_valid_o),
      .cmd_o                 (cmd_o),
      .chan_status_i         (chan_status_i),
      .synced_i              (chan_synced_i),
      .sync_lost_i           (chan_sync_lost_i),
      .shadow_rd_en_i        (shadow_rd_en_i),
      .shadow_rd_channel_i   (shadow_rd_channel_i),
      .shadow_rd_word_i      (shadow_rd_word_i),
      .shadow_rd_data_o      (shadow_rd_data_o),
      .pattern_write_valid_o (pattern_write_valid_o),
      .pattern_write_o       (pattern_write_o),
      .pattern_write_ready_i (pattern_write_ready_i),
      .pattern_busy_i        (pattern_busy_i),
      .code_write_valid_o    (code_write_valid_o),
      .code_write_o          (code_write_o),
      .code_write_ready_i    (code_write_ready_i),
      .handoff_valid_i       (handoff_valid_i),
      .handoff_ready_o       (handoff_ready_o),
      .handoff_i             (handoff_i),
      .handoff_cancel_i      (handoff_cancel_i),
      .handoff_result_valid_o(handoff_result_valid_o),
      .handoff_result_o      (handoff_result_o)
  );

  bz_host_irq #(
      .NumSources(NumIrqSources)
  ) u_irq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .si_event_i       (si_event_i),
      .bb_lost_event_i  (bb_lost_event_i),
      .cmd_rejected_i   (cmd_rejected_i),
      .late_update_i    (late_update_i),
      .channel_stopped_i(channel_stopped_i),
      .lock_lost_i      (lock_lost_i),
      .meas_written_i   (meas_written_i),
      .record_dropped_i (record_dropped_i),
      .axi_error_i      (axi_error_i),
      .sync_lost_i      (sync_lost_i),
      .acq_done_i       (acq_done_i),
      .clear_i          (irq_clear),
      .enable_we_i      (irq_enable_we),
      .enable_i         (irq_enable_wdata),
      .status_o         (irq_status),
      .enable_o         (irq_enable),
      .irq_o            (irq_o),
      .irq_meas_o       (irq_meas_o)
  );

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_one_responder :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(
      {
        regs_rsp.pready,
        sched_rsp.pready,
        chan_rsp.pready,
        loop_apb_rsp_i.pready,
        acq_apb_rsp_i.pready,
        meas_apb_rsp_i.pready,
        dma_apb_rsp_i.pready,
        sync_apb_rsp_i.pready
      }
  ));

  a_forward_ready_in_access :
  assert property (@(posedge clk_i) disable iff (in_reset)
    forward_ready |-> forward_q.psel && forward_q.penable);

  a_idle_blocks_quiet :
  assert property (@(posedge clk_i) disable iff (in_reset)
    !apb_rsp_o.pready |-> (apb_rsp_o.prdata == '0) && !apb_rsp_o.pslverr);
`endif

endmodule

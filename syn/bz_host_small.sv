// Host register file at the small configuration, as a flow top for make pnr
module bz_host_small
  import bz_pkg::*;
  import bz_acq_pkg::bz_acq_handoff_t;
  import bz_acq_pkg::bz_acq_handoff_result_t;
#(
    localparam int unsigned NumSlices = BZ_CFG_SMALL.num_slices,
    localparam int unsigned NumChans  = NumSlices * BZ_CFG_SMALL.chans_per_slice,
    localparam int unsigned QueueBits = bz_sched_pkg::QueueCountBits
) (
    input logic clk_i,
    input logic rst_ni,

    input  bz_apb_req_t apb_req_i,
    output bz_apb_rsp_t apb_rsp_o,

    output bz_si_cfg_t    si_cfg_o,
    output bz_si_cmd_t    si_cmd_o,
    input  bz_si_status_t si_status_i,
    input  bz_si_event_t  si_event_i,
    input  bz_bb_status_t bb_status_i,
    input  logic          bb_lost_event_i,

    output logic                           cmd_valid_o,
    output bz_chan_cmd_t                   cmd_o,
    input  bz_chan_status_t [NumChans-1:0] chan_status_i,
    input  logic            [NumChans-1:0] chan_synced_i,
    input  logic            [NumChans-1:0] chan_sync_lost_i,

    input  logic                shadow_rd_en_i,
    input  logic [ChanBits-1:0] shadow_rd_channel_i,
    input  logic [         4:0] shadow_rd_word_i,
    output logic [        31:0] shadow_rd_data_o,

    output logic                             pattern_write_valid_o,
    output bz_pattern_write_t                pattern_write_o,
    input  logic                             pattern_write_ready_i,
    input  logic              [NumChans-1:0] pattern_busy_i,

    output logic           [NumSlices-1:0] code_write_valid_o,
    output bz_code_write_t                 code_write_o,
    input  logic           [NumSlices-1:0] code_write_ready_i,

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

    output bz_apb_req_t loop_apb_req_o,
    input  bz_apb_rsp_t loop_apb_rsp_i,
    output bz_apb_req_t acq_apb_req_o,
    input  bz_apb_rsp_t acq_apb_rsp_i,
    output bz_apb_req_t meas_apb_req_o,
    input  bz_apb_rsp_t meas_apb_rsp_i,
    output bz_apb_req_t dma_apb_req_o,
    input  bz_apb_rsp_t dma_apb_rsp_i,
    output bz_apb_req_t sync_apb_req_o,
    input  bz_apb_rsp_t sync_apb_rsp_i,

    output logic irq_o,
    output logic irq_meas_o
);

  // Unpacked ports of the unit
  bz_chan_status_t chan_status[NumChans];
  logic chan_synced[NumChans];
  logic chan_sync_lost[NumChans];
  logic pattern_busy[NumChans];
  logic code_write_valid[NumSlices];
  logic code_write_ready[NumSlices];

  for (genvar chan = 0; chan < NumChans; chan++) begin : g_chan
    assign chan_status[chan] = chan_status_i[chan];
    assign chan_synced[chan] = chan_synced_i[chan];
    assign chan_sync_lost[chan] = chan_sync_lost_i[chan];
    assign pattern_busy[chan] = pattern_busy_i[chan];
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    assign code_write_valid_o[slice] = code_write_valid[slice];
    assign code_write_ready[slice]   = code_write_ready_i[slice];
  end

  bz_host #(
      .Cfg      (BZ_CFG_SMALL),
      .QueueBits(QueueBits)
  ) u_host (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .apb_req_i               (apb_req_i),
      .apb_rsp_o               (apb_rsp_o),
      .si_cfg_o                (si_cfg_o),
      .si_cmd_o                (si_cmd_o),
      .si_status_i             (si_status_i),
      .si_event_i              (si_event_i),
      .bb_status_i             (bb_status_i),
      .bb_lost_event_i         (bb_lost_event_i),
      .cmd_valid_o             (cmd_valid_o),
      .cmd_o                   (cmd_o),
      .chan_status_i           (chan_status),
      .chan_synced_i           (chan_synced),
      .chan_sync_lost_i        (chan_sync_lost),
      .shadow_rd_en_i          (shadow_rd_en_i),
      .shadow_rd_channel_i     (shadow_rd_channel_i),
      .shadow_rd_word_i        (shadow_rd_word_i),
      .shadow_rd_data_o        (shadow_rd_data_o),
      .pattern_write_valid_o   (pattern_write_valid_o),
      .pattern_write_o         (pattern_write_o),
      .pattern_write_ready_i   (pattern_write_ready_i),
      .pattern_busy_i          (pattern_busy),
      .code_write_valid_o      (code_write_valid),
      .code_write_o            (code_write_o),
      .code_write_ready_i      (code_write_ready),
      .sched_late_update_i     (sched_late_update_i),
      .sched_queue_overflow_i  (sched_queue_overflow_i),
      .sched_queued_i          (sched_queued_i),
      .sched_round_block_i     (sched_round_block_i),
      .sched_rounds_i          (sched_rounds_i),
      .sched_coast_rounds_i    (sched_coast_rounds_i),
      .sched_round_cycles_max_i(sched_round_cycles_max_i),
      .cmd_rejected_i          (cmd_rejected_i),
      .late_update_i           (late_update_i),
      .channel_stopped_i       (channel_stopped_i),
      .lock_lost_i             (lock_lost_i),
      .meas_written_i          (meas_written_i),
      .record_dropped_i        (record_dropped_i),
      .axi_error_i             (axi_error_i),
      .sync_lost_i             (sync_lost_i),
      .acq_done_i              (acq_done_i),
      .handoff_valid_i         (handoff_valid_i),
      .handoff_ready_o         (handoff_ready_o),
      .handoff_i               (handoff_i),
      .handoff_cancel_i        (handoff_cancel_i),
      .handoff_result_valid_o  (handoff_result_valid_o),
      .handoff_result_o        (handoff_result_o),
      .loop_apb_req_o          (loop_apb_req_o),
      .loop_apb_rsp_i          (loop_apb_rsp_i),
      .acq_apb_req_o           (acq_apb_req_o),
      .acq_apb_rsp_i           (acq_apb_rsp_i),
      .meas_apb_req_o          (meas_apb_req_o),
      .meas_apb_rsp_i          (meas_apb_rsp_i),
      .dma_apb_req_o           (dma_apb_req_o),
      .dma_apb_rsp_i           (dma_apb_rsp_i),
      .sync_apb_req_o          (sync_apb_req_o),
      .sync_apb_rsp_i          (sync_apb_rsp_i),
      .irq_o                   (irq_o),
      .irq_meas_o              (irq_meas_o)
  );

endmodule

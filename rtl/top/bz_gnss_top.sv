// Batz-GNSS baseband top level
module bz_gnss_top
  import bz_pkg::*;
  import bz_sched_pkg::bz_sched_status_t;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_pkg::bz_apb_req_t,
    parameter type apb_rsp_t = bz_pkg::bz_apb_rsp_t,
    parameter type axi_req_t = bz_pkg::bz_axi_req_t,
    parameter type axi_rsp_t = bz_pkg::bz_axi_rsp_t
) (
    input  logic                  sample_clk_i,
    input  logic                  sample_rst_ni,
    input  logic                  sample_valid_i,
    input  logic [SampleBits-1:0] sample_i_i,
    input  logic [SampleBits-1:0] sample_q_i,
    input  logic                  epoch_i,
    output logic                  epoch_o,

    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic irq_meas_o,
    output logic irq_o
);

  localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice;
  localparam int unsigned BlockShift = $clog2(Cfg.samples_per_block);

  logic                                  sample_rst_n;
  logic                                  rst_n;

  bz_si_cfg_t                            si_cfg;
  bz_si_cmd_t                            si_cmd;
  bz_si_status_t                         si_status;
  bz_si_event_t                          si_event;

  logic                                  beat_valid;
  bz_beat_t                              beat;
  logic                                  raw_desc_valid;
  bz_blk_desc_t                          raw_desc;
  logic                                  desc_valid;
  bz_blk_desc_t                          desc;

  bz_bb_status_t                         bb_status;
  logic                                  bb_lost_event;
  logic                                  bb_rd_en;
  bz_slot_t                              bb_rd_slot;
  logic                   [         4:0] bb_rd_word;
  bz_iq_pair_t                           bb_rd_data;
  logic                                  bb_release;
  bz_slot_t                              bb_release_slot;

  // Scheduler to slices
  logic                                  sample_valid;
  logic                   [         4:0] sample_word;
  logic                                  job_valid;
  bz_slot_job_t                          job                  [Cfg.num_slices];
  logic                                  ctx_wb_valid         [Cfg.num_slices];
  bz_chan_ctx_t                          ctx_wb               [Cfg.num_slices];

  // Slices to integration
  logic                                  psum_valid           [Cfg.num_slices];
  bz_psum_t                              psum                 [Cfg.num_slices];
  logic                                  psum_round_end       [Cfg.num_slices];
  logic                                  sync_psum_valid      [Cfg.num_slices];
  bz_psum_t                              sync_psum            [Cfg.num_slices];
  logic                                  sync_psum_round_end  [Cfg.num_slices];
  logic                                  latch_valid          [Cfg.num_slices];
  bz_latch_t                             latch                [Cfg.num_slices];
  logic                                  dump_valid;
  bz_dump_t                              dump;
  logic                                  drain;

  // Host and scheduler
  logic                                  cmd_valid;
  bz_chan_cmd_t                          cmd;
  bz_chan_status_t                       chan_status          [      NumChans];
  logic                                  shadow_rd_en;
  logic                   [ChanBits-1:0] shadow_rd_channel;
  logic                   [         4:0] shadow_rd_word;
  logic                   [        31:0] shadow_rd_data;
  bz_sched_status_t                      sched_status;
  logic                                  cmd_rejected;
  logic                                  late_update;
  logic                                  channel_stopped;

  // Loop processor, measurement latch and record DMA
  logic                                  update_valid;
  bz_rate_update_t                       update;
  logic                                  loop_drain;
  bz_loop_status_t                       loop_status          [      NumChans];
  logic                                  chan_pending         [      NumChans];
  logic                                  lock_lost;
  logic                                  meas_valid;
  logic                   [       127:0] meas_beat;
  logic                                  meas_first;
  logic                                  meas_last;
  logic                                  meas_ready;
  logic                                  meas_written;
  logic                                  record_dropped;
  logic                                  axi_error;
  apb_req_t                              loop_apb_req;
  apb_rsp_t                              loop_apb_rsp;
  apb_req_t                              meas_apb_req;
  apb_rsp_t                              meas_apb_rsp;
  apb_req_t                              dma_apb_req;
  apb_rsp_t                              dma_apb_rsp;

  // Synchronizer
  logic                                  sync_cmd_valid;
  bz_sync_cmd_t                          sync_cmd;
  logic                                  sync_late;
  logic                                  symbol_valid;
  bz_symbol_t                            symbol;
  logic                                  chan_synced          [      NumChans];
  logic                                  chan_sync_lost       [      NumChans];
  logic                                  sync_lost;
  apb_req_t                              sync_apb_req;
  apb_rsp_t                              sync_apb_rsp;

  // Host windows
  logic                                  pattern_write_valid;
  bz_pattern_write_t                     pattern_write;
  logic                                  pattern_write_ready;
  logic                                  pattern_busy         [      NumChans];
  logic                                  code_write_valid     [Cfg.num_slices];
  bz_code_write_t                        code_write;
  logic                                  code_write_ready     [Cfg.num_slices];

  // Acquisition engine
  bz_index_t                             acq_block_q;
  logic                                  acq_done;
  apb_req_t                              acq_apb_req;
  apb_rsp_t                              acq_apb_rsp;
  logic                                  code_req_valid;
  logic                                  code_req_ready;
  bz_acq_code_req_t                      code_req;
  logic                                  code_rsp_valid;
  logic                                  code_rsp_ready;
  bz_acq_code_rsp_t                      code_rsp;
  logic                                  code_read_valid      [Cfg.num_slices];
  bz_code_read_t                         code_read;
  logic                                  code_read_ready      [Cfg.num_slices];
  logic                                  code_read_data_valid [Cfg.num_slices];
  logic                   [        31:0] code_read_data       [Cfg.num_slices];
  logic                                  handoff_valid;
  logic                                  handoff_ready;
  bz_acq_handoff_t                       handoff;
  logic                                  handoff_cancel;
  logic                                  handoff_result_valid;
  bz_acq_handoff_result_t                handoff_result;

  // Reset synchronizers
  bz_rst_sync u_sample_rst_sync (
      .clk_i (sample_clk_i),
      .rst_ni(sample_rst_ni),
      .rst_no(sample_rst_n)
  );

  bz_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Sample input
  bz_sample_in #(
      .Cfg(Cfg)
  ) u_sample_in (
      .sample_clk_i  (sample_clk_i),
      .sample_rst_ni (sample_rst_n),
      .sample_valid_i(sample_valid_i),
      .sample_i_i    (sample_i_i),
      .sample_q_i    (sample_q_i),
      .epoch_i       (epoch_i),
      .epoch_o       (epoch_o),
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (si_cfg),
      .cmd_i         (si_cmd),
      .status_o      (si_status),
      .event_o       (si_event),
      .beat_valid_o  (beat_valid),
      .beat_o        (beat),
      .desc_valid_o  (raw_desc_valid),
      .desc_o        (raw_desc)
  );

  // Block buffer
  bz_block_buf #(
      .Cfg(Cfg)
  ) u_block_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .beat_valid_i  (beat_valid),
      .beat_i        (beat),
      .desc_valid_i  (raw_desc_valid),
      .desc_i        (raw_desc),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc),
      .rd_en_i       (bb_rd_en),
      .rd_slot_i     (bb_rd_slot),
      .rd_word_i     (bb_rd_word),
      .rd_data_o     (bb_rd_data),
      .release_i     (bb_release),
      .release_slot_i(bb_release_slot),
      .status_o      (bb_status),
      .lost_event_o  (bb_lost_event)
  );

  // Scheduler and context store
  bz_chan_sched #(
      .Cfg(Cfg)
  ) u_chan_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .desc_valid_i       (desc_valid),
      .desc_i             (desc),
      .bb_rd_en_o         (bb_rd_en),
      .bb_rd_slot_o       (bb_rd_slot),
      .bb_rd_word_o       (bb_rd_word),
      .bb_release_o       (bb_release),
      .bb_release_slot_o  (bb_release_slot),
      .sample_valid_o     (sample_valid),
      .sample_word_o      (sample_word),
      .job_valid_o        (job_valid),
      .job_o              (job),
      .ctx_wb_valid_i     (ctx_wb_valid),
      .ctx_wb_i           (ctx_wb),
      .cmd_valid_i        (cmd_valid),
      .cmd_i              (cmd),
      .chan_status_o      (chan_status),
      .shadow_rd_en_o     (shadow_rd_en),
      .shadow_rd_channel_o(shadow_rd_channel),
      .shadow_rd_word_o   (shadow_rd_word),
      .shadow_rd_data_i   (shadow_rd_data),
      .update_valid_i     (update_valid),
      .update_i           (update),
      .drain_i            (loop_drain),
      // The slices emit their records in the same cycle, so slice 0 times the round
      .psum_valid_i       (psum_valid[0]),
      .psum_round_end_i   (psum_round_end[0]),
      .status_o           (sched_status),
      .cmd_rejected_o     (cmd_rejected),
      .late_update_o      (late_update),
      .channel_stopped_o  (channel_stopped)
  );

  // Correlator slices
  for (genvar s = 0; s < Cfg.num_slices; s++) begin : gen_slice
    bz_corr_slice #(
        .Cfg  (Cfg),
        .Slice(s)
    ) u_corr_slice (
        .clk_i                 (clk_i),
        .rst_ni                (rst_n),
        .job_valid_i           (job_valid),
        .job_i                 (job[s]),
        .sample_valid_i        (sample_valid),
        .sample_word_i         (sample_word),
        .sample_pair_i         (bb_rd_data),
        .ctx_wb_valid_o        (ctx_wb_valid[s]),
        .ctx_wb_o              (ctx_wb[s]),
        .psum_valid_o          (psum_valid[s]),
        .psum_o                (psum[s]),
        .psum_round_end_o      (psum_round_end[s]),
        .latch_valid_o         (latch_valid[s]),
        .latch_o               (latch[s]),
        .code_write_valid_i    (code_write_valid[s]),
        .code_write_i          (code_write),
        .code_write_ready_o    (code_write_ready[s]),
        .code_read_valid_i     (code_read_valid[s]),
        .code_read_ready_o     (code_read_ready[s]),
        .code_read_i           (code_read),
        .code_read_data_valid_o(code_read_data_valid[s]),
        .code_read_data_o      (code_read_data[s])
    );
  end

  // Sync commands join the partial sums on their way to the integration
  bz_sync_inject #(
      .Cfg(Cfg)
  ) u_sync_inject (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cmd_valid_i     (sync_cmd_valid),
      .cmd_i           (sync_cmd),
      .psum_valid_i    (psum_valid),
      .psum_i          (psum),
      .psum_round_end_i(psum_round_end),
      .psum_valid_o    (sync_psum_valid),
      .psum_o          (sync_psum),
      .psum_round_end_o(sync_psum_round_end),
      .late_o          (sync_late)
  );

  // Integration and dump
  bz_integ #(
      .Cfg(Cfg)
  ) u_integ (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .psum_valid_i         (sync_psum_valid),
      .psum_i               (sync_psum),
      .psum_round_end_i     (sync_psum_round_end),
      .pattern_write_valid_i(pattern_write_valid),
      .pattern_write_i      (pattern_write),
      .pattern_write_ready_o(pattern_write_ready),
      .pattern_busy_o       (pattern_busy),
      .dump_valid_o         (dump_valid),
      .dump_o               (dump),
      .drain_o              (drain)
  );

  // Loop processor
  for (genvar c = 0; c < NumChans; c++) begin : gen_pending
    assign chan_pending[c] = chan_status[c].pending;
  end

  bz_loop_proc #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_loop_proc (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .job_valid_i   (job_valid),
      .job_i         (job),
      .dump_valid_i  (dump_valid),
      .dump_i        (dump),
      .drain_i       (drain),
      .update_valid_o(update_valid),
      .update_o      (update),
      .drain_o       (loop_drain),
      .apb_req_i     (loop_apb_req),
      .apb_rsp_o     (loop_apb_rsp),
      .chan_pending_i(chan_pending),
      .status_o      (loop_status),
      .lock_lost_o   (lock_lost)
  );

  // Measurement latch
  bz_meas #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_meas (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .desc_valid_i (desc_valid),
      .desc_i       (desc),
      .job_valid_i  (job_valid),
      .job_i        (job),
      .latch_valid_i(latch_valid),
      .latch_i      (latch),
      .round_end_i  (psum_round_end[0]),
      .drain_i      (loop_drain),
      .loop_status_i(loop_status),
      .time_base_i  (si_status.time_base),
      .time_lost_i  (si_status.time_lost),
      .meas_valid_o (meas_valid),
      .meas_beat_o  (meas_beat),
      .meas_first_o (meas_first),
      .meas_last_o  (meas_last),
      .meas_ready_i (meas_ready),
      .apb_req_i    (meas_apb_req),
      .apb_rsp_o    (meas_apb_rsp)
  );

  // Synchronizer
  bz_sync #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_sync (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .job_valid_i          (job_valid),
      .job_i                (job),
      .dump_valid_i         (dump_valid),
      .dump_i               (dump),
      .pattern_write_valid_i(pattern_write_valid),
      .pattern_write_i      (pattern_write),
      .pattern_write_ready_i(pattern_write_ready),
      .cmd_valid_o          (sync_cmd_valid),
      .cmd_o                (sync_cmd),
      .symbol_valid_o       (symbol_valid),
      .symbol_o             (symbol),
      .apb_req_i            (sync_apb_req),
      .apb_rsp_o            (sync_apb_rsp),
      .late_i               (sync_late),
      .synced_o             (chan_synced),
      .lost_o               (chan_sync_lost),
      .sync_lost_o          (sync_lost)
  );

  // Acquisition engine
  // The block number is taken from the beat that the block buffer takes in
  // the same cycle, registered, so the engine sees the block whose samples
  // are arriving.
  if ((1 << BlockShift) != Cfg.samples_per_block) begin : g_block_check
    $error("samples_per_block must be a power of two");
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      acq_block_q <= '0;
    end else if (beat_valid) begin
      acq_block_q <= beat.index >> BlockShift;
    end
  end

  bz_acq #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_acq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .apb_req_i             (acq_apb_req),
      .apb_rsp_o             (acq_apb_rsp),
      .acq_done_o            (acq_done),
      .beat_valid_i          (beat_valid),
      .beat_i                (beat),
      .block_i               (acq_block_q),
      .time_base_i           (si_status.time_base),
      .time_lost_i           (si_event.time_lost),
      .code_req_valid_o      (code_req_valid),
      .code_req_ready_i      (code_req_ready),
      .code_req_o            (code_req),
      .code_rsp_valid_i      (code_rsp_valid),
      .code_rsp_ready_o      (code_rsp_ready),
      .code_rsp_i            (code_rsp),
      .handoff_valid_o       (handoff_valid),
      .handoff_ready_i       (handoff_ready),
      .handoff_o             (handoff),
      .handoff_cancel_o      (handoff_cancel),
      .handoff_result_valid_i(handoff_result_valid),
      .handoff_result_i      (handoff_result)
  );

  // Code words for the engine from the slice that holds the channel
  bz_acq_code_port #(
      .Cfg(Cfg)
  ) u_acq_code_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .req_valid_i      (code_req_valid),
      .req_ready_o      (code_req_ready),
      .req_i            (code_req),
      .rsp_valid_o      (code_rsp_valid),
      .rsp_ready_i      (code_rsp_ready),
      .rsp_o            (code_rsp),
      .read_valid_o     (code_read_valid),
      .read_o           (code_read),
      .read_ready_i     (code_read_ready),
      .read_data_valid_i(code_read_data_valid),
      .read_data_i      (code_read_data)
  );

  // Record DMA
  bz_dma #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .dump_valid_i    (dump_valid),
      .dump_i          (dump),
      .symbol_valid_i  (symbol_valid),
      .symbol_i        (symbol),
      .time_base_i     (si_status.time_base),
      .meas_valid_i    (meas_valid),
      .meas_beat_i     (meas_beat),
      .meas_first_i    (meas_first),
      .meas_last_i     (meas_last),
      .meas_ready_o    (meas_ready),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i),
      .apb_req_i       (dma_apb_req),
      .apb_rsp_o       (dma_apb_rsp),
      .meas_written_o  (meas_written),
      .record_dropped_o(record_dropped),
      .axi_error_o     (axi_error)
  );

  // Host interface
  bz_host #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .QueueBits(bz_sched_pkg::QueueCountBits)
  ) u_host (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .apb_req_i               (apb_req_i),
      .apb_rsp_o               (apb_rsp_o),
      .si_cfg_o                (si_cfg),
      .si_cmd_o                (si_cmd),
      .si_status_i             (si_status),
      .si_event_i              (si_event),
      .bb_status_i             (bb_status),
      .bb_lost_event_i         (bb_lost_event),
      .cmd_valid_o             (cmd_valid),
      .cmd_o                   (cmd),
      .chan_status_i           (chan_status),
      .chan_synced_i           (chan_synced),
      .chan_sync_lost_i        (chan_sync_lost),
      .shadow_rd_en_i          (shadow_rd_en),
      .shadow_rd_channel_i     (shadow_rd_channel),
      .shadow_rd_word_i        (shadow_rd_word),
      .shadow_rd_data_o        (shadow_rd_data),
      .pattern_write_valid_o   (pattern_write_valid),
      .pattern_write_o         (pattern_write),
      .pattern_write_ready_i   (pattern_write_ready),
      .pattern_busy_i          (pattern_busy),
      .code_write_valid_o      (code_write_valid),
      .code_write_o            (code_write),
      .code_write_ready_i      (code_write_ready),
      .sched_late_update_i     (sched_status.late_update),
      .sched_queue_overflow_i  (sched_status.queue_overflow),
      .sched_queued_i          (sched_status.queued),
      .sched_round_block_i     (sched_status.round_block),
      .sched_rounds_i          (sched_status.rounds),
      .sched_coast_rounds_i    (sched_status.coast_rounds),
      .sched_round_cycles_max_i(sched_status.round_cycles_max),
      .cmd_rejected_i          (cmd_rejected),
      .late_update_i           (late_update),
      .channel_stopped_i       (channel_stopped),
      .lock_lost_i             (lock_lost),
      .meas_written_i          (meas_written),
      .record_dropped_i        (record_dropped),
      .axi_error_i             (axi_error),
      .sync_lost_i             (sync_lost),
      .acq_done_i              (acq_done),
      .handoff_valid_i         (handoff_valid),
      .handoff_ready_o         (handoff_ready),
      .handoff_i               (handoff),
      .handoff_cancel_i        (handoff_cancel),
      .handoff_result_valid_o  (handoff_result_valid),
      .handoff_result_o        (handoff_result),
      .loop_apb_req_o          (loop_apb_req),
      .loop_apb_rsp_i          (loop_apb_rsp),
      .acq_apb_req_o           (acq_apb_req),
      .acq_apb_rsp_i           (acq_apb_rsp),
      .meas_apb_req_o          (meas_apb_req),
      .meas_apb_rsp_i          (meas_apb_rsp),
      .dma_apb_req_o           (dma_apb_req),
      .dma_apb_rsp_i           (dma_apb_rsp),
      .sync_apb_req_o          (sync_apb_req),
      .sync_apb_rsp_i          (sync_apb_rsp),
      .irq_o                   (irq_o),
      .irq_meas_o              (irq_meas_o)
  );

endmodule

// Sample input. The write side registers samples and epoch marks in the
// sample clock and pushes them through the asynchronous FIFO. The core side
// pops one entry per cycle whenever one is ready and passes it through the
// histogram, DC removal, the blanker and the block former without stalling.
module bz_sample_in
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT
) (
    input  logic                  sample_clk_i,
    input  logic                  sample_rst_ni,
    input  logic                  sample_valid_i,
    input  logic [SampleBits-1:0] sample_i_i,
    input  logic [SampleBits-1:0] sample_q_i,
    input  logic                  epoch_i,
    output logic                  epoch_o,

    input  logic          clk_i,
    input  logic          rst_ni,
    input  bz_si_cfg_t    cfg_i,
    input  bz_si_cmd_t    cmd_i,
    output bz_si_status_t status_o,
    output bz_si_event_t  event_o,
    output logic          beat_valid_o,
    output bz_beat_t      beat_o,
    output logic          desc_valid_o,
    output bz_blk_desc_t  desc_o
);

  localparam int unsigned ControlBits = 2;

  // Sample domain
  logic           [ControlBits-1:0] sample_control;
  logic                             sample_sync_send;
  logic                             sample_sync_sent;
  logic                             sample_timer_running;
  logic                             fifo_push;
  bz_fifo_entry_t                   fifo_write_data;
  logic                             fifo_full;
  logic                             fifo_write_open;
  logic                             fifo_far_close;
  logic                             sent_busy;

  // Core domain
  bz_fifo_entry_t                   fifo_read_data;
  logic                             fifo_empty;
  logic                             fifo_read_open;
  logic                             far_clear;
  logic                             pop;
  logic                             timer_running;
  logic                             send_busy;
  logic                             send_pulse_q;
  logic                             send_waiting_q;
  logic                             send_handover;
  logic                             send_pending_q;
  logic                             send_handed_q;
  logic                             sync_sent;

  logic                             read_valid_q;
  bz_fifo_entry_t                   read_entry_q;
  logic                             read_after_reset_q;
  logic                             reset_seen_q;

  logic                             dc_valid;
  bz_fifo_entry_t                   dc_entry;
  logic                             dc_after_reset;

  logic                             blank_valid;
  bz_fifo_entry_t                   blank_entry;
  logic                             blank_after_reset;
  logic                             blank_next_marked;

  bz_counter_t                      blanked_samples;
  bz_hist_t                         hist_i;
  bz_hist_t                         hist_q;
  logic                             agc_done;

  bz_index_t                        sample_count;
  bz_time_base_t                    time_base;
  bz_counter_t                      dropped_samples;
  bz_counter_t                      gap_events;
  bz_counter_t                      epoch_count;
  logic                             sync_armed;
  logic                             time_lost;
  logic                             overflow_event;
  logic                             time_lost_event;
  logic                             sync_done_event;
  logic                             sync_unarmed_event;
  logic                             epoch_lost_event;
  logic                             sample_reset_event;

  // Sample domain write side
  bz_cdc_sync #(
      .Width(ControlBits)
  ) u_control_sync (
      .clk_i (sample_clk_i),
      .rst_ni(sample_rst_ni),
      .d_i   ({cfg_i.epoch_internal, cfg_i.timer_enable}),
      .q_o   (sample_control)
  );

  // The timer period crosses without a synchronizer into a register of the
  // write side that loads only while the timer is stopped.
  bz_si_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i           (sample_clk_i),
      .rst_ni          (sample_rst_ni),
      .sample_valid_i  (sample_valid_i),
      .sample_i_i      (sample_i_i),
      .sample_q_i      (sample_q_i),
      .epoch_i         (epoch_i),
      .epoch_o         (epoch_o),
      .timer_enable_i  (sample_control[0]),
      .epoch_internal_i(sample_control[1]),
      .timer_period_i  (cfg_i.timer_period),
      .sync_send_i     (sample_sync_send),
      .sync_sent_o     (sample_sync_sent),
      .timer_running_o (sample_timer_running),
      .fifo_push_o     (fifo_push),
      .fifo_data_o     (fifo_write_data),
      .fifo_full_i     (fifo_full),
      .fifo_open_i     (fifo_write_open),
      .fifo_far_close_i(fifo_far_close)
  );

  bz_async_fifo #(
      .T    (bz_fifo_entry_t),
      .Depth(Cfg.sample_fifo_depth)
  ) u_fifo (
      .wr_clk_i      (sample_clk_i),
      .wr_rst_ni     (sample_rst_ni),
      .wr_push_i     (fifo_push),
      .wr_data_i     (fifo_write_data),
      .wr_full_o     (fifo_full),
      .wr_open_o     (fifo_write_open),
      .wr_far_close_o(fifo_far_close),
      .rd_clk_i      (clk_i),
      .rd_rst_ni     (rst_ni),
      .rd_pop_i      (pop),
      .rd_data_o     (fifo_read_data),
      .rd_empty_o    (fifo_empty),
      .rd_open_o     (fifo_read_open),
      .rd_far_clear_o(far_clear)
  );

  // Timer state and sync send handshakes
  bz_cdc_sync u_running_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sample_timer_running),
      .q_o   (timer_running)
  );

  // The write side drops a send cut by a core reset while the FIFO's read
  // side resets. That needs this request to cross in no more stages than the
  // close, which also takes two, and under the same maximum delay.
  bz_pulse_sync #(
      .Stages(2)
  ) u_send_sync (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_pulse_i(send_pulse_q),
      .src_busy_o (send_busy),
      .dst_clk_i  (sample_clk_i),
      .dst_rst_ni (sample_rst_ni),
      .dst_pulse_o(sample_sync_send)
  );

  bz_pulse_sync u_sent_sync (
      .src_clk_i  (sample_clk_i),
      .src_rst_ni (sample_rst_ni),
      .src_pulse_i(sample_sync_sent),
      .src_busy_o (sent_busy),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_pulse_o(sync_sent)
  );

  // A send waits while the previous handshake is still returning and while
  // the FIFO is closed. It stays pending until the timer reports it sent. A
  // sample-domain reset can drop it on the timer side, so every cycle the
  // FIFO is closed we mark a pending send for another handover once it
  // reopens. The timer keeps one flag, so a handover that also survived the
  // reset merges with the new one into a single sync epoch. A sync epoch in
  // the last few sample edges before a core reset stops the timer reports
  // back after the reset, so we take a report only for a send handed over
  // since our own reset.
  assign send_handover = send_waiting_q && !send_busy && fifo_read_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_pending_q <= 1'b0;
      send_waiting_q <= 1'b0;
      send_handed_q  <= 1'b0;
      send_pulse_q   <= 1'b0;
    end else begin
      send_pulse_q <= send_handover;
      if (cmd_i.sync_send && !send_pending_q) begin
        send_pending_q <= 1'b1;
        send_waiting_q <= 1'b1;
      end else if (sync_sent && send_handed_q) begin
        send_pending_q <= 1'b0;
        send_waiting_q <= 1'b0;
        send_handed_q  <= 1'b0;
      end else if (send_pending_q && !fifo_read_open) begin
        send_waiting_q <= 1'b1;
      end else if (send_handover) begin
        send_waiting_q <= 1'b0;
        send_handed_q  <= 1'b1;
      end
    end
  end

  // FIFO read. The first entry after a sample-domain reset carries a mark
  // so that the block former erases the block it lands in.
  assign pop = !fifo_empty && fifo_read_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_entry_q <= '0;
      read_after_reset_q <= 1'b0;
      reset_seen_q <= 1'b0;
    end else begin
      read_valid_q <= pop;
      if (pop) begin
        read_entry_q <= fifo_read_data;
        read_after_reset_q <= reset_seen_q || far_clear;
      end
      if (far_clear) begin
        reset_seen_q <= 1'b1;
      end else if (pop) begin
        reset_seen_q <= 1'b0;
      end
    end
  end

  // Core side processing
  bz_si_agc u_agc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .window_i (cfg_i.agc_window),
      .restart_i(cmd_i.agc_restart),
      .valid_i  (read_valid_q),
      .entry_i  (read_entry_q),
      .hist_i_o (hist_i),
      .hist_q_o (hist_q),
      .done_o   (agc_done)
  );

  bz_si_dc u_dc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dc_enable_i  (cfg_i.dc_enable),
      .dc_shift_i   (cfg_i.dc_shift),
      .valid_i      (read_valid_q),
      .entry_i      (read_entry_q),
      .after_reset_i(read_after_reset_q),
      .valid_o      (dc_valid),
      .entry_o      (dc_entry),
      .after_reset_o(dc_after_reset)
  );

  bz_si_blank u_blank (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .blank_enable_i   (cfg_i.blank_enable),
      .blank_threshold_i(cfg_i.blank_threshold),
      .blank_pre_i      (cfg_i.blank_pre),
      .blank_hold_i     (cfg_i.blank_hold),
      .valid_i          (dc_valid),
      .entry_i          (dc_entry),
      .after_reset_i    (dc_after_reset),
      .valid_o          (blank_valid),
      .entry_o          (blank_entry),
      .after_reset_o    (blank_after_reset),
      .next_marked_o    (blank_next_marked),
      .blanked_o        (blanked_samples)
  );

  bz_si_block_form u_block_form (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sync_value_i     (cfg_i.sync_value),
      .sync_arm_i       (cmd_i.sync_arm),
      .sync_disarm_i    (cmd_i.sync_disarm),
      .far_clear_i      (far_clear),
      .valid_i          (blank_valid),
      .entry_i          (blank_entry),
      .after_reset_i    (blank_after_reset),
      .next_marked_i    (blank_next_marked),
      .beat_valid_o     (beat_valid_o),
      .beat_o           (beat_o),
      .desc_valid_o     (desc_valid_o),
      .desc_o           (desc_o),
      .sample_count_o   (sample_count),
      .time_base_o      (time_base),
      .dropped_samples_o(dropped_samples),
      .gap_events_o     (gap_events),
      .epoch_count_o    (epoch_count),
      .sync_armed_o     (sync_armed),
      .time_lost_o      (time_lost),
      .overflow_o       (overflow_event),
      .time_lost_event_o(time_lost_event),
      .sync_done_o      (sync_done_event),
      .sync_unarmed_o   (sync_unarmed_event),
      .epoch_lost_o     (epoch_lost_event),
      .sample_reset_o   (sample_reset_event)
  );

  // Status and events
  always_comb begin
    status_o = '0;
    status_o.sample_count = sample_count;
    status_o.time_base = time_base;
    status_o.dropped_samples = dropped_samples;
    status_o.gap_events = gap_events;
    status_o.blanked_samples = blanked_samples;
    status_o.epoch_count = epoch_count;
    status_o.hist_i = hist_i;
    status_o.hist_q = hist_q;
    status_o.sync_armed = sync_armed;
    status_o.sync_send_pending = send_pending_q;
    status_o.timer_running = timer_running;
    status_o.time_lost = time_lost;
    status_o.fifo_open = fifo_read_open;

    event_o = '0;
    event_o.overflow = overflow_event;
    event_o.time_lost = time_lost_event;
    event_o.agc_done = agc_done;
    event_o.sync_done = sync_done_event;
    event_o.sync_unarmed = sync_unarmed_event;
    event_o.epoch_lost = epoch_lost_event;
    event_o.sample_reset = sample_reset_event;
  end

`ifndef SYNTHESIS
  // The read side is closed while it clears for a sample-domain reset
  a_no_pop_at_far_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) far_clear |-> !pop);

  // Sends are at least an epoch period apart
  a_sent_pulse_spaced :
  assert property (@(posedge sample_clk_i) disable iff (!sample_rst_ni)
    sample_sync_sent |-> !sent_busy);

  a_send_pulse_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) send_pulse_q |-> !send_busy);
`endif

endmodule

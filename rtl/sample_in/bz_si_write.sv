// Sample-domain write side of the sample input
//
// We register the sample port, hand each epoch mark to the next accepted
// sample and tag accepted samples as epoch start or continuation. The epoch
// timer counts accepted samples and drives epoch_o. Decoded samples go into
// the sample FIFO, and while it is full we drop them into a run that is
// written as one gap entry at the first edge with room.

module bz_si_write #(
    // Every unit takes the configuration, this one has no size that depends on it.
    /* verilator lint_off UNUSEDPARAM */
    parameter bz_pkg::bz_cfg_t Cfg = bz_pkg::BZ_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                             clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                             sample_valid_i,
    input  logic                   [ bz_pkg::SampleBits-1:0] sample_i_i,
    input  logic                   [ bz_pkg::SampleBits-1:0] sample_q_i,
    input  logic                                             epoch_i,
    output logic                                             epoch_o,
    input  logic                                             timer_enable_i,
    input  logic                                             epoch_internal_i,
    input  logic                   [bz_pkg::CounterBits-1:0] timer_period_i,
    input  logic                                             sync_send_i,
    output logic                                             sync_sent_o,
    output logic                                             timer_running_o,
    output logic                                             fifo_push_o,
    output bz_pkg::bz_fifo_entry_t                           fifo_data_o,
    input  logic                                             fifo_full_i,
    input  logic                                             fifo_open_i,
    input  logic                                             fifo_far_close_i
);

  import bz_pkg::*;

  localparam int unsigned MaxWaitingMarks = 2;
  localparam logic [GapCountBits-1:0] GapCountMax = '1;

  // Input registers
  logic                                input_valid_q;
  bz_iq_t                              input_iq_q;
  logic                                input_epoch_q;

  // Mark decoding
  logic             [             1:0] waiting_marks_q;
  logic             [             1:0] available_marks;
  logic             [             1:0] waiting_marks_next;
  logic                                previous_marked_q;
  logic                                marked;

  // Decoded sample
  logic                                sample_valid_q;
  bz_iq_t                              sample_iq_q;
  logic                                sample_start_q;
  logic                                sample_cont_q;

  // Epoch timer
  logic             [ CounterBits-1:0] period_q;
  logic                                running_q;
  logic             [ CounterBits-1:0] timer_count_q;
  logic             [ CounterBits-1:0] timer_count_next;
  logic                                timer_wrap;
  logic                                timer_stop;
  logic                                send_taken;
  logic                                send_pending_q;
  logic                                strobe_second_q;
  logic                                epoch_q;
  logic                                sync_sent_q;

  // Gap run
  logic                                gap_active_q;
  logic             [GapCountBits-1:0] gap_count_q;
  logic                                gap_epoch_q;
  logic             [GapCountBits-1:0] gap_epoch_pos_q;
  logic                                gap_epoch_sync_q;
  logic                                gap_sync_wait_q;
  logic                                gap_first_cont_q;
  logic                                gap_epoch_lost_q;
  logic             [GapCountBits-1:0] gap_count_next;
  logic                                gap_epoch_next;
  logic             [GapCountBits-1:0] gap_epoch_pos_next;
  logic                                gap_epoch_sync_next;
  logic                                gap_sync_wait_next;
  logic                                gap_first_cont_next;
  logic                                gap_epoch_lost_next;

  bz_entry_sample_t                    sample_entry;
  bz_entry_gap_t                       gap_entry;

  // Input registers
  // The internal source takes epoch_o through this register too, so it has
  // the timing of an external loop from epoch_o to epoch_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_valid_q <= 1'b0;
      input_iq_q    <= '0;
      input_epoch_q <= 1'b0;
    end else begin
      input_valid_q <= sample_valid_i;
      input_iq_q    <= '{i: sample_i_i, q: sample_q_i};
      input_epoch_q <= epoch_internal_i ? epoch_q : epoch_i;
    end
  end

  // Mark decoding
  assign available_marks = waiting_marks_q + {1'b0, input_epoch_q};
  assign marked = input_valid_q && (available_marks != '0);

  always_comb begin
    waiting_marks_next = available_marks - {1'b0, marked};
    if (waiting_marks_next > 2'(MaxWaitingMarks)) begin
      waiting_marks_next = 2'(MaxWaitingMarks);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_marks_q   <= '0;
      previous_marked_q <= 1'b0;
      sample_valid_q    <= 1'b0;
      sample_iq_q       <= '0;
      sample_start_q    <= 1'b0;
      sample_cont_q     <= 1'b0;
    end else begin
      waiting_marks_q <= waiting_marks_next;
      if (input_valid_q) begin
        previous_marked_q <= marked;
      end
      sample_valid_q <= input_valid_q;
      sample_iq_q    <= input_iq_q;
      sample_start_q <= marked && !previous_marked_q;
      sample_cont_q  <= marked && previous_marked_q;
    end
  end

  // Held timer period
  // The host's period crosses without a synchronizer, so we load it only
  // while the timer is stopped and hold it while the timer runs. A core reset
  // changes the host's register at any moment, and its cleared enable can be
  // too short to cross, so the FIFO's close, which the read side holds until
  // we have seen it, stops the timer as well.
  assign timer_stop = !timer_enable_i || fifo_far_close_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
    end else if (timer_stop) begin
      period_q <= timer_period_i;
    end
  end

  // Epoch timer
  // The timer counts on the port so that epoch_o rises in the cycle right
  // after the sample that completes the period.
  assign timer_count_next = timer_count_q + 1'b1;
  assign timer_wrap = running_q && sample_valid_i && (timer_count_next == period_q);

  // A wrap on the edge where the timer stops is an ordinary one-cycle epoch,
  // so a pending send waits for the next start.
  assign send_taken = timer_wrap && send_pending_q && !timer_stop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q       <= 1'b0;
      timer_count_q   <= '0;
      send_pending_q  <= 1'b0;
      strobe_second_q <= 1'b0;
      epoch_q         <= 1'b0;
      sync_sent_q     <= 1'b0;
    end else begin
      running_q      <= !timer_stop;
      sync_sent_q    <= send_taken;

      // A core reset clears the core's pending send, so we drop ours while
      // the FIFO's read side resets and clears. A handover cut by that reset
      // crosses in as many stages as the close and lands while the close is
      // still high. We take a send that lands in that time all the same, so
      // a new one handed over as the read side opens is never lost to the
      // synchronizers' skew.
      send_pending_q <= sync_send_i || (send_pending_q && !send_taken && !fifo_far_close_i);

      if (!running_q) begin
        timer_count_q <= '0;
      end else if (sample_valid_i) begin
        timer_count_q <= timer_wrap ? '0 : timer_count_next;
      end

      if (!running_q) begin
        epoch_q         <= 1'b0;
        strobe_second_q <= 1'b0;
      end else if (timer_wrap) begin
        epoch_q         <= 1'b1;
        strobe_second_q <= send_taken;
      end else begin
        epoch_q         <= strobe_second_q;
        strobe_second_q <= 1'b0;
      end
    end
  end

  assign epoch_o = epoch_q;
  assign sync_sent_o = sync_sent_q;
  assign timer_running_o = running_q;

  // Gap run with the current sample added
  // The gap registers are zero while no run is open, so the first dropped
  // sample goes through the same update as later ones.
  always_comb begin
    gap_count_next      = gap_count_q;
    gap_epoch_next      = gap_epoch_q;
    gap_epoch_pos_next  = gap_epoch_pos_q;
    gap_epoch_sync_next = gap_epoch_sync_q;
    gap_sync_wait_next  = gap_sync_wait_q;
    gap_first_cont_next = gap_active_q ? gap_first_cont_q : sample_cont_q;
    gap_epoch_lost_next = gap_epoch_lost_q;

    if (sample_valid_q) begin
      if (gap_count_q != GapCountMax) begin
        gap_count_next = gap_count_q + 1'b1;
      end

      if (gap_sync_wait_q) begin
        gap_epoch_sync_next = sample_cont_q;
        gap_sync_wait_next  = 1'b0;
      end

      if (gap_epoch_q && sample_start_q) begin
        gap_epoch_lost_next = 1'b1;
      end

      if (!gap_epoch_q && sample_start_q) begin
        gap_epoch_next     = 1'b1;
        gap_epoch_pos_next = gap_count_q;
        gap_sync_wait_next = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_active_q     <= 1'b0;
      gap_count_q      <= '0;
      gap_epoch_q      <= 1'b0;
      gap_epoch_pos_q  <= '0;
      gap_epoch_sync_q <= 1'b0;
      gap_sync_wait_q  <= 1'b0;
      gap_first_cont_q <= 1'b0;
      gap_epoch_lost_q <= 1'b0;
    end else if (fifo_open_i && fifo_full_i) begin
      if (sample_valid_q) begin
        gap_active_q     <= 1'b1;
        gap_count_q      <= gap_count_next;
        gap_epoch_q      <= gap_epoch_next;
        gap_epoch_pos_q  <= gap_epoch_pos_next;
        gap_epoch_sync_q <= gap_epoch_sync_next;
        gap_sync_wait_q  <= gap_sync_wait_next;
        gap_first_cont_q <= gap_first_cont_next;
        gap_epoch_lost_q <= gap_epoch_lost_next;
      end
    end else begin
      // Room again, or the FIFO closed and the run is lost with it
      gap_active_q     <= 1'b0;
      gap_count_q      <= '0;
      gap_epoch_q      <= 1'b0;
      gap_epoch_pos_q  <= '0;
      gap_epoch_sync_q <= 1'b0;
      gap_sync_wait_q  <= 1'b0;
      gap_first_cont_q <= 1'b0;
      gap_epoch_lost_q <= 1'b0;
    end
  end

  // FIFO write
  assign sample_entry = '{pad: '0, start: sample_start_q, cont: sample_cont_q, iq: sample_iq_q};

  assign gap_entry = '{
          count: gap_count_next,
          epoch_pos: gap_epoch_pos_next,
          saturated: gap_count_next == GapCountMax,
          epoch: gap_epoch_next,
          epoch_sync: gap_epoch_sync_next,
          first_cont: gap_first_cont_next,
          epoch_lost: gap_epoch_lost_next
      };

  always_comb begin
    if (gap_active_q) begin
      fifo_data_o = '{kind: BZ_ENTRY_GAP, payload: gap_entry};
    end else begin
      fifo_data_o = '{kind: BZ_ENTRY_SAMPLE, payload: sample_entry};
    end
  end

  assign fifo_push_o = (gap_active_q || sample_valid_q) && fifo_open_i && !fifo_full_i;

`ifndef SYNTHESIS
  a_push_only_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fifo_push_o |-> fifo_open_i && !fifo_full_i)
  else $error("bz_si_write: push while the FIFO is full or closed");

  a_gap_written_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gap_active_q && fifo_push_o |-> fifo_data_o.kind == BZ_ENTRY_GAP)
  else $error("bz_si_write: sample written ahead of an open gap");

  a_gap_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gap_active_q |-> gap_count_q != '0)
  else $error("bz_si_write: open gap without samples");

  a_waiting_marks_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_marks_q <= 2'(MaxWaitingMarks))
  else $error("bz_si_write: more than two marks waiting");

  a_epoch_low_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running_q |=> !epoch_q)
  else $error("bz_si_write: epoch_o high while the timer is stopped");

  a_sync_sent_with_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sync_sent_q |-> epoch_q && strobe_second_q)
  else $error("bz_si_write: sync sent without a two-cycle strobe");

  a_start_and_cont_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sample_start_q && sample_cont_q))
  else $error("bz_si_write: sample both start and cont");

  a_period_held_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> $stable(period_q))
  else $error("bz_si_write: timer period changed while the timer runs");

  c_send_dropped_at_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_far_close_i && send_pending_q);

  c_period_source_moved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) running_q && timer_period_i != period_q);

  c_send_held_at_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timer_wrap && send_pending_q && timer_stop);

  c_close_stops_enabled_timer :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && timer_enable_i && fifo_far_close_i);

  c_fifo_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_open_i && fifo_full_i && sample_valid_q);
`endif

endmodule

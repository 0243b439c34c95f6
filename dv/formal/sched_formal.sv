// Round sequencer of the tracking scheduler with three slots per round and
// free descriptors and drains. The slot proof keeps eight queue entries, the
// queue proof four with a ring of two blocks.
module sched_formal
  import bz_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         desc_valid_i,
    input bz_blk_desc_t desc_i,
    input logic         drain_i,
    input logic         psum_valid_i,
    input logic         psum_round_end_i,
    input logic         watch_i
);

  localparam bz_cfg_t Cfg = '{
      num_slices: 1,
      chans_per_slice: 3,
      samples_per_block: 64,
      slot_cycles: 32,
`ifdef FORMAL_QUEUE
      ring_blocks: 2,
`else
      ring_blocks: 4,
`endif
      sample_fifo_depth: 4,
      code_ram_chips: 1024,
      fft_points: 256,
      capture_periods: 1
  };
  localparam int unsigned Slots = Cfg.chans_per_slice;
`ifdef FORMAL_QUEUE
  localparam int unsigned QueueDepth = 4;
`else
  localparam int unsigned QueueDepth = 8;
`endif
  localparam int unsigned AddrBits = $clog2(QueueDepth);
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);
  localparam int unsigned SlotIndexBits = 2;
  localparam logic [SlotIndexBits-1:0] LastSlot = SlotIndexBits'(Slots - 1);

  logic                     round_start;
  logic                     round_valid;
  logic                     select;
  logic                     diff;
  logic                     decide;
  logic                     job;
  logic [SlotIndexBits-1:0] slot;
  logic [SlotIndexBits-1:0] slot_copy         [1];
  logic                     fetch_copy        [1];
  bz_index_t                round_block;
  logic                     round_coast;
  logic                     round_time_lost;
  logic                     round_epoch;
  logic [BlockOffsetBits-1:0] round_epoch_offset;
  logic                     bb_rd_en;
  bz_slot_t                 bb_rd_slot;
  logic [4:0]               bb_rd_word;
  logic                     bb_release;
  bz_slot_t                 bb_release_slot;
  logic                     sample_valid;
  logic [4:0]               sample_word;
  logic [SlotIndexBits-1:0] wb_slot           [1];
  logic [CountBits-1:0]     queued;
  logic                     queue_overflow;
  bz_counter_t              rounds;
  bz_counter_t              coast_rounds;
  bz_counter_t              round_cycles_max;

  bz_sched_seq #(
      .Cfg        (Cfg),
      .SlotCopies (1),
      .FetchCopies(1),
      .WbCopies   (1),
      .QueueDepth (QueueDepth)
  ) u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .desc_valid_i        (desc_valid_i),
      .desc_i              (desc_i),
      .drain_i             (drain_i),
      .round_start_o       (round_start),
      .round_valid_o       (round_valid),
      .select_o            (select),
      .diff_o              (diff),
      .decide_o            (decide),
      .job_o               (job),
      .slot_o              (slot),
      .slot_copy_o         (slot_copy),
      .fetch_copy_o        (fetch_copy),
      .round_block_o       (round_block),
      .round_coast_o       (round_coast),
      .round_time_lost_o   (round_time_lost),
      .round_epoch_o       (round_epoch),
      .round_epoch_offset_o(round_epoch_offset),
      .bb_rd_en_o          (bb_rd_en),
      .bb_rd_slot_o        (bb_rd_slot),
      .bb_rd_word_o        (bb_rd_word),
      .bb_release_o        (bb_release),
      .bb_release_slot_o   (bb_release_slot),
      .sample_valid_o      (sample_valid),
      .sample_word_o       (sample_word),
      .wb_slot_o           (wb_slot),
      .psum_valid_i        (psum_valid_i),
      .psum_round_end_i    (psum_round_end_i),
      .queued_o            (queued),
      .queue_overflow_o    (queue_overflow),
      .rounds_o            (rounds),
      .coast_rounds_o      (coast_rounds),
      .round_cycles_max_o  (round_cycles_max)
  );

  // Reset for the first cycle only
  logic initial_q = 1'b1;

  always @(posedge clk_i) initial_q <= 1'b0;

  always @* begin
    assume (rst_ni == !initial_q);
  end

  // Environment: a drain only for a round that waits for one, a descriptor
  // covers at least one block, and ring blocks never outnumber the ring. The
  // proof of the queue takes the weaker form of the last rule, which counts
  // only the ring blocks still queued.
  logic [2:0] undrained_q;
  logic [2:0] ring_held_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      undrained_q <= '0;
      ring_held_q <= '0;
    end else begin
      undrained_q <= undrained_q + 3'(round_start) - 3'(drain_i);
      ring_held_q <= ring_held_q + 3'(desc_valid_i && desc_i.slot_valid) - 3'(bb_release);
    end
  end

  always @* begin
    if (rst_ni) begin
      assume (!drain_i || (undrained_q != '0));
      assume (!desc_valid_i || (desc_i.count != '0));
`ifdef FORMAL_QUEUE
      assume (!(desc_valid_i && desc_i.slot_valid)
              || ((u_seq.queue_count_q - u_seq.other_count_q) < CountBits'(Cfg.ring_blocks)));
`else
      assume (!(desc_valid_i && desc_i.slot_valid) || (ring_held_q < 3'(Cfg.ring_blocks)));
`endif
      // Partial-sum records only time the rounds for the statistics
      assume (!psum_valid_i);
    end
  end

`ifdef FORMAL_SLOTS
  // Round under way: its age and the next slot it owes
  localparam int unsigned JobLead = 5;
  localparam int unsigned SampleDelay = 32;
  localparam int unsigned RoundCycles = 32 * Slots + 36;

  logic [8:0]               round_age_q;
  logic                     round_open_q;
  logic [SlotIndexBits-1:0] expected_slot_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      round_age_q     <= '0;
      round_open_q    <= 1'b0;
      expected_slot_q <= '0;
    end else begin
      if (round_age_q != '1) begin
        round_age_q <= round_age_q + 1'b1;
      end
      if (round_start) begin
        round_age_q     <= 9'd1;
        round_open_q    <= 1'b1;
        expected_slot_q <= '0;
      end else if (job) begin
        expected_slot_q <= expected_slot_q + 1'b1;
        if (expected_slot_q == LastSlot) begin
          round_open_q <= 1'b0;
        end
      end
    end
  end

  // A job exactly when the open round owes one, 5 cycles after the start
  // and then every 32 cycles, slots in order
  logic job_due;

  assign job_due = round_open_q && !round_start
                && (32'(round_age_q) == JobLead + SampleDelay * 32'(expected_slot_q));

  // Drain rule: a round starts only while fewer than two earlier rounds wait
  // for their drain, whether it tracks or coasts
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (undrained_q <= 3'd2 && undrained_q == 3'(u_seq.outstanding_q));
      if (round_start) assert (undrained_q <= 3'd1);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (job == job_due);
      if (job) assert (slot == expected_slot_q);
      if (round_start) assert (!round_open_q);
    end
  end

  // Two jobs in flight at most, each with its own window of 32 samples; the
  // trackers take jobs by turns
  logic                     tracker_turn_q;
  logic [1:0]                    tracker_busy_q;
  logic [1:0][SlotIndexBits-1:0] tracker_slot_q;
  logic [1:0][6:0]               tracker_age_q;
  logic [1:0][8:0]               tracker_start_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      tracker_turn_q <= 1'b0;
      for (int t = 0; t < 2; t++) begin
        tracker_busy_q[t]  <= 1'b0;
        tracker_slot_q[t]  <= '0;
        tracker_age_q[t]   <= '0;
        tracker_start_q[t] <= '0;
      end
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (tracker_busy_q[t]) begin
          tracker_age_q[t] <= tracker_age_q[t] + 1'b1;
          if (tracker_age_q[t] == 7'(SampleDelay + 31)) begin
            tracker_busy_q[t] <= 1'b0;
          end
        end
      end
      if (job) begin
        tracker_turn_q                  <= !tracker_turn_q;
        tracker_busy_q[tracker_turn_q]  <= 1'b1;
        tracker_slot_q[tracker_turn_q]  <= slot;
        tracker_age_q[tracker_turn_q]   <= 7'd1;
        tracker_start_q[tracker_turn_q] <= round_age_q;
      end
    end
  end

  logic [1:0] windows;
  logic       window_tracker;

  always @* begin
    windows = '0;
    window_tracker = 1'b0;
    for (int t = 0; t < 2; t++) begin
      if (tracker_busy_q[t] && (tracker_age_q[t] >= 7'(SampleDelay))) begin
        windows = windows + 1'b1;
        window_tracker = 1'(t);
      end
    end
  end

  // Sequencer state against the round and the trackers, which makes the
  // properties inductive
  logic [4:0] tick;
  logic       pipe_valid;
  logic [SlotIndexBits-1:0] pipe_slot;
  logic       in_round;

  assign tick = u_seq.tick_q;
  assign pipe_valid = u_seq.pipe_valid_q;
  assign pipe_slot = u_seq.pipe_slot_q;
  assign in_round = u_seq.in_round_q;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (round_open_q) begin
        assert (round_age_q >= 9'd1 && 32'(round_age_q) <= JobLead + SampleDelay * (Slots - 1));
        assert (tick == 5'(27 + round_age_q));
        assert (pipe_valid && (pipe_slot == SlotIndexBits'((round_age_q - 9'd1) >> 5)));
        assert (in_round == (32'((round_age_q - 9'd1) >> 5) < Slots - 1));
        assert (expected_slot_q == SlotIndexBits'((round_age_q + 9'd26) >> 5));
      end else begin
        assert (!in_round);
        if (pipe_valid) assert (pipe_slot == LastSlot && tick >= 5'd1 && tick <= 5'd27);
      end
    end
  end

  logic next_seen;
  logic stream_seen;

  always @* begin
    next_seen = 1'b0;
    stream_seen = 1'b0;
    for (int t = 0; t < 2; t++) begin
      if (tracker_busy_q[t] && tracker_age_q[t] <= 7'd30) next_seen = 1'b1;
      if (tracker_busy_q[t] && tracker_age_q[t] >= 7'd31 && tracker_age_q[t] <= 7'd62) begin
        stream_seen = 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_seq.next_valid_q == next_seen);
      assert (u_seq.stream_active_q == stream_seen);
      if (tracker_busy_q[tracker_turn_q]) assert (tracker_busy_q[!tracker_turn_q]);
      if (job && tracker_busy_q[!tracker_turn_q]) begin
        assert (tracker_age_q[!tracker_turn_q] >= 7'd32);
      end
      if (round_open_q && (expected_slot_q != '0)) begin
        assert (tracker_busy_q[!tracker_turn_q]);
        assert (tracker_slot_q[!tracker_turn_q] == expected_slot_q - 1'b1);
        assert (32'(tracker_age_q[!tracker_turn_q]) + JobLead
                + SampleDelay * (32'(expected_slot_q) - 1) == 32'(round_age_q));
      end
      if (tracker_busy_q[0] && tracker_busy_q[1]) begin
        assert (tracker_age_q[tracker_turn_q] >= tracker_age_q[!tracker_turn_q] + 7'd32);
      end
      for (int t = 0; t < 2; t++) begin
        if (tracker_busy_q[t]) begin
          assert (tracker_age_q[t] >= 7'd1 && tracker_age_q[t] <= 7'd63);
          assert (tick == 5'(tracker_age_q[t]));
          assert (32'(tracker_start_q[t]) == JobLead + SampleDelay * 32'(tracker_slot_q[t]));
          if (tracker_age_q[t] <= 7'd30) begin
            assert (u_seq.next_slot_q == tracker_slot_q[t]);
            assert (u_seq.next_last_q == (tracker_slot_q[t] == LastSlot));
          end
          if (tracker_age_q[t] >= 7'd31 && tracker_age_q[t] <= 7'd62) begin
            assert (u_seq.stream_slot_q == tracker_slot_q[t]);
          end
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (job) assert (!tracker_busy_q[tracker_turn_q]);
      assert (windows <= 2'd1);
      assert (sample_valid == (windows == 2'd1));
      if (windows == 2'd1) begin
        assert (32'(sample_word) == 32'(tracker_age_q[window_tracker]) - SampleDelay);
        // The slot's write-back number and ring release at its last word
        if (sample_word == 5'd31) begin
          assert (wb_slot[0] == tracker_slot_q[window_tracker]);
          // The last slot's last word ends its round
          if (tracker_slot_q[window_tracker] == LastSlot) begin
            assert (32'(tracker_start_q[window_tracker]) + 32'(tracker_age_q[window_tracker])
                    == RoundCycles);
          end
        end
      end
    end
  end
`endif

`ifdef FORMAL_QUEUE
  // Offered blocks are consecutive, runs are short
  typedef logic [7:0] block_t;

  block_t next_block_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      next_block_q <= '0;
    end else if (desc_valid_i) begin
      next_block_q <= desc_i.block[7:0] + block_t'(desc_i.count);
    end
  end

  always @* begin
    if (rst_ni && desc_valid_i) begin
      assume (desc_i.block[7:0] == next_block_q);
      assume (desc_i.count <= RunCountBits'(3));
    end
  end

  // Blocks accepted and not yet given a round, and one watched descriptor:
  // the blocks ahead of it and its blocks still to come
  logic       accept;
  logic       drop;
  logic [15:0] held_q;
  logic        watched_q;
  logic [15:0] ahead_q;
  logic [1:0]  watch_count_q;
  logic [AddrBits-1:0] watch_addr_q;
  logic [10:0] watch_offset_q;
  logic [1:0] left_q;
  block_t     expected_block_q;
  logic       check_q;
  block_t     check_block_q;

  assign accept = u_seq.accept;
  assign drop = u_seq.drop;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q           <= '0;
      watched_q        <= 1'b0;
      ahead_q          <= '0;
      left_q           <= '0;
      watch_count_q    <= '0;
      watch_addr_q     <= '0;
      watch_offset_q   <= '0;
      expected_block_q <= '0;
      check_q          <= 1'b0;
      check_block_q    <= '0;
    end else begin
      held_q  <= held_q + (accept ? 16'(desc_i.count) : 16'd0) - 16'(round_start);
      check_q <= 1'b0;
      if (watched_q && round_start) begin
        if (ahead_q != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end else if (left_q != '0) begin
          left_q           <= left_q - 1'b1;
          expected_block_q <= expected_block_q + 1'b1;
          check_q          <= 1'b1;
          check_block_q    <= expected_block_q;
        end
      end
      if (!watched_q && watch_i && desc_valid_i && accept) begin
        watched_q        <= 1'b1;
        ahead_q          <= held_q - 16'(round_start);
        watch_count_q    <= 2'(desc_i.count);
        watch_addr_q     <= u_seq.merge ? u_seq.tail_addr : u_seq.write_addr_q;
        watch_offset_q   <= u_seq.merge ? u_seq.tail_count_q : '0;
        left_q           <= 2'(desc_i.count);
        expected_block_q <= desc_i.block[7:0];
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // Each watched block gets its own round, in order, right after the
      // blocks queued ahead of it
      if (check_q) assert (round_block[7:0] == check_block_q);
      // Ring blocks are never dropped
      if (desc_valid_i && desc_i.slot_valid) assert (!drop);
    end
  end

  logic drop_q;
  logic overflow_seen_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_q          <= 1'b0;
      overflow_seen_q <= 1'b0;
    end else begin
      drop_q          <= drop;
      overflow_seen_q <= queue_overflow;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (drop_q) assert (queue_overflow);
      if (overflow_seen_q) assert (queue_overflow);
    end
  end
  // Queue contents against the harness, which makes the properties
  // inductive: entries in the window, the blocks they hold, the tail copy and
  // the watched descriptor's place
  logic [AddrBits-1:0] read_addr;
  logic [CountBits-1:0] queue_count;
  logic [10:0]         run_index;
  bz_blk_desc_t        entries     [QueueDepth];
  logic [15:0]         window_blocks;
  logic [15:0]         blocks_before_watch;
  logic [CountBits-1:0] window_other;
  logic [AddrBits-1:0] watch_position;

  assign read_addr = u_seq.read_addr_q;
  assign queue_count = u_seq.queue_count_q;
  assign run_index = u_seq.run_index_q;
  assign watch_position = watch_addr_q - read_addr;

  for (genvar k = 0; k < QueueDepth; k++) begin : gen_entry
    assign entries[k] = u_seq.queue_q[k];
  end

  always @* begin
    window_blocks = '0;
    blocks_before_watch = '0;
    window_other = '0;
    for (int k = 0; k < QueueDepth; k++) begin
      if (CountBits'(k) < queue_count) begin
        window_blocks = window_blocks + 16'(entries[AddrBits'(read_addr + AddrBits'(k))].count);
        if (!entries[AddrBits'(read_addr + AddrBits'(k))].slot_valid) window_other = window_other + 1'b1;
        if (AddrBits'(k) < watch_position) begin
          blocks_before_watch = blocks_before_watch + 16'(entries[AddrBits'(read_addr + AddrBits'(k))].count);
        end
      end
    end
  end

  bz_blk_desc_t head;
  bz_blk_desc_t tail;

  assign head = entries[read_addr];
  assign tail = entries[AddrBits'(read_addr + AddrBits'(queue_count) - AddrBits'(1))];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (queue_count <= CountBits'(QueueDepth));
      assert (queue_count - window_other <= CountBits'(Cfg.ring_blocks));
      assert (window_other <= CountBits'(QueueDepth - Cfg.ring_blocks));
      assert (u_seq.write_addr_q == AddrBits'(read_addr + AddrBits'(queue_count)));
      assert (u_seq.other_count_q == window_other);
      assert (16'(u_seq.queued_blocks_q) == held_q);
      assert (held_q == window_blocks - 16'(run_index));
      for (int k = 0; k < QueueDepth; k++) begin
        if (CountBits'(k) < queue_count) assert (entries[AddrBits'(read_addr + AddrBits'(k))].count != '0);
      end
      if (queue_count == '0) begin
        assert (run_index == '0);
      end else begin
        assert (run_index < head.count);
        assert (u_seq.tail_count_q == tail.count);
        assert (u_seq.tail_lost_run_q == (tail.lost && !tail.slot_valid));
        assert (u_seq.tail_epoch_q == tail.epoch);
        if (!u_seq.resume_lost_q) assert (tail.block[7:0] + 8'(tail.count) == next_block_q);
        if (run_index != '0) assert (round_block[7:0] == head.block[7:0] + 8'(run_index) - 8'd1);
      end
      if (watched_q && (left_q == watch_count_q)) begin
        assert (CountBits'(watch_position) < queue_count);
        assert (entries[watch_addr_q].block[7:0] + 8'(watch_offset_q) == expected_block_q);
        assert (12'(watch_offset_q) + 12'(watch_count_q) <= 12'(entries[watch_addr_q].count));
        assert (ahead_q == blocks_before_watch + 16'(watch_offset_q) - 16'(run_index));
        if (watch_position == '0) assert (run_index <= watch_offset_q);
      end
      if (watched_q && (left_q != watch_count_q) && (left_q != '0)) begin
        assert (ahead_q == '0);
        assert (watch_addr_q == read_addr);
        assert (queue_count != '0);
        assert (run_index == watch_offset_q + 11'(watch_count_q - left_q));
        assert (12'(watch_offset_q) + 12'(watch_count_q) <= 12'(head.count));
        assert (round_block[7:0] == expected_block_q - 8'd1);
      end
      if (watched_q) assert (left_q <= watch_count_q && watch_count_q != '0);
      if (!watched_q) assert (left_q == '0 && ahead_q == '0);
    end
  end
`endif

endmodule

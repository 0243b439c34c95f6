// Round sequencer. Descriptors wait in a 32-entry queue and each block (a run
// of erased or lost blocks counts one per block) gets one round of
// chans_per_slice slots. A lost block joins a lost run at the tail of the
// queue, so a long backlog costs one entry per epoch rather than per block. A
// free-running 32-cycle tick paces everything: at tick 27 we pick the next
// slot, ticks 28 to 31 select, compare, decide and fetch its context, and the
// job leaves at tick 0. The slot's samples are read from the ring 31 cycles
// after the job, so a round can follow the previous one without a gap.
module bz_sched_seq
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    parameter  int unsigned SlotCopies    = 1,
    parameter  int unsigned FetchCopies   = 1,
    parameter  int unsigned WbCopies      = 1,
    localparam int unsigned Slots         = Cfg.chans_per_slice,
    localparam int unsigned SlotIndexBits = (Slots > 1) ? $clog2(Slots) : 1,
    parameter  int unsigned QueueDepth    = 32,
    localparam int unsigned QueueBits     = $clog2(QueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         desc_valid_i,
    input bz_blk_desc_t desc_i,
    input logic         drain_i,

    output logic                     round_start_o,
    output logic                     round_valid_o,
    output logic                     select_o,
    output logic                     diff_o,
    output logic                     decide_o,
    output logic                     job_o,
    output logic [SlotIndexBits-1:0] slot_o,
    output logic [SlotIndexBits-1:0] slot_copy_o  [ SlotCopies],
    output logic                     fetch_copy_o [FetchCopies],

    output bz_index_t                       round_block_o,
    output logic                            round_coast_o,
    output logic                            round_time_lost_o,
    output logic                            round_epoch_o,
    output logic      [BlockOffsetBits-1:0] round_epoch_offset_o,

    output logic           bb_rd_en_o,
    output bz_slot_t       bb_rd_slot_o,
    output logic     [4:0] bb_rd_word_o,
    output logic           bb_release_o,
    output bz_slot_t       bb_release_slot_o,
    output logic           sample_valid_o,
    output logic     [4:0] sample_word_o,

    output logic [SlotIndexBits-1:0] wb_slot_o[WbCopies],

    input logic psum_valid_i,
    input logic psum_round_end_i,

    output logic        [QueueBits-1:0] queued_o,
    output logic                        queue_overflow_o,
    output bz_counter_t                 rounds_o,
    output bz_counter_t                 coast_rounds_o,
    output bz_counter_t                 round_cycles_max_o
);

  typedef logic [4:0] tick_t;

  localparam tick_t TickAdvance = 5'd27;
  localparam tick_t TickSelect = 5'd28;
  localparam tick_t TickDiff = 5'd29;
  localparam tick_t TickDecide = 5'd30;
  localparam tick_t TickFetch = 5'd31;
  localparam tick_t TickJob = 5'd0;
  localparam tick_t TickLastRead = 5'd30;

  // A slot's context must be written back before the next round fetches it
  // again, which takes three slot times when a round has fewer slots.
  localparam int unsigned MinRoundLaps = 3;
  localparam int unsigned LapBits = 2;
  localparam logic [SlotIndexBits-1:0] LastSlot = SlotIndexBits'(Slots - 1);
  localparam int unsigned QueuedBlockBits = RunCountBits + QueueBits;

  tick_t tick_q;
  logic  advance;

  // Descriptor queue
  localparam int unsigned AddrBits = $clog2(QueueDepth);
  localparam int unsigned RingBlocks = Cfg.ring_blocks;
  localparam logic [QueueBits-1:0] OtherLimit = QueueBits'(QueueDepth - RingBlocks);

  logic                               queue_full;
  logic                               queue_empty;
  logic                               queue_pop;
  // The time-sync flag of a descriptor is for the measurement side only.
  // verilator lint_off UNUSEDSIGNAL
  bz_blk_desc_t                       head;
  // verilator lint_on UNUSEDSIGNAL
  bz_blk_desc_t                       queue_q             [QueueDepth];
  logic         [       AddrBits-1:0] read_addr_q;
  logic         [       AddrBits-1:0] write_addr_q;
  logic         [       AddrBits-1:0] tail_addr;
  logic         [      QueueBits-1:0] queue_count_q;
  logic         [      QueueBits-1:0] other_count_q;
  logic         [QueuedBlockBits-1:0] queued_blocks_q;
  logic         [QueuedBlockBits-1:0] queued_after_round;
  logic         [QueuedBlockBits-1:0] queued_after_accept;
  logic         [   RunCountBits-1:0] run_index_q;
  logic                               run_last;

  // Copy of the tail entry fields that decide a merge
  logic                               tail_lost_run_q;
  logic                               tail_epoch_q;
  logic         [   RunCountBits-1:0] tail_count_q;

  logic                               desc_lost_block;
  logic                               tail_open;
  logic                               merge;
  logic                               push;
  logic                               drop;
  logic                               accept;
  bz_blk_desc_t                       incoming;
  logic                               overflow_q;
  logic                               resume_lost_q;

  // Entries without a ring slot leave room for every ring block, because a
  // dropped ring descriptor would never release its slot.
  assign queue_full  = desc_i.slot_valid ? (queue_count_q == QueueBits'(QueueDepth))
                                         : (other_count_q == OtherLimit);
  assign queue_empty = (queue_count_q == '0);
  assign head = queue_q[read_addr_q];
  assign tail_addr = write_addr_q - 1'b1;

  // Merge of a lost block into the tail run. The head of a one-entry queue
  // is closed in the cycle its last round starts, because it leaves then.
  assign desc_lost_block = desc_i.lost && !desc_i.slot_valid && !desc_i.time_lost
                         && (desc_i.count == RunCountBits'(1));
  assign tail_open = !queue_empty && tail_lost_run_q && (tail_count_q != '1)
                   && !(desc_i.epoch && tail_epoch_q)
                   && !(queue_pop && (queue_count_q == QueueBits'(1)));
  assign merge = desc_valid_i && desc_lost_block && tail_open && !resume_lost_q;
  assign push = desc_valid_i && !merge && !queue_full;
  assign drop = desc_valid_i && !merge && queue_full;
  assign accept = merge || push;

  // After a drop the next descriptor that gets in restarts the time base
  always_comb begin
    incoming = desc_i;
    if (resume_lost_q) begin
      incoming.time_lost = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q     <= '0;
      write_addr_q    <= '0;
      queue_count_q   <= '0;
      other_count_q   <= '0;
      tail_lost_run_q <= 1'b0;
      tail_epoch_q    <= 1'b0;
      tail_count_q    <= '0;
    end else begin
      if (push) begin
        write_addr_q    <= write_addr_q + 1'b1;
        tail_lost_run_q <= incoming.lost && !incoming.slot_valid;
        tail_epoch_q    <= incoming.epoch;
        tail_count_q    <= incoming.count;
      end else if (merge) begin
        tail_epoch_q <= tail_epoch_q || desc_i.epoch;
        tail_count_q <= tail_count_q + 1'b1;
      end
      if (queue_pop) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      if (push && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (queue_pop && !push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
      if ((push && !incoming.slot_valid) && !(queue_pop && !head.slot_valid)) begin
        other_count_q <= other_count_q + 1'b1;
      end else if ((queue_pop && !head.slot_valid) && !(push && !incoming.slot_valid)) begin
        other_count_q <= other_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_addr_q] <= incoming;
    end else if (merge) begin
      queue_q[tail_addr].count <= tail_count_q + 1'b1;
      if (desc_i.epoch && !tail_epoch_q) begin
        queue_q[tail_addr].epoch <= 1'b1;
        queue_q[tail_addr].epoch_offset <= {tail_count_q, desc_i.epoch_offset[BlockOffsetBits-1:0]};
        queue_q[tail_addr].sync <= desc_i.sync;
      end
    end
  end

  // Overflow, sticky until reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q    <= 1'b0;
      resume_lost_q <= 1'b0;
    end else begin
      if (drop) begin
        overflow_q    <= 1'b1;
        resume_lost_q <= 1'b1;
      end else if (push) begin
        resume_lost_q <= 1'b0;
      end
    end
  end

  assign queued_o = queue_count_q;
  assign queue_overflow_o = overflow_q;

  // Slot pacing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
    end
  end

  assign advance = (tick_q == TickAdvance);

  logic                     pipe_valid_q;
  logic [SlotIndexBits-1:0] pipe_slot_q;
  logic                     in_round_q;
  logic                     started_any_q;
  logic [      LapBits-1:0] laps_q;
  logic [              1:0] outstanding_q;
  logic                     can_start;
  logic                     start_round;
  logic                     next_in_round;

  assign can_start = !queue_empty && (outstanding_q < 2'd2)
                   && (!started_any_q || (laps_q >= LapBits'(MinRoundLaps)));
  assign start_round = advance && !in_round_q && can_start;
  assign next_in_round = in_round_q && (pipe_slot_q + 1'b1 != LastSlot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q  <= 1'b0;
      pipe_slot_q   <= '0;
      in_round_q    <= 1'b0;
      started_any_q <= 1'b0;
      laps_q        <= '0;
    end else if (advance) begin
      if (in_round_q) begin
        pipe_valid_q <= 1'b1;
        pipe_slot_q  <= pipe_slot_q + 1'b1;
        in_round_q   <= next_in_round;
      end else if (can_start) begin
        pipe_valid_q  <= 1'b1;
        pipe_slot_q   <= '0;
        in_round_q    <= (Slots > 1);
        started_any_q <= 1'b1;
      end else begin
        pipe_valid_q <= 1'b0;
      end
      if (start_round) begin
        laps_q <= LapBits'(1);
      end else if (laps_q < LapBits'(MinRoundLaps)) begin
        laps_q <= laps_q + 1'b1;
      end
    end
  end

  assign round_start_o = start_round;
  assign round_valid_o = started_any_q;
  assign select_o = pipe_valid_q && (tick_q == TickSelect);
  assign diff_o = pipe_valid_q && (tick_q == TickDiff);
  assign decide_o = pipe_valid_q && (tick_q == TickDecide);
  assign job_o = pipe_valid_q && (tick_q == TickJob);
  assign slot_o = pipe_slot_q;

  // Copies of the slot and the fetch strobe
  // Every wide consumer gets its own flop copy, written exactly like
  // pipe_slot_q, and the fetch strobe is decoded a cycle early. Synthesis
  // would merge identical flops back into one net of several hundred loads,
  // which abc buffers as one long chain, so the copies carry keep.
  logic                     slot_load;
  logic [SlotIndexBits-1:0] slot_next;

  assign slot_load = advance && (in_round_q || can_start);
  assign slot_next = in_round_q ? pipe_slot_q + 1'b1 : '0;

  for (genvar c = 0; c < SlotCopies; c++) begin : gen_slot_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_copy_o[c] <= '0;
      end else if (slot_load) begin
        slot_copy_o[c] <= slot_next;
      end
    end
  end

  for (genvar c = 0; c < FetchCopies; c++) begin : gen_fetch_copy
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_copy_o[c] <= 1'b0;
      end else begin
        fetch_copy_o[c] <= pipe_valid_q && (tick_q == TickFetch - 1'b1);
      end
    end
  end

  // Drain rule: at most two rounds wait for their drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      case ({
        start_round, drain_i
      })
        2'b10:   outstanding_q <= outstanding_q + 1'b1;
        2'b01:   outstanding_q <= outstanding_q - 1'b1;
        default: ;
      endcase
    end
  end

  // Run expansion and queued blocks
  assign run_last  = (run_index_q + 1'b1 == head.count);
  assign queue_pop = start_round && run_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_index_q <= '0;
    end else if (start_round) begin
      run_index_q <= run_last ? '0 : run_index_q + 1'b1;
    end
  end

  // Blocks held in the queue
  // The count is added beside the accept decision and picked after it,
  // because accept comes late from the merge compares on the descriptor.
  assign queued_after_round  = queued_blocks_q - QueuedBlockBits'(start_round);
  assign queued_after_accept = queued_after_round + QueuedBlockBits'(desc_i.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_blocks_q <= '0;
    end else begin
      queued_blocks_q <= accept ? queued_after_accept : queued_after_round;
    end
  end

  // Round information
  // A later block of a run adds one to the block number, low word first and
  // the carry into the high word on the next cycle.
  localparam int unsigned HalfBits = IndexBits / 2;

  bz_index_t                       round_block_q;
  logic                            block_carry_q;
  logic                            round_coast_q;
  logic                            round_time_lost_q;
  logic                            round_epoch_q;
  logic      [BlockOffsetBits-1:0] round_epoch_offset_q;
  logic                            round_ring_valid_q;
  bz_slot_t                        round_ring_slot_q;
  logic      [         HalfBits:0] block_low_next;

  assign block_low_next = {1'b0, round_block_q[HalfBits-1:0]} + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_block_q        <= '0;
      block_carry_q        <= 1'b0;
      round_coast_q        <= 1'b0;
      round_time_lost_q    <= 1'b0;
      round_epoch_q        <= 1'b0;
      round_epoch_offset_q <= '0;
      round_ring_valid_q   <= 1'b0;
      round_ring_slot_q    <= '0;
    end else if (start_round) begin
      if (run_index_q == '0) begin
        round_block_q <= head.block;
        block_carry_q <= 1'b0;
      end else begin
        round_block_q[HalfBits-1:0] <= block_low_next[HalfBits-1:0];
        block_carry_q <= block_low_next[HalfBits];
      end
      round_coast_q <= head.lost || head.erased || (queued_blocks_q > QueuedBlockBits'(2));
      round_time_lost_q <= head.time_lost && (run_index_q == '0);
      round_epoch_q <= head.epoch
                    && (head.epoch_offset[RunOffsetBits-1:BlockOffsetBits] == run_index_q);
      round_epoch_offset_q <= head.epoch_offset[BlockOffsetBits-1:0];
      round_ring_valid_q <= head.slot_valid;
      round_ring_slot_q <= head.slot;
    end else if (block_carry_q) begin
      round_block_q[IndexBits-1:HalfBits] <= round_block_q[IndexBits-1:HalfBits] + 1'b1;
      block_carry_q <= 1'b0;
    end
  end

  assign round_block_o        = round_block_q;
  assign round_coast_o        = round_coast_q;
  assign round_time_lost_o    = round_time_lost_q;
  assign round_epoch_o        = round_epoch_q;
  assign round_epoch_offset_o = round_epoch_offset_q;

  // Sample stream
  // The job latches its stream, which takes over at the end of the next
  // tick 30 and reads one word per cycle from tick 31 to tick 30.
  logic                         next_valid_q;
  logic                         next_ring_valid_q;
  bz_slot_t                     next_ring_slot_q;
  logic                         next_last_q;
  logic     [SlotIndexBits-1:0] next_slot_q;
  logic                         stream_active_q;
  logic                         stream_ring_valid_q;
  bz_slot_t                     stream_ring_slot_q;
  logic                         stream_last_q;
  logic     [SlotIndexBits-1:0] stream_slot_q;
  logic     [              4:0] stream_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q      <= 1'b0;
      next_ring_valid_q <= 1'b0;
      next_ring_slot_q  <= '0;
      next_last_q       <= 1'b0;
      next_slot_q       <= '0;
    end else if (job_o) begin
      next_valid_q      <= 1'b1;
      next_ring_valid_q <= round_ring_valid_q;
      next_ring_slot_q  <= round_ring_slot_q;
      next_last_q       <= (pipe_slot_q == LastSlot);
      next_slot_q       <= pipe_slot_q;
    end else if (tick_q == TickLastRead) begin
      next_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_active_q     <= 1'b0;
      stream_ring_valid_q <= 1'b0;
      stream_ring_slot_q  <= '0;
      stream_last_q       <= 1'b0;
      stream_slot_q       <= '0;
    end else if (tick_q == TickLastRead) begin
      stream_active_q     <= next_valid_q;
      stream_ring_valid_q <= next_ring_valid_q;
      stream_ring_slot_q  <= next_ring_slot_q;
      stream_last_q       <= next_last_q;
      stream_slot_q       <= next_slot_q;
    end
  end

  assign stream_word  = tick_q + 1'b1;
  assign bb_rd_en_o   = stream_active_q && stream_ring_valid_q;
  assign bb_rd_slot_o = stream_ring_slot_q;
  assign bb_rd_word_o = stream_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_o    <= 1'b0;
      sample_word_o     <= '0;
      bb_release_o      <= 1'b0;
      bb_release_slot_o <= '0;
    end else begin
      sample_valid_o <= stream_active_q;
      sample_word_o <= stream_word;
      bb_release_o <= stream_active_q && stream_last_q && stream_ring_valid_q
                   && (tick_q == TickLastRead);
      bb_release_slot_o <= stream_ring_slot_q;
    end
  end

  for (genvar c = 0; c < WbCopies; c++) begin : gen_wb_slot
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wb_slot_o[c] <= '0;
      end else if (stream_active_q && (tick_q == TickLastRead)) begin
        wb_slot_o[c] <= stream_slot_q;
      end
    end
  end

  // Statistics
  bz_counter_t rounds_q;
  bz_counter_t coast_rounds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounds_q       <= '0;
      coast_rounds_q <= '0;
    end else if (job_o && (pipe_slot_q == '0)) begin
      if (rounds_q != '1) begin
        rounds_q <= rounds_q + 1'b1;
      end
      if (round_coast_q && (coast_rounds_q != '1)) begin
        coast_rounds_q <= coast_rounds_q + 1'b1;
      end
    end
  end

  assign rounds_o       = rounds_q;
  assign coast_rounds_o = coast_rounds_q;

  // Round length
  // We count from the job of slot 0, when the slices start to prefetch the
  // first slot, to the partial-sum record that ends the round, both cycles
  // included, so the stamp is the cycle before the job. Rounds overlap by one
  // slot, so the start times wait in a two-entry queue.
  bz_counter_t       now_q;
  bz_counter_t       before_q;
  bz_counter_t       stamp;
  logic              stamp_empty;
  logic              stamp_full;
  logic              round_end;
  // Only the empty and full flags of the stamp queue are needed.
  // verilator lint_off UNUSEDSIGNAL
  logic        [1:0] stamp_count;
  // verilator lint_on UNUSEDSIGNAL
  bz_counter_t       elapsed_q;
  logic              elapsed_valid_q;
  bz_counter_t       round_cycles_max_q;

  assign round_end = psum_valid_i && psum_round_end_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q    <= '0;
      before_q <= '0;
    end else begin
      now_q    <= now_q + 1'b1;
      before_q <= now_q;
    end
  end

  bz_fifo #(
      .T    (bz_counter_t),
      .Depth(2)
  ) u_round_stamps (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (job_o && (pipe_slot_q == '0) && !stamp_full),
      .data_i (before_q),
      .full_o (stamp_full),
      .pop_i  (round_end && !stamp_empty),
      .data_o (stamp),
      .empty_o(stamp_empty),
      .count_o(stamp_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q          <= '0;
      elapsed_valid_q    <= 1'b0;
      round_cycles_max_q <= '0;
    end else begin
      elapsed_valid_q <= round_end && !stamp_empty;
      if (round_end && !stamp_empty) begin
        elapsed_q <= now_q - stamp;
      end
      if (elapsed_valid_q && (elapsed_q > round_cycles_max_q)) begin
        round_cycles_max_q <= elapsed_q;
      end
    end
  end

  assign round_cycles_max_o = round_cycles_max_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  if (Slots < 1 || Slots > 16) begin : g_slots_check
    $error("chans_per_slice must be 1 to 16");
  end

  if (Cfg.ring_blocks >= QueueDepth) begin : g_ring_check
    $error("the descriptor queue must hold more entries than the ring has blocks");
  end

  if (Cfg.slot_cycles != 32 || Cfg.samples_per_block != 64) begin : g_slot_check
    $error("the scheduler runs 32-cycle slots over 64-sample blocks");
  end

  // Block accounting: until the overflow flag is raised, every block offered
  // is either queued or has had its round.
  longint unsigned offered_blocks_q;
  longint unsigned started_blocks_q;
  longint unsigned held_blocks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_blocks_q <= 0;
      started_blocks_q <= 0;
    end else begin
      if (desc_valid_i) begin
        offered_blocks_q <= offered_blocks_q + longint'(desc_i.count);
      end
      if (start_round) begin
        started_blocks_q <= started_blocks_q + 1;
      end
    end
  end

  always_comb begin
    held_blocks = 0;
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      if (k < 32'(queue_count_q)) begin
        held_blocks += longint'(queue_q[read_addr_q+AddrBits'(k)].count);
      end
    end
    held_blocks -= longint'(run_index_q);
  end

  a_no_silent_drop :
  assert property (@(posedge clk_i) disable iff (in_reset)
    !overflow_q |-> (offered_blocks_q == started_blocks_q + held_blocks))
  else
    $error(
        "%0d blocks offered, %0d started and %0d queued without an overflow",
        offered_blocks_q,
        started_blocks_q,
        held_blocks
    );

  a_drop_flagged :
  assert property (@(posedge clk_i) disable iff (in_reset) drop |=> overflow_q)
  else $error("descriptor of block 0x%0h dropped without the overflow flag", $past(desc_i.block));

  a_ring_room :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (desc_valid_i && desc_i.slot_valid) |-> !queue_full)
  else $error("no queue entry for ring block 0x%0h", desc_i.block);

  a_overflow_sticky :
  assert property (@(posedge clk_i) disable iff (in_reset) overflow_q |=> overflow_q)
  else $error("queue overflow flag cleared");

  a_queued_blocks :
  assert property (@(posedge clk_i) disable iff (in_reset) longint'(queued_blocks_q) == held_blocks)
  else $error("queued block count %0d, queue holds %0d", queued_blocks_q, held_blocks);

  a_descriptor_count :
  assert property (@(posedge clk_i) disable iff (in_reset) desc_valid_i |-> desc_i.count != '0)
  else $error("descriptor of block 0x%0h covers no block", desc_i.block);

  a_drain_expected :
  assert property (@(posedge clk_i) disable iff (in_reset) drain_i |-> outstanding_q != '0)
  else $error("drain without a round waiting for it");

  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (in_reset) outstanding_q <= 2'd2);

  a_round_end_has_start :
  assert property (@(posedge clk_i) disable iff (in_reset) round_end |-> !stamp_empty)
  else $error("round-end record without a round in flight");

  a_round_stamp_room :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (job_o && (pipe_slot_q == '0)) |-> !stamp_full || round_end)
  else $error("more than two rounds waiting for their last record");

  // Round schedule: slot k leaves 5 + 32 k cycles after the round starts,
  // and the round's last sample word 32 Slots + 36 cycles after it
  localparam int unsigned JobLead = 5;
  localparam int unsigned RoundCycles = 32 * Slots + 36;

  a_first_job_paced :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start_round |-> ##JobLead (job_o && (pipe_slot_q == '0)))
  else $error("round start without the job of slot 0 %0d cycles later", JobLead);

  logic [SlotIndexBits-1:0] last_job_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_job_slot_q <= '0;
    end else if (job_o) begin
      last_job_slot_q <= pipe_slot_q;
    end
  end

  a_next_job_paced :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (job_o && (pipe_slot_q != LastSlot)) |-> ##32 (job_o && (pipe_slot_q == last_job_slot_q + 1'b1)))
  else $error("slot %0d not followed by the next slot 32 cycles later", last_job_slot_q);

  a_round_ends_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start_round |-> ##RoundCycles (sample_valid_o && (sample_word_o == 5'd31)
                                   && (wb_slot_o[0] == LastSlot)))
  else
    $error(
        "round not ended by its last slot's last sample %0d cycles after its start", RoundCycles
    );

  // A lost block merged into the tail run adds exactly one block to it
  a_merge_adds_block :
  assert property (@(posedge clk_i) disable iff (in_reset) merge |=> queue_q[$past(
      tail_addr
  )].count == $past(
      tail_count_q
  ) + 1'b1)
  else $error("merged lost block not counted in its run");

  // A round takes the block after the last round's unless it is time-lost.
  // The update table clears its entries only at a time-lost round.
  bz_index_t expected_block_q;
  logic [1:0] block_check_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_block_q <= '0;
      block_check_q    <= '0;
    end else begin
      block_check_q <= {block_check_q[0], start_round && started_any_q};
      if (start_round) begin
        expected_block_q <= round_block_q + 1'b1;
      end
    end
  end

  a_rounds_consecutive :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (block_check_q[1] && !round_time_lost_q) |-> (round_block_q == expected_block_q))
  else
    $error(
        "round of block 0x%0h follows block 0x%0h without time lost",
        round_block_q,
        expected_block_q - 1'b1
    );
`endif

endmodule

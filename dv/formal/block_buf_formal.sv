// Block ring at four slots. Beats arrive in index order, each block is
// described once between its last beat and the next block's first, and the
// scheduler reads only slots it holds and releases the oldest. One sample
// word, at a rigid word offset, is followed through the ring.
module block_buf_formal
  import bz_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        beat_valid_i,
    input bz_iq_t      beat_iq_i,
    input logic        desc_valid_i,
    input logic        desc_erased_i,
    input logic        rd_en_i,
    input bz_slot_t    rd_slot_i,
    input logic [4:0]  rd_word_i,
    input logic        release_i,
    input logic        watch_i,
    input logic [4:0]  watch_word_i
);

  localparam bz_cfg_t Cfg = BZ_CFG_SMALL;
  localparam int unsigned RingBlocks = Cfg.ring_blocks;

  typedef logic [11:0] index_t;

  // Beats and descriptors from the harness's own sample count
  index_t       index_q;
  bz_beat_t     beat;
  bz_blk_desc_t desc;
  logic         desc_pending_q;
  logic [5:0]   desc_block_q;

  always_comb begin
    beat = '0;
    beat.index = IndexBits'(index_q);
    beat.iq = beat_iq_i;
  end

  always_comb begin
    desc = '0;
    desc.block = IndexBits'(desc_block_q);
    desc.count = RunCountBits'(1);
    desc.erased = desc_erased_i;
  end

  logic                 in_block_q;
  logic                 block_held_q;
  bz_slot_t             block_slot_q;
  logic [RingBlocks-1:0] held_q;
  bz_slot_t             tail_q;
  bz_slot_t             head_q;
  logic [2:0]           described_q;

  logic          desc_valid;
  bz_blk_desc_t  desc_out;
  bz_iq_pair_t   rd_data;
  bz_bb_status_t status;
  logic          lost_event;

  bz_block_buf #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid_i),
      .beat_i        (beat),
      .desc_valid_i  (desc_valid_i),
      .desc_i        (desc),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc_out),
      .rd_en_i       (rd_en_i),
      .rd_slot_i     (rd_slot_i),
      .rd_word_i     (rd_word_i),
      .rd_data_o     (rd_data),
      .release_i     (release_i),
      .release_slot_i(tail_q),
      .status_o      (status),
      .lost_event_o  (lost_event)
  );

  // Reset for the first cycle only, and a rigid watched word
  logic       initial_q = 1'b1;
  logic [4:0] watch_word_q;

  always @(posedge clk_i) begin
    initial_q    <= 1'b0;
    watch_word_q <= watch_word_i;
  end

  always @* begin
    assume (rst_ni == !initial_q);
    if (!initial_q) assume (watch_word_i == watch_word_q);
  end

  // Ring as the harness sees it: the slot each block took, the slots held
  // in allocation order and the slots described to the scheduler
  logic block_start;

  assign block_start = beat_valid_i && (index_q[5:0] == '0);

  function automatic bz_slot_t next_slot(bz_slot_t slot);
    return (slot == bz_slot_t'(RingBlocks - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Environment
  always @* begin
    if (rst_ni) begin
      assume (!desc_valid_i || desc_pending_q);
      assume (!block_start || !desc_pending_q || desc_valid_i);
      assume (!beat_valid_i || !desc_pending_q || block_start);
      assume (!release_i || (described_q != '0));
      assume (!rd_en_i || held_q[rd_slot_i[1:0]]);
      assume (rd_slot_i < bz_slot_t'(RingBlocks));
    end
  end

  // Blocks and their slots, freed oldest first or at once when erased
  logic free_erased;
  logic allocate_expected;
  logic [2:0] held_count;
  logic [2:0] held_after_free;

  assign free_erased = desc_valid_i && in_block_q && block_held_q && desc_erased_i;
  assign held_count = 3'($countones(held_q));
  assign held_after_free = held_count - 3'(free_erased) - 3'(release_i);
  assign allocate_expected = block_start && (held_after_free < 3'(RingBlocks));

  logic [RingBlocks-1:0] held_after_free_mask;

  always @* begin
    held_after_free_mask = held_q;
    if (release_i) held_after_free_mask[tail_q[1:0]] = 1'b0;
    if (free_erased) held_after_free_mask[block_slot_q[1:0]] = 1'b0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      index_q        <= '0;
      desc_pending_q <= 1'b0;
      desc_block_q   <= '0;
      in_block_q     <= 1'b0;
      block_held_q   <= 1'b0;
      block_slot_q   <= '0;
      held_q         <= '0;
      tail_q         <= '0;
      head_q         <= '0;
      described_q    <= '0;
    end else begin
      if (beat_valid_i) begin
        index_q <= index_q + 1'b1;
        if (index_q[5:0] == 6'd63) begin
          desc_pending_q <= 1'b1;
          desc_block_q   <= index_q[11:6];
        end
      end
      if (desc_valid_i) begin
        desc_pending_q <= 1'b0;
        in_block_q     <= 1'b0;
      end
      if (release_i) begin
        tail_q <= next_slot(tail_q);
      end
      described_q <= described_q + 3'(desc_valid_i && in_block_q && block_held_q && !desc_erased_i)
                   - 3'(release_i);
      held_q <= held_after_free_mask;
      if (allocate_expected) held_q[u_ring.head_after_free[1:0]] <= 1'b1;
      if (free_erased) begin
        head_q <= block_slot_q;
      end
      if (block_start) begin
        in_block_q   <= 1'b1;
        block_held_q <= allocate_expected;
        if (allocate_expected) begin
          block_slot_q <= free_erased ? block_slot_q : head_q;
          head_q       <= next_slot(free_erased ? block_slot_q : head_q);
        end
      end
    end
  end

  // Each block takes the next free slot exactly when one is free, and is
  // flagged lost otherwise
  logic lost_expected_q;
  logic desc_expected_q;
  logic desc_held_q;
  logic desc_lost_q;
  bz_slot_t desc_slot_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_expected_q <= 1'b0;
      desc_expected_q <= 1'b0;
      desc_held_q     <= 1'b0;
      desc_lost_q     <= 1'b0;
      desc_slot_q     <= '0;
    end else begin
      lost_expected_q <= block_start && !allocate_expected;
      desc_expected_q <= desc_valid_i;
      desc_held_q     <= in_block_q && block_held_q && !desc_erased_i;
      desc_lost_q     <= in_block_q && !block_held_q;
      desc_slot_q     <= block_slot_q;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (allocate_expected) begin
        assert (!held_after_free_mask[u_ring.head_after_free[1:0]]);
        assert (u_ring.head_after_free == (free_erased ? block_slot_q : head_q));
      end
      assert (lost_event == lost_expected_q);
      assert (desc_valid == desc_expected_q);
      if (desc_valid) begin
        assert (desc_out.slot_valid == desc_held_q);
        assert (desc_out.lost == desc_lost_q);
        if (desc_held_q) assert (desc_out.slot == desc_slot_q);
      end
      assert (status.occupancy == 4'(held_count));
    end
  end

  // The watched word: once written into a held slot, every read of it
  // before the slot is freed returns what was written
  logic        watched_q;
  bz_slot_t    watched_slot_q;
  bz_iq_pair_t watched_data_q;
  bz_iq_t      even_q;
  logic        watch_write;
  logic        read_watched_q;

  assign watch_write = beat_valid_i && index_q[0] && (index_q[5:1] == watch_word_q)
                     && in_block_q && block_held_q && !(block_start);

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      watched_q      <= 1'b0;
      watched_slot_q <= '0;
      watched_data_q <= '0;
      even_q         <= '0;
      read_watched_q <= 1'b0;
    end else begin
      if (beat_valid_i && !index_q[0]) begin
        even_q <= beat_iq_i;
      end
      if (watch_write && watch_i && !watched_q) begin
        watched_q      <= 1'b1;
        watched_slot_q <= block_slot_q;
        watched_data_q <= '{odd: beat_iq_i, even: even_q};
      end
      if (watched_q && !held_after_free_mask[watched_slot_q[1:0]]) begin
        watched_q <= 1'b0;
      end
      read_watched_q <= watched_q && held_q[watched_slot_q[1:0]] && rd_en_i
                      && (rd_slot_i == watched_slot_q) && (rd_word_i == watch_word_q);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && read_watched_q) assert (rd_data == watched_data_q);
  end

  // Ring state against the harness, which makes the properties inductive
  logic [RingBlocks-1:0] window_mask;

  always @* begin
    window_mask = '0;
    for (int k = 0; k < RingBlocks; k++) begin
      if (3'(k) < held_count) window_mask[2'(tail_q[1:0] + 2'(k))] = 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_ring.head_q == head_q && u_ring.tail_q == tail_q);
      assert (held_q == window_mask);
      assert (head_q[1:0] == 2'(tail_q[1:0] + 2'(held_count)));
      assert (head_q < bz_slot_t'(RingBlocks) && tail_q < bz_slot_t'(RingBlocks));
      assert (u_ring.occupancy_q == 4'(held_count));
      assert (u_ring.even_q == even_q);
      assert ((u_ring.block_state_q != 2'd0) == in_block_q);
      if (in_block_q) assert ((u_ring.block_state_q == 2'd1) == block_held_q);
      assert (u_ring.block_state_q != 2'd3);
      if (in_block_q && block_held_q) begin
        assert (u_ring.current_slot_q == block_slot_q);
        assert (held_q[block_slot_q[1:0]]);
        assert (2'(block_slot_q[1:0] + 2'd1) == head_q[1:0]);
        assert (block_slot_q < bz_slot_t'(RingBlocks));
        assert (described_q == held_count - 3'd1);
      end else begin
        assert (described_q == held_count);
      end
      assert (in_block_q == (index_q[5:0] != '0) || desc_pending_q);
      if (desc_pending_q) assert (index_q[5:0] == '0 && desc_block_q == 6'(index_q[11:6] - 6'd1));
      if (watched_q) begin
        assert (held_q[watched_slot_q[1:0]]);
        assert (watched_slot_q < bz_slot_t'(RingBlocks));
        assert (u_ring.u_ring_ram.gen_flops.storage_q[{watched_slot_q[1:0], watch_word_q}]
                == watched_data_q);
        if (in_block_q && block_held_q && (watched_slot_q == block_slot_q)) begin
          assert (index_q[5:1] > watch_word_q || desc_pending_q);
        end
      end
      if (read_watched_q) assert (u_ring.u_ring_ram.gen_flops.rdata_q == watched_data_q);
    end
  end

endmodule

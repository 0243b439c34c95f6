// Ring of sample blocks between the block former and the tracking scheduler.
// A block takes the next ring slot when its sample at offset 0 arrives and is
// lost when every slot is held, and its samples are stored as (even, odd)
// pairs. Slots are freed in order by the scheduler, or at once when the
// descriptor of the block in progress says it was erased.
module bz_block_buf
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         beat_valid_i,
    // The descriptors already carry every break, so after_break is not used.
    // verilator lint_off UNUSEDSIGNAL
    input bz_beat_t     beat_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         desc_valid_i,
    input bz_blk_desc_t desc_i,

    output logic         desc_valid_o,
    output bz_blk_desc_t desc_o,

    input  logic              rd_en_i,
    input  bz_slot_t          rd_slot_i,
    input  logic        [4:0] rd_word_i,
    output bz_iq_pair_t       rd_data_o,

    input logic     release_i,
    // Slots are released in order, so the slot number is only checked.
    // verilator lint_off UNUSEDSIGNAL
    input bz_slot_t release_slot_i,
    // verilator lint_on UNUSEDSIGNAL

    output bz_bb_status_t status_o,
    output logic          lost_event_o
);

  localparam int unsigned RingBlocks = Cfg.ring_blocks;
  localparam int unsigned WordsPerBlock = Cfg.samples_per_block / 2;
  localparam int unsigned WordBits = $clog2(WordsPerBlock);
  localparam int unsigned SlotIndexBits = $clog2(RingBlocks);
  localparam int unsigned RamDepth = RingBlocks * WordsPerBlock;
  localparam int unsigned RamAddrBits = SlotIndexBits + WordBits;
  localparam bz_slot_t LastSlot = bz_slot_t'(RingBlocks - 1);

  typedef logic [SlotBits:0] occupancy_t;
  typedef logic [RamAddrBits-1:0] ram_addr_t;

  typedef enum logic [1:0] {
    BLOCK_IDLE,
    BLOCK_HELD,
    BLOCK_LOST
  } block_state_e;

  block_state_e block_state_q, block_state_d;
  bz_slot_t current_slot_q, current_slot_d;
  bz_slot_t head_q, head_d;
  bz_slot_t tail_q, tail_d;
  occupancy_t occupancy_q, occupancy_d;
  bz_iq_t      even_q;
  bz_counter_t lost_blocks_q;

  logic        block_start;
  logic        block_close;
  logic        free_erased;
  logic        allocate;
  bz_slot_t    head_after_free;
  occupancy_t  held_after_free;

  logic        beat_in_closing_block;
  logic        ram_we;
  ram_addr_t   ram_waddr;
  bz_iq_pair_t ram_wdata;
  ram_addr_t   ram_raddr;

  function automatic bz_slot_t next_slot(bz_slot_t slot);
    return (slot == LastSlot) ? '0 : slot + 1'b1;
  endfunction

  // Slot bookkeeping
  assign block_start = beat_valid_i && (beat_i.index[BlockOffsetBits-1:0] == '0);
  assign block_close = desc_valid_i && (block_state_q != BLOCK_IDLE);
  assign free_erased = desc_valid_i && (block_state_q == BLOCK_HELD) && desc_i.erased;

  // The erased block in progress always owns the newest slot, so giving it
  // back is just moving the head onto it.
  assign head_after_free = free_erased ? current_slot_q : head_q;
  // A release or an erased block in the cycle of a block start makes room
  // for that block.
  assign held_after_free = occupancy_q - occupancy_t'(free_erased) - occupancy_t'(release_i);
  assign allocate = block_start && (held_after_free < occupancy_t'(RingBlocks));

  always_comb begin
    block_state_d = block_state_q;
    current_slot_d = current_slot_q;
    head_d = head_after_free;
    tail_d = release_i ? next_slot(tail_q) : tail_q;
    occupancy_d = held_after_free + occupancy_t'(allocate);

    if (block_close) begin
      block_state_d = BLOCK_IDLE;
    end

    if (block_start) begin
      if (allocate) begin
        block_state_d = BLOCK_HELD;
        current_slot_d = head_after_free;
        head_d = next_slot(head_after_free);
      end else begin
        block_state_d = BLOCK_LOST;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_state_q <= BLOCK_IDLE;
      current_slot_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      occupancy_q <= '0;
    end else begin
      block_state_q <= block_state_d;
      current_slot_q <= current_slot_d;
      head_q <= head_d;
      tail_q <= tail_d;
      occupancy_q <= occupancy_d;
    end
  end

  // Sample pairing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_q <= '0;
    end else if (beat_valid_i && !beat_i.index[0]) begin
      even_q <= beat_i.iq;
    end
  end

  // A descriptor may share its cycle with a beat of a later block, which must
  // not land in the slot being closed.
  assign beat_in_closing_block = beat_i.index[IndexBits-1:BlockOffsetBits]
                               == desc_i.block[IndexBits-BlockOffsetBits-1:0];
  assign ram_we = beat_valid_i && beat_i.index[0] && (block_state_q == BLOCK_HELD)
                && (!desc_valid_i || beat_in_closing_block);
  assign ram_waddr = {current_slot_q[SlotIndexBits-1:0], beat_i.index[WordBits:1]};
  assign ram_wdata = '{odd: beat_i.iq, even: even_q};
  assign ram_raddr = {rd_slot_i[SlotIndexBits-1:0], rd_word_i[WordBits-1:0]};

  bz_ram_1r1w #(
      .T    (bz_iq_pair_t),
      .Depth(RamDepth)
  ) u_ring_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (rd_en_i),
      .raddr_i(ram_raddr),
      .rdata_o(rd_data_o)
  );

  // Descriptor with slot fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_o <= 1'b0;
      desc_o <= '0;
    end else begin
      desc_valid_o <= desc_valid_i;
      if (desc_valid_i) begin
        desc_o <= desc_i;
        desc_o.slot_valid <= (block_state_q == BLOCK_HELD) && !desc_i.erased;
        desc_o.slot <= ((block_state_q == BLOCK_HELD) && !desc_i.erased) ? current_slot_q : '0;
        desc_o.lost <= (block_state_q == BLOCK_LOST);
      end
    end
  end

  // Lost blocks, counted when the block finds the ring full
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_event_o <= 1'b0;
    end else begin
      lost_event_o <= block_start && !allocate;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_blocks_q <= '0;
    end else if (lost_event_o && (lost_blocks_q != '1)) begin
      lost_blocks_q <= lost_blocks_q + 1'b1;
    end
  end

  assign status_o = '{lost_blocks: lost_blocks_q, occupancy: occupancy_q};

`ifndef SYNTHESIS
  localparam int unsigned BlockNumberBits = IndexBits - BlockOffsetBits;

  logic                             in_reset;
  logic       [BlockNumberBits-1:0] current_block_q;
  logic       [BlockNumberBits-1:0] described_end_q;
  logic                             described_any_q;
  logic       [BlockNumberBits-1:0] beat_block;
  occupancy_t                       described_held;

  assign in_reset = !rst_ni;
  assign beat_block = beat_i.index[IndexBits-1:BlockOffsetBits];
  assign described_held = occupancy_q - occupancy_t'(block_state_q == BLOCK_HELD);

  function automatic logic slot_is_held(bz_slot_t slot);
    int unsigned distance;
    distance = (int'(slot) + RingBlocks - int'(tail_q)) % RingBlocks;
    return distance < int'(occupancy_q);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_block_q <= '0;
      described_end_q <= '0;
      described_any_q <= 1'b0;
    end else begin
      if (block_start) begin
        current_block_q <= beat_block;
      end
      if (desc_valid_i) begin
        described_end_q <= desc_i.block[BlockNumberBits-1:0] + BlockNumberBits'(desc_i.count);
        described_any_q <= 1'b1;
      end
    end
  end

  if (RingBlocks < 2 || RingBlocks > (1 << SlotBits)) begin : g_ring_check
    $error("ring_blocks must be 2 to %0d", 1 << SlotBits);
  end

  if (WordsPerBlock != 32) begin : g_block_check
    $error("samples_per_block must be 64");
  end

  a_release_oldest :
  assert property (@(posedge clk_i) disable iff (in_reset)
    release_i |-> (release_slot_i == tail_q) && (described_held != '0))
  else
    $error(
        "release of slot %0d, oldest described slot %0d, held %0d",
        release_slot_i,
        tail_q,
        described_held
    );

  a_read_held :
  assert property (@(posedge clk_i) disable iff (in_reset) rd_en_i |-> slot_is_held(rd_slot_i))
  else $error("read of slot %0d that is not held", rd_slot_i);

  a_beat_after_descriptor :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (beat_valid_i && described_any_q) |-> (beat_block >= described_end_q))
  else $error("beat of block 0x%0h after its descriptor", beat_block);

  a_descriptor_of_current_block :
  assert property (@(posedge clk_i) disable iff (in_reset)
    block_close |-> (desc_i.block[BlockNumberBits-1:0] == current_block_q))
  else
    $error(
        "descriptor of block 0x%0h while block 0x%0h is in progress", desc_i.block, current_block_q
    );

  a_one_block_in_progress :
  assert property (@(posedge clk_i) disable iff (in_reset)
    block_start |-> (block_state_q == BLOCK_IDLE) || desc_valid_i)
  else $error("block 0x%0h starts before the previous block was described", beat_block);

  a_complete_block_has_state :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (desc_valid_i && !desc_i.erased) |-> (block_state_q != BLOCK_IDLE))
  else $error("complete block 0x%0h was never started", desc_i.block);

  a_occupancy_bound :
  assert property (@(posedge clk_i) disable iff (in_reset) occupancy_q <= occupancy_t'(RingBlocks));

  // A block takes a slot that nobody holds, and is lost only when every slot
  // is held, which the lost event and its descriptor report
  logic allocate_slot_freed;

  assign allocate_slot_freed = (free_erased && (head_after_free == current_slot_q))
                             || (release_i && (head_after_free == tail_q));

  a_allocate_free_slot :
  assert property (@(posedge clk_i) disable iff (in_reset) allocate |-> !slot_is_held(
      head_after_free
  ) || allocate_slot_freed)
  else $error("block takes slot %0d, which is held", head_after_free);

  a_lost_only_when_full :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (block_start && !allocate) |-> held_after_free == occupancy_t'(RingBlocks))
  else $error("block lost with %0d of %0d slots held", held_after_free, RingBlocks);

  a_lost_flagged :
  assert property (@(posedge clk_i) disable iff (in_reset) (block_start && !allocate) |=> lost_event_o)
  else $error("block lost without its event");

  a_lost_described :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (desc_valid_i && (block_state_q == BLOCK_LOST)) |=> desc_o.lost && !desc_o.slot_valid)
  else $error("descriptor of a lost block 0x%0h not marked lost", $past(desc_i.block));
`endif

endmodule

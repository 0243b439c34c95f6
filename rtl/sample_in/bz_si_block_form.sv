// Block former. Entries leaving the blanker get their internal index from
// the 64-bit sample counter, samples go out as beats and every completed
// block or run of erased blocks gets a descriptor in the same cycle as its
// last beat. Epoch starts are placed in the block state and, when they are
// sync epochs that find the block armed, apply a time sync. Its offset is
// computed over two 32-bit halves behind a stage that only holds the
// operands, and the time base then switches at once.
module bz_si_block_form
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input bz_index_t sync_value_i,
    input logic      sync_arm_i,
    input logic      sync_disarm_i,
    input logic      far_clear_i,

    input logic           valid_i,
    input bz_fifo_entry_t entry_i,
    input logic           after_reset_i,
    input logic           next_marked_i,

    output logic         beat_valid_o,
    output bz_beat_t     beat_o,
    output logic         desc_valid_o,
    output bz_blk_desc_t desc_o,

    output bz_index_t     sample_count_o,
    output bz_time_base_t time_base_o,
    output bz_counter_t   dropped_samples_o,
    output bz_counter_t   gap_events_o,
    output bz_counter_t   epoch_count_o,
    output logic          sync_armed_o,
    output logic          time_lost_o,

    output logic overflow_o,
    output logic time_lost_event_o,
    output logic sync_done_o,
    output logic sync_unarmed_o,
    output logic epoch_lost_o,
    output logic sample_reset_o
);

  localparam int unsigned HalfBits = IndexBits / 2;
  localparam int unsigned PartBits = HalfBits / 2;
  localparam int unsigned BlockNumberBits = IndexBits - BlockOffsetBits;
  localparam int unsigned SumBits = GapCountBits + 1;
  localparam bz_block_offset_t LastOffset = '1;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [PartBits-1:0] part_t;
  typedef logic [SumBits-1:0] sum_t;
  typedef logic [RunCountBits-1:0] run_count_t;

  typedef struct packed {
    logic             erased;
    logic             time_lost;
    logic             epoch;
    bz_block_offset_t epoch_offset;
    logic             sync;
  } block_state_t;

  // Sample counter
  half_t                               count_low_q;
  half_t                               count_high_q;
  half_t                               count_high_next_q;
  logic                                upper_ones_q;

  // Block in progress
  block_state_t                        block_q;
  block_state_t                        block_d;

  // Time sync
  logic                                armed_q;
  logic                                time_lost_q;
  logic                                offset_valid_q;
  half_t                               offset_low_q;
  half_t                               offset_high_q;
  half_t                               offset_high_next_q;
  logic             [GapCountBits-1:0] offset_position_q;
  bz_index_t                           offset_value_q;
  logic                                finish_valid_q;
  half_t                               finish_low_q;
  logic                                finish_borrow_q;
  bz_index_t                           finish_epoch_q;
  half_t                               finish_value_high_q;
  bz_time_base_t                       time_base_q;

  logic                                break_pending_q;
  bz_counter_t                         dropped_q;
  bz_counter_t                         gap_events_q;
  bz_counter_t                         epoch_count_q;

  // Entry decode. Each view of the payload reads only the fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  bz_entry_sample_t                    sample;
  bz_entry_gap_t                       gap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                is_sample;
  logic                                is_gap;
  bz_index_t                           index;
  bz_block_offset_t                    offset;
  logic                                prior_erased;
  logic                                prior_time_lost;

  // Gap geometry
  sum_t                                gap_end;
  sum_t                                gap_epoch_at;
  run_count_t                          run_count;
  logic                                has_run;
  logic                                gap_remainder;
  logic                                gap_epoch_in_run;
  logic                                gap_epoch_in_next;
  logic                                gap_epoch_last;

  // Epoch decisions
  logic                                epoch_seen;
  logic                                epoch_kept;
  logic                                epoch_dropped;
  logic                                sync_epoch;
  logic                                apply_sync;
  logic             [GapCountBits-1:0] epoch_position;

  logic                                push;
  bz_blk_desc_t                        desc;
  part_t                               increment;
  logic             [      PartBits:0] part_sum;
  part_t                               upper_sum;
  logic                                low_carry;
  logic             [      HalfBits:0] epoch_low_sum;
  logic             [    HalfBits+1:0] offset_low_diff;
  logic                                offset_borrow;
  logic             [      HalfBits:0] dropped_sum;
  logic                                gap_epoch_lost;
  logic             [   CounterBits:0] epoch_count_sum;

  assign sample = bz_entry_sample_t'(entry_i.payload);
  assign gap = bz_entry_gap_t'(entry_i.payload);
  assign is_sample = valid_i && (entry_i.kind == BZ_ENTRY_SAMPLE);
  assign is_gap = valid_i && (entry_i.kind == BZ_ENTRY_GAP);
  assign index = {count_high_q, count_low_q};
  assign offset = count_low_q[BlockOffsetBits-1:0];

  // The first entry after a sample-domain reset erases the block it lands in
  assign prior_erased = block_q.erased || after_reset_i;
  assign prior_time_lost = block_q.time_lost || after_reset_i;

  // A gap of c samples at offset o ends (o + c) / 64 blocks later. Blocks
  // passed on the way end inside the gap and make up the run.
  assign gap_end = sum_t'(offset) + sum_t'(gap.count);
  assign gap_epoch_at = sum_t'(offset) + sum_t'(gap.epoch_pos);
  assign run_count = gap_end[SumBits-1:BlockOffsetBits];
  assign has_run = run_count != '0;
  assign gap_remainder = gap_end[BlockOffsetBits-1:0] != '0;
  assign gap_epoch_in_next = gap.epoch && (gap_epoch_at[SumBits-1:BlockOffsetBits] == run_count);
  assign gap_epoch_in_run = gap.epoch && !gap_epoch_in_next;
  assign gap_epoch_last = gap.epoch_pos == (gap.count - 1'b1);

  // Epoch placement. The first epoch by index in a descriptor is kept. An
  // epoch in the block after a run is always the first there.
  always_comb begin
    epoch_seen = 1'b0;
    epoch_kept = 1'b0;
    sync_epoch = 1'b0;
    epoch_position = '0;
    if (is_sample) begin
      epoch_seen = sample.start;
      epoch_kept = sample.start && !block_q.epoch;
      sync_epoch = next_marked_i;
    end else if (is_gap) begin
      epoch_seen = gap.epoch;
      epoch_kept = gap_epoch_in_next ? (has_run || !block_q.epoch)
                                     : (gap_epoch_in_run && !block_q.epoch);
      sync_epoch = gap_epoch_last ? next_marked_i : gap.epoch_sync;
      epoch_position = gap.epoch_pos;
    end
  end

  assign epoch_dropped = epoch_seen && !epoch_kept;
  assign apply_sync = epoch_kept && sync_epoch && armed_q;

  // Descriptor and next block state
  always_comb begin
    push = 1'b0;
    desc = '0;
    desc.block = IndexBits'(index[IndexBits-1:BlockOffsetBits]);
    desc.count = run_count_t'(1);
    desc.erased = prior_erased;
    desc.time_lost = prior_time_lost;
    desc.epoch = block_q.epoch || epoch_kept;
    if (block_q.epoch) begin
      desc.epoch_offset = RunOffsetBits'(block_q.epoch_offset);
    end else if (epoch_kept) begin
      desc.epoch_offset = RunOffsetBits'(offset);
    end
    desc.sync = block_q.sync || apply_sync;

    block_d   = block_q;
    if (is_sample) begin
      block_d.erased = prior_erased;
      block_d.time_lost = prior_time_lost;
      if (epoch_kept) begin
        block_d.epoch = 1'b1;
        block_d.epoch_offset = offset;
        block_d.sync = apply_sync;
      end
      if (offset == LastOffset) begin
        push = 1'b1;
        block_d = '0;
      end
    end else if (is_gap) begin
      if (has_run) begin
        push = 1'b1;
        desc.count = run_count;
        desc.erased = 1'b1;
        desc.time_lost = prior_time_lost || gap.saturated;
        desc.epoch = block_q.epoch || gap_epoch_in_run;
        if (!block_q.epoch) begin
          desc.epoch_offset = gap_epoch_in_run ? RunOffsetBits'(gap_epoch_at) : '0;
        end
        desc.sync = block_q.sync || (apply_sync && gap_epoch_in_run);
        block_d = '0;
        block_d.erased = gap_remainder;
        block_d.time_lost = gap_remainder && gap.saturated;
      end else begin
        block_d.erased = 1'b1;
        block_d.time_lost = prior_time_lost || gap.saturated;
      end
      if (epoch_kept && gap_epoch_in_next) begin
        block_d.epoch = 1'b1;
        block_d.epoch_offset = gap_epoch_at[BlockOffsetBits-1:0];
        block_d.sync = apply_sync;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
    end else begin
      block_q <= block_d;
    end
  end

  // Sample counter. The high half takes a precomputed increment, so the
  // whole 64-bit value changes in one cycle. Two carries out of the low half
  // are at least 2^32 - 2^16 samples apart, which leaves the increment a
  // cycle to catch up.
  //
  // The increment fits in 16 bits, so the low half is added as two 16-bit
  // parts, and its carry out is the lower part's carry gated by a registered
  // flag that says the upper part is all ones. This keeps a 32-bit add off
  // the high half's enable, which missed timing in the whole block.
  assign increment = is_gap ? part_t'(gap.count) : part_t'(is_sample);
  assign part_sum  = {1'b0, count_low_q[PartBits-1:0]} + {1'b0, increment};
  assign upper_sum = count_low_q[HalfBits-1:PartBits] + part_t'(part_sum[PartBits]);
  assign low_carry = part_sum[PartBits] && upper_ones_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_low_q <= '0;
      count_high_q <= '0;
      count_high_next_q <= half_t'(1);
      upper_ones_q <= 1'b0;
    end else begin
      count_low_q <= {upper_sum, part_sum[PartBits-1:0]};
      if (low_carry) begin
        count_high_q <= count_high_next_q;
      end
      count_high_next_q <= count_high_q + 1'b1;
      upper_ones_q <= part_sum[PartBits] ? (count_low_q[HalfBits-1:PartBits] == part_t'('1) - 1'b1)
                                         : (count_low_q[HalfBits-1:PartBits] == part_t'('1));
    end
  end

  // Break flag. A core reset, a sample-domain reset or a gap marks the next
  // sample beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      break_pending_q <= 1'b1;
    end else if (is_sample) begin
      break_pending_q <= 1'b0;
    end else if (is_gap) begin
      break_pending_q <= 1'b1;
    end
  end

  // Beat and descriptor outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_o <= 1'b0;
      beat_o <= '0;
      desc_valid_o <= 1'b0;
      desc_o <= '0;
    end else begin
      beat_valid_o <= is_sample;
      if (is_sample) begin
        beat_o.index <= index;
        beat_o.iq <= sample.iq;
        beat_o.after_break <= break_pending_q || after_reset_i;
      end
      desc_valid_o <= push;
      if (push) begin
        desc_o <= desc;
      end
    end
  end

  // Arm state and time lost flag. An arm in the cycle a sync is applied
  // stays armed for the next sync epoch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      time_lost_q <= 1'b0;
    end else begin
      if (sync_disarm_i) begin
        armed_q <= 1'b0;
      end else if (sync_arm_i) begin
        armed_q <= 1'b1;
      end else if (apply_sync) begin
        armed_q <= 1'b0;
      end

      if (far_clear_i || (is_gap && gap.saturated)) begin
        time_lost_q <= 1'b1;
      end else if (apply_sync) begin
        time_lost_q <= 1'b0;
      end
    end
  end

  // Offset = SYNC_VALUE - e with e = index + position. The first stage only
  // holds the operands and loads in every cycle, so the sync decision drives
  // no enable there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_valid_q <= 1'b0;
    end else begin
      offset_valid_q <= apply_sync;
    end
  end

  always_ff @(posedge clk_i) begin
    offset_low_q <= count_low_q;
    offset_high_q <= count_high_q;
    offset_high_next_q <= count_high_next_q;
    offset_position_q <= epoch_position;
    offset_value_q <= sync_value_i;
  end

  // Low half of e, and the low difference taken from the operands beside it.
  // The difference spans -2^33 to 2^32, and its bits above the half are minus
  // the carry of e and the borrow together.
  assign epoch_low_sum = {1'b0, offset_low_q} + (HalfBits + 1)'(offset_position_q);
  assign offset_low_diff = {2'b00, offset_value_q[HalfBits-1:0]} - {2'b00, offset_low_q}
                         - (HalfBits + 2)'(offset_position_q);
  assign offset_borrow = offset_low_diff[HalfBits+1]
                         && (offset_low_diff[HalfBits] != epoch_low_sum[HalfBits]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_valid_q <= 1'b0;
      finish_low_q <= '0;
      finish_borrow_q <= 1'b0;
      finish_epoch_q <= '0;
      finish_value_high_q <= '0;
    end else begin
      finish_valid_q <= offset_valid_q;
      if (offset_valid_q) begin
        finish_low_q <= offset_low_diff[HalfBits-1:0];
        finish_borrow_q <= offset_borrow;
        finish_epoch_q <= {
          epoch_low_sum[HalfBits] ? offset_high_next_q : offset_high_q, epoch_low_sum[HalfBits-1:0]
        };
        finish_value_high_q <= offset_value_q[IndexBits-1:HalfBits];
      end
    end
  end

  // High half, then all three time base fields switch together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_base_q <= '0;
      sync_done_o <= 1'b0;
    end else begin
      sync_done_o <= finish_valid_q;
      if (finish_valid_q) begin
        time_base_q.prev_offset <= time_base_q.offset;
        time_base_q.offset <= {
          finish_value_high_q - finish_epoch_q[IndexBits-1:HalfBits] - half_t'(finish_borrow_q),
          finish_low_q
        };
        time_base_q.switch_index <= finish_epoch_q;
      end
    end
  end

  // Status counters
  assign dropped_sum = {1'b0, dropped_q} + (HalfBits + 1)'(gap.count);

  // Several starts discarded in one gap run arrive as one flag and count once
  assign gap_epoch_lost = is_gap && gap.epoch_lost;
  assign epoch_count_sum = {1'b0, epoch_count_q} + (CounterBits + 1)'(epoch_seen)
                         + (CounterBits + 1)'(gap_epoch_lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
      gap_events_q <= '0;
      epoch_count_q <= '0;
    end else begin
      if (is_gap) begin
        dropped_q <= dropped_sum[HalfBits] ? '1 : dropped_sum[HalfBits-1:0];
        if (gap_events_q != '1) begin
          gap_events_q <= gap_events_q + 1'b1;
        end
      end
      if (epoch_count_sum[CounterBits]) begin
        epoch_count_q <= '1;
      end else begin
        epoch_count_q <= epoch_count_sum[CounterBits-1:0];
      end
    end
  end

  // Events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_o <= 1'b0;
      time_lost_event_o <= 1'b0;
      sync_unarmed_o <= 1'b0;
      epoch_lost_o <= 1'b0;
      sample_reset_o <= 1'b0;
    end else begin
      overflow_o <= is_gap;
      time_lost_event_o <= far_clear_i || (is_gap && gap.saturated);
      sync_unarmed_o <= epoch_kept && sync_epoch && !armed_q;
      epoch_lost_o <= epoch_dropped || gap_epoch_lost;
      sample_reset_o <= far_clear_i;
    end
  end

  assign sample_count_o = index;
  assign time_base_o = time_base_q;
  assign dropped_samples_o = dropped_q;
  assign gap_events_o = gap_events_q;
  assign epoch_count_o = epoch_count_q;
  assign sync_armed_o = armed_q;
  assign time_lost_o = time_lost_q;

`ifndef SYNTHESIS
  if (GapCountBits > PartBits) begin : gen_part_check
    $error("gap counts must fit in the lower part of the low half");
  end

  a_high_increment_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    low_carry |-> (count_high_next_q == count_high_q + 1'b1))
  else $error("sample counter carry while the high increment is stale");

  a_upper_ones_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    upper_ones_q == (count_low_q[HalfBits-1:PartBits] == part_t'('1)))
  else $error("all-ones flag disagrees with the upper part of the low half");

  a_epoch_increment_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offset_valid_q && epoch_low_sum[HalfBits] |-> (offset_high_next_q == offset_high_q + 1'b1))
  else $error("epoch carry while the high increment is stale");

  a_gap_count_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    is_gap |-> (gap.count != '0) && (gap.epoch_pos < gap.count || !gap.epoch))
  else $error("gap entry with count %0d and epoch position %0d", gap.count, gap.epoch_pos);

  // Two syncs at least 65,536 samples apart never meet in the offset pipeline
  a_sync_pipeline_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apply_sync |-> !offset_valid_q && !finish_valid_q);

  a_descriptor_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o |-> (desc_o.count != '0) && (desc_o.erased || (desc_o.count == run_count_t'(1))))
  else $error("descriptor of block 0x%0h with count %0d", desc_o.block, desc_o.count);

  a_descriptor_epoch_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (desc_valid_o && desc_o.epoch)
    |-> (desc_o.epoch_offset < (RunOffsetBits'(desc_o.count) << BlockOffsetBits)))
  else $error("descriptor epoch offset %0d outside %0d blocks", desc_o.epoch_offset, desc_o.count);

  a_sync_needs_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o && desc_o.sync |-> desc_o.epoch);

  a_block_number_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_valid_o |-> (desc_o.block[IndexBits-1:BlockNumberBits] == '0));
`endif

endmodule

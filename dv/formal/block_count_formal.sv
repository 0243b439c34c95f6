// Sample counter of the block former against a plain 64-bit count
module block_count_formal
  import bz_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input bz_index_t      sync_value_i,
    input logic           sync_arm_i,
    input logic           sync_disarm_i,
    input logic           far_clear_i,
    input logic           valid_i,
    input bz_fifo_entry_t entry_i,
    input logic           after_reset_i,
    input logic           next_marked_i
);

  localparam int unsigned HalfBits = IndexBits / 2;
  localparam int unsigned PartBits = HalfBits / 2;

  // The outputs are not checked here.
  // verilator lint_off UNUSEDSIGNAL
  logic          beat_valid;
  bz_beat_t      beat;
  logic          desc_valid;
  bz_blk_desc_t  desc;
  bz_index_t     sample_count;
  bz_time_base_t time_base;
  bz_counter_t   dropped_samples;
  bz_counter_t   gap_events;
  bz_counter_t   epoch_count;
  logic          sync_armed;
  logic          time_lost;
  logic          overflow;
  logic          time_lost_event;
  logic          sync_done;
  logic          sync_unarmed;
  logic          epoch_lost;
  logic          sample_reset;
  // verilator lint_on UNUSEDSIGNAL

  bz_si_block_form u_former (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sync_value_i     (sync_value_i),
      .sync_arm_i       (sync_arm_i),
      .sync_disarm_i    (sync_disarm_i),
      .far_clear_i      (far_clear_i),
      .valid_i          (valid_i),
      .entry_i          (entry_i),
      .after_reset_i    (after_reset_i),
      .next_marked_i    (next_marked_i),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .sample_count_o   (sample_count),
      .time_base_o      (time_base),
      .dropped_samples_o(dropped_samples),
      .gap_events_o     (gap_events),
      .epoch_count_o    (epoch_count),
      .sync_armed_o     (sync_armed),
      .time_lost_o      (time_lost),
      .overflow_o       (overflow),
      .time_lost_event_o(time_lost_event),
      .sync_done_o      (sync_done),
      .sync_unarmed_o   (sync_unarmed),
      .epoch_lost_o     (epoch_lost),
      .sample_reset_o   (sample_reset)
  );

  // Reference count
  bz_entry_gap_t         gap;
  logic [GapCountBits:0] step;
  logic [  HalfBits:0]   low_sum;
  bz_index_t             count_q;
  logic                  carried_q;
  logic                  initial_q = 1'b1;

  assign gap = bz_entry_gap_t'(entry_i.payload);
  assign step = !valid_i ? '0
              : (entry_i.kind == BZ_ENTRY_GAP) ? {1'b0, gap.count} : (GapCountBits + 1)'(1);
  assign low_sum = {1'b0, count_q[HalfBits-1:0]} + (HalfBits + 1)'(step);

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
    if (!rst_ni) begin
      count_q   <= '0;
      carried_q <= 1'b0;
    end else begin
      count_q   <= count_q + IndexBits'(step);
      carried_q <= low_sum[HalfBits];
    end
  end

  // Start and inputs
  // The first cycle is either a reset or any count the unit can hold, so a
  // bounded run reaches the carries into the high half. Gaps are never
  // empty, and carries out of the low half are 2^32 - 2^16 samples apart,
  // so never in two cycles running.
  always_comb begin
    if (!initial_q) assume (rst_ni);
    if (initial_q && rst_ni) begin
      assume (count_q == sample_count);
      assume (!carried_q);
      assume (u_former.upper_ones_q == (count_q[HalfBits-1:HalfBits-PartBits] == '1));
      assume (u_former.count_high_next_q == count_q[IndexBits-1:HalfBits] + 1'b1);
    end
    if (valid_i && (entry_i.kind == BZ_ENTRY_GAP)) assume (gap.count != '0);
    if (carried_q) assume (!low_sum[HalfBits]);
  end

  // Count and invariants
  always_comb begin
    if (rst_ni) begin
      assert (sample_count == count_q);
      assert (u_former.upper_ones_q == (count_q[HalfBits-1:HalfBits-PartBits] == '1));
      if (!carried_q) assert (u_former.count_high_next_q == count_q[IndexBits-1:HalfBits] + 1'b1);
    end
  end

endmodule

// Sync epochs taken from the descriptors, matched against the record's epoch.
// A descriptor reaches us well before its round, so the internal index of
// each sync epoch waits in a short queue. While a record is open, entries
// before its epoch are thrown away (their round never made a record) and an
// entry at its epoch sets the record's SYNC flag.
module bz_meas_sync
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         desc_valid_i,
    input bz_blk_desc_t desc_i,

    input  logic      start_i,
    input  logic      check_i,
    input  bz_index_t epoch_i,
    output logic      sync_o,
    output logic      settled_o
);

  localparam int unsigned HalfBits = IndexBits / 2;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);

  typedef logic [HalfBits-1:0] half_t;

  // Internal index of the epoch, low word first
  logic                   low_valid_q;
  half_t                  low_q;
  logic                   carry_q;
  half_t                  block_high_q;
  logic      [HalfBits:0] low_sum;
  logic                   push;
  bz_index_t              sync_index;

  assign low_sum = {1'b0, desc_i.block[HalfBits-BlockOffsetBits-1:0], BlockOffsetBits'(0)}
                 + (HalfBits + 1)'(desc_i.epoch_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else begin
      low_valid_q <= desc_valid_i && desc_i.epoch && desc_i.sync;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_valid_i) begin
      low_q <= low_sum[HalfBits-1:0];
      carry_q <= low_sum[HalfBits];
      block_high_q <= desc_i.block[IndexBits-BlockOffsetBits-1:HalfBits-BlockOffsetBits];
    end
  end

  assign push = low_valid_q;
  assign sync_index = {block_high_q + half_t'(carry_q), low_q};

  // Queue
  logic                      full;
  logic                      empty;
  logic                      pop;
  bz_index_t                 head;
  logic      [CountBits-1:0] count;

  bz_fifo #(
      .T    (bz_index_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push && !full),
      .data_i (sync_index),
      .full_o (full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(empty),
      .count_o(count)
  );

  // Compare the head with the epoch, then act on it one cycle later
  logic compared_q;
  logic high_before_q;
  logic high_equal_q;
  logic low_before_q;
  logic low_equal_q;
  logic head_before;
  logic head_equal;
  logic found_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compared_q <= 1'b0;
      high_before_q <= 1'b0;
      high_equal_q <= 1'b0;
      low_before_q <= 1'b0;
      low_equal_q <= 1'b0;
    end else begin
      compared_q <= check_i && !start_i && !empty && !pop;
      high_before_q <= head[IndexBits-1:HalfBits] < epoch_i[IndexBits-1:HalfBits];
      high_equal_q <= head[IndexBits-1:HalfBits] == epoch_i[IndexBits-1:HalfBits];
      low_before_q <= head[HalfBits-1:0] < epoch_i[HalfBits-1:0];
      low_equal_q <= head[HalfBits-1:0] == epoch_i[HalfBits-1:0];
    end
  end

  assign head_before = high_before_q || (high_equal_q && low_before_q);
  assign head_equal = high_equal_q && low_equal_q;
  assign pop = compared_q && check_i && (head_before || head_equal);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= 1'b0;
    end else if (start_i) begin
      found_q <= 1'b0;
    end else if (pop && head_equal) begin
      found_q <= 1'b1;
    end
  end

  assign sync_o = found_q;
  assign settled_o = check_i && !start_i && (empty || (compared_q && !head_before && !head_equal));

  // Descriptor fields other than the epoch, and the fill level
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{count, desc_i};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  // Sync epochs are at least 65,536 samples (1,024 blocks) apart, so four
  // entries cover a backlog of more than 3,000 blocks
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (in_reset) push |-> !full)
  else $error("sync epoch lost, the queue is full");

  a_one_match :
  assert property (@(posedge clk_i) disable iff (in_reset) (pop && head_equal) |-> !found_q)
  else $error("two sync epochs at one index");
`endif

endmodule

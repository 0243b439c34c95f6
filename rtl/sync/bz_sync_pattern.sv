// Copy of every channel's pilot pattern (words 4 to 7 of the secondary
// pattern window), one 128-bit row per channel. Pattern writes that the
// integration unit takes are queued and merged into their row by a read and
// a write, and the dump read always has the read port first.
module bz_sync_pattern
  import bz_pkg::*;
  import bz_sync_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans      = Cfg.num_slices * Cfg.chans_per_slice,
    localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                     read_i,
    input  logic [ChanIndexBits-1:0] read_channel_i,
    output logic [  HistoryBits-1:0] pattern_o,

    input logic              write_valid_i,
    input bz_pattern_write_t write_i
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned WordBits = 32;
  localparam int unsigned RowWords = HistoryBits / WordBits;

  typedef logic [HistoryBits-1:0] row_t;

  typedef enum logic {
    MERGE_IDLE,
    MERGE_WRITE
  } merge_state_e;

  // Pilot words only
  logic                    queue_push;
  logic                    queue_full;
  logic                    queue_empty;
  logic                    queue_pop;
  bz_pattern_write_t       queued;
  logic              [1:0] queue_count;

  assign queue_push = write_valid_i && write_i.word[2];

  bz_fifo #(
      .T    (bz_pattern_write_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (write_i),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queued),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  // Merge
  merge_state_e                     merge_state_q;
  logic                             merge_read;
  logic                             merge_write;
  row_t                             row_rdata;
  row_t                             merged;
  logic         [ChanIndexBits-1:0] queued_channel;

  assign queued_channel = queued.channel[ChanIndexBits-1:0];
  assign merge_read = !queue_empty && !read_i && (merge_state_q == MERGE_IDLE);
  assign merge_write = merge_state_q == MERGE_WRITE;
  assign queue_pop = merge_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_state_q <= MERGE_IDLE;
    end else if (merge_read) begin
      merge_state_q <= MERGE_WRITE;
    end else if (merge_write) begin
      merge_state_q <= MERGE_IDLE;
    end
  end

  always_comb begin
    merged = row_rdata;
    for (int w = 0; w < RowWords; w++) begin
      for (int b = 0; b < WordBits / 8; b++) begin
        if ((queued.word[1:0] == 2'(w)) && queued.strobe[b]) begin
          merged[w*WordBits+b*8+:8] = queued.data[b*8+:8];
        end
      end
    end
  end

  bz_ram_1r1w #(
      .T    (row_t),
      .Depth(NumChans)
  ) u_rows (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (merge_write),
      .waddr_i(queued_channel),
      .wdata_i(merged),
      .re_i   (read_i || merge_read),
      .raddr_i(read_i ? read_channel_i : queued_channel),
      .rdata_o(row_rdata)
  );

  assign pattern_o = row_rdata;

  // Data words and the fill level
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{queue_count, queued.word[2]};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_queue_never_full :
  assert property (@(posedge clk_i) disable iff (in_reset) queue_push |-> !queue_full)
  else $error("bz_sync_pattern: pattern write lost, queue full");

  a_write_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    queue_push |-> int'(write_i.channel) < NumChans)
  else $error("bz_sync_pattern: write to channel %0d", write_i.channel);

  a_merge_has_entry :
  assert property (@(posedge clk_i) disable iff (in_reset) merge_write |-> !queue_empty);
`endif

endmodule

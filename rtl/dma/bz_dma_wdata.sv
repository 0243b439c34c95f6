// Write data of every ring in the order of their addresses.
// Each work entry is carried out in turn: a burst reads its beats from the
// dump or symbol FIFO or takes them from the measurement stream, a skip
// takes the rest of a measurement record without sending it, and a release
// frees a dump or symbol record. Beats wait in a small FIFO whose head
// drives the W channel, so no bus input reaches a bus output in the same
// cycle.
module bz_dma_wdata
  import bz_pkg::*;
  import bz_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         work_push_i,
    input  bz_dma_work_t work_i,
    output logic         work_full_o,

    output logic               rd_en_o,
    output logic         [2:0] rd_beat_o,
    input  bz_dma_beat_t       rd_data_i,
    output logic               release_o,

    output logic         symbol_rd_en_o,
    output logic         symbol_rd_beat_o,
    input  bz_dma_beat_t symbol_rd_data_i,
    output logic         symbol_release_o,

    input  logic         meas_valid_i,
    input  bz_dma_beat_t meas_beat_i,
    input  logic         meas_last_i,
    output logic         meas_ready_o,
    output logic         meas_done_o,

    output bz_axi_w_t w_o,
    output logic      w_valid_o,
    input  logic      w_ready_i
);

  localparam int unsigned WorkDepth = 16;
  localparam int unsigned StageDepth = 4;
  localparam int unsigned StageCountBits = $clog2(StageDepth + 1);
  localparam int unsigned WorkCountBits = $clog2(WorkDepth + 1);

  typedef struct packed {
    bz_dma_beat_t data;
    logic         last;
  } stage_t;

  // Work queue
  bz_dma_work_t                     work;
  logic                             work_empty;
  logic                             work_pop;
  logic         [WorkCountBits-1:0] work_count;

  bz_fifo #(
      .T    (bz_dma_work_t),
      .Depth(WorkDepth)
  ) u_work (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (work_push_i),
      .data_i (work_i),
      .full_o (work_full_o),
      .pop_i  (work_pop),
      .data_o (work),
      .empty_o(work_empty),
      .count_o(work_count)
  );

  // Beat staging
  logic                        stage_push;
  stage_t                      stage_in;
  logic                        stage_full;
  logic                        stage_empty;
  stage_t                      stage_head;
  logic   [StageCountBits-1:0] stage_count;
  logic                        stage_room;
  logic                        read_pending_q;
  logic                        read_symbol_q;
  logic                        read_last_q;

  assign stage_room = (int'(stage_count) + int'(read_pending_q)) < StageDepth;

  // Carrying out the head entry
  logic [4:0] sent_q;
  logic [2:0] dump_beat_q;
  logic       symbol_beat_q;
  logic       is_burst;
  logic       is_skip;
  logic       is_release;
  logic       dump_burst;
  logic       symbol_burst;
  logic       meas_burst;
  logic       burst_last;
  logic       dump_read;
  logic       symbol_read;
  logic       meas_take;

  assign is_burst = !work_empty && (work.kind == WORK_BURST);
  assign is_skip = !work_empty && (work.kind == WORK_SKIP);
  assign is_release = !work_empty && (work.kind == WORK_RELEASE);
  assign dump_burst = is_burst && (work.ring == RingDump);
  assign symbol_burst = is_burst && (work.ring == RingSymbol);
  assign meas_burst = is_burst && (work.ring == RingMeas);
  assign burst_last = sent_q == work.beats - 5'd1;

  assign dump_read = dump_burst && stage_room;
  assign symbol_read = symbol_burst && stage_room;
  // A measurement beat waits for a FIFO beat still coming out
  assign meas_ready_o = (meas_burst && stage_room && !read_pending_q) || is_skip;
  assign meas_take = meas_valid_i && meas_ready_o;

  assign work_pop = ((dump_read || symbol_read) && burst_last)
                  || (meas_burst && meas_take && burst_last)
                  || (is_skip && meas_take && meas_last_i) || is_release;

  assign rd_en_o = dump_read;
  assign rd_beat_o = dump_beat_q;
  assign release_o = (dump_read && burst_last && work.record_end)
                   || (is_release && (work.ring == RingDump));
  assign symbol_rd_en_o = symbol_read;
  assign symbol_rd_beat_o = symbol_beat_q;
  assign symbol_release_o = (symbol_read && burst_last && work.record_end)
                          || (is_release && (work.ring == RingSymbol));
  assign meas_done_o = meas_take && meas_last_i;

  // Each FIFO keeps its own beat count, since bursts of the two rings can
  // interleave within a record that is cut at a page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      dump_beat_q <= '0;
      symbol_beat_q <= 1'b0;
    end else begin
      if (work_pop) begin
        sent_q <= '0;
      end else if (dump_read || symbol_read || (meas_burst && meas_take)) begin
        sent_q <= sent_q + 5'd1;
      end
      if (release_o) begin
        dump_beat_q <= '0;
      end else if (dump_read) begin
        dump_beat_q <= dump_beat_q + 3'd1;
      end
      if (symbol_release_o) begin
        symbol_beat_q <= 1'b0;
      end else if (symbol_read) begin
        symbol_beat_q <= 1'b1;
      end
    end
  end

  // The FIFOs answer one cycle after their read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_symbol_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      read_pending_q <= dump_read || symbol_read;
      read_symbol_q <= symbol_read;
      read_last_q <= burst_last;
    end
  end

  always_comb begin
    stage_push = 1'b0;
    stage_in   = '{data: meas_beat_i, last: burst_last};
    if (read_pending_q) begin
      stage_push = 1'b1;
      stage_in   = '{data: read_symbol_q ? symbol_rd_data_i : rd_data_i, last: read_last_q};
    end else if (meas_burst && meas_take) begin
      stage_push = 1'b1;
    end
  end

  bz_fifo #(
      .T    (stage_t),
      .Depth(StageDepth)
  ) u_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage_push),
      .data_i (stage_in),
      .full_o (stage_full),
      .pop_i  (w_valid_o && w_ready_i),
      .data_o (stage_head),
      .empty_o(stage_empty),
      .count_o(stage_count)
  );

  assign w_valid_o = !stage_empty;
  assign w_o = '{data: stage_head.data, strb: '1, last: stage_head.last};

  // Status kept for the checks
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{work_count, stage_full};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (w_valid_o && !w_ready_i) |=> w_valid_o && $stable(
      w_o
  ))
  else $error("write data changed while waiting");

  a_stage_room :
  assert property (@(posedge clk_i) disable iff (in_reset) stage_push |-> !stage_full)
  else $error("write data staging overflow");

  a_one_source :
  assert property (@(posedge clk_i) disable iff (in_reset) !(read_pending_q && meas_take && meas_burst))
  else $error("dump and measurement beats in one cycle");

  a_work_room :
  assert property (@(posedge clk_i) disable iff (in_reset) work_push_i |-> !work_full_o)
  else $error("work queue overflow");

  a_meas_burst_in_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (meas_burst && meas_take && meas_last_i) |-> burst_last && work.record_end)
  else $error("measurement record ended inside a burst");

  a_dump_beat_in_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_read |-> int'(dump_beat_q) < DumpBeats)
  else $error("dump beat %0d read", dump_beat_q);

  a_symbol_beat_in_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (symbol_read && symbol_beat_q) |-> burst_last && work.record_end)
  else $error("symbol beat read past the end of its record");
`endif

endmodule

// Record DMA: writes dump records into ring 0, measurement records into
// ring 1 and symbol records into ring 2 through the AXI4 write manager.
// Dump and symbol records are packed and wait in FIFOs of eight; measurement
// records stream from the measurement latch. Each record is decided once,
// then cut into bursts, and a ring's write pointer moves on the last write
// response of each record.
module bz_dma
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    parameter type axi_req_t = bz_axi_req_t,
    parameter type axi_rsp_t = bz_axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          dump_valid_i,
    input bz_dump_t      dump_i,
    input logic          symbol_valid_i,
    input bz_symbol_t    symbol_i,
    input bz_time_base_t time_base_i,

    input  logic         meas_valid_i,
    input  logic [127:0] meas_beat_i,
    input  logic         meas_first_i,
    input  logic         meas_last_i,
    output logic         meas_ready_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output logic meas_written_o,
    output logic record_dropped_o,
    output logic axi_error_o
);

  localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice;

  // Registers
  logic         [NumChans-1:0] dump_chan_en;
  bz_index_t                   ring_base           [NumRings];
  bz_ring_ptr_t                ring_size           [NumRings];
  logic                        ring_enable         [NumRings];
  logic                        ring_start          [NumRings];
  logic                        ring_error          [NumRings];
  bz_ring_ptr_t                ring_rd_ptr         [NumRings];
  logic                        ring_advance        [NumRings];
  logic                        ring_fault          [NumRings];
  logic                        ring_busy           [NumRings];
  logic                        ring_drop           [NumRings];
  logic         [         1:0] ring_drops          [NumRings];
  logic                        arrival_drop;
  logic                        symbol_arrival_drop;

  logic         [         1:0] ring_drops_q        [NumRings];
  logic                        meas_written;
  logic                        axi_error;

  assign ring_drops[RingDump]   = 2'(ring_drop[RingDump]) + 2'(arrival_drop);
  assign ring_drops[RingMeas]   = 2'(ring_drop[RingMeas]);
  assign ring_drops[RingSymbol] = 2'(ring_drop[RingSymbol]) + 2'(symbol_arrival_drop);

  // Drops and events leave through flops, since they start at unit inputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int r = 0; r < NumRings; r++) begin
        ring_drops_q[r] <= '0;
      end
      meas_written_o <= 1'b0;
      record_dropped_o <= 1'b0;
      axi_error_o <= 1'b0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        ring_drops_q[r] <= ring_drops[r];
      end
      meas_written_o <= meas_written;
      record_dropped_o <= (ring_drops[RingDump] != '0) || (ring_drops[RingMeas] != '0)
                        || (ring_drops[RingSymbol] != '0);
      axi_error_o <= axi_error;
    end
  end

  bz_dma_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .dump_chan_en_o(dump_chan_en),
      .ring_base_o   (ring_base),
      .ring_size_o   (ring_size),
      .ring_enable_o (ring_enable),
      .ring_start_o  (ring_start),
      .ring_error_o  (ring_error),
      .ring_rd_ptr_o (ring_rd_ptr),
      .ring_advance_i(ring_advance),
      .ring_fault_i  (ring_fault),
      .ring_busy_i   (ring_busy),
      .ring_drops_i  (ring_drops_q)
  );

  // Dump records
  logic               rec_valid;
  logic               rec_take;
  logic               rd_en;
  logic         [2:0] rd_beat;
  bz_dma_beat_t       rd_data;
  logic               dump_release;

  bz_dma_dump #(
      .Cfg(Cfg)
  ) u_dump (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dump_valid_i(dump_valid_i),
      .dump_i      (dump_i),
      .time_base_i (time_base_i),
      .chan_en_i   (dump_chan_en),
      .ring_open_i (ring_enable[RingDump] && !ring_error[RingDump]),
      .drop_o      (arrival_drop),
      .rec_valid_o (rec_valid),
      .rec_take_i  (rec_take),
      .rd_en_i     (rd_en),
      .rd_beat_i   (rd_beat),
      .rd_data_o   (rd_data),
      .release_i   (dump_release)
  );

  // Symbol records
  logic         symbol_rec_valid;
  logic         symbol_take;
  logic         symbol_rd_en;
  logic         symbol_rd_beat;
  bz_dma_beat_t symbol_rd_data;
  logic         symbol_release;

  bz_dma_symbol u_symbol (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .symbol_valid_i(symbol_valid_i),
      .symbol_i      (symbol_i),
      .time_base_i   (time_base_i),
      .ring_open_i   (ring_enable[RingSymbol] && !ring_error[RingSymbol]),
      .drop_o        (symbol_arrival_drop),
      .rec_valid_o   (symbol_rec_valid),
      .rec_take_i    (symbol_take),
      .rd_en_i       (symbol_rd_en),
      .rd_beat_i     (symbol_rd_beat),
      .rd_data_o     (symbol_rd_data),
      .release_i     (symbol_release)
  );

  // Bursts and responses
  logic         work_push;
  bz_dma_work_t work;
  logic         work_full;
  logic         meas_done;
  bz_axi_ax_t   aw;
  logic         aw_valid;
  logic         b_ready;
  bz_axi_w_t    w;
  logic         w_valid;
  bz_axi_b_t    b;

  assign b = '{id: axi_rsp_i.b.id, resp: axi_rsp_i.b.resp};

  bz_dma_burst #(
      .Cfg(Cfg)
  ) u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_base_i   (ring_base),
      .ring_size_i   (ring_size),
      .ring_enable_i (ring_enable),
      .ring_start_i  (ring_start),
      .ring_error_i  (ring_error),
      .ring_rd_ptr_i (ring_rd_ptr),
      .ring_advance_o(ring_advance),
      .ring_fault_o  (ring_fault),
      .ring_busy_o   (ring_busy),
      .ring_drop_o   (ring_drop),
      .meas_written_o(meas_written),
      .axi_error_o   (axi_error),
      .rec_valid_i   (rec_valid),
      .rec_take_o    (rec_take),
      .symbol_valid_i(symbol_rec_valid),
      .symbol_take_o (symbol_take),
      .meas_offer_i  (meas_valid_i && meas_first_i),
      .meas_done_i   (meas_done),
      .work_push_o   (work_push),
      .work_o        (work),
      .work_full_i   (work_full),
      .aw_o          (aw),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (axi_rsp_i.aw_ready),
      .b_i           (b),
      .b_valid_i     (axi_rsp_i.b_valid),
      .b_ready_o     (b_ready)
  );

  bz_dma_wdata u_wdata (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .work_push_i     (work_push),
      .work_i          (work),
      .work_full_o     (work_full),
      .rd_en_o         (rd_en),
      .rd_beat_o       (rd_beat),
      .rd_data_i       (rd_data),
      .release_o       (dump_release),
      .symbol_rd_en_o  (symbol_rd_en),
      .symbol_rd_beat_o(symbol_rd_beat),
      .symbol_rd_data_i(symbol_rd_data),
      .symbol_release_o(symbol_release),
      .meas_valid_i    (meas_valid_i),
      .meas_beat_i     (meas_beat_i),
      .meas_last_i     (meas_last_i),
      .meas_ready_o    (meas_ready_o),
      .meas_done_o     (meas_done),
      .w_o             (w),
      .w_valid_o       (w_valid),
      .w_ready_i       (axi_rsp_i.w_ready)
  );

  // AXI4 manager, writes only
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw.id = aw.id;
    axi_req_o.aw.addr = aw.addr;
    axi_req_o.aw.len = aw.len;
    axi_req_o.aw.size = aw.size;
    axi_req_o.aw.burst = aw.burst;
    axi_req_o.aw.lock = aw.lock;
    axi_req_o.aw.cache = aw.cache;
    axi_req_o.aw.prot = aw.prot;
    axi_req_o.aw.qos = aw.qos;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w.data = w.data;
    axi_req_o.w.strb = w.strb;
    axi_req_o.w.last = w.last;
    axi_req_o.w_valid = w_valid;
    axi_req_o.b_ready = b_ready;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready = 1'b0;
  end

  // Read channels and the response ID, unused by a write-only manager
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_no_reads :
  assert property (@(posedge clk_i) disable iff (in_reset)
    !axi_req_o.ar_valid && !axi_req_o.r_ready);

  // Beats per burst, against the lengths in address order
  localparam int unsigned LenDepth = 8;

  logic [7:0] issued_len_q [LenDepth];
  logic [2:0] len_write_q;
  logic [2:0] len_read_q;
  logic [3:0] len_count_q;
  logic [7:0] beat_count_q;
  logic       aw_valid_q;
  logic       aw_issue;
  logic       w_fire;

  // The address register empties between bursts, so a rising valid is a new burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else begin
      aw_valid_q <= aw_valid;
    end
  end

  assign aw_issue = aw_valid && !aw_valid_q;
  assign w_fire   = w_valid && axi_rsp_i.w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_write_q  <= '0;
      len_read_q   <= '0;
      len_count_q  <= '0;
      beat_count_q <= '0;
    end else begin
      if (aw_issue) begin
        issued_len_q[len_write_q] <= aw.len;
        len_write_q <= len_write_q + 1'b1;
      end
      if (w_fire && w.last) begin
        len_read_q   <= len_read_q + 1'b1;
        beat_count_q <= '0;
      end else if (w_fire) begin
        beat_count_q <= beat_count_q + 1'b1;
      end
      len_count_q <= len_count_q + 4'(aw_issue) - 4'(w_fire && w.last);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (in_reset) w_fire |-> len_count_q != '0 || aw_issue)
  else $error("write data without its address");

  a_w_last_at_len :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (w_fire && (len_count_q != '0)) |-> (w.last == (beat_count_q == issued_len_q[len_read_q])))
  else
    $error(
        "burst of %0d beats has its last beat at %0d",
        issued_len_q[len_read_q] + 1,
        beat_count_q + 1
    );

  a_full_strobes :
  assert property (@(posedge clk_i) disable iff (in_reset) w_valid |-> &w.strb);

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (axi_req_o.w_valid && !axi_rsp_i.w_ready) |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));

  a_meas_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (meas_valid_i && !meas_ready_o) |=> meas_valid_i && $stable(
      meas_beat_i
  ) && $stable(
      meas_first_i
  ) && $stable(
      meas_last_i
  ))
  else $error("measurement beat withdrawn before it was taken");
`endif

endmodule

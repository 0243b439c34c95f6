// Dual-clock FIFO with Gray pointers and independent resets per side
//
// Each side resets only its own pointers. Its reset closes the far side
// through a synchronizer and asks it, in a four-phase handshake, to clear its
// own pointers on its own clock. A side transfers only when its own
// handshake is over and the far side is neither closing nor clearing, with
// two quiet cycles of margin. Pointers cross with one more synchronizer
// stage than the handshake levels, so a pointer jump at a reset always
// arrives after the close that hides it.

module bz_async_fifo #(
    parameter type         T                 = logic,
    parameter int unsigned Depth             = 16,
    parameter int unsigned ReportQuietCycles = 1024
) (
    input  logic wr_clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic wr_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic wr_push_i,
    input  T     wr_data_i,
    output logic wr_full_o,
    output logic wr_open_o,
    output logic wr_far_close_o,

    input  logic rd_clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic rd_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic rd_pop_i,
    output T     rd_data_o,
    output logic rd_empty_o,
    output logic rd_open_o,
    output logic rd_far_clear_o
);

  localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned PointerBits = AddrBits + 1;
  localparam int unsigned HandshakeStages = 2;
  localparam int unsigned PointerStages = HandshakeStages + 1;
  localparam int unsigned QuietBits = $clog2(ReportQuietCycles + 1);
  localparam logic [QuietBits-1:0] QuietLast = QuietBits'(ReportQuietCycles);

  typedef logic [PointerBits-1:0] pointer_t;

  function automatic pointer_t to_gray(pointer_t binary);
    return binary ^ (binary >> 1);
  endfunction

  function automatic pointer_t to_binary(pointer_t gray);
    pointer_t binary;
    binary[PointerBits-1] = gray[PointerBits-1];
    for (int bit_index = PointerBits - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  T                         storage_q        [Depth];

  // Write side state
  pointer_t                 wr_binary_q;
  pointer_t                 wr_gray_q;
  pointer_t                 wr_read_gray;
  logic                     wr_close;
  logic                     wr_request;
  logic                     wr_done;
  logic                     wr_ack_q;
  logic                     wr_far_close;
  logic                     wr_far_request;
  logic                     wr_far_ack;
  logic                     wr_far_idle;
  logic     [          1:0] wr_far_idle_q;
  logic                     wr_open;
  logic                     wr_full;
  logic                     wr_do_push;

  // Read side state
  pointer_t                 rd_binary_q;
  pointer_t                 rd_gray_q;
  pointer_t                 rd_write_gray;
  logic                     rd_close;
  logic                     rd_request;
  logic                     rd_done;
  logic                     rd_ack_q;
  logic                     rd_far_close;
  logic                     rd_far_request;
  logic                     rd_far_ack;
  logic                     rd_far_idle;
  logic     [          1:0] rd_far_idle_q;
  logic                     rd_open;
  logic                     rd_empty;
  logic                     rd_do_pop;
  logic                     rd_far_clear_q;
  logic                     rd_report_due_q;
  logic     [QuietBits-1:0] rd_quiet_count_q;

  // Write side
  // The two quiet cycles cover a request edge that is captured one cycle
  // after the close edge behind it.
  assign wr_far_idle = !wr_far_close && !wr_far_request && !wr_ack_q;
  assign wr_open = wr_done && wr_far_idle && (&wr_far_idle_q);
  assign wr_full = wr_gray_q == {~wr_read_gray[PointerBits-1-:2], wr_read_gray[PointerBits-3:0]};
  assign wr_do_push = wr_push_i && wr_open && !wr_full;

  assign wr_open_o = wr_open;
  assign wr_far_close_o = wr_far_close;
  assign wr_full_o = wr_full || !wr_open;

  bz_async_fifo_clear u_write_clear (
      .clk_i    (wr_clk_i),
      .rst_ni   (wr_rst_ni),
      .ack_i    (wr_far_ack),
      .close_o  (wr_close),
      .request_o(wr_request),
      .done_o   (wr_done)
  );

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_ack_q      <= 1'b0;
      wr_far_idle_q <= '0;
      wr_binary_q   <= '0;
      wr_gray_q     <= '0;
    end else begin
      wr_ack_q      <= wr_far_request;
      wr_far_idle_q <= {wr_far_idle_q[0], wr_far_idle};
      if (wr_far_request) begin
        wr_binary_q <= '0;
        wr_gray_q   <= '0;
      end else if (wr_do_push) begin
        wr_binary_q <= wr_binary_q + 1'b1;
        wr_gray_q   <= to_gray(wr_binary_q + 1'b1);
      end
    end
  end

  always_ff @(posedge wr_clk_i) begin
    if (wr_do_push) begin
      storage_q[wr_binary_q[AddrBits-1:0]] <= wr_data_i;
    end
  end

  bz_cdc_sync #(
      .Width (PointerBits),
      .Stages(PointerStages)
  ) u_read_pointer_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   (rd_gray_q),
      .q_o   (wr_read_gray)
  );

  bz_cdc_sync #(
      .Width (3),
      .Stages(HandshakeStages)
  ) u_write_handshake_sync (
      .clk_i (wr_clk_i),
      .rst_ni(wr_rst_ni),
      .d_i   ({rd_close, rd_request, rd_ack_q}),
      .q_o   ({wr_far_close, wr_far_request, wr_far_ack})
  );

  // Read side
  assign rd_far_idle = !rd_far_close && !rd_far_request && !rd_ack_q;
  assign rd_open = rd_done && rd_far_idle && (&rd_far_idle_q);
  assign rd_empty = rd_gray_q == rd_write_gray;
  assign rd_do_pop = rd_pop_i && rd_open && !rd_empty;

  assign rd_open_o = rd_open;
  assign rd_empty_o = rd_empty || !rd_open;
  assign rd_data_o = storage_q[rd_binary_q[AddrBits-1:0]];
  assign rd_far_clear_o = rd_far_clear_q;

  bz_async_fifo_clear u_read_clear (
      .clk_i    (rd_clk_i),
      .rst_ni   (rd_rst_ni),
      .ack_i    (rd_far_ack),
      .close_o  (rd_close),
      .request_o(rd_request),
      .done_o   (rd_done)
  );

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_ack_q         <= 1'b0;
      rd_far_idle_q    <= '0;
      rd_binary_q      <= '0;
      rd_gray_q        <= '0;
      rd_far_clear_q   <= 1'b0;
      rd_report_due_q  <= 1'b0;
      rd_quiet_count_q <= '0;
    end else begin
      rd_ack_q      <= rd_far_request;
      rd_far_idle_q <= {rd_far_idle_q[0], rd_far_idle};
      if (rd_far_request) begin
        rd_binary_q <= '0;
        rd_gray_q   <= '0;
      end else if (rd_do_pop) begin
        rd_binary_q <= rd_binary_q + 1'b1;
        rd_gray_q   <= to_gray(rd_binary_q + 1'b1);
      end

      // A write-side clear is reported only when something was read since our
      // own reset or the last report, or the FIFO then stayed open for
      // ReportQuietCycles. Otherwise it is merged into the last report, so a
      // repeated request is not reported twice and both sides reset together
      // look like a read-side reset.
      rd_far_clear_q <= rd_far_request && !rd_ack_q && rd_report_due_q;
      if (rd_far_clear_q) begin
        rd_report_due_q <= 1'b0;
      end else if (rd_do_pop || rd_quiet_count_q == QuietLast) begin
        rd_report_due_q <= 1'b1;
      end
      if (!rd_open || rd_far_clear_q) begin
        rd_quiet_count_q <= '0;
      end else if (rd_quiet_count_q != QuietLast) begin
        rd_quiet_count_q <= rd_quiet_count_q + 1'b1;
      end
    end
  end

  bz_cdc_sync #(
      .Width (PointerBits),
      .Stages(PointerStages)
  ) u_write_pointer_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   (wr_gray_q),
      .q_o   (rd_write_gray)
  );

  bz_cdc_sync #(
      .Width (3),
      .Stages(HandshakeStages)
  ) u_read_handshake_sync (
      .clk_i (rd_clk_i),
      .rst_ni(rd_rst_ni),
      .d_i   ({wr_close, wr_request, wr_ack_q}),
      .q_o   ({rd_far_close, rd_far_request, rd_far_ack})
  );

  if (Depth < 4 || (2 ** AddrBits) != Depth) begin : gen_depth_check
    $error("bz_async_fifo: Depth must be a power of two of at least 4");
  end

`ifndef SYNTHESIS
  pointer_t wr_fill;
  pointer_t rd_fill;
  pointer_t wr_gray_previous_q;
  pointer_t rd_gray_previous_q;
  logic     wr_cleared_q;
  logic     rd_cleared_q;

  assign wr_fill = wr_binary_q - to_binary(wr_read_gray);
  assign rd_fill = to_binary(rd_write_gray) - rd_binary_q;

  // Previous pointers reset with their own side, so a reset between two
  // edges does not count as a step.
  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_gray_previous_q <= '0;
      wr_cleared_q       <= 1'b0;
    end else begin
      wr_gray_previous_q <= wr_gray_q;
      wr_cleared_q       <= wr_far_request;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_gray_previous_q <= '0;
      rd_cleared_q       <= 1'b0;
    end else begin
      rd_gray_previous_q <= rd_gray_q;
      rd_cleared_q       <= rd_far_request;
    end
  end

  a_no_push_when_full :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_push_i |-> !wr_full_o)
  else $error("bz_async_fifo: push while full or closed");

  a_no_pop_when_empty :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_pop_i |-> !rd_empty_o)
  else $error("bz_async_fifo: pop while empty or closed");

  a_write_gray_step :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni) wr_cleared_q || $countones(
      wr_gray_q ^ wr_gray_previous_q
  ) <= 1)
  else $error("bz_async_fifo: write pointer moved more than one Gray step");

  a_read_gray_step :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni) rd_cleared_q || $countones(
      rd_gray_q ^ rd_gray_previous_q
  ) <= 1)
  else $error("bz_async_fifo: read pointer moved more than one Gray step");

  a_write_fill_in_range :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    wr_open |-> wr_fill <= PointerBits'(Depth))
  else $error("bz_async_fifo: write side sees more than Depth entries");

  a_read_fill_in_range :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    rd_open |-> rd_fill <= PointerBits'(Depth))
  else $error("bz_async_fifo: read side sees more than Depth entries");

  // Against the true pointers of the far side, read across the clocks: a
  // push never lands on an entry the reader has not taken, and a pop never
  // takes one the writer has not filled, while both sides are open
  pointer_t true_fill;

  assign true_fill = wr_binary_q - rd_binary_q;

  a_push_has_room :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    (wr_do_push && rd_open) |-> true_fill < PointerBits'(Depth))
  else $error("bz_async_fifo: push over an entry not yet read");

  a_pop_has_data :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    (rd_do_pop && wr_open) |-> true_fill != '0)
  else $error("bz_async_fifo: pop of an entry not yet written");
`endif

endmodule

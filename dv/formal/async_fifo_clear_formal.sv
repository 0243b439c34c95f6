// Clear handshake of the dual-clock FIFO at depth 4, with free clocks, free
// resets on either side and synchronizers that can take a bit one edge late
module async_fifo_clear_formal (
    input logic wr_clk_i,
    input logic wr_rst_ni,
    input logic wr_push_i,
    input logic rd_clk_i,
    input logic rd_rst_ni,
    input logic rd_pop_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PointerBits = 3;
  localparam int unsigned HandshakeStages = 2;
  localparam int unsigned ResetEdgeBits = 2;
  localparam int unsigned FarResetEdges = HandshakeStages + 1;

  typedef logic [PointerBits-1:0] count_t;

  logic wr_full;
  logic wr_open;
  logic rd_empty;
  logic rd_open;
  logic rd_far_clear;
  logic rd_data;

  bz_async_fifo #(
      .T                (logic),
      .Depth            (Depth),
      .ReportQuietCycles(4)
  ) u_fifo (
      .wr_clk_i      (wr_clk_i),
      .wr_rst_ni     (wr_rst_ni),
      .wr_push_i     (wr_push_i),
      .wr_data_i     (1'b0),
      .wr_full_o     (wr_full),
      .wr_open_o     (wr_open),
      .wr_far_close_o(),
      .rd_clk_i      (rd_clk_i),
      .rd_rst_ni     (rd_rst_ni),
      .rd_pop_i      (rd_pop_i),
      .rd_data_o     (rd_data),
      .rd_empty_o    (rd_empty),
      .rd_open_o     (rd_open),
      .rd_far_clear_o(rd_far_clear)
  );

  // Both sides start in reset
  logic initial_q = 1'b1;

  always @(posedge wr_clk_i) initial_q <= 1'b0;

  always @* begin
    if (initial_q) assume (!wr_rst_ni && !rd_rst_ni);
  end

  // The ports are used as the units around the FIFO use them
  always @* begin
    assume (!wr_push_i || !wr_full);
    assume (!rd_pop_i || !rd_empty);
  end

  // Reference occupancy
  // Pushes are counted since the write side last opened and pops since the
  // read side last opened. Whenever both sides are open, the FIFO must hold
  // exactly the difference. So both pointer sets restarted together, no
  // entry was lost, duplicated or left over from before the clear, and
  // nothing pushed while the FIFO was closed comes out.
  count_t occupancy;
  count_t pushes_q;
  count_t pops_q;

  assign occupancy = u_fifo.wr_binary_q - u_fifo.rd_binary_q;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      pushes_q <= '0;
    end else if (!wr_open) begin
      pushes_q <= '0;
    end else if (wr_push_i) begin
      pushes_q <= pushes_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      pops_q <= '0;
    end else if (!rd_open) begin
      pops_q <= '0;
    end else if (rd_pop_i) begin
      pops_q <= pops_q + 1'b1;
    end
  end

  // Far resets seen on each side, in own clock edges
  logic [ResetEdgeBits-1:0] wr_far_reset_edges_q;
  logic [ResetEdgeBits-1:0] rd_far_reset_edges_q;

  always_ff @(posedge wr_clk_i) begin
    if (rd_rst_ni) wr_far_reset_edges_q <= '0;
    else if (wr_far_reset_edges_q != '1) wr_far_reset_edges_q <= wr_far_reset_edges_q + 1'b1;
  end

  always_ff @(posedge rd_clk_i) begin
    if (wr_rst_ni) rd_far_reset_edges_q <= '0;
    else if (rd_far_reset_edges_q != '1) rd_far_reset_edges_q <= rd_far_reset_edges_q + 1'b1;
  end

  // No port transfers while its own side is in reset, and a side transfers
  // at most on the first HandshakeStages + 1 of its edges in a far reset, the
  // last one for a close level taken one edge late
  always @* begin
    if (!wr_rst_ni) assert (!wr_open);
    if (!rd_rst_ni) assert (!rd_open);
  end

  always @(posedge wr_clk_i) begin
    if (wr_rst_ni && wr_open && wr_push_i) begin
      assert (wr_far_reset_edges_q < ResetEdgeBits'(FarResetEdges));
    end
  end

  always @(posedge rd_clk_i) begin
    if (rd_rst_ni && rd_open && rd_pop_i) begin
      assert (rd_far_reset_edges_q < ResetEdgeBits'(FarResetEdges));
    end
  end

  always @* begin
    if (wr_open && rd_open) assert (occupancy == pushes_q - pops_q);
  end

endmodule

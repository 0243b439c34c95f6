// Dual-clock FIFO at depth 4 with free clocks, free pushes and pops and a
// free reset on either side
module async_fifo_formal (
    input logic       wr_clk_i,
    input logic       wr_rst_ni,
    input logic       wr_push_i,
    input logic [1:0] wr_data_i,
    input logic       rd_clk_i,
    input logic       rd_rst_ni,
    input logic       rd_pop_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PointerBits = 3;

  typedef logic [PointerBits-1:0] pointer_t;

  logic       wr_full;
  logic       wr_open;
  logic       rd_empty;
  logic       rd_open;
  logic       rd_far_clear;
  logic [1:0] rd_data;

  bz_async_fifo #(
      .T                (logic [1:0]),
      .Depth            (Depth),
      .ReportQuietCycles(4)
  ) u_fifo (
      .wr_clk_i      (wr_clk_i),
      .wr_rst_ni     (wr_rst_ni),
      .wr_push_i     (wr_push_i),
      .wr_data_i     (wr_data_i),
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

  // Pointers as the FIFO holds them
  pointer_t wr_binary;
  pointer_t rd_binary;
  pointer_t wr_gray;
  pointer_t rd_gray;
  pointer_t occupancy;
  logic     wr_do_push;
  logic     rd_do_pop;

  assign wr_binary = u_fifo.wr_binary_q;
  assign rd_binary = u_fifo.rd_binary_q;
  assign wr_gray = u_fifo.wr_gray_q;
  assign rd_gray = u_fifo.rd_gray_q;
  assign occupancy = wr_binary - rd_binary;
  assign wr_do_push = u_fifo.wr_do_push;
  assign rd_do_pop = u_fifo.rd_do_pop;

`ifdef FORMAL_FILL
  // No write into an entry the reader has not taken
  always @(posedge wr_clk_i) begin
    if (wr_rst_ni && rd_open && wr_do_push) assert (occupancy < PointerBits'(Depth));
  end

  // No read of an entry that was never written
  always @(posedge rd_clk_i) begin
    if (rd_rst_ni && wr_open && rd_do_pop) assert (occupancy != '0);
  end

`endif

`ifdef FORMAL_GRAY
  // One Gray bit per step, except where the far side clears the pointer
  pointer_t wr_gray_previous_q;
  pointer_t rd_gray_previous_q;
  logic     wr_cleared_q;
  logic     rd_cleared_q;

  always @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      wr_gray_previous_q <= '0;
      wr_cleared_q       <= 1'b0;
    end else begin
      wr_gray_previous_q <= wr_gray;
      wr_cleared_q       <= u_fifo.wr_far_request;
    end
  end

  always @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      rd_gray_previous_q <= '0;
      rd_cleared_q       <= 1'b0;
    end else begin
      rd_gray_previous_q <= rd_gray;
      rd_cleared_q       <= u_fifo.rd_far_request;
    end
  end

  always @(posedge wr_clk_i) begin
    if (wr_rst_ni && !wr_cleared_q) assert ($countones(wr_gray ^ wr_gray_previous_q) <= 1);
  end

  always @(posedge rd_clk_i) begin
    if (rd_rst_ni && !rd_cleared_q) assert ($countones(rd_gray ^ rd_gray_previous_q) <= 1);
  end
`endif

endmodule

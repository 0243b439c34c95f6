// Synchronous first-word fall-through FIFO in flops

module bz_fifo #(
    parameter  type         T         = logic,
    parameter  int unsigned Depth     = 4,
    localparam int unsigned AddrBits  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 push_i,
    input  T                     data_i,
    output logic                 full_o,
    input  logic                 pop_i,
    output T                     data_o,
    output logic                 empty_o,
    output logic [CountBits-1:0] count_o
);

  localparam logic [AddrBits-1:0] LastAddr = AddrBits'(Depth - 1);

  T                     storage_q    [Depth];
  logic [ AddrBits-1:0] write_addr_q;
  logic [ AddrBits-1:0] read_addr_q;
  logic [CountBits-1:0] count_q;
  logic                 do_push;
  logic                 do_pop;

  assign full_o  = count_q == CountBits'(Depth);
  assign empty_o = count_q == '0;
  assign count_o = count_q;
  assign data_o  = storage_q[read_addr_q];

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  // Pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      count_q      <= '0;
    end else begin
      if (do_push) begin
        write_addr_q <= (write_addr_q == LastAddr) ? '0 : write_addr_q + 1'b1;
      end
      if (do_pop) begin
        read_addr_q <= (read_addr_q == LastAddr) ? '0 : read_addr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      storage_q[write_addr_q] <= data_i;
    end
  end

  if (Depth < 1) begin : gen_depth_check
    $error("bz_fifo: Depth must be at least 1");
  end

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else $error("bz_fifo: push while full");

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o)
  else $error("bz_fifo: pop while empty");

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountBits'(Depth))
  else $error("bz_fifo: count out of range");
`endif

endmodule

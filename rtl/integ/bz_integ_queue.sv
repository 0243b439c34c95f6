// Record queue that takes one partial-sum record per slice in a cycle and
// hands out one at a time. The round-end flag is kept only on the last record
// of the batch, so the drain follows the final record of the round.
module bz_integ_queue
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg       = BZ_CFG_DEFAULT,
    parameter  int unsigned Depth     = 8,
    localparam int unsigned Slices    = Cfg.num_slices,
    localparam int unsigned AddrBits  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     push_i     [Slices],
    input bz_psum_t psum_i     [Slices],
    input logic     round_end_i[Slices],

    input  logic                     pop_i,
    output logic                     empty_o,
    output bz_psum_t                 head_o,
    output logic                     head_round_end_o,
    output logic     [CountBits-1:0] count_o
);

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [CountBits-1:0] count_t;

  // Packed, so that synthesis keeps the entries as flops and never infers a
  // memory for them
  bz_psum_t [Depth-1:0] storage_q;
  logic     [Depth-1:0] tag_q;
  addr_t                write_addr_q;
  addr_t                read_addr_q;
  count_t               count_q;

  addr_t                slot_addr    [Slices];
  logic                 slot_tag     [Slices];
  count_t               push_count;
  logic                 do_pop;

  // Write positions in slice order
  always_comb begin
    count_t pushed;
    int last_tagged;
    pushed = '0;
    last_tagged = -1;
    for (int slice = 0; slice < Slices; slice++) begin
      slot_addr[slice] = write_addr_q + addr_t'(pushed);
      pushed = pushed + count_t'(push_i[slice]);
      if (push_i[slice] && round_end_i[slice]) begin
        last_tagged = slice;
      end
    end
    push_count = pushed;
    for (int slice = 0; slice < Slices; slice++) begin
      slot_tag[slice] = (slice == last_tagged);
    end
  end

  assign do_pop = pop_i && (count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      count_q      <= '0;
    end else begin
      write_addr_q <= write_addr_q + addr_t'(push_count);
      read_addr_q  <= read_addr_q + addr_t'(do_pop);
      count_q      <= count_q + push_count - count_t'(do_pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    for (int slice = 0; slice < Slices; slice++) begin
      if (push_i[slice]) begin
        storage_q[slot_addr[slice]] <= psum_i[slice];
        tag_q[slot_addr[slice]] <= slot_tag[slice];
      end
    end
  end

  assign empty_o = count_q == '0;
  assign head_o = storage_q[read_addr_q];
  assign head_round_end_o = tag_q[read_addr_q];
  assign count_o = count_q;

  if ((1 << AddrBits) != Depth || Depth < Slices) begin : gen_depth_check
    $error("bz_integ_queue: Depth must be a power of two and at least the slice count");
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (32'(count_q) + 32'(push_count) - 32'(do_pop)) <= Depth)
  else $error("bz_integ_queue: %0d records pushed with %0d held", push_count, count_q);

  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (in_reset) pop_i |-> (count_q != '0))
  else $error("bz_integ_queue: pop while empty");
`endif

endmodule

// Context RAM of one slice, one entry per slot
module bz_ctx_store
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    localparam int unsigned Slots         = Cfg.chans_per_slice,
    localparam int unsigned SlotIndexBits = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                             rd_en_i,
    input  logic         [SlotIndexBits-1:0] rd_slot_i,
    output bz_chan_ctx_t                     rd_ctx_o,

    input logic                             wr_en_i,
    input logic         [SlotIndexBits-1:0] wr_slot_i,
    input bz_chan_ctx_t                     wr_ctx_i
);

  bz_ram_1r1w #(
      .T    (bz_chan_ctx_t),
      .Depth(Slots)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (wr_en_i),
      .waddr_i(wr_slot_i),
      .wdata_i(wr_ctx_i),
      .re_i   (rd_en_i),
      .raddr_i(rd_slot_i),
      .rdata_o(rd_ctx_o)
  );

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_no_read_during_write :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (rd_en_i && wr_en_i) |-> (rd_slot_i != wr_slot_i))
  else $error("context of slot %0d fetched while it is written back", rd_slot_i);
`endif

endmodule

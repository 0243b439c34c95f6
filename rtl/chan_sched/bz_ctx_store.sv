// Context RAM of one slice, one entry per slot. The context is kept in
// column groups of whole macros, and every group has its own copies of the
// slot and enable registers from the sequencer, so that no address register
// drives more than a few macros.
module bz_ctx_store
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    parameter  int unsigned Groups        = 1,
    localparam int unsigned Slots         = Cfg.chans_per_slice,
    localparam int unsigned SlotIndexBits = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                             rd_en_i  [Groups],
    input  logic         [SlotIndexBits-1:0] rd_slot_i[Groups],
    output bz_chan_ctx_t                     rd_ctx_o,

    input logic                             wr_en_i,
    input logic         [SlotIndexBits-1:0] wr_slot_i[Groups],
    input bz_chan_ctx_t                     wr_ctx_i
);

  localparam int unsigned ContextBits = $bits(bz_chan_ctx_t);
  localparam int unsigned MacroBits = 64;
  localparam int unsigned GroupMacros = (ContextBits + Groups * MacroBits - 1) / (Groups * MacroBits);
  localparam int unsigned GroupBits = GroupMacros * MacroBits;
  localparam int unsigned PaddedBits = Groups * GroupBits;

  typedef logic [GroupBits-1:0] group_t;

  logic [PaddedBits-1:0] wr_padded;
  logic [PaddedBits-1:0] rd_padded;

  assign wr_padded = PaddedBits'(wr_ctx_i);

  // Column groups
  for (genvar g = 0; g < Groups; g++) begin : gen_group
    bz_ram_1r1w #(
        .T    (group_t),
        .Depth(Slots)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_en_i),
        .waddr_i(wr_slot_i[g]),
        .wdata_i(wr_padded[g*GroupBits+:GroupBits]),
        .re_i   (rd_en_i[g]),
        .raddr_i(rd_slot_i[g]),
        .rdata_o(rd_padded[g*GroupBits+:GroupBits])
    );
  end

  assign rd_ctx_o = bz_chan_ctx_t'(rd_padded[ContextBits-1:0]);

  // Padding of the last group
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^rd_padded;
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_no_read_during_write :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (rd_en_i[0] && wr_en_i) |-> (rd_slot_i[0] != wr_slot_i[0]))
  else $error("context of slot %0d fetched while it is written back", rd_slot_i[0]);

  // Every group's copies must agree with the first
  for (genvar g = 1; g < Groups; g++) begin : gen_copy_check
    a_copies_agree :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (rd_en_i[g] == rd_en_i[0]) && (!rd_en_i[0] || rd_slot_i[g] == rd_slot_i[0])
      && (!wr_en_i || wr_slot_i[g] == wr_slot_i[0]))
    else $error("context store copies disagree in group %0d", g);
  end
`endif

endmodule

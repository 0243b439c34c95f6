// Code and subcarrier values of the eight code taps for one sample.
// The window starts two chips before the block's first chip, so a tap's
// position in it is the chips advanced so far plus two plus the whole chips
// of (fraction + offset). The wrap at the code length is already in the
// window. The second stage looks up the chip and the subcarrier entry and
// multiplies them, which is an XOR in the 0 = +1 encoding.
module bz_rep_taps
  import bz_pkg::*;
#(
    parameter  int unsigned AdvanceBits = 6,
    localparam int unsigned CodeTaps    = NumTaps - 1
) (
    input logic clk_i,

    // Position stage
    input logic                          valid_i,
    input logic        [            4:0] fraction_top_i,
    input logic        [AdvanceBits-1:0] advance_i,
    input bz_spacing_t                   spacing_i,

    // Lookup stage, one cycle later
    input logic [WindowChips-1:0] data_chips_i,
    input logic [WindowChips-1:0] pilot_chips_i,
    input logic [           31:0] data_subcarrier_i,
    input logic [           31:0] pilot_subcarrier_i,

    output logic [CodeTaps-1:0] taps_o
);

  localparam int unsigned PosBits = $clog2(WindowChips);

  typedef logic signed [7:0] offset_t;

  offset_t               offset     [CodeTaps];
  logic    [PosBits-1:0] position_q [CodeTaps];
  logic    [        4:0] sub_index_q[CodeTaps];

  // Tap offsets in 1/32 chip
  always_comb begin
    offset[3'(TAP_DATA_EARLY)]       = offset_t'(spacing_i.data_el);
    offset[3'(TAP_DATA_PROMPT)]      = '0;
    offset[3'(TAP_DATA_LATE)]        = -offset_t'(spacing_i.data_el);
    offset[3'(TAP_PILOT_VERY_EARLY)] = offset_t'(spacing_i.pilot_wide);
    offset[3'(TAP_PILOT_EARLY)]      = offset_t'(spacing_i.pilot_el);
    offset[3'(TAP_PILOT_PROMPT)]     = '0;
    offset[3'(TAP_PILOT_LATE)]       = -offset_t'(spacing_i.pilot_el);
    offset[3'(TAP_PILOT_VERY_LATE)]  = -offset_t'(spacing_i.pilot_wide);
  end

  for (genvar tap = 0; tap < CodeTaps; tap++) begin : gen_position
    offset_t    reach;
    logic [2:0] chip_step;

    assign reach = offset_t'({3'b000, fraction_top_i}) + offset[tap];
    assign chip_step = reach[7:5] + 3'd2;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        position_q[tap]  <= advance_i + PosBits'(chip_step);
        sub_index_q[tap] <= reach[4:0];
      end
    end
  end

  // Lookup
  always_ff @(posedge clk_i) begin
    for (int tap = 0; tap < CodeTaps; tap++) begin
      if (tap <= int'(TAP_DATA_LATE)) begin
        taps_o[tap] <= data_chips_i[position_q[tap]] ^ data_subcarrier_i[sub_index_q[tap]];
      end else begin
        taps_o[tap] <= pilot_chips_i[position_q[tap]] ^ pilot_subcarrier_i[sub_index_q[tap]];
      end
    end
  end

`ifndef SYNTHESIS
  // The checks skip the first two clock edges, where flops upstream and
  // valid_q can still hold their power-up values.
  logic       valid_q;
  // verilator lint_off PROCASSINIT
  logic [1:0] checks_on_q = 2'b00;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    valid_q     <= valid_i;
    checks_on_q <= {checks_on_q[0], 1'b1};
  end

  for (genvar tap = 0; tap < CodeTaps; tap++) begin : gen_check
    a_position_in_block_reach :
    assert property (@(posedge clk_i) disable iff (!checks_on_q[1]) valid_q |-> position_q[tap] <= PosBits'(36))
    else $error("bz_rep_taps: tap %0d at window position %0d", tap, position_q[tap]);
  end

  a_spacing_range :
  assert property (@(posedge clk_i) disable iff (!checks_on_q[1])
    valid_i |-> (spacing_i.data_el <= 7'd64) && (spacing_i.pilot_el <= 7'd64)
      && (spacing_i.pilot_wide <= 7'd64))
  else $error("bz_rep_taps: tap spacing above 64");
`endif

endmodule

// C/N0 window sums of dumps longer than one code period. The first dump of a
// window sets the window shift from its own wideband power, and every dump
// adds its narrowband power, from the rescaled narrowband sums, and its
// rescaled wideband power, both saturating. A dump that does not add leaves
// the sums as they came in. Results appear OutStage cycles after the inputs.
module bz_loop_power
  import bz_pkg::*;
#(
    parameter  int unsigned OutStage  = 8,
    localparam int unsigned PowerBits = 32,
    localparam int unsigned ShiftBits = LoopNormBits
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             valid_i,
    input logic                             first_i,
    input logic                             add_i,
    input bz_period_power_t                 power_i,
    input logic             [ShiftBits-1:0] shift_i,
    input logic             [PowerBits-1:0] narrow_i,
    input logic             [PowerBits-1:0] wide_i,

    output logic [ShiftBits-1:0] shift_o,
    output logic [PowerBits-1:0] narrow_o,
    output logic [PowerBits-1:0] wide_o
);

  localparam int unsigned Stages = 8;
  localparam int unsigned WideLengthBits = $clog2(PowerWideBits + 1);
  localparam int unsigned ShiftFloorBits = 20;
  localparam int unsigned RoundBits = 18;
  localparam int unsigned HalfBits = RoundBits / 2;
  localparam int unsigned LowPartBits = HalfBits + 1 + RoundBits;
  localparam int unsigned HighPartBits = RoundBits - HalfBits + RoundBits;
  localparam int unsigned SquareBits = 2 * RoundBits - 1;
  localparam int unsigned NarrowSumBits = PowerNarrowBits + 1;
  localparam int unsigned WideSumBits = PowerWideBits + 1;
  localparam int unsigned DumpNarrowBits = SquareBits + 1;
  localparam logic [PowerBits-1:0] PowerMax = {1'b0, {(PowerBits - 1) {1'b1}}};
  localparam logic signed [RoundBits-1:0] RoundMax = {1'b0, {(RoundBits - 1) {1'b1}}};
  localparam logic signed [RoundBits-1:0] RoundMin = {1'b1, {(RoundBits - 1) {1'b0}}};

  typedef struct packed {
    logic                 first;
    logic                 add;
    logic [PowerBits-1:0] narrow;
    logic [PowerBits-1:0] wide;
  } carry_t;

  typedef struct packed {
    logic signed [LowPartBits-1:0]  low;
    logic signed [HighPartBits-1:0] high;
  } partial_t;

  carry_t                           carry_q        [1:Stages-1];
  logic             [ShiftBits-1:0] stored_shift_q;
  logic             [ShiftBits-1:0] shift_q        [2:Stages-1];
  bz_period_power_t                 power_q;

  function automatic logic [WideLengthBits-1:0] bit_length(logic [PowerWideBits-1:0] value);
    logic [WideLengthBits-1:0] length;
    length = '0;
    for (int b = 0; b < PowerWideBits; b++) begin
      if (value[b]) begin
        length = WideLengthBits'(b + 1);
      end
    end
    return length;
  endfunction

  function automatic logic signed [RoundBits-1:0] clamp_round(
      logic signed [NarrowSumBits-1:0] value);
    if (value > NarrowSumBits'(RoundMax)) begin
      return RoundMax;
    end else if (value < NarrowSumBits'(RoundMin)) begin
      return RoundMin;
    end
    return RoundBits'(value);
  endfunction

  function automatic logic [PowerBits-1:0] saturate(logic [WideSumBits-1:0] value);
    return (value > WideSumBits'(PowerMax)) ? PowerMax : PowerBits'(value);
  endfunction

  function automatic partial_t square_parts(logic signed [RoundBits-1:0] value);
    partial_t parts;
    parts.low  = $signed({1'b0, value[HalfBits-1:0]}) * value;
    parts.high = $signed(value[RoundBits-1:HalfBits]) * value;
    return parts;
  endfunction

  // The square is below 2^35, so the sum is exact modulo 2^35
  function automatic logic [SquareBits-1:0] square_sum(partial_t parts);
    return (SquareBits'(parts.high) << HalfBits) + SquareBits'(parts.low);
  endfunction

  // Stage 0: inputs
  always_ff @(posedge clk_i) begin
    carry_q[1] <= '{first: first_i, add: add_i, narrow: narrow_i, wide: wide_i};
    stored_shift_q <= shift_i;
    power_q <= power_i;
  end

  for (genvar stage = 2; stage < Stages; stage++) begin : gen_carry
    always_ff @(posedge clk_i) begin
      carry_q[stage] <= carry_q[stage-1];
    end
  end

  // Stage 1: window shift, t = (bitlength(wb) - 19) >> 1 above 20 bits
  logic [WideLengthBits-1:0] wide_length;
  logic [     ShiftBits-1:0] first_shift;

  assign wide_length = bit_length(power_q.wide);
  assign first_shift = (wide_length > WideLengthBits'(ShiftFloorBits)) ?
      ShiftBits'((wide_length - WideLengthBits'(ShiftFloorBits - 1)) >> 1) : '0;

  bz_period_power_t power_d_q;

  always_ff @(posedge clk_i) begin
    shift_q[2] <= carry_q[1].first ? first_shift : stored_shift_q;
    power_d_q  <= power_q;
  end

  for (genvar stage = 3; stage < Stages; stage++) begin : gen_shift
    always_ff @(posedge clk_i) begin
      shift_q[stage] <= shift_q[stage-1];
    end
  end

  // Stage 2: rounding bias, half a step of the shift
  logic signed [NarrowSumBits-1:0] biased_i_q;
  logic signed [NarrowSumBits-1:0] biased_q_q;
  logic        [  WideSumBits-1:0] biased_wide_q;
  logic        [    ShiftBits-1:0] shift;
  logic        [NarrowSumBits-1:0] narrow_bias;
  logic        [  WideSumBits-1:0] wide_bias;

  assign shift = shift_q[2];
  assign narrow_bias = (shift == '0) ? '0 : NarrowSumBits'(1) << (shift - 1'b1);
  assign wide_bias = (shift == '0) ? '0 : WideSumBits'(1) << {shift - 1'b1, 1'b1};

  always_ff @(posedge clk_i) begin
    biased_i_q <= NarrowSumBits'(power_d_q.narrow_i) + $signed(narrow_bias);
    biased_q_q <= NarrowSumBits'(power_d_q.narrow_q) + $signed(narrow_bias);
    biased_wide_q <= WideSumBits'(power_d_q.wide) + wide_bias;
  end

  // Stage 3: shifts, the narrowband sums clamped to one multiplier input
  logic signed [RoundBits-1:0] round_i_q;
  logic signed [RoundBits-1:0] round_q_q;
  logic        [PowerBits-1:0] dump_wide_q;

  always_ff @(posedge clk_i) begin
    round_i_q   <= clamp_round(biased_i_q >>> shift_q[3]);
    round_q_q   <= clamp_round(biased_q_q >>> shift_q[3]);
    dump_wide_q <= saturate(biased_wide_q >> {shift_q[3], 1'b0});
  end

  // Stages 4 and 5: squares
  partial_t                  part_i_q;
  partial_t                  part_q_q;
  logic     [SquareBits-1:0] square_i_q;
  logic     [SquareBits-1:0] square_q_q;
  logic     [ PowerBits-1:0] dump_wide_d_q;
  logic     [ PowerBits-1:0] dump_wide_e_q;

  always_ff @(posedge clk_i) begin
    part_i_q <= square_parts(round_i_q);
    part_q_q <= square_parts(round_q_q);
    dump_wide_d_q <= dump_wide_q;
    square_i_q <= square_sum(part_i_q);
    square_q_q <= square_sum(part_q_q);
    dump_wide_e_q <= dump_wide_d_q;
  end

  // Stage 6: the dump's narrowband power and the wideband window sum
  logic [DumpNarrowBits-1:0] dump_narrow_q;
  logic [     PowerBits-1:0] wide_sum_q;

  always_ff @(posedge clk_i) begin
    dump_narrow_q <= DumpNarrowBits'(square_i_q) + DumpNarrowBits'(square_q_q);
    wide_sum_q <= carry_q[6].add ? saturate(
        WideSumBits'(carry_q[6].wide) + WideSumBits'(dump_wide_e_q)
    ) : carry_q[6].wide;
  end

  // Stage 7: the narrowband window sum
  logic [PowerBits-1:0] narrow_sum_q;
  logic [PowerBits-1:0] wide_sum_d_q;
  logic [ShiftBits-1:0] shift_out_q;

  always_ff @(posedge clk_i) begin
    narrow_sum_q <= carry_q[7].add ? saturate(
        WideSumBits'(carry_q[7].narrow) + WideSumBits'(dump_narrow_q)
    ) : carry_q[7].narrow;
    wide_sum_d_q <= wide_sum_q;
    shift_out_q <= shift_q[7];
  end

  assign shift_o  = shift_out_q;
  assign narrow_o = narrow_sum_q;
  assign wide_o   = wide_sum_d_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  if (OutStage != Stages) begin : gen_stage_check
    $error("bz_loop_power: results after %0d cycles, not %0d", Stages, OutStage);
  end

  // Window sums come in below the saturation level, and a first dump comes
  // in with an empty window
  a_sums_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_i |-> (narrow_i <= PowerMax) && (wide_i <= PowerMax))
  else $error("bz_loop_power: window sums %0d and %0d out of range", narrow_i, wide_i);

  a_first_empty :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_i && first_i) |-> (narrow_i == '0) && (wide_i == '0))
  else $error("bz_loop_power: first dump of a window with sums %0d and %0d", narrow_i, wide_i);

`endif

endmodule

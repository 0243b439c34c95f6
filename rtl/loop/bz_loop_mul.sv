// Signed multiplier in three stages: two partial products on the halves of
// a_i, then their sum in two halves with a registered carry
module bz_loop_mul #(
    parameter  int unsigned AWidth      = 18,
    parameter  int unsigned BWidth      = 16,
    localparam int unsigned ProductBits = AWidth + BWidth
) (
    input  logic                          clk_i,
    input  logic signed [     AWidth-1:0] a_i,
    input  logic signed [     BWidth-1:0] b_i,
    output logic signed [ProductBits-1:0] product_o
);

  localparam int unsigned LowBits = AWidth / 2;
  localparam int unsigned HighBits = AWidth - LowBits;
  localparam int unsigned LowPartBits = LowBits + 1 + BWidth;
  localparam int unsigned UpperBits = ProductBits - LowBits;
  localparam int unsigned SplitBits = UpperBits / 2;

  logic signed [        LowPartBits-1:0] low_part_q;
  logic signed [          UpperBits-1:0] high_part_q;
  logic signed [          UpperBits-1:0] low_upper;
  logic        [            LowBits-1:0] low_bits_q;
  logic        [          SplitBits-1:0] sum_low_q;
  logic                                  carry_q;
  logic        [UpperBits-SplitBits-1:0] high_a_q;
  logic        [UpperBits-SplitBits-1:0] high_b_q;
  logic signed [        ProductBits-1:0] product_q;

  // Partial products
  always_ff @(posedge clk_i) begin
    low_part_q  <= $signed({1'b0, a_i[LowBits-1:0]}) * b_i;
    high_part_q <= $signed(a_i[AWidth-1:LowBits]) * b_i;
  end

  // Sum, low half
  if (UpperBits != LowPartBits) begin : gen_low_resize
    assign low_upper = UpperBits'(low_part_q >>> LowBits);
  end else begin : gen_low_same
    assign low_upper = low_part_q >>> LowBits;
  end

  always_ff @(posedge clk_i) begin
    {carry_q, sum_low_q} <= {1'b0, high_part_q[SplitBits-1:0]} + {1'b0, low_upper[SplitBits-1:0]};
    high_a_q <= high_part_q[UpperBits-1:SplitBits];
    high_b_q <= low_upper[UpperBits-1:SplitBits];
    low_bits_q <= low_part_q[LowBits-1:0];
  end

  // Sum, high half
  always_ff @(posedge clk_i) begin
    product_q <= {high_a_q + high_b_q + (UpperBits - SplitBits)'(carry_q), sum_low_q, low_bits_q};
  end

  assign product_o = product_q;

`ifndef SYNTHESIS
  if (HighBits + BWidth != UpperBits) begin : gen_width_check
    $error("bz_loop_mul: partial product widths do not add up");
  end
`endif

endmodule

// Two pipelined sums of two products each, shared by the FLL and the
// dot-product discriminator
//
// sum_a is a0 b0 + a1 b1 (or a0 b0 - a1 b1 with subtract_i) and sum_b is
// a2 b2 + a3 b3. The operands are registered first, which keeps the callers'
// operand multiplexers out of the multiplier stage. Each product is then
// split into two half-width products, joined in the next stage, and the
// pairs are added in the last.
module bz_loop_front_mac #(
    parameter  int unsigned InBits  = 16,
    localparam int unsigned OutBits = 2 * InBits + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     valid_i,
    input logic                     subtract_i,
    input logic signed [InBits-1:0] a_i       [4],
    input logic signed [InBits-1:0] b_i       [4],

    output logic                      valid_o,
    output logic signed [OutBits-1:0] sum_a_o,
    output logic signed [OutBits-1:0] sum_b_o
);

  localparam int unsigned LowBits = InBits / 2;
  localparam int unsigned HighBits = InBits - LowBits;
  localparam int unsigned ProductBits = 2 * InBits;

  logic signed [         InBits-1:0] a_q       [4];
  logic signed [         InBits-1:0] b_q       [4];
  logic signed [InBits+HighBits-1:0] high_q    [4];
  logic signed [   InBits+LowBits:0] low_q     [4];
  logic signed [    ProductBits-1:0] product_q [4];
  logic                              subtract_q[3];
  logic                              valid_q   [3];

  // Operands
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q <= a_i;
      b_q <= b_i;
      subtract_q[0] <= subtract_i;
    end
  end

  // Half products, the low half of b taken as unsigned
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      for (int unsigned k = 0; k < 4; k++) begin
        high_q[k] <= a_q[k] * $signed(b_q[k][InBits-1:LowBits]);
        low_q[k]  <= a_q[k] * $signed({1'b0, b_q[k][LowBits-1:0]});
      end
      subtract_q[1] <= subtract_q[0];
    end
  end

  // Products
  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      for (int unsigned k = 0; k < 4; k++) begin
        product_q[k] <= (ProductBits'(high_q[k]) <<< LowBits) + ProductBits'(low_q[k]);
      end
      subtract_q[2] <= subtract_q[1];
    end
  end

  // Pair sums
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      sum_a_o <= subtract_q[2] ? OutBits'(product_q[0]) - OutBits'(product_q[1]) :
          OutBits'(product_q[0]) + OutBits'(product_q[1]);
      sum_b_o <= OutBits'(product_q[2]) + OutBits'(product_q[3]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < 3; stage++) begin
        valid_q[stage] <= 1'b0;
      end
      valid_o <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
      valid_o <= valid_q[2];
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  logic signed [OutBits-1:0] direct[4];
  logic signed [OutBits-1:0] direct_a;
  logic signed [OutBits-1:0] direct_b;

  for (genvar k = 0; k < 4; k++) begin : gen_direct
    assign direct[k] = OutBits'(a_i[k]) * OutBits'(b_i[k]);
  end

  assign direct_a = subtract_i ? direct[0] - direct[1] : direct[0] + direct[1];
  assign direct_b = direct[2] + direct[3];

  a_sum_a_matches_products :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_o |-> sum_a_o == $past(
      direct_a, 4
  ))
  else $error("bz_loop_front_mac: split products disagree with the direct ones in sum_a");

  a_sum_b_matches_products :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_o |-> sum_b_o == $past(
      direct_b, 4
  ))
  else $error("bz_loop_front_mac: split products disagree with the direct ones in sum_b");
`endif

endmodule

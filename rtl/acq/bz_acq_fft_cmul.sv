// Complex multiplier with rounding, (a * b + 2^15) >>> 16 per component.
// Each real product is split on b into a signed high and an unsigned low
// 9-bit part, so the first stage holds only 18x10 multipliers. The second
// stage forms the high and low sums, the third adds them at their offset, and
// the split keeps every carry chain under 30 bits.
module bz_acq_fft_cmul
  import bz_acq_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // Qualifies the overflow checks only
    input  logic          valid_i,
    input  bz_acq_point_t a_i,
    input  bz_acq_point_t b_i,
    output bz_acq_point_t product_o
);

  localparam int unsigned LowBits = 9;
  localparam int unsigned HighBits = AcqPointBits - LowBits;
  localparam int unsigned HighProductBits = AcqPointBits + HighBits;
  localparam int unsigned LowProductBits = AcqPointBits + LowBits + 1;
  localparam int unsigned HighSumBits = HighProductBits + 1;
  localparam int unsigned LowSumBits = LowProductBits + 1;
  localparam int unsigned ResultBits = HighSumBits + 1;
  localparam int unsigned RoundShift = 16 - LowBits;

  typedef logic signed [HighProductBits-1:0] high_product_t;
  typedef logic signed [LowProductBits-1:0] low_product_t;
  typedef logic signed [HighSumBits-1:0] high_sum_t;
  typedef logic signed [LowSumBits-1:0] low_sum_t;
  typedef logic signed [ResultBits-1:0] result_t;

  logic signed [HighBits-1:0] b_re_high;
  logic signed [HighBits-1:0] b_im_high;
  logic signed [LowBits:0] b_re_low;
  logic signed [LowBits:0] b_im_low;

  high_product_t re_re_high_q, im_im_high_q, re_im_high_q, im_re_high_q;
  low_product_t re_re_low_q, im_im_low_q, re_im_low_q, im_re_low_q;
  high_sum_t real_high_q, imag_high_q;
  low_sum_t real_low_q, imag_low_q;
  result_t real_result, imag_result;
  bz_acq_point_t product_q;

  assign b_re_high = b_i.re[AcqPointBits-1:LowBits];
  assign b_im_high = b_i.im[AcqPointBits-1:LowBits];
  assign b_re_low  = $signed({1'b0, b_i.re[LowBits-1:0]});
  assign b_im_low  = $signed({1'b0, b_i.im[LowBits-1:0]});

  // Partial products
  always_ff @(posedge clk_i) begin
    re_re_high_q <= a_i.re * b_re_high;
    im_im_high_q <= a_i.im * b_im_high;
    re_im_high_q <= a_i.re * b_im_high;
    im_re_high_q <= a_i.im * b_re_high;
    re_re_low_q  <= a_i.re * b_re_low;
    im_im_low_q  <= a_i.im * b_im_low;
    re_im_low_q  <= a_i.re * b_im_low;
    im_re_low_q  <= a_i.im * b_re_low;
  end

  // High and low sums, rounding term in the low sum
  always_ff @(posedge clk_i) begin
    real_high_q <= high_sum_t'(re_re_high_q) - high_sum_t'(im_im_high_q);
    imag_high_q <= high_sum_t'(re_im_high_q) + high_sum_t'(im_re_high_q);
    real_low_q  <= low_sum_t'(re_re_low_q) - low_sum_t'(im_im_low_q) + low_sum_t'(1 << 15);
    imag_low_q  <= low_sum_t'(re_im_low_q) + low_sum_t'(im_re_low_q) + low_sum_t'(1 << 15);
  end

  // Sums at their offset
  assign real_result = (result_t'(real_high_q) + result_t'(real_low_q >>> LowBits)) >>> RoundShift;
  assign imag_result = (result_t'(imag_high_q) + result_t'(imag_low_q >>> LowBits)) >>> RoundShift;

  always_ff @(posedge clk_i) begin
    product_q.re <= real_result[AcqPointBits-1:0];
    product_q.im <= imag_result[AcqPointBits-1:0];
  end

  assign product_o = product_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  // Operands of the engine keep the product within 18 bits, and the upper
  // result bits must only repeat the sign.
  function automatic logic fits(result_t value);
    return value >= -result_t'(1 << (AcqPointBits - 1)) && value < result_t'(1 << (AcqPointBits - 1));
  endfunction

  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  a_real_fits :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_q[1] |-> fits(real_result))
  else $error("bz_acq_fft_cmul: real part %0d overflows", real_result);

  a_imag_fits :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_q[1] |-> fits(imag_result))
  else $error("bz_acq_fft_cmul: imaginary part %0d overflows", imag_result);
`endif

endmodule

// Complex multiplier with rounding, (a * b + 2^15) >>> 16 per component.
// Each real product is split on b into six 3-bit digits, the top one signed,
// so the first stage holds only 18x4 multipliers. The second stage pairs the
// digit products into the high, middle and low sums of 6-bit parts, and the
// third adds the three at their offsets in one carry chain of about 32 bits.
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

  localparam int unsigned DigitBits = 3;
  localparam int unsigned Digits = AcqPointBits / DigitBits;
  localparam int unsigned PartBits = 2 * DigitBits;
  localparam int unsigned HighBits = AcqPointBits - 2 * PartBits;
  localparam int unsigned HighProductBits = AcqPointBits + HighBits;
  localparam int unsigned PartProductBits = AcqPointBits + PartBits + 1;
  localparam int unsigned DigitProductBits = AcqPointBits + DigitBits + 1;
  localparam int unsigned HighSumBits = HighProductBits + 1;
  localparam int unsigned PartSumBits = PartProductBits + 2;
  localparam int unsigned ResultBits = HighSumBits + PartBits + 2;
  localparam int unsigned RoundShift = 16 - PartBits;

  typedef logic signed [DigitBits:0] digit_t;
  typedef logic signed [DigitProductBits-1:0] digit_product_t;
  typedef logic signed [HighSumBits-1:0] high_sum_t;
  typedef logic signed [PartSumBits-1:0] part_sum_t;
  typedef logic signed [ResultBits-1:0] result_t;

  localparam part_sum_t RoundTerm = part_sum_t'(1 << 15);

  digit_t b_re_digit[Digits];
  digit_t b_im_digit[Digits];
  digit_product_t re_re_q[Digits];
  digit_product_t im_im_q[Digits];
  digit_product_t re_im_q[Digits];
  digit_product_t im_re_q[Digits];
  high_sum_t real_high_q, imag_high_q;
  part_sum_t real_middle_q, imag_middle_q;
  part_sum_t real_low_q, imag_low_q;
  result_t real_result, imag_result;
  bz_acq_point_t product_q;

  // Digits of b, unsigned but for the top one
  for (genvar digit = 0; digit < Digits; digit++) begin : g_digit
    if (digit == Digits - 1) begin : g_signed
      assign b_re_digit[digit] = digit_t'($signed(b_i.re[digit*DigitBits+:DigitBits]));
      assign b_im_digit[digit] = digit_t'($signed(b_i.im[digit*DigitBits+:DigitBits]));
    end else begin : g_unsigned
      assign b_re_digit[digit] = $signed({1'b0, b_i.re[digit*DigitBits+:DigitBits]});
      assign b_im_digit[digit] = $signed({1'b0, b_i.im[digit*DigitBits+:DigitBits]});
    end
  end

  // Digit products
  always_ff @(posedge clk_i) begin
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      re_re_q[digit] <= a_i.re * b_re_digit[digit];
      im_im_q[digit] <= a_i.im * b_im_digit[digit];
      re_im_q[digit] <= a_i.re * b_im_digit[digit];
      im_re_q[digit] <= a_i.im * b_re_digit[digit];
    end
  end

  // Two digit products make one 6-bit part product
  function automatic part_sum_t pair(digit_product_t upper, digit_product_t lower);
    return (part_sum_t'(upper) <<< DigitBits) + part_sum_t'(lower);
  endfunction

  // High, middle and low sums, rounding term in the low sum
  always_ff @(posedge clk_i) begin
    real_high_q   <= high_sum_t'(pair(re_re_q[5], re_re_q[4]) - pair(im_im_q[5], im_im_q[4]));
    imag_high_q   <= high_sum_t'(pair(re_im_q[5], re_im_q[4]) + pair(im_re_q[5], im_re_q[4]));
    real_middle_q <= pair(re_re_q[3], re_re_q[2]) - pair(im_im_q[3], im_im_q[2]);
    imag_middle_q <= pair(re_im_q[3], re_im_q[2]) + pair(im_re_q[3], im_re_q[2]);
    real_low_q    <= pair(re_re_q[1], re_re_q[0]) - pair(im_im_q[1], im_im_q[0]) + RoundTerm;
    imag_low_q    <= pair(re_im_q[1], re_im_q[0]) + pair(im_re_q[1], im_re_q[0]) + RoundTerm;
  end

  // Sums at their offsets. The low sum's bottom bits meet no other term, so
  // they are dropped before the add.
  assign real_result = ((result_t'(real_high_q) <<< PartBits) + result_t'(real_middle_q)
                        + (result_t'(real_low_q) >>> PartBits)) >>> RoundShift;
  assign imag_result = ((result_t'(imag_high_q) <<< PartBits) + result_t'(imag_middle_q)
                        + (result_t'(imag_low_q) >>> PartBits)) >>> RoundShift;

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

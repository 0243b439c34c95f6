// Complex multiplier with rounding, (a * b + 2^15) >>> 16 per component.
// Each real product is split on b into a signed high and two unsigned 6-bit
// parts, so the first stage holds only 18x7 multipliers. The second stage
// forms the high, middle and low sums, and the third adds the three at their
// offsets in one carry chain of about 32 bits.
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

  localparam int unsigned PartBits = 6;
  localparam int unsigned HighBits = AcqPointBits - 2 * PartBits;
  localparam int unsigned HighProductBits = AcqPointBits + HighBits;
  localparam int unsigned PartProductBits = AcqPointBits + PartBits + 1;
  localparam int unsigned HighSumBits = HighProductBits + 1;
  localparam int unsigned PartSumBits = PartProductBits + 2;
  localparam int unsigned ResultBits = HighSumBits + PartBits + 2;
  localparam int unsigned RoundShift = 16 - PartBits;

  typedef logic signed [HighProductBits-1:0] high_product_t;
  typedef logic signed [PartProductBits-1:0] part_product_t;
  typedef logic signed [HighSumBits-1:0] high_sum_t;
  typedef logic signed [PartSumBits-1:0] part_sum_t;
  typedef logic signed [ResultBits-1:0] result_t;

  logic signed [HighBits-1:0] b_re_high;
  logic signed [HighBits-1:0] b_im_high;
  logic signed [  PartBits:0] b_re_middle;
  logic signed [  PartBits:0] b_im_middle;
  logic signed [  PartBits:0] b_re_low;
  logic signed [  PartBits:0] b_im_low;

  high_product_t re_re_high_q, im_im_high_q, re_im_high_q, im_re_high_q;
  part_product_t re_re_middle_q, im_im_middle_q, re_im_middle_q, im_re_middle_q;
  part_product_t re_re_low_q, im_im_low_q, re_im_low_q, im_re_low_q;
  high_sum_t real_high_q, imag_high_q;
  part_sum_t real_middle_q, imag_middle_q;
  part_sum_t real_low_q, imag_low_q;
  result_t real_result, imag_result;
  bz_acq_point_t product_q;

  assign b_re_high   = b_i.re[AcqPointBits-1:2*PartBits];
  assign b_im_high   = b_i.im[AcqPointBits-1:2*PartBits];
  assign b_re_middle = $signed({1'b0, b_i.re[2*PartBits-1:PartBits]});
  assign b_im_middle = $signed({1'b0, b_i.im[2*PartBits-1:PartBits]});
  assign b_re_low    = $signed({1'b0, b_i.re[PartBits-1:0]});
  assign b_im_low    = $signed({1'b0, b_i.im[PartBits-1:0]});

  // Partial products
  always_ff @(posedge clk_i) begin
    re_re_high_q   <= a_i.re * b_re_high;
    im_im_high_q   <= a_i.im * b_im_high;
    re_im_high_q   <= a_i.re * b_im_high;
    im_re_high_q   <= a_i.im * b_re_high;
    re_re_middle_q <= a_i.re * b_re_middle;
    im_im_middle_q <= a_i.im * b_im_middle;
    re_im_middle_q <= a_i.re * b_im_middle;
    im_re_middle_q <= a_i.im * b_re_middle;
    re_re_low_q    <= a_i.re * b_re_low;
    im_im_low_q    <= a_i.im * b_im_low;
    re_im_low_q    <= a_i.re * b_im_low;
    im_re_low_q    <= a_i.im * b_re_low;
  end

  // High, middle and low sums, rounding term in the low sum
  always_ff @(posedge clk_i) begin
    real_high_q   <= high_sum_t'(re_re_high_q) - high_sum_t'(im_im_high_q);
    imag_high_q   <= high_sum_t'(re_im_high_q) + high_sum_t'(im_re_high_q);
    real_middle_q <= part_sum_t'(re_re_middle_q) - part_sum_t'(im_im_middle_q);
    imag_middle_q <= part_sum_t'(re_im_middle_q) + part_sum_t'(im_re_middle_q);
    real_low_q    <= part_sum_t'(re_re_low_q) - part_sum_t'(im_im_low_q) + part_sum_t'(1 << 15);
    imag_low_q    <= part_sum_t'(re_im_low_q) + part_sum_t'(im_re_low_q) + part_sum_t'(1 << 15);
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

// Radix-4 butterfly with the stage scaling, (y + 2) >>> 2 per component, in
// two stages. The inverse swaps outputs 1 and 3, which turns -j into +j.
module bz_acq_fft_bfly
  import bz_acq_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // Qualifies the range checks only
    input  logic                valid_i,
    input  logic                inverse_i,
    input  bz_acq_point_t [3:0] data_i,
    output bz_acq_point_t [3:0] data_o
);

  localparam int unsigned HalfBits = AcqPointBits + 1;
  localparam int unsigned SumBits = AcqPointBits + 3;

  typedef logic signed [HalfBits-1:0] half_t;
  typedef logic signed [SumBits-1:0] sum_t;

  typedef struct packed {
    half_t re;
    half_t im;
  } half_point_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } sum_point_t;

  half_point_t even_sum_q, even_diff_q, odd_sum_q, odd_diff_q;
  logic inverse_q;
  sum_point_t [3:0] sums;
  bz_acq_point_t [3:0] data_q;

  // First level
  always_ff @(posedge clk_i) begin
    even_sum_q.re  <= half_t'(data_i[0].re) + half_t'(data_i[2].re);
    even_sum_q.im  <= half_t'(data_i[0].im) + half_t'(data_i[2].im);
    even_diff_q.re <= half_t'(data_i[0].re) - half_t'(data_i[2].re);
    even_diff_q.im <= half_t'(data_i[0].im) - half_t'(data_i[2].im);
    odd_sum_q.re   <= half_t'(data_i[1].re) + half_t'(data_i[3].re);
    odd_sum_q.im   <= half_t'(data_i[1].im) + half_t'(data_i[3].im);
    odd_diff_q.re  <= half_t'(data_i[1].re) - half_t'(data_i[3].re);
    odd_diff_q.im  <= half_t'(data_i[1].im) - half_t'(data_i[3].im);
    inverse_q      <= inverse_i;
  end

  // Second level with the rounding term
  always_comb begin
    sums[0].re = sum_t'(even_sum_q.re) + sum_t'(odd_sum_q.re) + sum_t'(2);
    sums[0].im = sum_t'(even_sum_q.im) + sum_t'(odd_sum_q.im) + sum_t'(2);
    sums[2].re = sum_t'(even_sum_q.re) - sum_t'(odd_sum_q.re) + sum_t'(2);
    sums[2].im = sum_t'(even_sum_q.im) - sum_t'(odd_sum_q.im) + sum_t'(2);
    sums[1].re = sum_t'(even_diff_q.re) + sum_t'(odd_diff_q.im) + sum_t'(2);
    sums[1].im = sum_t'(even_diff_q.im) - sum_t'(odd_diff_q.re) + sum_t'(2);
    sums[3].re = sum_t'(even_diff_q.re) - sum_t'(odd_diff_q.im) + sum_t'(2);
    sums[3].im = sum_t'(even_diff_q.im) + sum_t'(odd_diff_q.re) + sum_t'(2);
    if (inverse_q) begin
      {sums[1], sums[3]} = {sums[3], sums[1]};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned output_index = 0; output_index < 4; output_index++) begin
      data_q[output_index].re <= sums[output_index].re[AcqPointBits+1:2];
      data_q[output_index].im <= sums[output_index].im[AcqPointBits+1:2];
    end
  end

  assign data_o = data_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // The engine's input range keeps the scaled sums within 18 bits.
  function automatic logic fits(sum_t value);
    return (value >>> 2) >= -sum_t'(1 << (AcqPointBits - 1))
        && (value >>> 2) < sum_t'(1 << (AcqPointBits - 1));
  endfunction

  logic [3:0] outputs_fit;

  always_comb begin
    for (int unsigned output_index = 0; output_index < 4; output_index++) begin
      outputs_fit[output_index] = fits(sums[output_index].re) && fits(sums[output_index].im);
    end
  end

  a_scaled_fits :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_q |-> &outputs_fit)
  else $error("bz_acq_fft_bfly: scaled output overflows, fits %b", outputs_fit);
`endif

endmodule

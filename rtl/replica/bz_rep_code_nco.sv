// Code NCO, two samples per cycle.
// The 40-bit fraction is added in two 20-bit halves on consecutive stages,
// the high half taking the registered carry of the low one. Because the rate
// is below half a chip per sample, a word moves the chip by one at most, and
// stage 3 applies that step with the wrap at the code length. A word with
// first_i set starts from the initial state.
module bz_rep_code_nco
  import bz_pkg::*;
#(
    parameter int unsigned AdvanceBits = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        valid_i,
    input logic                        first_i,
    input logic [CodeFractionBits-1:0] fraction_i,
    input logic [    CodeChipBits-1:0] chip_i,
    input logic [      PeriodBits-1:0] period_i,
    input logic [    CodeChipBits-1:0] length_minus_one_i,
    // Rate of the even sample, and the sum of both rates of the word
    input logic [CodeFractionBits-1:0] rate_i,
    input logic [CodeFractionBits-1:0] step_i,

    output logic                        valid_o,
    output logic [CodeFractionBits-1:0] fraction_o     [2],
    output logic [    CodeChipBits-1:0] chip_o         [2],
    output logic [      PeriodBits-1:0] period_o       [2],
    // Chips advanced since the block's first sample, and whether the
    // period count has moved on
    output logic [     AdvanceBits-1:0] advance_o      [2],
    output logic                        next_period_o  [2],
    // State after the odd sample
    output logic [CodeFractionBits-1:0] fraction_next_o,
    output logic [    CodeChipBits-1:0] chip_next_o,
    output logic [      PeriodBits-1:0] period_next_o,
    output logic [     AdvanceBits-1:0] advance_next_o
);

  localparam int unsigned HalfBits = CodeFractionBits / 2;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [CodeChipBits-1:0] chip_t;
  typedef logic [PeriodBits-1:0] period_t;
  typedef logic [AdvanceBits-1:0] advance_t;

  // Stage 1, low half
  half_t low_q;
  half_t low_cur;
  half_t low_odd;
  half_t low_next;
  logic  low_carry_odd;
  logic  low_carry_next;

  always_comb begin
    low_cur = first_i ? fraction_i[HalfBits-1:0] : low_q;
    {low_carry_odd, low_odd} = {1'b0, low_cur} + {1'b0, rate_i[HalfBits-1:0]};
    {low_carry_next, low_next} = {1'b0, low_cur} + {1'b0, step_i[HalfBits-1:0]};
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      low_q <= low_next;
    end
  end

  logic    valid_s2_q;
  logic    first_s2_q;
  half_t   high_init_s2_q;
  chip_t   chip_init_s2_q;
  period_t period_init_s2_q;
  chip_t   last_chip_s2_q;
  half_t   rate_high_s2_q;
  half_t   step_high_s2_q;
  logic    low_carry_odd_s2_q;
  logic    low_carry_next_s2_q;
  half_t   low_s2_q            [3];

  always_ff @(posedge clk_i) begin
    first_s2_q          <= first_i;
    high_init_s2_q      <= fraction_i[CodeFractionBits-1:HalfBits];
    chip_init_s2_q      <= chip_i;
    period_init_s2_q    <= period_i;
    last_chip_s2_q      <= length_minus_one_i;
    rate_high_s2_q      <= rate_i[CodeFractionBits-1:HalfBits];
    step_high_s2_q      <= step_i[CodeFractionBits-1:HalfBits];
    low_carry_odd_s2_q  <= low_carry_odd;
    low_carry_next_s2_q <= low_carry_next;
    low_s2_q            <= '{low_cur, low_odd, low_next};
  end

  // Stage 2, high half
  half_t high_q;
  half_t high_cur;
  half_t high_odd;
  half_t high_next;
  logic  carry_odd;
  logic  carry_next;

  always_comb begin
    high_cur = first_s2_q ? high_init_s2_q : high_q;
    {carry_odd, high_odd} = {1'b0, high_cur} + {1'b0, rate_high_s2_q}
                          + (HalfBits + 1)'(low_carry_odd_s2_q);
    {carry_next, high_next} = {1'b0, high_cur} + {1'b0, step_high_s2_q}
                            + (HalfBits + 1)'(low_carry_next_s2_q);
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2_q) begin
      high_q <= high_next;
    end
  end

  logic    valid_s3_q;
  logic    first_s3_q;
  logic    carry_odd_s3_q;
  logic    carry_next_s3_q;
  half_t   high_s3_q            [3];
  half_t   low_s3_q             [3];
  chip_t   chip_init_s3_q;
  chip_t   chip_inc_init_s3_q;
  logic    chip_last_init_s3_q;
  period_t period_init_s3_q;
  period_t period_inc_init_s3_q;
  chip_t   last_chip_s3_q;

  always_ff @(posedge clk_i) begin
    first_s3_q           <= first_s2_q;
    carry_odd_s3_q       <= carry_odd;
    carry_next_s3_q      <= carry_next;
    high_s3_q            <= '{high_cur, high_odd, high_next};
    low_s3_q             <= low_s2_q;
    chip_init_s3_q       <= chip_init_s2_q;
    chip_inc_init_s3_q   <= chip_init_s2_q + 1'b1;
    chip_last_init_s3_q  <= (chip_init_s2_q == last_chip_s2_q);
    period_init_s3_q     <= period_init_s2_q;
    period_inc_init_s3_q <= period_init_s2_q + 1'b1;
    last_chip_s3_q       <= last_chip_s2_q;
  end

  // Stage 3, chip and period. The chip increment, its compare with the last
  // chip and the period increment are kept one step ahead in registers.
  chip_t    chip_q;
  chip_t    chip_inc_q;
  logic     chip_last_q;
  period_t  period_q;
  period_t  period_inc_q;
  advance_t advance_q;
  logic     wrapped_q;

  chip_t    chip_cur;
  chip_t    chip_inc_cur;
  logic     chip_last_cur;
  period_t  period_cur;
  period_t  period_inc_cur;
  advance_t advance_cur;
  logic     wrapped_cur;

  chip_t    chip_odd;
  period_t  period_odd;
  logic     wrap_odd;
  chip_t    chip_next;
  chip_t    chip_inc_next;
  logic     chip_last_next;
  period_t  period_next;
  period_t  period_inc_next;
  logic     wrap_next;

  always_comb begin
    if (first_s3_q) begin
      chip_cur       = chip_init_s3_q;
      chip_inc_cur   = chip_inc_init_s3_q;
      chip_last_cur  = chip_last_init_s3_q;
      period_cur     = period_init_s3_q;
      period_inc_cur = period_inc_init_s3_q;
      advance_cur    = '0;
      wrapped_cur    = 1'b0;
    end else begin
      chip_cur       = chip_q;
      chip_inc_cur   = chip_inc_q;
      chip_last_cur  = chip_last_q;
      period_cur     = period_q;
      period_inc_cur = period_inc_q;
      advance_cur    = advance_q;
      wrapped_cur    = wrapped_q;
    end

    wrap_odd = carry_odd_s3_q && chip_last_cur;
    chip_odd = carry_odd_s3_q ? (chip_last_cur ? '0 : chip_inc_cur) : chip_cur;
    period_odd = wrap_odd ? period_inc_cur : period_cur;

    wrap_next = carry_next_s3_q && chip_last_cur;
    chip_next = chip_cur;
    chip_inc_next = chip_inc_cur;
    chip_last_next = chip_last_cur;
    if (carry_next_s3_q) begin
      chip_next      = chip_last_cur ? '0 : chip_inc_cur;
      chip_inc_next  = chip_last_cur ? chip_t'(1) : chip_inc_cur + 1'b1;
      chip_last_next = !chip_last_cur && (chip_inc_cur == last_chip_s3_q);
    end
    period_next = wrap_next ? period_inc_cur : period_cur;
    period_inc_next = wrap_next ? period_inc_cur + 1'b1 : period_inc_cur;
  end

  always_ff @(posedge clk_i) begin
    if (valid_s3_q) begin
      chip_q       <= chip_next;
      chip_inc_q   <= chip_inc_next;
      chip_last_q  <= chip_last_next;
      period_q     <= period_next;
      period_inc_q <= period_inc_next;
      advance_q    <= advance_cur + advance_t'(carry_next_s3_q);
      wrapped_q    <= wrapped_cur || wrap_next;
    end
  end

  // Output stage
  logic valid_out_q;

  always_ff @(posedge clk_i) begin
    fraction_o      <= '{{high_s3_q[0], low_s3_q[0]}, {high_s3_q[1], low_s3_q[1]}};
    chip_o          <= '{chip_cur, chip_odd};
    period_o        <= '{period_cur, period_odd};
    advance_o       <= '{advance_cur, advance_cur + advance_t'(carry_odd_s3_q)};
    next_period_o   <= '{wrapped_cur, wrapped_cur || wrap_odd};
    fraction_next_o <= {high_s3_q[2], low_s3_q[2]};
    chip_next_o     <= chip_next;
    period_next_o   <= period_next;
    advance_next_o  <= advance_cur + advance_t'(carry_next_s3_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q  <= 1'b0;
      valid_s3_q  <= 1'b0;
      valid_out_q <= 1'b0;
    end else begin
      valid_s2_q  <= valid_i;
      valid_s3_q  <= valid_s2_q;
      valid_out_q <= valid_s3_q;
    end
  end

  assign valid_o = valid_out_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_rate_below_half_chip :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_i |-> !rate_i[CodeFractionBits-1])
  else $error("bz_rep_code_nco: code rate 0x%0h reaches half a chip per sample", rate_i);

  a_one_chip_per_word :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_s3_q && carry_odd_s3_q |-> carry_next_s3_q)
  else $error("bz_rep_code_nco: odd sample carried but the word did not");

  a_chip_in_code :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_s3_q |-> chip_cur <= last_chip_s3_q)
  else $error("bz_rep_code_nco: chip %0d beyond the code length", chip_cur);

  a_first_starts_run :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_i && !first_i |-> valid_s2_q)
  else $error("bz_rep_code_nco: word without first follows a gap");
`endif

endmodule

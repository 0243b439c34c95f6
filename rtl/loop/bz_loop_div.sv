// Pipelined restoring divider for the normalized code discriminator
//
// The result is the signed ratio n / d in units of 2^-QuotBits, saturated to
// +-(2^QuotBits - 1) when |n| >= d and zero when d is zero. The first stage
// takes the magnitude of n, then each stage doubles the remainder and
// subtracts d where it can, giving one quotient bit, and the last stage puts
// the sign back.
module bz_loop_div #(
    parameter int unsigned NumBits  = 32,
    parameter int unsigned DenBits  = 31,
    parameter int unsigned QuotBits = 15
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      valid_i,
    input logic signed [NumBits-1:0] num_i,
    input logic        [DenBits-1:0] den_i,

    output logic                     valid_o,
    output logic signed [QuotBits:0] quot_o
);

  // Below saturation the remainder stays under d, so doubling it never
  // carries out of NumBits. A saturated quotient is thrown away.
  localparam int unsigned RemBits = NumBits;
  localparam logic signed [QuotBits:0] QuotMax = (QuotBits + 1)'((2 ** QuotBits) - 1);

  logic        [ RemBits-1:0] rem_q     [QuotBits+1];
  logic        [ DenBits-1:0] den_q     [QuotBits+1];
  logic        [QuotBits-1:0] quot_q    [QuotBits+1];
  logic                       negative_q[QuotBits+1];
  logic                       den_zero_q[QuotBits+1];
  logic                       saturate_q[QuotBits+1];
  logic                       valid_q   [QuotBits+1];
  logic signed [  QuotBits:0] result;

  // Magnitude of n
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      rem_q[0] <= num_i[NumBits-1] ? $unsigned(-num_i) : $unsigned(num_i);
      den_q[0] <= den_i;
      quot_q[0] <= '0;
      negative_q[0] <= num_i[NumBits-1];
      den_zero_q[0] <= den_i == '0;
      saturate_q[0] <= 1'b0;
    end
  end

  // One quotient bit per stage
  for (genvar step = 0; step < QuotBits; step++) begin : gen_step
    logic [RemBits-1:0] doubled;
    logic [  RemBits:0] trial;

    assign doubled = {rem_q[step][RemBits-2:0], 1'b0};
    assign trial   = {1'b0, doubled} - (RemBits + 1)'(den_q[step]);

    always_ff @(posedge clk_i) begin
      if (valid_q[step]) begin
        den_q[step+1] <= den_q[step];
        negative_q[step+1] <= negative_q[step];
        den_zero_q[step+1] <= den_zero_q[step];
        if (trial[RemBits]) begin
          rem_q[step+1]  <= doubled;
          quot_q[step+1] <= {quot_q[step][QuotBits-2:0], 1'b0};
        end else begin
          rem_q[step+1]  <= RemBits'(trial);
          quot_q[step+1] <= {quot_q[step][QuotBits-2:0], 1'b1};
        end
        if (step == 0) begin
          saturate_q[step+1] <= rem_q[step] >= RemBits'(den_q[step]);
        end else begin
          saturate_q[step+1] <= saturate_q[step];
        end
      end
    end
  end

  // Sign and special cases
  always_comb begin
    if (den_zero_q[QuotBits]) begin
      result = '0;
    end else if (saturate_q[QuotBits]) begin
      result = negative_q[QuotBits] ? -QuotMax : QuotMax;
    end else if (negative_q[QuotBits]) begin
      result = -$signed({1'b0, quot_q[QuotBits]});
    end else begin
      result = $signed({1'b0, quot_q[QuotBits]});
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[QuotBits]) begin
      quot_o <= result;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned step = 0; step <= QuotBits; step++) begin
        valid_q[step] <= 1'b0;
      end
      valid_o <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
      for (int unsigned step = 0; step < QuotBits; step++) begin
        valid_q[step+1] <= valid_q[step];
      end
      valid_o <= valid_q[QuotBits];
    end
  end

  if (QuotBits < 2) begin : gen_quot_check
    $error("bz_loop_div: QuotBits must be at least 2");
  end

  if (NumBits <= DenBits) begin : gen_width_check
    $error("bz_loop_div: NumBits must exceed DenBits");
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_numerator_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_i |-> num_i != {1'b1, {(NumBits - 1) {1'b0}}})
  else $error("bz_loop_div: numerator magnitude reaches 2^%0d", NumBits - 1);

  a_remainder_below_divisor :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_q[QuotBits] && !saturate_q[QuotBits] && !den_zero_q[QuotBits]
      |-> rem_q[QuotBits] < RemBits'(den_q[QuotBits]))
  else $error("bz_loop_div: remainder not below the divisor");
`endif

endmodule

// Wrapping adder split into two halves with a registered carry, two cycles
module bz_loop_add #(
    parameter  int unsigned Width    = 64,
    localparam int unsigned LowBits  = Width / 2,
    localparam int unsigned HighBits = Width - LowBits
) (
    input  logic             clk_i,
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    output logic [Width-1:0] sum_o
);

  logic [ LowBits-1:0] low_q;
  logic                carry_q;
  logic [HighBits-1:0] a_high_q;
  logic [HighBits-1:0] b_high_q;
  logic [   Width-1:0] sum_q;

  // Low half
  always_ff @(posedge clk_i) begin
    {carry_q, low_q} <= {1'b0, a_i[LowBits-1:0]} + {1'b0, b_i[LowBits-1:0]};
    a_high_q <= a_i[Width-1:LowBits];
    b_high_q <= b_i[Width-1:LowBits];
  end

  // High half
  always_ff @(posedge clk_i) begin
    sum_q <= {a_high_q + b_high_q + HighBits'(carry_q), low_q};
  end

  assign sum_o = sum_q;

`ifndef SYNTHESIS
  if (LowBits > 32 || HighBits > 32) begin : gen_width_check
    $error("bz_loop_add: halves wider than 32 bits");
  end
`endif

endmodule

// Restoring divider, one quotient bit per cycle, for the mean and the code
// phase remainders
module bz_acq_div_seq #(
    parameter int unsigned DividendBits = 64,
    parameter int unsigned DivisorBits  = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    start_i,
    input  logic [DividendBits-1:0] dividend_i,
    input  logic [ DivisorBits-1:0] divisor_i,
    output logic                    busy_o,
    output logic                    done_o,
    output logic [DividendBits-1:0] quotient_o,
    output logic [ DivisorBits-1:0] remainder_o
);

  localparam int unsigned CountBits = $clog2(DividendBits + 1);

  logic [DivisorBits-1:0] divisor_q;
  logic [DivisorBits-1:0] remainder_q;
  logic [DividendBits-1:0] quotient_q;
  logic [CountBits-1:0] count_q;
  logic [DivisorBits:0] trial;
  logic [DivisorBits:0] difference;

  assign trial = {remainder_q, quotient_q[DividendBits-1]};
  assign difference = trial - {1'b0, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      done_o  <= 1'b0;
    end else begin
      done_o <= count_q == CountBits'(1);
      if (start_i) begin
        count_q <= CountBits'(DividendBits);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // The quotient register shifts the dividend out as the quotient comes in
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      divisor_q   <= divisor_i;
      remainder_q <= '0;
      quotient_q  <= dividend_i;
    end else if (count_q != '0) begin
      if (!difference[DivisorBits]) begin
        remainder_q <= difference[DivisorBits-1:0];
        quotient_q  <= {quotient_q[DividendBits-2:0], 1'b1};
      end else begin
        remainder_q <= trial[DivisorBits-1:0];
        quotient_q  <= {quotient_q[DividendBits-2:0], 1'b0};
      end
    end
  end

  assign busy_o = count_q != '0;
  assign quotient_o = quotient_q;
  assign remainder_o = remainder_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (in_reset) start_i |-> !busy_o)
  else $error("bz_acq_div_seq: start while busy");

  a_divisor_nonzero :
  assert property (@(posedge clk_i) disable iff (in_reset) start_i |-> divisor_i != '0)
  else $error("bz_acq_div_seq: divide by zero");
`endif

endmodule

// Shift-and-add multiplier, one multiplier bit per cycle. The multiplicand
// can be signed, the multiplier is unsigned, and the product is exact.
module bz_acq_mul_seq #(
    parameter  int unsigned ABits       = 32,
    parameter  int unsigned BBits       = 32,
    parameter  bit          Signed      = 1'b0,
    localparam int unsigned ProductBits = ABits + BBits
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic [      ABits-1:0] a_i,
    input  logic [      BBits-1:0] b_i,
    output logic                   busy_o,
    output logic                   done_o,
    output logic [ProductBits-1:0] product_o
);

  localparam int unsigned CountBits = $clog2(BBits + 1);

  logic [ABits-1:0] a_q;
  logic [ABits:0] high_q;
  logic [BBits-1:0] low_q;
  logic [CountBits-1:0] count_q;
  logic [ABits:0] addend;
  logic [ABits:0] sum;

  assign addend = low_q[0] ? {Signed && a_q[ABits-1], a_q} : '0;
  assign sum = high_q + addend;

  // The partial product stays within ABits + 1 bits, so its top bit is the
  // sign for a signed multiplicand and the carry otherwise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      done_o  <= 1'b0;
    end else begin
      done_o <= count_q == CountBits'(1);
      if (start_i) begin
        count_q <= CountBits'(BBits);
      end else if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q <= a_i;
      high_q <= '0;
      low_q <= b_i;
    end else if (count_q != '0) begin
      high_q <= {Signed && sum[ABits], sum[ABits:1]};
      low_q  <= {sum[0], low_q[BBits-1:1]};
    end
  end

  assign busy_o = count_q != '0;
  assign product_o = {high_q[ABits-1:0], low_q};

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (in_reset) start_i |-> !busy_o)
  else $error("bz_acq_mul_seq: start while busy");
`endif

endmodule

// Block normalization of a set of signed values
//
// All values share one shift s, chosen so that the largest magnitude keeps
// OutBits - 1 bits: s = max(0, bitlength(max |x|) - (OutBits - 1)). The
// first stage ORs the magnitudes together, which has the same leading one as
// their maximum, and the second finds it and shifts every value right.
module bz_loop_norm #(
    parameter int unsigned NumValues = 10,
    parameter int unsigned InBits    = 32,
    parameter int unsigned OutBits   = 15,
    parameter int unsigned ShiftBits = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     valid_i,
    input logic signed [InBits-1:0] value_i[NumValues],

    output logic                        valid_o,
    output logic signed [  OutBits-1:0] value_o[NumValues],
    output logic        [ShiftBits-1:0] shift_o
);

  localparam int unsigned KeepBits = OutBits - 1;

  logic signed [InBits-1:0] raw_q[NumValues];
  logic [InBits-1:0] mag_or;
  logic [InBits-1:0] mag_or_q;
  logic valid_q;
  logic [ShiftBits-1:0] shift;
  logic signed [InBits-1:0] shifted[NumValues];

  function automatic logic [InBits-1:0] magnitude(logic signed [InBits-1:0] value);
    return value[InBits-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // Magnitudes
  always_comb begin
    mag_or = '0;
    for (int unsigned k = 0; k < NumValues; k++) begin
      mag_or |= magnitude(value_i[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      raw_q <= value_i;
      mag_or_q <= mag_or;
    end
  end

  // Leading one
  always_comb begin
    shift = '0;
    for (int unsigned bit_index = KeepBits; bit_index < InBits; bit_index++) begin
      if (mag_or_q[bit_index]) begin
        shift = ShiftBits'(bit_index + 1 - KeepBits);
      end
    end
  end

  // Shift
  always_comb begin
    for (int unsigned k = 0; k < NumValues; k++) begin
      shifted[k] = raw_q[k] >>> shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      for (int unsigned k = 0; k < NumValues; k++) begin
        value_o[k] <= OutBits'(shifted[k]);
      end
      shift_o <= shift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= valid_i;
      valid_o <= valid_q;
    end
  end

  if (InBits - KeepBits >= 2 ** ShiftBits) begin : gen_shift_check
    $error("bz_loop_norm: ShiftBits too narrow for InBits");
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  for (genvar k = 0; k < NumValues; k++) begin : gen_range
    a_shifted_fits :
    assert property (@(posedge clk_i) disable iff (in_reset)
      valid_q |-> (shifted[k] >= -(2 ** KeepBits)) && (shifted[k] < 2 ** KeepBits))
    else $error("bz_loop_norm: value %0d does not fit after the shift", k);
  end
`endif

endmodule

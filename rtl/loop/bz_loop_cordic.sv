// Pipelined CORDIC in vectoring mode, one vector per cycle
//
// A vector with a negative x is first turned by half a cycle (both values
// negated, flip noted). Each of the Steps stages then rotates it towards the
// x axis by the arctangent of 2^-i and adds that angle to z. The outputs are
// the scaled magnitude X, the two-quadrant angle z and the four-quadrant
// angle, which adds half a cycle back when flip is set.
module bz_loop_cordic #(
    parameter int unsigned InBits    = 15,
    parameter int unsigned WorkBits  = 18,
    parameter int unsigned AngleBits = 16,
    parameter int unsigned Steps     = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     valid_i,
    input logic signed [InBits-1:0] x_i,
    input logic signed [InBits-1:0] y_i,

    output logic                        valid_o,
    output logic        [ WorkBits-1:0] mag_o,
    output logic signed [AngleBits-1:0] atan_o,
    output logic signed [AngleBits-1:0] atan2_o
);

  localparam int unsigned MaxSteps = 14;

  // Arctangent of 2^-i in units of 2^-16 cycle
  localparam int Angle[MaxSteps] = '{
      8192,
      4836,
      2555,
      1297,
      651,
      326,
      163,
      81,
      41,
      20,
      10,
      5,
      3,
      1
  };

  logic signed [ WorkBits-1:0] x_q    [Steps+1];
  logic signed [ WorkBits-1:0] y_q    [Steps+1];
  logic signed [AngleBits-1:0] z_q    [Steps+1];
  logic                        flip_q [Steps+1];
  logic                        valid_q[Steps+1];

  // Half-cycle turn
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      flip_q[0] <= x_i < 0;
      x_q[0] <= (x_i < 0) ? -WorkBits'(x_i) : WorkBits'(x_i);
      y_q[0] <= (x_i < 0) ? -WorkBits'(y_i) : WorkBits'(y_i);
      z_q[0] <= '0;
    end
  end

  // Micro-rotations
  for (genvar step = 0; step < Steps; step++) begin : gen_step
    localparam logic signed [AngleBits-1:0] StepAngle = AngleBits'(Angle[step]);

    always_ff @(posedge clk_i) begin
      if (valid_q[step]) begin
        flip_q[step+1] <= flip_q[step];
        if (y_q[step] >= 0) begin
          x_q[step+1] <= x_q[step] + (y_q[step] >>> step);
          y_q[step+1] <= y_q[step] - (x_q[step] >>> step);
          z_q[step+1] <= z_q[step] + StepAngle;
        end else begin
          x_q[step+1] <= x_q[step] - (y_q[step] >>> step);
          y_q[step+1] <= y_q[step] + (x_q[step] >>> step);
          z_q[step+1] <= z_q[step] - StepAngle;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned step = 0; step <= Steps; step++) begin
        valid_q[step] <= 1'b0;
      end
    end else begin
      valid_q[0] <= valid_i;
      for (int unsigned step = 0; step < Steps; step++) begin
        valid_q[step+1] <= valid_q[step];
      end
    end
  end

  // Half a cycle is the sign bit of the angle, so the turn back is an inversion
  assign valid_o = valid_q[Steps];
  assign mag_o   = $unsigned(x_q[Steps]);
  assign atan_o  = z_q[Steps];
  assign atan2_o = {z_q[Steps][AngleBits-1] ^ flip_q[Steps], z_q[Steps][AngleBits-2:0]};

  if (Steps > MaxSteps || Steps < 1) begin : gen_steps_check
    $error("bz_loop_cordic: Steps must be 1 to 14");
  end

  if (WorkBits < InBits + 3) begin : gen_width_check
    $error("bz_loop_cordic: WorkBits must leave three bits of growth");
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_magnitude_positive :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_o |-> !x_q[Steps][WorkBits-1])
  else $error("bz_loop_cordic: magnitude overflowed");

  a_angle_bounded :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_o |-> (z_q[Steps] <= 18181) && (z_q[Steps] >= -18181))
  else $error("bz_loop_cordic: angle beyond the sum of the step angles");
`endif

endmodule

// Reported index of an internal index through the time base, three stages
module bz_reported_index
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          valid_i,
    input bz_index_t     index_i,
    input bz_time_base_t time_base_i,

    output logic      valid_o,
    output bz_index_t reported_o
);

  localparam int unsigned HalfBits = IndexBits / 2;

  typedef logic [HalfBits-1:0] half_t;

  // Compare
  logic      compare_valid_q;
  bz_index_t index_q;
  bz_index_t offset_q;
  bz_index_t prev_offset_q;
  logic      high_above_q;
  logic      high_equal_q;
  logic      low_at_or_above_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      index_q <= index_i;
      offset_q <= time_base_i.offset;
      prev_offset_q <= time_base_i.prev_offset;
      high_above_q <= index_i[IndexBits-1:HalfBits] > time_base_i.switch_index[IndexBits-1:HalfBits];
      high_equal_q <= index_i[IndexBits-1:HalfBits] == time_base_i.switch_index[IndexBits-1:HalfBits];
      low_at_or_above_q <= index_i[HalfBits-1:0] >= time_base_i.switch_index[HalfBits-1:0];
    end
  end

  // Low word
  logic                   use_current;
  bz_index_t              offset;
  logic      [HalfBits:0] low_sum;

  logic                   low_valid_q;
  half_t                  low_q;
  logic                   carry_q;
  half_t                  index_high_q;
  half_t                  offset_high_q;

  assign use_current = high_above_q || (high_equal_q && low_at_or_above_q);
  assign offset = use_current ? offset_q : prev_offset_q;
  assign low_sum = {1'b0, index_q[HalfBits-1:0]} + {1'b0, offset[HalfBits-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else begin
      low_valid_q <= compare_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      low_q <= low_sum[HalfBits-1:0];
      carry_q <= low_sum[HalfBits];
      index_high_q <= index_q[IndexBits-1:HalfBits];
      offset_high_q <= offset[IndexBits-1:HalfBits];
    end
  end

  // High word
  logic valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (low_valid_q) begin
      reported_o <= {index_high_q + offset_high_q + half_t'(carry_q), low_q};
    end
  end

  assign valid_o = valid_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_three_stages :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_i |-> ##3 valid_o)
  else $error("reported index not out three cycles after its request");
`endif

endmodule

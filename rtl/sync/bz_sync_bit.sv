// Bit search verdict: the largest sign-change counter c1 at offset j1 (the
// lowest offset among equal counters), the largest counter c2 at any other
// offset, and whether 4 * c1 > BIT_FACTOR * c2. A knockout tree carries the
// best and the runner-up of each pair, two rounds per stage.
module bz_sync_bit
  import bz_pkg::*;
  import bz_sync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input bz_sync_counters_t                     counters_i,
    input logic              [BitFactorBits-1:0] factor_i,

    output logic [BitCounterBits-1:0] best_o,
    output logic [BitPeriodsBits-1:0] best_offset_o,
    output logic [BitCounterBits-1:0] runner_up_o,
    output logic                      pass_o
);

  localparam int unsigned Rounds = $clog2(MaxBitPeriods);
  localparam int unsigned Leaves = 2 ** Rounds;
  localparam int unsigned ProductBits = BitCounterBits + BitFactorBits;

  typedef struct packed {
    logic [BitCounterBits-1:0] best;
    logic [BitPeriodsBits-1:0] offset;
    logic [BitCounterBits-1:0] runner_up;
  } entry_t;

  // The left entry holds the lower offsets, so it wins a tie
  function automatic entry_t merge(entry_t left, entry_t right);
    entry_t merged;
    if (right.best > left.best) begin
      merged.best = right.best;
      merged.offset = right.offset;
      merged.runner_up = (left.best > right.runner_up) ? left.best : right.runner_up;
    end else begin
      merged.best = left.best;
      merged.offset = left.offset;
      merged.runner_up = (right.best > left.runner_up) ? right.best : left.runner_up;
    end
    return merged;
  endfunction

  // Leaves
  entry_t leaf[Leaves];

  always_comb begin
    for (int k = 0; k < Leaves; k++) begin
      leaf[k].best = (k < MaxBitPeriods) ? counters_i[k] : '0;
      leaf[k].offset = BitPeriodsBits'(k);
      leaf[k].runner_up = '0;
    end
  end

  // Rounds 1 and 2
  entry_t first  [Leaves/4];
  entry_t first_q[Leaves/4];

  always_comb begin
    for (int k = 0; k < Leaves / 4; k++) begin
      first[k] = merge(merge(leaf[4*k], leaf[4*k+1]), merge(leaf[4*k+2], leaf[4*k+3]));
    end
  end

  // Rounds 3 and 4
  entry_t second  [Leaves/16];
  entry_t second_q[Leaves/16];

  always_comb begin
    for (int k = 0; k < Leaves / 16; k++) begin
      second[k] = merge(merge(first_q[4*k], first_q[4*k+1]), merge(first_q[4*k+2], first_q[4*k+3]));
    end
  end

  // Round 5
  entry_t final_q;

  logic [BitFactorBits-1:0] factor_q[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Leaves / 4; k++) begin
        first_q[k] <= '0;
      end
      for (int k = 0; k < Leaves / 16; k++) begin
        second_q[k] <= '0;
      end
      final_q <= '0;
      for (int s = 0; s < 3; s++) begin
        factor_q[s] <= '0;
      end
    end else begin
      first_q <= first;
      second_q <= second;
      final_q <= merge(second_q[0], second_q[1]);
      factor_q[0] <= factor_i;
      factor_q[1] <= factor_q[0];
      factor_q[2] <= factor_q[1];
    end
  end

  // Product, then the verdict
  entry_t                   product_entry_q;
  logic   [ProductBits-1:0] product_q;
  logic                     pass_q;
  entry_t                   verdict_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_entry_q <= '0;
      product_q <= '0;
      verdict_entry_q <= '0;
      pass_q <= 1'b0;
    end else begin
      product_entry_q <= final_q;
      product_q <= ProductBits'(factor_q[2]) * ProductBits'(final_q.runner_up);
      verdict_entry_q <= product_entry_q;
      pass_q <= ProductBits'({product_entry_q.best, 2'b00}) > product_q;
    end
  end

  assign best_o = verdict_entry_q.best;
  assign best_offset_o = verdict_entry_q.offset;
  assign runner_up_o = verdict_entry_q.runner_up;
  assign pass_o = pass_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_best_not_below_runner_up :
  assert property (@(posedge clk_i) disable iff (in_reset)
    verdict_entry_q.best >= verdict_entry_q.runner_up);

  a_best_offset_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    int'(verdict_entry_q.offset) < MaxBitPeriods);

  a_pass_needs_a_change :
  assert property (@(posedge clk_i) disable iff (in_reset) pass_q |-> (verdict_entry_q.best != '0));
`endif

endmodule

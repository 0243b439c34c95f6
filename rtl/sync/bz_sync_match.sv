// Pilot pattern compare: the number of the last L signs that differ from the
// pattern, and whether that number or its complement is within tolerance.
// The pattern is reversed and shifted so that chip L-1 lines up with history
// bit 0, and the population count is a tree of small adders over four stages.
module bz_sync_match
  import bz_pkg::*;
  import bz_sync_pkg::*;
#(
    localparam int unsigned Latency = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [HistoryBits-1:0] history_i,
    input logic [HistoryBits-1:0] pattern_i,
    input logic [LengthBits-1:0] length_i,
    input logic [ToleranceBits-1:0] tolerance_i,

    output logic [ScoreBits-1:0] mismatches_o,
    output logic                 match_o,
    output logic                 match_inverted_o
);

  localparam int unsigned ShiftBits = $clog2(HistoryBits);
  localparam int unsigned GroupBits = 8;
  localparam int unsigned Groups = HistoryBits / GroupBits;
  localparam int unsigned GroupCountBits = $clog2(GroupBits + 1);
  localparam int unsigned QuarterGroups = Groups / 4;
  localparam int unsigned QuarterCountBits = GroupCountBits + 2;

  // Alignment and difference
  logic [HistoryBits-1:0] reversed;
  logic [HistoryBits-1:0] aligned;
  logic [HistoryBits-1:0] window;
  logic [  ShiftBits-1:0] shift;
  logic                   length_usable;

  always_comb begin
    for (int k = 0; k < HistoryBits; k++) begin
      reversed[k] = pattern_i[HistoryBits-1-k];
    end
  end

  assign length_usable = (length_i != '0) && (int'(length_i) <= HistoryBits);
  assign shift = ShiftBits'(HistoryBits - int'(length_i));
  assign aligned = reversed >> shift;

  always_comb begin
    for (int k = 0; k < HistoryBits; k++) begin
      window[k] = length_usable && (k < int'(length_i));
    end
  end

  logic [  HistoryBits-1:0] differ_q;
  logic [   LengthBits-1:0] length_q   [Latency-1];
  logic [ToleranceBits-1:0] tolerance_q[Latency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      differ_q <= '0;
    end else begin
      differ_q <= (history_i ^ aligned) & window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Latency - 1; s++) begin
        length_q[s] <= '0;
        tolerance_q[s] <= '0;
      end
    end else begin
      length_q[0] <= length_i;
      tolerance_q[0] <= tolerance_i;
      for (int s = 1; s < Latency - 1; s++) begin
        length_q[s] <= length_q[s-1];
        tolerance_q[s] <= tolerance_q[s-1];
      end
    end
  end

  // Population count of each byte
  logic [GroupCountBits-1:0] group_count_q[Groups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < Groups; g++) begin
        group_count_q[g] <= '0;
      end
    end else begin
      for (int g = 0; g < Groups; g++) begin
        group_count_q[g] <= GroupCountBits'($countones(differ_q[g*GroupBits+:GroupBits]));
      end
    end
  end

  // Four groups per quarter, then the total
  logic [QuarterCountBits-1:0] quarter_count_q[QuarterGroups];
  logic [       ScoreBits-1:0] total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < QuarterGroups; q++) begin
        quarter_count_q[q] <= '0;
      end
      total_q <= '0;
    end else begin
      for (int q = 0; q < QuarterGroups; q++) begin
        quarter_count_q[q] <= QuarterCountBits'(group_count_q[4*q])
                            + QuarterCountBits'(group_count_q[4*q+1])
                            + QuarterCountBits'(group_count_q[4*q+2])
                            + QuarterCountBits'(group_count_q[4*q+3]);
      end
      total_q <= ScoreBits'(quarter_count_q[0]) + ScoreBits'(quarter_count_q[1])
               + ScoreBits'(quarter_count_q[2]) + ScoreBits'(quarter_count_q[3]);
    end
  end

  // Tolerance compare in both polarities
  logic [ScoreBits-1:0] mismatches_q;
  logic                 match_q;
  logic                 match_inverted_q;
  logic [ScoreBits-1:0] inverted;

  assign inverted = length_q[Latency-2] - total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatches_q <= '0;
      match_q <= 1'b0;
      match_inverted_q <= 1'b0;
    end else begin
      mismatches_q <= total_q;
      match_q <= total_q <= ScoreBits'(tolerance_q[Latency-2]);
      match_inverted_q <= inverted <= ScoreBits'(tolerance_q[Latency-2]);
    end
  end

  assign mismatches_o = mismatches_q;
  assign match_o = match_q;
  assign match_inverted_o = match_inverted_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_count_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset) int'(mismatches_q) <= HistoryBits);

  logic [LengthBits-1:0] length_out_q;

  always_ff @(posedge clk_i) begin
    length_out_q <= length_q[Latency-2];
  end

  a_count_within_length :
  assert property (@(posedge clk_i) disable iff (in_reset) mismatches_q <= length_out_q);
`endif

endmodule

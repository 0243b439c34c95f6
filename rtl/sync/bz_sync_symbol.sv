// Symbol finish: saturates the I and Q sums to 32 bits, then turns the pair
// by ROTATION quarter turns, with the negation of -2^31 giving 2^31 - 1.
module bz_sync_symbol
  import bz_pkg::*;
  import bz_sync_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                raw_valid_i,
    input bz_sync_raw_symbol_t raw_i,

    output logic       symbol_valid_o,
    output bz_symbol_t symbol_o
);

  typedef logic signed [SymbolBits-1:0] value_t;

  localparam value_t ValueMax = {1'b0, {(SymbolBits - 1) {1'b1}}};
  localparam value_t ValueMin = {1'b1, {(SymbolBits - 1) {1'b0}}};

  function automatic value_t saturate(logic signed [SymbolSumBits-1:0] sum);
    logic [SymbolSumBits-SymbolBits:0] top;
    top = sum[SymbolSumBits-1:SymbolBits-1];
    if (top == '0 || top == '1) begin
      return sum[SymbolBits-1:0];
    end
    return sum[SymbolSumBits-1] ? ValueMin : ValueMax;
  endfunction

  function automatic value_t negate(value_t value);
    return (value == ValueMin) ? ValueMax : -value;
  endfunction

  // Saturation
  logic                raw_valid_q;
  bz_sync_raw_symbol_t raw_q;
  value_t              sat_i_q;
  value_t              sat_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
      raw_q <= '0;
      sat_i_q <= '0;
      sat_q_q <= '0;
    end else begin
      raw_valid_q <= raw_valid_i;
      if (raw_valid_i) begin
        raw_q   <= raw_i;
        sat_i_q <= saturate(raw_i.total.i);
        sat_q_q <= saturate(raw_i.total.q);
      end
    end
  end

  // Negation, then the quarter turn
  logic turn_valid_q;
  value_t neg_i_q;
  value_t neg_q_q;
  value_t pos_i_q;
  value_t pos_q_q;
  // The sums travel on in the value registers
  // verilator lint_off UNUSEDSIGNAL
  bz_sync_raw_symbol_t turn_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_valid_q <= 1'b0;
      turn_q <= '0;
      neg_i_q <= '0;
      neg_q_q <= '0;
      pos_i_q <= '0;
      pos_q_q <= '0;
    end else begin
      turn_valid_q <= raw_valid_q;
      if (raw_valid_q) begin
        turn_q  <= raw_q;
        neg_i_q <= negate(sat_i_q);
        neg_q_q <= negate(sat_q_q);
        pos_i_q <= sat_i_q;
        pos_q_q <= sat_q_q;
      end
    end
  end

  logic       symbol_valid_q;
  bz_symbol_t symbol_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_valid_q <= 1'b0;
      symbol_q <= '0;
    end else begin
      symbol_valid_q <= turn_valid_q;
      if (turn_valid_q) begin
        symbol_q.channel <= turn_q.channel;
        symbol_q.generation <= turn_q.generation;
        symbol_q.polarity <= turn_q.polarity;
        symbol_q.coasted <= turn_q.coasted;
        symbol_q.count <= turn_q.count;
        symbol_q.end_index <= turn_q.end_index;
        unique case (turn_q.rotation)
          2'd0: begin
            symbol_q.i <= pos_i_q;
            symbol_q.q <= pos_q_q;
          end
          2'd1: begin
            symbol_q.i <= neg_q_q;
            symbol_q.q <= pos_i_q;
          end
          2'd2: begin
            symbol_q.i <= neg_i_q;
            symbol_q.q <= neg_q_q;
          end
          2'd3: begin
            symbol_q.i <= pos_q_q;
            symbol_q.q <= neg_i_q;
          end
        endcase
      end
    end
  end

  assign symbol_valid_o = symbol_valid_q;
  assign symbol_o = symbol_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_symbols_spaced :
  assert property (@(posedge clk_i) disable iff (in_reset) symbol_valid_q |=> !symbol_valid_q)
  else $error("bz_sync_symbol: symbols in successive cycles");
`endif

endmodule

// Code LFSR pair that produces up to two chips per cycle
module bz_rep_lfsr
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    load_i,
    input logic [    LfsrBits-1:0] load_a_i,
    input logic [    LfsrBits-1:0] load_b_i,
    input logic [CodeChipBits-1:0] load_chip_i,

    input bz_lfsr_cfg_t                    cfg_i,
    input logic         [CodeChipBits-1:0] length_minus_one_i,

    input logic [1:0] advance_i,

    output logic [             1:0] chips_o,
    output logic [    LfsrBits-1:0] state_a_o,
    output logic [    LfsrBits-1:0] state_b_o,
    output logic [CodeChipBits-1:0] chip_o
);

  typedef logic [LfsrBits-1:0] lfsr_t;
  typedef logic [CodeChipBits-1:0] chip_t;

  lfsr_t state_a_q;
  lfsr_t state_b_q;
  chip_t chip_q;

  lfsr_t mask_a;
  lfsr_t mask_b;
  lfsr_t next_a;
  lfsr_t next_b;
  lfsr_t second_a;
  lfsr_t second_b;
  chip_t next_chip;
  chip_t second_chip;
  logic  at_last;
  logic  before_last;

  assign mask_a = {LfsrBits{1'b1}} >> (LfsrBits - 1 - int'(cfg_i.stages_a));
  assign mask_b = {LfsrBits{1'b1}} >> (LfsrBits - 1 - int'(cfg_i.stages_b));

  // Both compares come from the register, so the two steps share no chain
  assign at_last = (chip_q == length_minus_one_i);
  assign before_last = (chip_q == length_minus_one_i - 1'b1);

  // The code restarts from the initial states at chip 0. A register holds
  // only its stages, so bits of a state above them are dropped on every load.
  always_comb begin
    if (at_last) begin
      next_a    = cfg_i.init_a & mask_a;
      next_b    = cfg_i.init_b & mask_b;
      next_chip = '0;
    end else begin
      next_a    = bz_lfsr_step(state_a_q, cfg_i.taps_a, mask_a);
      next_b    = bz_lfsr_step(state_b_q, cfg_i.taps_b, mask_b);
      next_chip = chip_q + 1'b1;
    end

    if (before_last) begin
      second_a    = cfg_i.init_a & mask_a;
      second_b    = cfg_i.init_b & mask_b;
      second_chip = '0;
    end else begin
      second_a    = bz_lfsr_step(next_a, cfg_i.taps_a, mask_a);
      second_b    = bz_lfsr_step(next_b, cfg_i.taps_b, mask_b);
      second_chip = at_last ? chip_t'(1) : chip_q + chip_t'(2);
    end
  end

  assign chips_o[0] = state_a_q[cfg_i.stages_a] ^ state_b_q[cfg_i.stages_b];
  assign chips_o[1] = next_a[cfg_i.stages_a] ^ next_b[cfg_i.stages_b];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_a_q <= '0;
      state_b_q <= '0;
      chip_q    <= '0;
    end else if (load_i) begin
      state_a_q <= load_a_i & mask_a;
      state_b_q <= load_b_i & mask_b;
      chip_q    <= load_chip_i;
    end else if (advance_i == 2'd1) begin
      state_a_q <= next_a;
      state_b_q <= next_b;
      chip_q    <= next_chip;
    end else if (advance_i == 2'd2) begin
      state_a_q <= second_a;
      state_b_q <= second_b;
      chip_q    <= second_chip;
    end
  end

  assign state_a_o = state_a_q;
  assign state_b_o = state_b_q;
  assign chip_o = chip_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_advance_range :
  assert property (@(posedge clk_i) disable iff (in_reset) advance_i != 2'd3)
  else $error("bz_rep_lfsr: advance of 3 chips");

  a_chip_in_code :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (advance_i != '0) |-> chip_q <= length_minus_one_i)
  else $error("bz_rep_lfsr: chip %0d beyond the code length", chip_q);
`endif

endmodule

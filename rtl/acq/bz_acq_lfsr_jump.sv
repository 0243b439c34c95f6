// LFSR states of a pair for a handoff START: both registers after q steps
// from their initial states, where q is the START's chip minus two. Stepping
// up to 16,382 chips would not fit the handoff's lead, so we form
// r(x) = x^q mod p(x) over GF(2), with p the register's characteristic
// polynomial, by square-and-multiply and then the state as r applied to the
// step matrix by Horner's rule. The unit takes 80 cycles from start to done.
module bz_acq_lfsr_jump
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // held from start until done
    input logic                            start_i,
    input logic                            stop_i,
    input bz_lfsr_cfg_t                    cfg_i,
    input logic         [CodeChipBits-1:0] code_chip_i,
    input logic         [CodeChipBits-1:0] code_length_i,

    output logic                busy_o,
    output logic                done_o,
    output logic [LfsrBits-1:0] state_a_o,
    output logic [LfsrBits-1:0] state_b_o
);

  localparam int unsigned Registers = 2;
  localparam int unsigned SquareSteps = 4;
  localparam int unsigned SquareCycles = LfsrBits / SquareSteps;
  localparam int unsigned CombineSteps = 2;
  localparam int unsigned CombineCycles = LfsrBits / CombineSteps;
  localparam int unsigned StageBits = $clog2(LfsrBits);

  typedef logic [LfsrBits-1:0] lfsr_t;
  typedef logic [CodeChipBits-1:0] chip_t;

  typedef enum logic [2:0] {
    JUMP_IDLE,
    JUMP_SETUP,
    JUMP_SQUARE,
    JUMP_MULTIPLY,
    JUMP_COMBINE
  } state_e;

  // Polynomials are held left-aligned: for a register of a stages the
  // coefficient of x^k sits at bit 16 - a + k, so that x^a falls out of bit
  // 15 and the reduction by p is the bit-reversed taps for every a.
  function automatic lfsr_t times_x(lfsr_t value, lfsr_t poly);
    return {value[LfsrBits-2:0], 1'b0} ^ (value[LfsrBits-1] ? poly : '0);
  endfunction

  function automatic lfsr_t reverse(lfsr_t value);
    lfsr_t reversed;
    for (int i = 0; i < LfsrBits; i++) begin
      reversed[i] = value[LfsrBits-1-i];
    end
    return reversed;
  endfunction

  state_e state_q;
  logic [StageBits-1:0] bit_q;
  logic [$clog2(SquareCycles)-1:0] square_q;
  logic [$clog2(CombineCycles)-1:0] combine_q;
  chip_t steps_q;

  // Register settings
  logic [Registers-1:0][StageBits-1:0] stages;
  lfsr_t [Registers-1:0] taps;
  lfsr_t [Registers-1:0] init;
  lfsr_t [Registers-1:0] mask;
  lfsr_t [Registers-1:0] reduction;

  assign stages = {cfg_i.stages_b, cfg_i.stages_a};

  for (genvar r = 0; r < Registers; r++) begin : gen_settings
    assign mask[r] = {LfsrBits{1'b1}} >> (LfsrBits - 1 - int'(stages[r]));
    assign reduction[r] = reverse(taps[r]);
  end

  assign taps = {cfg_i.taps_b & mask[1], cfg_i.taps_a & mask[0]};
  assign init = {cfg_i.init_b & mask[1], cfg_i.init_a & mask[0]};

  // Chip of the states, wrapping below chip 2 by the code length
  chip_t steps;

  assign steps = code_chip_i - chip_t'(2) + ((code_chip_i < chip_t'(2)) ? code_length_i : '0);

  // Sequence
  logic last_square;
  logic last_bit;
  logic last_combine;

  assign last_square = square_q == '1;
  assign last_bit = bit_q == '0;
  assign last_combine = combine_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JUMP_IDLE;
      bit_q <= '0;
      square_q <= '0;
      combine_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i) begin
        state_q <= JUMP_SETUP;
      end else if (stop_i) begin
        state_q <= JUMP_IDLE;
      end else begin
        case (state_q)
          JUMP_SETUP: begin
            bit_q <= StageBits'(CodeChipBits - 1);
            square_q <= '0;
            state_q <= JUMP_SQUARE;
          end
          JUMP_SQUARE: begin
            square_q <= square_q + 1'b1;
            if (last_square) begin
              state_q <= JUMP_MULTIPLY;
            end
          end
          JUMP_MULTIPLY: begin
            bit_q <= bit_q - 1'b1;
            combine_q <= '0;
            state_q <= last_bit ? JUMP_COMBINE : JUMP_SQUARE;
          end
          JUMP_COMBINE: begin
            combine_q <= combine_q + 1'b1;
            if (last_combine) begin
              done_o  <= 1'b1;
              state_q <= JUMP_IDLE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == JUMP_SETUP) begin
      steps_q <= steps;
    end
  end

  assign busy_o = state_q != JUMP_IDLE;

  // Datapath of each register. The power r is left-aligned, and its
  // right-aligned copy feeds the coefficients of the Horner products.
  lfsr_t [Registers-1:0] power_q;
  lfsr_t [Registers-1:0] product_q;
  lfsr_t [Registers-1:0] coefficients_q;
  lfsr_t [Registers-1:0] lfsr_q;

  for (genvar r = 0; r < Registers; r++) begin : gen_register
    lfsr_t square_next;
    lfsr_t power_next;
    lfsr_t combine_next;

    always_comb begin
      square_next = product_q[r];
      for (int i = 0; i < SquareSteps; i++) begin
        square_next = times_x(square_next, reduction[r]) ^
            (coefficients_q[r][LfsrBits-1-i] ? power_q[r] : '0);
      end

      power_next   = steps_q[bit_q] ? times_x(product_q[r], reduction[r]) : product_q[r];

      combine_next = lfsr_q[r];
      for (int i = 0; i < CombineSteps; i++) begin
        combine_next = bz_lfsr_step(combine_next, taps[r], mask[r]) ^
            (coefficients_q[r][LfsrBits-1-i] ? init[r] : '0);
      end
    end

    always_ff @(posedge clk_i) begin
      case (state_q)
        JUMP_SETUP: begin
          power_q[r] <= lfsr_t'(1) << (LfsrBits - 1 - int'(stages[r]));
          coefficients_q[r] <= lfsr_t'(1);
          product_q[r] <= '0;
        end
        JUMP_SQUARE: begin
          product_q[r] <= square_next;
          coefficients_q[r] <= coefficients_q[r] << SquareSteps;
        end
        JUMP_MULTIPLY: begin
          power_q[r] <= power_next;
          coefficients_q[r] <= power_next >> (LfsrBits - 1 - int'(stages[r]));
          product_q[r] <= '0;
          lfsr_q[r] <= '0;
        end
        JUMP_COMBINE: begin
          lfsr_q[r] <= combine_next;
          coefficients_q[r] <= coefficients_q[r] << CombineSteps;
        end
        default: ;
      endcase
    end
  end

  assign state_a_o = lfsr_q[0];
  assign state_b_o = lfsr_q[1];

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_inputs_held :
  assert property (@(posedge clk_i) disable iff (in_reset) busy_o && !start_i |-> $stable(
      cfg_i
  ) && $stable(
      code_chip_i
  ) && $stable(
      code_length_i
  ))
  else $error("bz_acq_lfsr_jump: settings changed during a jump");

  a_done_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start_i ##1 (!start_i && !stop_i) [* 80] |-> done_o)
  else $error("bz_acq_lfsr_jump: states not ready 80 cycles after the start");

  a_left_aligned :
  assert property (@(posedge clk_i) disable iff (in_reset)
    state_q == JUMP_MULTIPLY |-> (product_q[0] & ~reverse(
      mask[0]
  )) == '0 && (product_q[1] & ~reverse(
      mask[1]
  )) == '0)
  else $error("bz_acq_lfsr_jump: power below its lowest coefficient");
`endif

endmodule

// Code-period powers of the data and pilot prompts for the C/N0 estimate.
// Each channel keeps the prompt's sum over the running code period and, for
// each component, the rounded period sums and their squares added over the
// running integration. At an epoch the period that ended is rounded, squared
// and added, and the totals go out with the dump in phase 5.
module bz_integ_power
  import bz_pkg::*;
  import bz_integ_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = bz_num_chans(Cfg),
    localparam int unsigned AddrBits = (NumChans > 1) ? $clog2(NumChans) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           [2:0] phase_i,
    input logic                 load_i,
    input bz_integ_step_t       step_i,
    input bz_term_iq_t          current_terms_i[NumTaps],
    input bz_term_iq_t          next_terms_i   [NumTaps],

    output bz_period_power_t power_o[NumComponents]
);

  localparam logic [2:0] PhaseRead = 3'd0;
  localparam logic [2:0] PhasePeriodSum = 3'd1;
  localparam logic [2:0] PhaseTotals = 3'd5;
  localparam logic [2:0] PhaseWrite = 3'd6;
  localparam int unsigned HalfBits = PeriodRoundBits / 2;
  localparam int unsigned LowPartBits = HalfBits + 1 + PeriodRoundBits;
  localparam int unsigned HighPartBits = PeriodRoundBits - HalfBits + PeriodRoundBits;
  localparam int unsigned RoundSumBits = AccBits + 1;
  localparam logic signed [PeriodRoundBits-1:0] RoundMax = {1'b0, {(PeriodRoundBits - 1) {1'b1}}};
  localparam logic signed [PeriodRoundBits-1:0] RoundMin = {1'b1, {(PeriodRoundBits - 1) {1'b0}}};

  // Per component: running period sum, then the integration's sums
  typedef struct packed {
    bz_acc_iq_t                        period;
    logic signed [PowerNarrowBits-1:0] narrow_i;
    logic signed [PowerNarrowBits-1:0] narrow_q;
    logic [PowerWideBits-1:0]          wide;
  } power_state_t;

  typedef power_state_t [NumComponents-1:0] power_word_t;

  typedef struct packed {
    logic signed [PeriodRoundBits-1:0] i;
    logic signed [PeriodRoundBits-1:0] q;
  } round_iq_t;

  typedef struct packed {
    logic signed [LowPartBits-1:0]  low;
    logic signed [HighPartBits-1:0] high;
  } partial_t;

  logic                                 valid_q;
  // Only the channel and the accumulator controls of the step are used here.
  // verilator lint_off UNUSEDSIGNAL
  bz_integ_step_t                       step_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 epoch;
  logic                                 counted;
  logic                                 restart     [NumComponents];
  logic                                 ended       [NumComponents];

  logic                                 ram_en;
  logic                                 ram_we;
  logic           [       AddrBits-1:0] ram_addr;
  power_word_t                          ram_rdata;
  power_word_t                          word_q;

  bz_acc_iq_t                           read_period [NumComponents];
  bz_acc_iq_t                           period_sum_q[NumComponents];
  power_state_t                         old_q       [NumComponents];
  round_iq_t                            rounded_q   [NumComponents];
  round_iq_t                            rounded_d_q [NumComponents];
  round_iq_t                            rounded_e_q [NumComponents];
  partial_t                             part_i_q    [NumComponents];
  partial_t                             part_q_q    [NumComponents];
  logic           [PowerSquareBits-1:0] square_i_q  [NumComponents];
  logic           [PowerSquareBits-1:0] square_q_q  [NumComponents];
  power_state_t                         total       [NumComponents];

  function automatic int unsigned prompt_tap(int unsigned component);
    return (component == ComponentPilot) ? int'(TAP_PILOT_PROMPT) : int'(TAP_DATA_PROMPT);
  endfunction

  function automatic logic signed [AccBits-1:0] widen(logic signed [TermBits-1:0] term);
    return AccBits'(term);
  endfunction

  // r(x) = clamp((x + 2) >>> 2), the sum taken one bit wider
  function automatic logic signed [PeriodRoundBits-1:0] round_period(
      logic signed [AccBits-1:0] value);
    logic signed [RoundSumBits-1:0] biased;
    logic signed [RoundSumBits-1:0] shifted;
    biased  = RoundSumBits'(value) + RoundSumBits'(PeriodRoundBias);
    shifted = biased >>> PeriodRoundShift;
    if (shifted > RoundSumBits'(RoundMax)) begin
      return RoundMax;
    end else if (shifted < RoundSumBits'(RoundMin)) begin
      return RoundMin;
    end
    return PeriodRoundBits'(shifted);
  endfunction

  // Square in two stages: partial products on the halves, then their sum
  function automatic partial_t square_parts(logic signed [PeriodRoundBits-1:0] value);
    partial_t parts;
    parts.low  = $signed({1'b0, value[HalfBits-1:0]}) * value;
    parts.high = $signed(value[PeriodRoundBits-1:HalfBits]) * value;
    return parts;
  endfunction

  // The square is below 2^35, so the sum is exact modulo 2^35
  function automatic logic [PowerSquareBits-1:0] square_sum(partial_t parts);
    return (PowerSquareBits'(parts.high) << HalfBits) + PowerSquareBits'(parts.low);
  endfunction

  // Turn registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (phase_i == PhaseHandoff) begin
      valid_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      step_q <= step_i;
    end
  end

  // A period counts when it ends in a used record. The one that ends at the
  // first epoch after a START is discarded.
  assign epoch = step_q.use_next;
  assign counted = epoch && step_q.use_current;
  assign restart[ComponentData] = step_q.data_restart;
  assign restart[ComponentPilot] = step_q.pilot_restart;
  assign ended[ComponentData] = step_q.data_end;
  assign ended[ComponentPilot] = step_q.pilot_end;

  // The wrapper keeps one enable and address register per macro, so every
  // access is given a cycle early: the read in phase 7 from the step being
  // loaded, the write in phase 6. The macros read in phase 0 and write in 7.
  assign ram_en = (load_i && step_i.write) || (valid_q && step_q.write && (phase_i == PhaseWrite));
  assign ram_we = phase_i == PhaseWrite;
  assign ram_addr = load_i ? step_i.channel[AddrBits-1:0] : step_q.channel[AddrBits-1:0];

  bz_ram_sp #(
      .T             (power_word_t),
      .Depth         (NumChans),
      .RegisterInputs(1'b1)
  ) u_power_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(word_q),
      .rdata_o(ram_rdata)
  );

  for (genvar component = 0; component < NumComponents; component++) begin : gen_component
    localparam int unsigned Tap = prompt_tap(component);

    assign read_period[component] = ram_rdata[component].period;

    // Phase 1: period sum so far, with this record's share before the epoch
    always_ff @(posedge clk_i) begin
      if (phase_i == PhasePeriodSum) begin
        period_sum_q[component].i <= read_period[component].i + widen(current_terms_i[Tap].i);
        period_sum_q[component].q <= read_period[component].q + widen(current_terms_i[Tap].q);
        old_q[component] <= ram_rdata[component];
      end
    end

    // Phase 2: rounding. Phases 3 and 4: squares. The rounded sums follow
    // the squares so that the sums and squares of phase 5 belong together.
    always_ff @(posedge clk_i) begin
      rounded_q[component].i <= round_period(period_sum_q[component].i);
      rounded_q[component].q <= round_period(period_sum_q[component].q);
      part_i_q[component] <= square_parts(rounded_q[component].i);
      part_q_q[component] <= square_parts(rounded_q[component].q);
      rounded_d_q[component] <= rounded_q[component];
      square_i_q[component] <= square_sum(part_i_q[component]);
      square_q_q[component] <= square_sum(part_q_q[component]);
      rounded_e_q[component] <= rounded_d_q[component];
    end

    // Phase 5: totals of the integration, including the period that ended
    always_comb begin
      total[component] = old_q[component];
      if (counted) begin
        total[component].narrow_i = old_q[component].narrow_i
            + PowerNarrowBits'(rounded_e_q[component].i);
        total[component].narrow_q = old_q[component].narrow_q
            + PowerNarrowBits'(rounded_e_q[component].q);
        total[component].wide = old_q[component].wide + PowerWideBits'(square_i_q[component])
            + PowerWideBits'(square_q_q[component]);
      end
    end

    assign power_o[component].narrow_i = total[component].narrow_i;
    assign power_o[component].narrow_q = total[component].narrow_q;
    assign power_o[component].wide = total[component].wide;

    // Next word, written back in phase 6. The period that begins at the
    // epoch starts from the record's share after it.
    always_ff @(posedge clk_i) begin
      if (phase_i == PhaseTotals) begin
        word_q[component] <= total[component];
        if (epoch) begin
          word_q[component].period.i <= widen(next_terms_i[Tap].i);
          word_q[component].period.q <= widen(next_terms_i[Tap].q);
        end else begin
          word_q[component].period <= period_sum_q[component];
        end
        if (restart[component]) begin
          word_q[component].narrow_i <= '0;
          word_q[component].narrow_q <= '0;
          word_q[component].wide <= '0;
        end
      end
    end

  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  // An ending integration always counts the period that ends it
  for (genvar component = 0; component < NumComponents; component++) begin : gen_end_check
    a_end_counts :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (valid_q && phase_i == PhaseTotals && ended[component]) |-> counted && restart[component])
    else
      $error("bz_integ_power: channel %0d ends an integration without its period", step_q.channel);
  end

  a_load_at_handoff :
  assert property (@(posedge clk_i) disable iff (in_reset) load_i |-> (phase_i == PhaseHandoff))
  else $error("bz_integ_power: step loaded in phase %0d", phase_i);

  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (in_reset) (ram_en && ram_we) |-> $past(
      ram_en && !ram_we, 7
  ) && (ram_addr == $past(
      ram_addr, 7
  )))
  else $error("bz_integ_power: write of channel %0d without its read", ram_addr);

  a_read_in_phase :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (ram_en && !ram_we) |=> (phase_i == PhaseRead));

  a_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    load_i |-> int'(step_i.channel) < NumChans)
  else $error("bz_integ_power: step for channel %0d", step_i.channel);

  // Totals of an ending integration come from state written since the START
  a_totals_known :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseTotals && (step_q.data_end || step_q.pilot_end))
        |-> !$isunknown(
      {power_o[ComponentData], power_o[ComponentPilot]}
  ))
  else $error("bz_integ_power: unknown totals for channel %0d", step_q.channel);
`endif

endmodule

// Lock detectors and the C/N0 estimator of one dump.
// Like the filters, the stages keep each dump's inputs and results in a
// four-entry slot buffer addressed by the dump's tag, and the results leave
// after the same number of cycles as the filters'. For one-period dumps the
// estimator sums the prompt over a window, sign-aligned unless it is a wiped
// pilot or lies inside a data bit. Longer dumps bring their own code-period
// powers, which bz_loop_power sums over the window. A closed window moves the
// narrowband and wideband filters, and their ratio becomes CN0 through a log
// table once the estimate holds enough degrees of freedom.
module bz_loop_lock
  import bz_pkg::*;
#(
    parameter  int unsigned Latency       = 22,
    localparam int unsigned LockBits      = 24,
    localparam int unsigned CountBits     = 5,
    localparam int unsigned WindowSumBits = 18,
    localparam int unsigned PowerBits     = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                   valid_i,
    input bz_loop_cfg_t                           cfg_i,
    input logic             [IntegLengthBits-1:0] length_i,
    input logic                                   wiped_i,
    input logic                                   inside_bit_i,
    input logic                                   bit_start_i,
    input logic signed      [    LoopErrBits-1:0] phase_err_i,
    input logic                                   fll_valid_i,
    input logic signed      [    LoopErrBits-1:0] freq_err_i,
    input logic signed      [    LoopErrBits-1:0] prompt_i_i,
    input logic signed      [    LoopErrBits-1:0] prompt_q_i,
    input logic             [   LoopNormBits-1:0] shift_i,
    input logic             [       LockBits-1:0] lock_phase_i,
    input logic             [       LockBits-1:0] lock_freq_i,
    input logic             [      CountBits-1:0] window_count_i,
    input logic             [   LoopNormBits-1:0] window_shift_i,
    input logic signed      [  WindowSumBits-1:0] window_i_i,
    input logic signed      [  WindowSumBits-1:0] window_q_i,
    input logic             [      PowerBits-1:0] window_power_i,
    input logic             [      PowerBits-1:0] narrow_filter_i,
    input logic             [      PowerBits-1:0] wide_filter_i,
    input logic signed      [        Cn0Bits-1:0] cn0_i,
    input logic                                   coasted_i,
    input bz_period_power_t                       power_i,
    input logic             [      PowerBits-1:0] window_narrow_i,
    input logic             [      CountBits-1:0] window_closed_i,
    input logic                                   cn0_valid_i,

    output logic                            valid_o,
    output logic        [     LockBits-1:0] lock_phase_o,
    output logic        [     LockBits-1:0] lock_freq_o,
    output logic        [    CountBits-1:0] window_count_o,
    output logic        [ LoopNormBits-1:0] window_shift_o,
    output logic signed [WindowSumBits-1:0] window_i_o,
    output logic signed [WindowSumBits-1:0] window_q_o,
    output logic        [    PowerBits-1:0] window_power_o,
    output logic        [    PowerBits-1:0] narrow_filter_o,
    output logic        [    PowerBits-1:0] wide_filter_o,
    output logic signed [      Cn0Bits-1:0] cn0_o,
    output logic        [    PowerBits-1:0] window_narrow_o,
    output logic        [    CountBits-1:0] window_closed_o,
    output logic                            cn0_valid_o,
    output logic                            phase_lock_o,
    output logic                            freq_lock_o,
    output logic                            code_lock_o
);

  localparam int unsigned Stages = 22;
  localparam int unsigned Slots = 4;
  localparam int unsigned TagBits = 2;
  localparam int unsigned LockDiffBits = LockBits + 1;
  localparam int unsigned ShiftedBits = 48;
  localparam int unsigned QuantBits = 11;
  localparam int unsigned SquareBits = 2 * QuantBits;
  localparam int unsigned SumSquareBits = 2 * WindowSumBits;
  localparam int unsigned RatioBits = 38;
  localparam int unsigned PositionBits = 6;
  localparam int unsigned LogBits = PositionBits + 8;
  localparam int unsigned LogDiffBits = LogBits + 1;
  localparam int unsigned DofBaseBits = IntegLengthBits + 4;
  localparam int unsigned DofBits = DofBaseBits + CountBits;
  localparam logic [DofBits-1:0] DofNeeded = DofBits'(12);
  localparam logic [CountBits-1:0] ClosedMax = '1;
  localparam int unsigned ScaledBits = LogDiffBits + 10;
  localparam logic signed [QuantBits-1:0] QuantMax = 11'sd1023;
  localparam logic signed [QuantBits-1:0] QuantMin = -11'sd1024;
  localparam logic signed [Cn0Bits-1:0] Cn0Min = 16'sh8000;
  localparam logic signed [Cn0Bits-1:0] Cn0Max = 16'sh7FFF;
  localparam logic [LoopNormBits-1:0] WindowShiftOffset = 5'd5;

  // Stage numbers, counted from the entry cycle
  localparam int unsigned StageLockSum = 2;
  localparam int unsigned StageFlags = 3;
  localparam int unsigned StageWindowSum = 4;
  localparam int unsigned StageWidePower = 7;
  localparam int unsigned StageNarrow = 8;
  localparam int unsigned StageFilterDiff = 9;
  localparam int unsigned StageRatio = 11;
  localparam int unsigned StageLongV = 12;
  localparam int unsigned StageDof = 13;
  localparam int unsigned StageCn0 = 17;
  localparam int unsigned StageCodeLock = 18;

  // log2 table, 256 log2(1 + f / 32)
  localparam logic [7:0] LogTable[32] = '{
      8'd0,
      8'd11,
      8'd22,
      8'd33,
      8'd44,
      8'd54,
      8'd63,
      8'd73,
      8'd82,
      8'd92,
      8'd100,
      8'd109,
      8'd118,
      8'd126,
      8'd134,
      8'd142,
      8'd150,
      8'd157,
      8'd165,
      8'd172,
      8'd179,
      8'd186,
      8'd193,
      8'd200,
      8'd207,
      8'd213,
      8'd220,
      8'd226,
      8'd232,
      8'd238,
      8'd244,
      8'd250
  };

  typedef struct packed {
    bz_loop_cfg_t                    cfg;
    logic                            fll_valid;
    logic                            keep_sign;
    logic                            long_dump;
    logic                            add;
    logic [IntegLengthBits-1:0]      length;
    logic [DofBaseBits-1:0]          dof_base;
    logic                            dof_ok;
    logic [LockBits-1:0]             lock_phase;
    logic [LockBits-1:0]             lock_freq;
    logic                            close;
    logic [CountBits-1:0]            count;
    logic [LoopNormBits-1:0]         window_shift;
    logic signed [WindowSumBits-1:0] window_i;
    logic signed [WindowSumBits-1:0] window_q;
    logic [PowerBits-1:0]            window_power;
    logic [PowerBits-1:0]            window_narrow;
    logic [CountBits-1:0]            closed;
    logic [PowerBits-1:0]            narrow_filter;
    logic [PowerBits-1:0]            wide_filter;
    logic signed [Cn0Bits-1:0]       cn0;
    logic                            cn0_valid;
    logic                            phase_lock;
    logic                            freq_lock;
    logic                            code_lock;
  } slot_t;

  slot_t                            slot_q     [Slots];
  logic  [TagBits-1:0]              tag_next_q;
  logic  [   Stages:1]              valid_q;
  logic  [   Stages:1][TagBits-1:0] tag_q;

  function automatic logic [LoopErrBits-1:0] magnitude(logic signed [LoopErrBits-1:0] value);
    return value < 0 ? -value : value;
  endfunction

  function automatic logic signed [QuantBits-1:0] clamp_quant(logic signed [ShiftedBits-1:0] value);
    if (value > ShiftedBits'(QuantMax)) begin
      return QuantMax;
    end else if (value < ShiftedBits'(QuantMin)) begin
      return QuantMin;
    end
    return QuantBits'(value);
  endfunction

  function automatic logic [PositionBits-1:0] leading_one(logic [RatioBits-1:0] value);
    logic [PositionBits-1:0] position;
    position = '0;
    for (int b = 0; b < RatioBits; b++) begin
      if (value[b]) begin
        position = PositionBits'(b);
      end
    end
    return position;
  endfunction

  // lg(x) = 256 m + T[f], with m below 64 and T below 256
  function automatic logic [LogBits-1:0] log_value(logic [RatioBits-1:0] value,
                                                   logic [PositionBits-1:0] position);
    logic [4:0] fraction;
    fraction = 5'({value, 5'b0} >> position);
    return {position, LogTable[fraction]};
  endfunction

  // Stage control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_next_q <= '0;
      valid_q <= '0;
      tag_q <= '0;
    end else begin
      if (valid_i) begin
        tag_next_q <= tag_next_q + TagBits'(1);
      end
      valid_q <= {valid_q[Stages-1:1], valid_i};
      tag_q   <= {tag_q[Stages-1:1], tag_next_q};
    end
  end

  // Window start. A dump without FLL history empties the window and clears
  // the filters before it counts as the window's first dump. A bit edge only
  // drops the open window of one-period dumps. A coasted dump empties the
  // window where these rules say so, but adds nothing and does not count.
  logic                    window_restart;
  logic                    long_dump;
  logic                    window_add;
  logic                    bit_edge;
  logic                    window_first;
  logic [   CountBits-1:0] count_base;
  logic [   CountBits-1:0] count_new;
  logic [   CountBits-1:0] window_length;
  logic [LoopNormBits-1:0] window_shift;

  assign window_restart = !fll_valid_i;
  assign long_dump = length_i > IntegLengthBits'(1);
  assign window_add = !coasted_i;
  assign bit_edge = inside_bit_i && bit_start_i && !long_dump;
  assign window_first = window_restart || bit_edge || (window_count_i == '0);
  assign count_base = window_first ? '0 : window_count_i;
  assign count_new = window_add ? count_base + CountBits'(1) : count_base;
  assign window_length = CountBits'(2) << cfg_i.cn0_m;
  assign window_shift = window_first ? shift_i + WindowShiftOffset : window_shift_i;

  // Magnitudes and the rescale of the prompt
  logic        [ LoopErrBits-1:0] phase_mag_q;
  logic        [ LoopErrBits-1:0] freq_mag_q;
  logic                           shift_right_q;
  logic        [LoopNormBits-1:0] shift_amount_q;
  logic signed [ LoopErrBits-1:0] prompt_i_q;
  logic signed [ LoopErrBits-1:0] prompt_q_q;
  logic        [   LoopErrBits:0] round_bias_q;
  logic                           round_zero_q;
  logic                           right;
  logic        [LoopNormBits-1:0] right_amount;
  logic        [LoopNormBits-1:0] left_amount;

  // A right shift rounds to nearest. Past 16 bits every 16-bit prompt
  // rounds to 0, so the bias stays 17 bits wide.
  assign right = window_shift >= shift_i;
  assign right_amount = window_shift - shift_i;
  assign left_amount = shift_i - window_shift;

  always_ff @(posedge clk_i) begin
    phase_mag_q <= magnitude(phase_err_i);
    freq_mag_q <= magnitude(freq_err_i);
    shift_right_q <= right;
    shift_amount_q <= right ? right_amount : left_amount;
    prompt_i_q <= prompt_i_i;
    prompt_q_q <= prompt_q_i;
    round_bias_q <= '0;
    round_zero_q <= 1'b0;
    if (right) begin
      if (right_amount > LoopNormBits'(LoopErrBits)) begin
        round_zero_q <= 1'b1;
      end else if (right_amount != '0) begin
        round_bias_q <= (LoopErrBits + 1)'(1) << (right_amount - 1'b1);
      end
    end
  end

  // Differences to the lock filters and the rescaled prompt
  logic        [    LockBits-1:0] lock_phase_old;
  logic        [    LockBits-1:0] lock_freq_old;
  logic signed [LockDiffBits-1:0] phase_diff_q;
  logic signed [LockDiffBits-1:0] freq_diff_q;
  logic signed [ ShiftedBits-1:0] shifted_i_q;
  logic signed [ ShiftedBits-1:0] shifted_q_q;
  logic signed [ LoopErrBits+1:0] rounded_i;
  logic signed [ LoopErrBits+1:0] rounded_q;

  assign rounded_i = (LoopErrBits + 2)'(prompt_i_q) + $signed({1'b0, round_bias_q});
  assign rounded_q = (LoopErrBits + 2)'(prompt_q_q) + $signed({1'b0, round_bias_q});

  assign lock_phase_old = slot_q[tag_q[1]].lock_phase;
  assign lock_freq_old = slot_q[tag_q[1]].lock_freq;

  always_ff @(posedge clk_i) begin
    phase_diff_q <= $signed({1'b0, phase_mag_q, 8'b0}) - $signed({1'b0, lock_phase_old});
    freq_diff_q  <= $signed({1'b0, freq_mag_q, 8'b0}) - $signed({1'b0, lock_freq_old});
    if (round_zero_q) begin
      shifted_i_q <= '0;
      shifted_q_q <= '0;
    end else if (shift_right_q) begin
      shifted_i_q <= ShiftedBits'(rounded_i) >>> shift_amount_q;
      shifted_q_q <= ShiftedBits'(rounded_q) >>> shift_amount_q;
    end else begin
      shifted_i_q <= ShiftedBits'(prompt_i_q) <<< shift_amount_q;
      shifted_q_q <= ShiftedBits'(prompt_q_q) <<< shift_amount_q;
    end
  end

  // Lock filters
  logic [LockBits-1:0] lock_phase_base;
  logic [LockBits-1:0] lock_freq_base;
  logic [         3:0] lock_shift;
  logic [LockBits-1:0] lock_phase_new;
  logic [LockBits-1:0] lock_freq_new;

  assign lock_phase_base = slot_q[tag_q[StageLockSum]].lock_phase;
  assign lock_freq_base = slot_q[tag_q[StageLockSum]].lock_freq;
  assign lock_shift = slot_q[tag_q[StageLockSum]].cfg.lock_k;
  assign lock_phase_new = LockBits'($signed(
      {1'b0, lock_phase_base}
  ) + (phase_diff_q >>> lock_shift));
  assign lock_freq_new = slot_q[tag_q[StageLockSum]].fll_valid ? LockBits'($signed(
      {1'b0, lock_freq_base}
  ) + (freq_diff_q >>> lock_shift)) : lock_freq_base;

  // Quantized prompt
  logic signed [QuantBits-1:0] quant_i_q;
  logic signed [QuantBits-1:0] quant_q_q;

  always_ff @(posedge clk_i) begin
    quant_i_q <= clamp_quant(shifted_i_q);
    quant_q_q <= clamp_quant(shifted_q_q);
  end

  // Sign alignment and the squares of the quantized prompt. Neither a wiped
  // pilot nor a dump inside a data bit has sign flips, so their prompts are
  // summed as they are.
  logic                         negate;
  logic signed [   QuantBits:0] aligned_i_q;
  logic signed [   QuantBits:0] aligned_q_q;
  logic signed [SquareBits-1:0] square_i;
  logic signed [SquareBits-1:0] square_q;

  assign negate = (quant_i_q < 0) && !slot_q[tag_q[StageWindowSum-1]].keep_sign;

  always_ff @(posedge clk_i) begin
    aligned_i_q <= negate ? -(QuantBits + 1)'(quant_i_q) : (QuantBits + 1)'(quant_i_q);
    aligned_q_q <= negate ? -(QuantBits + 1)'(quant_q_q) : (QuantBits + 1)'(quant_q_q);
  end

  bz_loop_mul #(
      .AWidth(QuantBits),
      .BWidth(QuantBits)
  ) u_mul_square_i (
      .clk_i    (clk_i),
      .a_i      (quant_i_q),
      .b_i      (quant_i_q),
      .product_o(square_i)
  );

  bz_loop_mul #(
      .AWidth(QuantBits),
      .BWidth(QuantBits)
  ) u_mul_square_q (
      .clk_i    (clk_i),
      .a_i      (quant_q_q),
      .b_i      (quant_q_q),
      .product_o(square_q)
  );

  // Window sums of one-period dumps
  logic signed [WindowSumBits-1:0] window_i_q;
  logic signed [WindowSumBits-1:0] window_q_q;
  logic                            short_add;

  assign short_add = slot_q[tag_q[StageWindowSum]].add && !slot_q[tag_q[StageWindowSum]].long_dump;

  always_ff @(posedge clk_i) begin
    window_i_q <= slot_q[tag_q[StageWindowSum]].window_i
        + (short_add ? WindowSumBits'(aligned_i_q) : '0);
    window_q_q <= slot_q[tag_q[StageWindowSum]].window_q
        + (short_add ? WindowSumBits'(aligned_q_q) : '0);
  end

  // The window sums stay within 2^14, so their squares fit 32 bits.
  // verilator lint_off UNUSEDSIGNAL
  logic signed [SumSquareBits-1:0] narrow_i;
  logic signed [SumSquareBits-1:0] narrow_q;
  // verilator lint_on UNUSEDSIGNAL

  bz_loop_mul #(
      .AWidth(WindowSumBits),
      .BWidth(WindowSumBits)
  ) u_mul_narrow_i (
      .clk_i    (clk_i),
      .a_i      (window_i_q),
      .b_i      (window_i_q),
      .product_o(narrow_i)
  );

  bz_loop_mul #(
      .AWidth(WindowSumBits),
      .BWidth(WindowSumBits)
  ) u_mul_narrow_q (
      .clk_i    (clk_i),
      .a_i      (window_q_q),
      .b_i      (window_q_q),
      .product_o(narrow_q)
  );

  // Wideband power of a window of one-period dumps
  logic [PowerBits-1:0] power_q;
  logic [PowerBits-1:0] window_power_q;
  logic                 power_add;

  assign power_add = slot_q[tag_q[StageWidePower]].add && !slot_q[tag_q[StageWidePower]].long_dump;

  always_ff @(posedge clk_i) begin
    power_q <= PowerBits'(square_i) + PowerBits'(square_q);
    window_power_q <= slot_q[tag_q[StageWidePower]].window_power + (power_add ? power_q : '0);
  end

  // Window sums of longer dumps, ready in the narrowband stage
  logic [LoopNormBits-1:0] long_shift;
  logic [   PowerBits-1:0] long_narrow;
  logic [   PowerBits-1:0] long_wide;

  bz_loop_power #(
      .OutStage(StageNarrow)
  ) u_power (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_i && long_dump),
      .first_i (window_first),
      .add_i   (window_add),
      .power_i (power_i),
      .shift_i (window_shift_i),
      .narrow_i(window_first ? '0 : window_narrow_i),
      .wide_i  (window_first ? '0 : window_power_i),
      .shift_o (long_shift),
      .narrow_o(long_narrow),
      .wide_o  (long_wide)
  );

  // Narrowband power and the filters
  logic        [PowerBits-1:0] narrow_old;
  logic        [PowerBits-1:0] wide_old;
  logic        [PowerBits-1:0] narrow_power_q;
  logic signed [PowerBits-1:0] narrow_diff_q;
  logic signed [PowerBits-1:0] wide_diff_q;
  logic        [PowerBits-1:0] narrow_base_q;
  logic        [PowerBits-1:0] wide_base_q;
  logic        [          3:0] filter_shift_q;
  logic        [PowerBits-1:0] narrow_new_q;
  logic        [PowerBits-1:0] wide_new_q;

  assign narrow_old = slot_q[tag_q[StageFilterDiff]].narrow_filter;
  assign wide_old   = slot_q[tag_q[StageFilterDiff]].wide_filter;

  always_ff @(posedge clk_i) begin
    narrow_power_q <= slot_q[tag_q[StageNarrow]].long_dump ? long_narrow
        : PowerBits'(narrow_i) + PowerBits'(narrow_q);
    narrow_diff_q <= $signed(narrow_power_q - narrow_old);
    wide_diff_q <= $signed(slot_q[tag_q[StageFilterDiff]].window_power - wide_old);
    narrow_base_q <= narrow_old;
    wide_base_q <= wide_old;
    filter_shift_q <= slot_q[tag_q[StageFilterDiff]].cfg.cn0_k;
    narrow_new_q <= narrow_base_q + $unsigned(narrow_diff_q >>> filter_shift_q);
    wide_new_q <= wide_base_q + $unsigned(wide_diff_q >>> filter_shift_q);
  end

  // Ratio u / v. The window's length factor is M for one-period dumps and
  // the dump's L for longer ones, where L B' is formed in two steps.
  logic        [      PowerBits-1:0] narrow_ratio_q;
  logic signed [      RatioBits-1:0] ratio_u_q;
  logic signed [      RatioBits-1:0] short_v_q;
  logic        [    PowerBits+2-1:0] long_low_q;
  logic        [    PowerBits+1-1:0] long_high_q;
  logic signed [      RatioBits-1:0] ratio_u_d_q;
  logic signed [      RatioBits-1:0] ratio_v_q;
  logic        [IntegLengthBits-1:0] ratio_length;
  logic                              u_none_q;
  logic                              v_none_q;
  logic        [      RatioBits-1:0] value_u_q;
  logic        [      RatioBits-1:0] value_v_q;
  logic        [   PositionBits-1:0] position_u_q;
  logic        [   PositionBits-1:0] position_v_q;
  logic        [        LogBits-1:0] log_u_q;
  logic        [        LogBits-1:0] log_v_q;
  logic signed [    LogDiffBits-1:0] log_diff_q;
  logic signed [     ScaledBits-1:0] scaled_high_q;
  logic signed [     ScaledBits-1:0] scaled_low_q;
  logic signed [     ScaledBits-1:0] scaled;
  logic        [                5:0] none_q;
  logic signed [        Cn0Bits-1:0] cn0_new;
  logic                              cn0_valid_new;

  assign ratio_length = slot_q[tag_q[StageRatio]].length;

  always_ff @(posedge clk_i) begin
    ratio_u_q <= RatioBits'($signed(
        {1'b0, narrow_new_q}
    )) - RatioBits'($signed(
        {1'b0, wide_new_q}
    ));
    short_v_q <= $signed(
        RatioBits'(wide_new_q) << (3'(slot_q[tag_q[StageRatio]].cfg.cn0_m) + 3'd1)
    ) - RatioBits'($signed(
        {1'b0, narrow_new_q}
    ));
    long_low_q <= (PowerBits + 2)'(wide_new_q) * ratio_length[2:0];
    long_high_q <= (PowerBits + 1)'(wide_new_q) * ratio_length[IntegLengthBits-1:3];
    narrow_ratio_q <= narrow_new_q;
  end

  always_ff @(posedge clk_i) begin
    ratio_u_d_q <= ratio_u_q;
    if (slot_q[tag_q[StageLongV]].long_dump) begin
      ratio_v_q <= $signed(RatioBits'(long_low_q) + (RatioBits'(long_high_q) << 3)) -
          RatioBits'($signed({1'b0, narrow_ratio_q}));
    end else begin
      ratio_v_q <= short_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    u_none_q <= ratio_u_d_q <= 0;
    v_none_q <= ratio_v_q <= 0;
    value_u_q <= ratio_u_d_q;
    value_v_q <= ratio_v_q;
    position_u_q <= leading_one(ratio_u_d_q);
    position_v_q <= leading_one(ratio_v_q);
    log_u_q <= log_value(value_u_q, position_u_q);
    log_v_q <= log_value(value_v_q, position_v_q);
    log_diff_q <= $signed({1'b0, log_u_q}) - $signed({1'b0, log_v_q});
    scaled_high_q <= (ScaledBits'(log_diff_q) <<< 9) + (ScaledBits'(log_diff_q) <<< 8);
    scaled_low_q <= (ScaledBits'(log_diff_q) <<< 1) + ScaledBits'(log_diff_q);
    none_q <= {none_q[3:0], v_none_q, u_none_q};
  end

  // Degrees of freedom: (L - 1) M min(nwin, 2^(k + 1) - 1) against 12
  logic [CountBits-1:0] dof_windows;
  logic [  DofBits-1:0] dof_q;

  always_comb begin
    dof_windows = slot_q[tag_q[StageLongV]].closed;
    if (slot_q[tag_q[StageLongV]].cfg.cn0_k < 4'd4) begin
      if (dof_windows > (CountBits'(2) << slot_q[tag_q[StageLongV]].cfg.cn0_k) - 1'b1) begin
        dof_windows = (CountBits'(2) << slot_q[tag_q[StageLongV]].cfg.cn0_k) - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    dof_q <= DofBits'(slot_q[tag_q[StageLongV]].dof_base) * DofBits'(dof_windows);
  end

  // CN0 = ((lg u - lg v) * 771) >>> 8, where 771 = 512 + 256 + 2 + 1. A
  // closed window of longer dumps sets CN0 only when the estimate is valid.
  assign scaled = scaled_high_q + scaled_low_q;

  always_comb begin
    cn0_new = slot_q[tag_q[StageCn0]].cn0;
    cn0_valid_new = slot_q[tag_q[StageCn0]].cn0_valid;
    if (slot_q[tag_q[StageCn0]].close) begin
      cn0_valid_new = !slot_q[tag_q[StageCn0]].long_dump || slot_q[tag_q[StageCn0]].cn0_valid
          || slot_q[tag_q[StageCn0]].dof_ok;
      if (!cn0_valid_new) begin
        cn0_new = slot_q[tag_q[StageCn0]].cn0;
      end else if (none_q[4]) begin
        cn0_new = Cn0Min;
      end else if (none_q[5]) begin
        cn0_new = Cn0Max;
      end else begin
        cn0_new = Cn0Bits'(scaled >>> 8);
      end
    end
  end

  // Slot buffer
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      slot_q[tag_next_q].cfg <= cfg_i;
      slot_q[tag_next_q].fll_valid <= fll_valid_i;
      slot_q[tag_next_q].keep_sign <= (cfg_i.pilot && wiped_i) || inside_bit_i;
      slot_q[tag_next_q].long_dump <= long_dump;
      slot_q[tag_next_q].add <= window_add;
      slot_q[tag_next_q].length <= length_i;
      slot_q[tag_next_q].dof_base <= DofBaseBits'(length_i - 1'b1) << (3'(cfg_i.cn0_m) + 3'd1);
      slot_q[tag_next_q].dof_ok <= 1'b0;
      slot_q[tag_next_q].lock_phase <= lock_phase_i;
      slot_q[tag_next_q].lock_freq <= lock_freq_i;
      slot_q[tag_next_q].close <= window_add && (count_new >= window_length);
      slot_q[tag_next_q].count <= count_new;
      slot_q[tag_next_q].window_shift <= window_shift;
      slot_q[tag_next_q].window_i <= window_first ? '0 : window_i_i;
      slot_q[tag_next_q].window_q <= window_first ? '0 : window_q_i;
      slot_q[tag_next_q].window_power <= window_first ? '0 : window_power_i;
      slot_q[tag_next_q].window_narrow <= window_first ? '0 : window_narrow_i;
      slot_q[tag_next_q].closed <= window_restart ? '0 : window_closed_i;
      slot_q[tag_next_q].narrow_filter <= window_restart ? '0 : narrow_filter_i;
      slot_q[tag_next_q].wide_filter <= window_restart ? '0 : wide_filter_i;
      slot_q[tag_next_q].cn0 <= cn0_i;
      slot_q[tag_next_q].cn0_valid <= !window_restart && cn0_valid_i;
    end
    if (valid_q[StageLockSum]) begin
      slot_q[tag_q[StageLockSum]].lock_phase <= lock_phase_new;
      slot_q[tag_q[StageLockSum]].lock_freq  <= lock_freq_new;
    end
    if (valid_q[StageFlags]) begin
      slot_q[tag_q[StageFlags]].phase_lock <= (slot_q[tag_q[StageFlags]].lock_phase >> 8)
          < LockBits'(slot_q[tag_q[StageFlags]].cfg.phase_thresh);
      slot_q[tag_q[StageFlags]].freq_lock <= (slot_q[tag_q[StageFlags]].lock_freq >> 8)
          < LockBits'(slot_q[tag_q[StageFlags]].cfg.freq_thresh);
    end
    if (valid_q[StageWindowSum+1]) begin
      slot_q[tag_q[StageWindowSum+1]].window_i <= window_i_q;
      slot_q[tag_q[StageWindowSum+1]].window_q <= window_q_q;
    end
    if (valid_q[StageNarrow]) begin
      if (slot_q[tag_q[StageNarrow]].long_dump) begin
        slot_q[tag_q[StageNarrow]].window_shift  <= long_shift;
        slot_q[tag_q[StageNarrow]].window_power  <= long_wide;
        slot_q[tag_q[StageNarrow]].window_narrow <= long_narrow;
      end else begin
        slot_q[tag_q[StageNarrow]].window_power <= window_power_q;
      end
    end
    if (valid_q[StageRatio]) begin
      slot_q[tag_q[StageRatio]].narrow_filter <= slot_q[tag_q[StageRatio]].close ? narrow_new_q
                                                                  : slot_q[tag_q[StageRatio]].narrow_filter;
      slot_q[tag_q[StageRatio]].wide_filter <= slot_q[tag_q[StageRatio]].close ? wide_new_q
                                                                : slot_q[tag_q[StageRatio]].wide_filter;
    end
    if (valid_q[StageRatio] && slot_q[tag_q[StageRatio]].close
        && slot_q[tag_q[StageRatio]].closed != ClosedMax) begin
      slot_q[tag_q[StageRatio]].closed <= slot_q[tag_q[StageRatio]].closed + 1'b1;
    end
    if (valid_q[StageDof]) begin
      slot_q[tag_q[StageDof]].dof_ok <= dof_q >= DofNeeded;
    end
    if (valid_q[StageCn0]) begin
      slot_q[tag_q[StageCn0]].cn0 <= cn0_new;
      slot_q[tag_q[StageCn0]].cn0_valid <= cn0_valid_new;
    end
    if (valid_q[StageCodeLock]) begin
      slot_q[tag_q[StageCodeLock]].code_lock <= slot_q[tag_q[StageCodeLock]].cn0
          >= slot_q[tag_q[StageCodeLock]].cfg.cn0_thresh;
    end
  end

  // Results. A closed window leaves empty.
  assign valid_o = valid_q[Stages];
  assign lock_phase_o = slot_q[tag_q[Stages]].lock_phase;
  assign lock_freq_o = slot_q[tag_q[Stages]].lock_freq;
  assign window_count_o = slot_q[tag_q[Stages]].close ? '0 : slot_q[tag_q[Stages]].count;
  assign window_shift_o = slot_q[tag_q[Stages]].window_shift;
  assign window_i_o = slot_q[tag_q[Stages]].close ? '0 : slot_q[tag_q[Stages]].window_i;
  assign window_q_o = slot_q[tag_q[Stages]].close ? '0 : slot_q[tag_q[Stages]].window_q;
  assign window_power_o = slot_q[tag_q[Stages]].close ? '0 : slot_q[tag_q[Stages]].window_power;
  assign window_narrow_o = slot_q[tag_q[Stages]].close ? '0 : slot_q[tag_q[Stages]].window_narrow;
  assign window_closed_o = slot_q[tag_q[Stages]].closed;
  assign cn0_valid_o = slot_q[tag_q[Stages]].cn0_valid;
  assign narrow_filter_o = slot_q[tag_q[Stages]].narrow_filter;
  assign wide_filter_o = slot_q[tag_q[Stages]].wide_filter;
  assign cn0_o = slot_q[tag_q[Stages]].cn0;
  assign phase_lock_o = slot_q[tag_q[Stages]].phase_lock;
  assign freq_lock_o = slot_q[tag_q[Stages]].freq_lock;
  assign code_lock_o = slot_q[tag_q[Stages]].code_lock;

`ifndef SYNTHESIS
  if (Latency != Stages) begin : gen_latency_check
    $error("bz_loop_lock: latency is %0d cycles, not %0d", Stages, Latency);
  end

  logic in_reset;

  assign in_reset = !rst_ni;

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_i |-> $countones(valid_q) < Slots)
  else $error("bz_loop_lock: slot buffer overrun");

  a_window_count :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_i |-> (window_count_i < CountBits'(16)))
  else $error("bz_loop_lock: window count %0d out of range", window_count_i);
`endif

endmodule

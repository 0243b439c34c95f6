// Loop discriminators: the front half of the loop processor
//
// A loop dump runs down a fixed 40-cycle schedule. Its taps are normalized,
// its five tap vectors and the FLL vector share one pipelined CORDIC in
// consecutive slots, the FLL and the dot-product discriminator share one
// multiplier bank, and the code discriminator ends in a pipelined divider.
// Dumps come at least eight cycles apart, so a register loaded at one step
// of the schedule holds for the eight cycles that follow it, and a dump uses
// each shared unit within seven cycles, out of the way of its neighbours.
module bz_loop_front
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         job_valid_i,
    input bz_slot_job_t job_i      [Cfg.num_slices],

    input logic         dump_valid_i,
    // The loops need neither the noise tap nor the filter settings here.
    // verilator lint_off UNUSEDSIGNAL
    input bz_dump_t     dump_i,
    input bz_loop_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         drain_i,

    output logic          disc_valid_o,
    output bz_loop_disc_t disc_o,
    output logic          drain_o,

    output logic [GenBits-1:0] start_generation_o[NumChans]
);

  localparam int unsigned AccTapBits = AccBits;
  localparam int unsigned NormBits = 15;
  localparam int unsigned MagBits = 18;
  localparam int unsigned MacInBits = 16;
  localparam int unsigned MacOutBits = 2 * MacInBits + 1;
  localparam int unsigned DivNumBits = 32;
  localparam int unsigned DivDenBits = 31;
  localparam int unsigned DivQuotBits = LoopErrBits - 1;

  // Unit latencies
  localparam int unsigned LatNorm = 2;
  localparam int unsigned LatFll = 3;
  localparam int unsigned LatMac = 4;
  localparam int unsigned LatCordic = 15;
  localparam int unsigned LatDiv = DivQuotBits + 2;

  // Schedule, in cycles after dump_valid_i
  localparam int unsigned AtTaps = 1 + LatNorm;
  localparam int unsigned AtFllDone = 1 + LatFll;
  localparam int unsigned AtMacFll = AtTaps;
  localparam int unsigned AtCordicE = AtTaps;
  localparam int unsigned AtCordicL = AtTaps + 1;
  localparam int unsigned AtCordicVe = AtTaps + 2;
  localparam int unsigned AtCordicVl = AtTaps + 3;
  localparam int unsigned AtCordicP = AtTaps + 4;
  localparam int unsigned AtFllNorm = AtMacFll + LatMac;
  localparam int unsigned AtCordicFll = AtFllNorm + LatNorm;
  localparam int unsigned AtMeta2 = 8;
  localparam int unsigned AtMacDot = 10;
  localparam int unsigned AtMeta3 = 16;
  localparam int unsigned AtDotDone = AtMacDot + LatMac;
  localparam int unsigned AtMagE = AtCordicE + LatCordic;
  localparam int unsigned AtMagL = AtCordicL + LatCordic;
  localparam int unsigned AtMagVe = AtCordicVe + LatCordic;
  localparam int unsigned AtMagVl = AtCordicVl + LatCordic;
  localparam int unsigned AtMagP = AtCordicP + LatCordic;
  localparam int unsigned AtAngleFll = AtCordicFll + LatCordic;
  localparam int unsigned AtDivIn = AtMagP;
  localparam int unsigned AtMeta4 = 24;
  localparam int unsigned AtMeta5 = 32;
  localparam int unsigned Latency = AtDivIn + 1 + LatDiv;

  // Tap positions in the normalization set, I then Q
  localparam int unsigned NumTapPos = 5;
  localparam int unsigned PosVe = 0;
  localparam int unsigned PosE = 1;
  localparam int unsigned PosP = 2;
  localparam int unsigned PosL = 3;
  localparam int unsigned PosVl = 4;

  typedef struct packed {
    logic hrc;
    logic dot;
    logic pilot_arctan;
  } mode_t;

  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    logic [GenBits-1:0]         generation;
    bz_index_t                  end_index;
    logic [IntegLengthBits-1:0] length;
    logic                       wiped;
    logic                       pilot;
    logic [7:0]                 coasted;
    bz_period_power_t           power;
    logic [BitPeriodBits-1:0]   bit_periods;
    mode_t                      mode;
  } entry_t;

  logic          [     GenBits-1:0] start_generation_q    [   NumChans];
  logic          [     GenBits-1:0] dump_start_generation;
  logic                             component_dump;
  logic                             loop_dump;
  logic          [       Latency:1] stage_q;
  logic          [       Latency:0] drain_q;

  entry_t                           entry_q;
  logic signed   [  AccTapBits-1:0] tap_q                 [2*NumTapPos];
  logic signed   [  AccTapBits-1:0] tap                   [2*NumTapPos];

  logic                             taps_valid;
  logic signed   [    NormBits-1:0] norm_tap              [2*NumTapPos];
  logic          [LoopNormBits-1:0] tap_shift;

  logic signed   [ LoopErrBits-1:0] history_i;
  logic signed   [ LoopErrBits-1:0] history_q;
  logic                             fll_done;
  logic                             hold;
  logic                             fll_valid;
  logic                             inside_bit;
  logic                             bit_start;

  logic                             mac_valid;
  logic                             mac_subtract;
  logic signed   [   MacInBits-1:0] mac_a                 [          4];
  logic signed   [   MacInBits-1:0] mac_b                 [          4];
  logic                             mac_done;
  logic signed   [  MacOutBits-1:0] mac_sum_a;
  logic signed   [  MacOutBits-1:0] mac_sum_b;

  logic signed   [  MacOutBits-1:0] fll_pair              [          2];
  logic                             fll_norm_done;
  logic signed   [    NormBits-1:0] fll_norm              [          2];
  // The FLL angle does not depend on the pair's scale.
  // verilator lint_off UNUSEDSIGNAL
  logic          [LoopNormBits-1:0] fll_shift;
  // verilator lint_on UNUSEDSIGNAL

  logic                             cordic_valid;
  logic signed   [    NormBits-1:0] cordic_x;
  logic signed   [    NormBits-1:0] cordic_y;
  logic                             cordic_done;
  logic          [     MagBits-1:0] cordic_mag;
  logic signed   [ LoopErrBits-1:0] cordic_atan;
  logic signed   [ LoopErrBits-1:0] cordic_atan2;

  bz_loop_disc_t                    meta2_q;
  bz_loop_disc_t                    meta3_q;
  bz_loop_disc_t                    meta4_q;
  bz_loop_disc_t                    meta5_q;
  mode_t                            mode2_q;
  mode_t                            mode3_q;
  logic signed   [   MacInBits-1:0] diff_i_q;
  logic signed   [   MacInBits-1:0] diff_q_q;

  logic          [     MagBits-1:0] mag_e_q;
  logic          [     MagBits-1:0] mag_ve_q;
  logic signed   [       MagBits:0] early_late_diff_q;
  logic          [       MagBits:0] early_late_sum_q;
  logic signed   [       MagBits:0] very_diff_q;
  logic signed   [  DivNumBits-1:0] dot_num_q;
  logic          [  DivDenBits-1:0] dot_den_q;
  logic signed   [  DivNumBits-1:0] dot_num_hold_q;
  logic          [  DivDenBits-1:0] dot_den_hold_q;
  logic signed   [  DivNumBits-1:0] div_num;
  logic          [  DivDenBits-1:0] div_den;
  logic signed   [  DivNumBits-1:0] div_num_q;
  logic          [  DivDenBits-1:0] div_den_q;
  logic                             div_done;
  logic signed   [ LoopErrBits-1:0] code_err;
  logic signed   [ LoopErrBits-1:0] phase_err_q;
  logic signed   [ LoopErrBits-1:0] freq_err_q;

  // Generation of each channel's last START
  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_start_generation
    localparam int unsigned Slice = chan / Cfg.chans_per_slice;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        start_generation_q[chan] <= '0;
      end else if (job_valid_i && job_i[Slice].start
                   && (job_i[Slice].channel == ChanBits'(chan))) begin
        start_generation_q[chan] <= job_i[Slice].ctx.generation;
      end
    end
  end

  // A START in the dump's own cycle counts first, as it does for the FLL
  // history, which the dump reads a cycle later.
  always_comb begin
    dump_start_generation = '0;
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      if (dump_i.channel == ChanBits'(chan)) begin
        dump_start_generation = start_generation_q[chan];
      end
    end
    for (int unsigned slice = 0; slice < Cfg.num_slices; slice++) begin
      if (job_valid_i && job_i[slice].start && (job_i[slice].channel == dump_i.channel)) begin
        dump_start_generation = job_i[slice].ctx.generation;
      end
    end
  end

  assign start_generation_o = start_generation_q;

  // Dump intake. A dump of an older generation than the last START is
  // dropped from the schedule before it touches any state. Its taps are still
  // captured, which keeps the generation lookup off the enables of the wide
  // capture registers. One whose START lands after this point runs on, and
  // each of its write-backs checks the generation again.
  assign component_dump = dump_valid_i && cfg_i.enable
                       && (cfg_i.pilot ? dump_i.pilot_end : dump_i.data_end);
  assign loop_dump = component_dump && (dump_i.generation == dump_start_generation);

  always_comb begin
    for (int unsigned k = 0; k < 2 * NumTapPos; k++) begin
      tap[k] = '0;
    end
    if (cfg_i.pilot) begin
      tap[PosVe] = dump_i.sums[TAP_PILOT_VERY_EARLY].i;
      tap[PosE] = dump_i.sums[TAP_PILOT_EARLY].i;
      tap[PosP] = dump_i.sums[TAP_PILOT_PROMPT].i;
      tap[PosL] = dump_i.sums[TAP_PILOT_LATE].i;
      tap[PosVl] = dump_i.sums[TAP_PILOT_VERY_LATE].i;
      tap[NumTapPos+PosVe] = dump_i.sums[TAP_PILOT_VERY_EARLY].q;
      tap[NumTapPos+PosE] = dump_i.sums[TAP_PILOT_EARLY].q;
      tap[NumTapPos+PosP] = dump_i.sums[TAP_PILOT_PROMPT].q;
      tap[NumTapPos+PosL] = dump_i.sums[TAP_PILOT_LATE].q;
      tap[NumTapPos+PosVl] = dump_i.sums[TAP_PILOT_VERY_LATE].q;
    end else begin
      tap[PosE] = dump_i.sums[TAP_DATA_EARLY].i;
      tap[PosP] = dump_i.sums[TAP_DATA_PROMPT].i;
      tap[PosL] = dump_i.sums[TAP_DATA_LATE].i;
      tap[NumTapPos+PosE] = dump_i.sums[TAP_DATA_EARLY].q;
      tap[NumTapPos+PosP] = dump_i.sums[TAP_DATA_PROMPT].q;
      tap[NumTapPos+PosL] = dump_i.sums[TAP_DATA_LATE].q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (component_dump) begin
      tap_q <= tap;
      entry_q.channel <= dump_i.channel;
      entry_q.generation <= dump_i.generation;
      entry_q.end_index <= dump_i.end_index;
      entry_q.length <= cfg_i.pilot ? dump_i.pilot_length : dump_i.data_length;
      entry_q.wiped <= cfg_i.pilot ? dump_i.pilot_wiped : dump_i.data_wiped;
      entry_q.pilot <= cfg_i.pilot;
      entry_q.coasted <= dump_i.coasted;
      entry_q.power <= cfg_i.pilot ? dump_i.pilot_power : dump_i.data_power;
      entry_q.bit_periods <= cfg_i.cn0_bit;
      entry_q.mode.hrc <= cfg_i.pilot && (cfg_i.code_disc == CODE_DISC_HRC);
      entry_q.mode.dot <= cfg_i.code_disc == CODE_DISC_DOT;
      entry_q.mode.pilot_arctan <= cfg_i.pilot && dump_i.pilot_wiped;
    end
  end

  // Schedule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      drain_q <= '0;
    end else begin
      stage_q <= {stage_q[Latency-1:1], loop_dump};
      drain_q <= {drain_q[Latency-1:0], drain_i};
    end
  end

  // Tap normalization
  bz_loop_norm #(
      .NumValues(2 * NumTapPos),
      .InBits   (AccTapBits),
      .OutBits  (NormBits),
      .ShiftBits(LoopNormBits)
  ) u_tap_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage_q[1]),
      .value_i(tap_q),
      .valid_o(taps_valid),
      .value_o(norm_tap),
      .shift_o(tap_shift)
  );

  // FLL history and coasting
  bz_loop_fll #(
      .Cfg(Cfg)
  ) u_fll (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_i             (job_i),
      .start_generation_i(start_generation_q),
      .dump_valid_i      (stage_q[1]),
      .channel_i         (entry_q.channel),
      .generation_i      (entry_q.generation),
      .end_index_i       (entry_q.end_index[31:0]),
      .coasted_i         (entry_q.coasted),
      .length_i          (entry_q.length),
      .wiped_i           (entry_q.wiped),
      .pilot_i           (entry_q.pilot),
      .bit_periods_i     (entry_q.bit_periods),
      .history_i_o       (history_i),
      .history_q_o       (history_q),
      .valid_o           (fll_done),
      .hold_o            (hold),
      .fll_valid_o       (fll_valid),
      .inside_bit_o      (inside_bit),
      .bit_start_o       (bit_start),
      .prompt_i_i        (LoopErrBits'(norm_tap[PosP])),
      .prompt_q_i        (LoopErrBits'(norm_tap[NumTapPos+PosP]))
  );

  // Multiplier bank: cross and dot products of the FLL, then the dot-product
  // discriminator
  always_comb begin
    mac_valid = stage_q[AtMacFll] || stage_q[AtMacDot];
    mac_subtract = stage_q[AtMacFll];
    if (stage_q[AtMacFll]) begin
      mac_a[0] = history_i;
      mac_b[0] = MacInBits'(norm_tap[NumTapPos+PosP]);
      mac_a[1] = history_q;
      mac_b[1] = MacInBits'(norm_tap[PosP]);
      mac_a[2] = history_i;
      mac_b[2] = MacInBits'(norm_tap[PosP]);
      mac_a[3] = history_q;
      mac_b[3] = MacInBits'(norm_tap[NumTapPos+PosP]);
    end else begin
      mac_a[0] = diff_i_q;
      mac_b[0] = meta2_q.prompt_i;
      mac_a[1] = diff_q_q;
      mac_b[1] = meta2_q.prompt_q;
      mac_a[2] = meta2_q.prompt_i;
      mac_b[2] = meta2_q.prompt_i;
      mac_a[3] = meta2_q.prompt_q;
      mac_b[3] = meta2_q.prompt_q;
    end
  end

  bz_loop_front_mac #(
      .InBits(MacInBits)
  ) u_mac (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (mac_valid),
      .subtract_i(mac_subtract),
      .a_i       (mac_a),
      .b_i       (mac_b),
      .valid_o   (mac_done),
      .sum_a_o   (mac_sum_a),
      .sum_b_o   (mac_sum_b)
  );

  // FLL pair normalization, dot first
  assign fll_pair[0] = mac_sum_b;
  assign fll_pair[1] = mac_sum_a;

  bz_loop_norm #(
      .NumValues(2),
      .InBits   (MacOutBits),
      .OutBits  (NormBits),
      .ShiftBits(LoopNormBits)
  ) u_fll_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage_q[AtFllNorm]),
      .value_i(fll_pair),
      .valid_o(fll_norm_done),
      .value_o(fll_norm),
      .shift_o(fll_shift)
  );

  // CORDIC slots
  always_comb begin
    cordic_valid = 1'b1;
    cordic_x = '0;
    cordic_y = '0;
    case (1'b1)
      stage_q[AtCordicE]: begin
        cordic_x = norm_tap[PosE];
        cordic_y = norm_tap[NumTapPos+PosE];
      end
      stage_q[AtCordicL]: begin
        cordic_x = norm_tap[PosL];
        cordic_y = norm_tap[NumTapPos+PosL];
      end
      stage_q[AtCordicVe]: begin
        cordic_x = norm_tap[PosVe];
        cordic_y = norm_tap[NumTapPos+PosVe];
      end
      stage_q[AtCordicVl]: begin
        cordic_x = norm_tap[PosVl];
        cordic_y = norm_tap[NumTapPos+PosVl];
      end
      stage_q[AtCordicP]: begin
        cordic_x = norm_tap[PosP];
        cordic_y = norm_tap[NumTapPos+PosP];
      end
      stage_q[AtCordicFll]: begin
        cordic_x = fll_norm[0];
        cordic_y = fll_norm[1];
      end
      default: cordic_valid = 1'b0;
    endcase
  end

  bz_loop_cordic #(
      .InBits   (NormBits),
      .WorkBits (MagBits),
      .AngleBits(LoopErrBits),
      .Steps    (14)
  ) u_cordic (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(cordic_valid),
      .x_i    (cordic_x),
      .y_i    (cordic_y),
      .valid_o(cordic_done),
      .mag_o  (cordic_mag),
      .atan_o (cordic_atan),
      .atan2_o(cordic_atan2)
  );

  // Dump fields for the output, carried in steps of at most eight cycles
  always_ff @(posedge clk_i) begin
    if (stage_q[AtMeta2]) begin
      meta2_q <= '{
          channel: entry_q.channel,
          generation: entry_q.generation,
          end_index: entry_q.end_index,
          length: entry_q.length,
          wiped: entry_q.wiped,
          hold: hold,
          code_err: '0,
          phase_err: '0,
          fll_valid: fll_valid,
          freq_err: '0,
          prompt_i: LoopErrBits'(norm_tap[PosP]),
          prompt_q: LoopErrBits'(norm_tap[NumTapPos+PosP]),
          shift: tap_shift,
          inside_bit: inside_bit,
          bit_start: bit_start,
          coasted: entry_q.coasted != '0,
          power: entry_q.power
      };
      mode2_q <= entry_q.mode;
      diff_i_q <= MacInBits'(norm_tap[PosE]) - MacInBits'(norm_tap[PosL]);
      diff_q_q <= MacInBits'(norm_tap[NumTapPos+PosE]) - MacInBits'(norm_tap[NumTapPos+PosL]);
    end
    if (stage_q[AtMeta3]) begin
      meta3_q <= meta2_q;
      mode3_q <= mode2_q;
      dot_num_hold_q <= dot_num_q;
      dot_den_hold_q <= dot_den_q;
    end
    if (stage_q[AtMeta4]) begin
      meta4_q <= meta3_q;
      meta4_q.phase_err <= phase_err_q;
    end
    if (stage_q[AtMeta5]) begin
      meta5_q <= meta4_q;
      meta5_q.freq_err <= freq_err_q;
    end
  end

  // Tap magnitudes into the code discriminator
  always_ff @(posedge clk_i) begin
    if (stage_q[AtMagE]) begin
      mag_e_q <= cordic_mag;
    end
    if (stage_q[AtMagL]) begin
      early_late_diff_q <= $signed({1'b0, mag_e_q}) - $signed({1'b0, cordic_mag});
      early_late_sum_q  <= {1'b0, mag_e_q} + {1'b0, cordic_mag};
    end
    if (stage_q[AtMagVe]) begin
      mag_ve_q <= cordic_mag;
    end
    if (stage_q[AtMagVl]) begin
      very_diff_q <= $signed({1'b0, mag_ve_q}) - $signed({1'b0, cordic_mag});
    end
    if (stage_q[AtDotDone]) begin
      dot_num_q <= DivNumBits'(mac_sum_a);
      dot_den_q <= DivDenBits'(mac_sum_b);
    end
  end

  always_comb begin
    if (mode3_q.dot) begin
      div_num = dot_num_hold_q;
      div_den = dot_den_hold_q;
    end else if (mode3_q.hrc) begin
      div_num = (DivNumBits'(early_late_diff_q) <<< 1) - DivNumBits'(very_diff_q);
      div_den = DivDenBits'({cordic_mag, 1'b0});
    end else begin
      div_num = DivNumBits'(early_late_diff_q);
      div_den = DivDenBits'(early_late_sum_q);
    end
  end

  // Phase and frequency errors
  always_ff @(posedge clk_i) begin
    if (stage_q[AtDivIn]) begin
      div_num_q <= div_num;
      div_den_q <= div_den;
    end
    if (stage_q[AtMagP]) begin
      phase_err_q <= mode3_q.pilot_arctan ? cordic_atan2 : cordic_atan;
    end
    if (stage_q[AtAngleFll]) begin
      freq_err_q <= mode3_q.pilot_arctan ? cordic_atan2 : cordic_atan;
    end
  end

  // Code discriminator division
  bz_loop_div #(
      .NumBits (DivNumBits),
      .DenBits (DivDenBits),
      .QuotBits(DivQuotBits)
  ) u_div (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage_q[AtDivIn+1]),
      .num_i  (div_num_q),
      .den_i  (div_den_q),
      .valid_o(div_done),
      .quot_o (code_err)
  );

  // Outputs
  always_comb begin
    disc_o = meta5_q;
    disc_o.code_err = code_err;
  end

  assign disc_valid_o = div_done;
  assign drain_o = drain_q[Latency];

  // Schedule checks: a shared unit is used within seven cycles, and a value
  // is read within the eight cycles after its register is loaded
  function automatic logic held(int unsigned loaded, int unsigned read);
    return (read > loaded) && (read <= loaded + 8);
  endfunction

  if (AtCordicFll - AtCordicE >= 8 || AtMacDot - AtMacFll >= 8) begin : gen_share_check
    $error("bz_loop_front: a shared unit is used over more than seven cycles");
  end

  if (!held(
          AtMeta2, AtMacDot
      ) || !held(
          AtMeta2, AtMeta3
      ) || !held(
          AtDotDone, AtMeta3
      ) || !held(
          AtMeta3, AtDivIn
      ) || !held(
          AtMeta3, AtAngleFll
      ) || !held(
          AtMagP, AtMeta4
      ) || !held(
          AtMeta4, AtMeta5
      ) || !held(
          AtAngleFll, AtMeta5
      ) || !held(
          AtMeta5, Latency
      )) begin : gen_hold_check
    $error("bz_loop_front: a schedule register is read after it may change");
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  for (genvar gap = 1; gap < 8; gap++) begin : gen_dump_spacing
    a_dump_spacing :
    assert property (@(posedge clk_i) disable iff (in_reset) dump_valid_i |-> !$past(
        dump_valid_i, gap
    ))
    else $error("bz_loop_front: two dumps within %0d cycles", gap);
  end

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (in_reset) $countones(stage_q) <= (Latency + 7) / 8)
  else $error("bz_loop_front: %0d dumps in flight", $countones(stage_q));

  a_no_disc_without_dump :
  assert property (@(posedge clk_i) disable iff (in_reset) disc_valid_o |-> stage_q[Latency])
  else $error("bz_loop_front: discriminator output without a loop dump");

  a_disc_for_every_dump :
  assert property (@(posedge clk_i) disable iff (in_reset) stage_q[Latency] |-> disc_valid_o)
  else $error("bz_loop_front: loop dump lost in the pipeline");

  a_units_on_schedule :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (taps_valid == stage_q[AtTaps]) && (fll_done == stage_q[AtFllDone])
      && (fll_norm_done == stage_q[AtFllNorm + LatNorm])
      && (mac_done == (stage_q[AtMacFll + LatMac] || stage_q[AtDotDone])))
  else $error("bz_loop_front: a unit's result is off the schedule");

  a_one_cordic_slot :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(
      {
        stage_q[AtCordicE],
        stage_q[AtCordicL],
        stage_q[AtCordicVe],
        stage_q[AtCordicVl],
        stage_q[AtCordicP],
        stage_q[AtCordicFll]
      }
  ))
  else $error("bz_loop_front: two vectors for one CORDIC slot");

  a_cordic_on_schedule :
  assert property (@(posedge clk_i) disable iff (in_reset)
    cordic_done == (stage_q[AtMagE] || stage_q[AtMagL] || stage_q[AtMagVe] || stage_q[AtMagVl]
                    || stage_q[AtMagP] || stage_q[AtAngleFll]))
  else $error("bz_loop_front: CORDIC result off the schedule");

  a_dot_terms_fit :
  assert property (@(posedge clk_i) disable iff (in_reset)
    stage_q[AtDotDone] |-> (mac_sum_a[MacOutBits-1:DivNumBits-1] == '0
                            || mac_sum_a[MacOutBits-1:DivNumBits-1] == '1)
                        && (mac_sum_b[MacOutBits-1:DivDenBits] == '0))
  else $error("bz_loop_front: dot-product terms beyond the divider range");

  a_code_terms_fit :
  assert property (@(posedge clk_i) disable iff (in_reset)
    stage_q[AtDivIn] |-> (div_num != {1'b1, {(DivNumBits - 1) {1'b0}}}))
  else $error("bz_loop_front: code discriminator numerator out of range");
`endif

endmodule

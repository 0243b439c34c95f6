// Carrier and code loop filters of one dump, with carrier aiding.
// A dump stays in the pipeline longer than the eight cycles between dumps,
// so its settings, state and later results wait in a four-entry slot buffer
// that the stages address by the dump's tag. The 64-bit sums run through
// bz_loop_add in two halves and the products through bz_loop_mul.
module bz_loop_filter
  import bz_pkg::*;
#(
    parameter int unsigned Latency = 22
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                valid_i,
    input logic                                mark_i,
    // The mode, lock and C/N0 fields belong to bz_loop_lock and the front half.
    // verilator lint_off UNUSEDSIGNAL
    input bz_loop_cfg_t                        cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic         [ IntegLengthBits-1:0] length_i,
    input logic signed  [     LoopErrBits-1:0] phase_err_i,
    input logic signed  [     LoopErrBits-1:0] code_err_i,
    input logic                                fll_valid_i,
    input logic signed  [     LoopErrBits-1:0] freq_err_i,
    input logic         [                63:0] freq_int_i,
    input logic         [                63:0] third_int_i,
    input logic         [                63:0] code_int_i,
    input logic signed  [       PhaseBits-1:0] rate0_i,
    input logic         [CodeFractionBits-1:0] code_rate0_i,

    output logic                               valid_o,
    output logic                               mark_o,
    output logic        [                63:0] freq_int_o,
    output logic        [                63:0] third_int_o,
    output logic        [                63:0] code_int_o,
    output logic signed [       PhaseBits-1:0] rate0_o,
    output logic        [CodeFractionBits-1:0] code_rate0_o,
    output logic signed [       PhaseBits-1:0] rate_o,
    output logic        [CodeFractionBits-1:0] code_rate_o
);

  localparam int unsigned Stages = 22;
  localparam int unsigned Slots = 4;
  localparam int unsigned TagBits = 2;
  localparam int unsigned GainFieldBits = 17;
  localparam int unsigned GainBits = GainFieldBits + 1;
  localparam int unsigned AidRatioBits = LoopGainBits + 1;
  localparam int unsigned LengthGainBits = GainFieldBits + IntegLengthBits + 1;
  localparam int unsigned TermBits = 64;
  localparam int unsigned CodeLoopBits = 40;
  localparam int unsigned AidProductBits = AidRatioBits + PhaseBits;
  localparam int unsigned AidShift = 15;
  localparam int unsigned CodeSumBits = 42;
  localparam int unsigned CodeSumLowBits = CodeSumBits / 2;
  localparam int unsigned CodeSumHighBits = CodeSumBits - CodeSumLowBits;
  localparam logic [CodeSumBits-1:0] CodeRateMax = CodeSumBits'((64'd1 << 39) - 1);

  // Stage numbers, counted from the entry cycle
  localparam int unsigned StageProduct = 5;
  localparam int unsigned StageFirstSum = 6;
  localparam int unsigned StageSecondSum = 8;
  localparam int unsigned StageThirdSum = 10;
  localparam int unsigned StageFreqSum = 13;
  localparam int unsigned StageRateSum = 15;
  localparam int unsigned StageRate = 16;
  localparam int unsigned StageAid = 20;
  localparam int unsigned StageCodeRate = 21;

  typedef struct packed {
    logic [LoopShiftBits-1:0]       pll_k1_shift;
    logic [LoopShiftBits-1:0]       pll_k2_shift;
    logic [LoopShiftBits-1:0]       pll_k3_shift;
    logic [LoopShiftBits-1:0]       fll_k1_shift;
    logic [LoopShiftBits-1:0]       fll_k2_shift;
    logic [LoopShiftBits-1:0]       dll_k1_shift;
    logic [LoopShiftBits-1:0]       dll_k2_shift;
    logic [LoopGainBits-1:0]        aid_ratio;
    logic signed [PhaseBits-1:0]    ext_aiding;
    logic [IntegLengthBits-1:0]     length;
    logic [63:0]                    freq_int;
    logic [63:0]                    third_int;
    logic [63:0]                    code_int;
    logic signed [PhaseBits-1:0]    rate0;
    logic [CodeFractionBits-1:0]    code_rate0;
    logic [TermBits-1:0]            term_pll_k1;
    logic [TermBits-1:0]            term_fll_k1;
    logic [TermBits-1:0]            term_fll_k2;
    logic [TermBits-1:0]            term_dll_k1;
    logic [63:0]                    third_new;
    logic [63:0]                    code_new;
    logic [63:0]                    freq_new;
    logic signed [CodeLoopBits-1:0] code_loop;
    logic signed [PhaseBits-1:0]    rate;
  } slot_t;

  // Packed, so that synthesis keeps it as flops rather than take it for a
  // memory over the flow's 4,096-bit limit
  slot_t [  Slots-1:0]              slot_q;
  logic  [TagBits-1:0]              tag_next_q;
  logic  [   Stages:1]              valid_q;
  logic  [   Stages:1]              mark_q;
  logic  [   Stages:1][TagBits-1:0] tag_q;

  // Gains times L by shift-and-add
  function automatic logic [LengthGainBits-1:0] times_length(logic [GainFieldBits-1:0] gain,
                                                             logic [IntegLengthBits-1:0] length);
    logic [LengthGainBits-1:0] sum;
    sum = '0;
    for (int b = 0; b < IntegLengthBits; b++) begin
      if (length[b]) begin
        sum = sum + (LengthGainBits'(gain) << b);
      end
    end
    return sum;
  endfunction

  // One carry-save step, sum and carry of three 64-bit values
  function automatic logic [1:0][63:0] carry_save(logic [63:0] a, logic [63:0] b, logic [63:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  function automatic logic [TermBits-1:0] shifted_term(logic signed [TermBits-1:0] product,
                                                       logic [LoopShiftBits-1:0] shift);
    return product <<< shift;
  endfunction

  // Stage control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_next_q <= '0;
      valid_q <= '0;
      mark_q <= '0;
      tag_q <= '0;
    end else begin
      if (valid_i) begin
        tag_next_q <= tag_next_q + TagBits'(1);
      end
      valid_q <= {valid_q[Stages-1:1], valid_i};
      mark_q  <= {mark_q[Stages-1:1], mark_i};
      tag_q   <= {tag_q[Stages-1:1], tag_next_q};
    end
  end

  // Multiplier operands. A loop part that is switched off gets zero gains
  // and a zero integrator, so its sums come out as zero.
  logic                              fll_used;
  logic        [  GainFieldBits-1:0] entry_gain_q       [4];
  logic        [  GainFieldBits-1:0] entry_length_gain_q[3];
  logic        [IntegLengthBits-1:0] entry_length_q;
  logic signed [    LoopErrBits-1:0] entry_phase_err_q;
  logic signed [    LoopErrBits-1:0] entry_code_err_q;
  logic signed [    LoopErrBits-1:0] entry_freq_err_q;
  logic signed [       GainBits-1:0] gain_q             [4];
  logic signed [ LengthGainBits-1:0] length_gain_q      [3];
  logic signed [    LoopErrBits-1:0] phase_err_q;
  logic signed [    LoopErrBits-1:0] code_err_q;
  logic signed [    LoopErrBits-1:0] freq_err_q;

  assign fll_used = cfg_i.fll_enable && fll_valid_i;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      entry_gain_q[0] <= cfg_i.pll_k1.gain[GainFieldBits-1:0];
      entry_gain_q[1] <= cfg_i.fll_k1.gain[GainFieldBits-1:0];
      entry_gain_q[2] <= cfg_i.pll_third ? cfg_i.fll_k2.gain[GainFieldBits-1:0] : '0;
      entry_gain_q[3] <= cfg_i.dll_k1.gain[GainFieldBits-1:0];
      entry_length_gain_q[0] <= cfg_i.pll_k2.gain[GainFieldBits-1:0];
      entry_length_gain_q[1] <= cfg_i.pll_third ? cfg_i.pll_k3.gain[GainFieldBits-1:0] : '0;
      entry_length_gain_q[2] <= cfg_i.dll_second ? cfg_i.dll_k2.gain[GainFieldBits-1:0] : '0;
      entry_length_q <= length_i;
      entry_phase_err_q <= phase_err_i;
      entry_code_err_q <= code_err_i;
      entry_freq_err_q <= fll_used ? freq_err_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < 4; g++) begin
      gain_q[g] <= $signed({1'b0, entry_gain_q[g]});
    end
    for (int g = 0; g < 3; g++) begin
      length_gain_q[g] <= $signed(times_length(entry_length_gain_q[g], entry_length_q));
    end
    phase_err_q <= entry_phase_err_q;
    code_err_q  <= entry_code_err_q;
    freq_err_q  <= entry_freq_err_q;
  end

  // Products
  logic signed [      GainBits+LoopErrBits-1:0] product_pll_k1;
  logic signed [      GainBits+LoopErrBits-1:0] product_fll_k1;
  logic signed [      GainBits+LoopErrBits-1:0] product_fll_k2;
  logic signed [      GainBits+LoopErrBits-1:0] product_dll_k1;
  logic signed [LengthGainBits+LoopErrBits-1:0] product_pll_k2;
  logic signed [LengthGainBits+LoopErrBits-1:0] product_pll_k3;
  logic signed [LengthGainBits+LoopErrBits-1:0] product_dll_k2;

  bz_loop_mul #(
      .AWidth(GainBits),
      .BWidth(LoopErrBits)
  ) u_mul_pll_k1 (
      .clk_i    (clk_i),
      .a_i      (gain_q[0]),
      .b_i      (phase_err_q),
      .product_o(product_pll_k1)
  );

  bz_loop_mul #(
      .AWidth(GainBits),
      .BWidth(LoopErrBits)
  ) u_mul_fll_k1 (
      .clk_i    (clk_i),
      .a_i      (gain_q[1]),
      .b_i      (freq_err_q),
      .product_o(product_fll_k1)
  );

  bz_loop_mul #(
      .AWidth(GainBits),
      .BWidth(LoopErrBits)
  ) u_mul_fll_k2 (
      .clk_i    (clk_i),
      .a_i      (gain_q[2]),
      .b_i      (freq_err_q),
      .product_o(product_fll_k2)
  );

  bz_loop_mul #(
      .AWidth(GainBits),
      .BWidth(LoopErrBits)
  ) u_mul_dll_k1 (
      .clk_i    (clk_i),
      .a_i      (gain_q[3]),
      .b_i      (code_err_q),
      .product_o(product_dll_k1)
  );

  bz_loop_mul #(
      .AWidth(LengthGainBits),
      .BWidth(LoopErrBits)
  ) u_mul_pll_k2 (
      .clk_i    (clk_i),
      .a_i      (length_gain_q[0]),
      .b_i      (phase_err_q),
      .product_o(product_pll_k2)
  );

  bz_loop_mul #(
      .AWidth(LengthGainBits),
      .BWidth(LoopErrBits)
  ) u_mul_pll_k3 (
      .clk_i    (clk_i),
      .a_i      (length_gain_q[1]),
      .b_i      (phase_err_q),
      .product_o(product_pll_k3)
  );

  bz_loop_mul #(
      .AWidth(LengthGainBits),
      .BWidth(LoopErrBits)
  ) u_mul_dll_k2 (
      .clk_i    (clk_i),
      .a_i      (length_gain_q[2]),
      .b_i      (code_err_q),
      .product_o(product_dll_k2)
  );

  // Terms, shifted by their gain word's G
  logic [TermBits-1:0] term_pll_k2_q;
  logic [TermBits-1:0] term_pll_k3_q;
  logic [TermBits-1:0] term_dll_k2_q;

  always_ff @(posedge clk_i) begin
    term_pll_k2_q <= shifted_term(
        TermBits'(product_pll_k2), slot_q[tag_q[StageProduct]].pll_k2_shift
    );
    term_pll_k3_q <= shifted_term(
        TermBits'(product_pll_k3), slot_q[tag_q[StageProduct]].pll_k3_shift
    );
    term_dll_k2_q <= shifted_term(
        TermBits'(product_dll_k2), slot_q[tag_q[StageProduct]].dll_k2_shift
    );
  end

  // Integrator sums
  logic        [         63:0] freq_partial;
  logic        [         63:0] third_partial;
  logic        [         63:0] code_partial;
  logic        [         63:0] freq_partial_2;
  logic        [         63:0] third_full;
  logic        [         63:0] scaled_sum_q;
  logic        [         63:0] scaled_carry_q;
  logic        [         63:0] freq_new;
  // The shifts that follow drop the low bits of these sums.
  // verilator lint_off UNUSEDSIGNAL
  logic        [         63:0] code_full;
  logic        [         63:0] rate_full;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [PhaseBits-1:0] rate_q;

  bz_loop_add u_add_freq (
      .clk_i(clk_i),
      .a_i  (slot_q[tag_q[StageFirstSum]].freq_int),
      .b_i  (term_pll_k2_q),
      .sum_o(freq_partial)
  );

  bz_loop_add u_add_third (
      .clk_i(clk_i),
      .a_i  (slot_q[tag_q[StageFirstSum]].third_int),
      .b_i  (term_pll_k3_q),
      .sum_o(third_partial)
  );

  bz_loop_add u_add_code (
      .clk_i(clk_i),
      .a_i  (slot_q[tag_q[StageFirstSum]].code_int),
      .b_i  (term_dll_k2_q),
      .sum_o(code_partial)
  );


  bz_loop_add u_add_freq_fll (
      .clk_i(clk_i),
      .a_i  (freq_partial),
      .b_i  (slot_q[tag_q[StageSecondSum]].term_fll_k1),
      .sum_o(freq_partial_2)
  );

  bz_loop_add u_add_third_fll (
      .clk_i(clk_i),
      .a_i  (third_partial),
      .b_i  (slot_q[tag_q[StageSecondSum]].term_fll_k2),
      .sum_o(third_full)
  );

  bz_loop_add u_add_code_loop (
      .clk_i(clk_i),
      .a_i  (code_partial),
      .b_i  (slot_q[tag_q[StageSecondSum]].term_dll_k1),
      .sum_o(code_full)
  );


  // F' takes L * H' by shift-and-add. The five shifted copies of H' and the
  // partial F go through carry-save steps into one sum and one carry word,
  // so the only carry chain is the split adder that follows.
  logic [IntegLengthBits-1:0]       scale_length;
  logic [                5:0][63:0] scale_operand;
  logic [                1:0][63:0] scale_first;
  logic [                1:0][63:0] scale_second;
  logic [                1:0][63:0] scale_third;
  logic [                1:0][63:0] scale_last;

  assign scale_length = slot_q[tag_q[StageThirdSum]].length;

  always_comb begin
    scale_operand[0] = freq_partial_2;
    for (int b = 0; b < IntegLengthBits; b++) begin
      scale_operand[b+1] = scale_length[b] ? third_full << b : '0;
    end
  end

  assign scale_first  = carry_save(scale_operand[0], scale_operand[1], scale_operand[2]);
  assign scale_second = carry_save(scale_operand[3], scale_operand[4], scale_operand[5]);
  assign scale_third  = carry_save(scale_first[0], scale_first[1], scale_second[0]);
  assign scale_last   = carry_save(scale_third[0], scale_third[1], scale_second[1]);

  always_ff @(posedge clk_i) begin
    scaled_sum_q   <= scale_last[0];
    scaled_carry_q <= scale_last[1];
  end

  bz_loop_add u_add_freq_third (
      .clk_i(clk_i),
      .a_i  (scaled_sum_q),
      .b_i  (scaled_carry_q),
      .sum_o(freq_new)
  );

  bz_loop_add u_add_rate (
      .clk_i(clk_i),
      .a_i  (freq_new),
      .b_i  (slot_q[tag_q[StageFreqSum]].term_pll_k1),
      .sum_o(rate_full)
  );

  // Carrier rate with external aiding
  // The aiding is taken from its slot a cycle ahead, so the slot select stays
  // off the add. A slot is not rewritten while its dump is in the pipeline.
  logic signed [PhaseBits-1:0] ext_aiding_q;

  always_ff @(posedge clk_i) begin
    ext_aiding_q <= slot_q[tag_q[StageRateSum-1]].ext_aiding;
    rate_q <= $signed(rate_full[63:32]) + ext_aiding_q;
  end

  // Carrier aiding of the code loop
  logic signed [       PhaseBits-1:0] rate_change_q;
  logic signed [    AidRatioBits-1:0] aid_ratio_q;
  logic signed [  AidProductBits-1:0] aid_product;
  logic signed [     CodeSumBits-1:0] aid;
  logic        [  CodeSumLowBits+1:0] code_low_sum;
  logic        [  CodeSumLowBits-1:0] code_low_q;
  logic        [                 1:0] code_carry_q;
  logic        [ CodeSumHighBits-1:0] aid_high_q;
  logic signed [     CodeSumBits-1:0] code_sum;
  logic        [CodeFractionBits-1:0] code_rate_q;

  always_ff @(posedge clk_i) begin
    rate_change_q <= rate_q - slot_q[tag_q[StageRate]].rate0;
    aid_ratio_q   <= $signed({1'b0, slot_q[tag_q[StageRate]].aid_ratio});
  end

  bz_loop_mul #(
      .AWidth(AidRatioBits),
      .BWidth(PhaseBits)
  ) u_mul_aid (
      .clk_i    (clk_i),
      .a_i      (aid_ratio_q),
      .b_i      (rate_change_q),
      .product_o(aid_product)
  );

  // r0 + aid + rl in two halves, then the clamp
  assign aid = CodeSumBits'(aid_product >>> AidShift);
  assign code_low_sum = (CodeSumLowBits + 2)'(slot_q[tag_q[StageAid]].code_rate0[CodeSumLowBits-1:0])
                      + (CodeSumLowBits + 2)'(aid[CodeSumLowBits-1:0])
                      + (CodeSumLowBits + 2)'(slot_q[tag_q[StageAid]].code_loop[CodeSumLowBits-1:0]);

  always_ff @(posedge clk_i) begin
    code_low_q   <= code_low_sum[CodeSumLowBits-1:0];
    code_carry_q <= code_low_sum[CodeSumLowBits+:2];
    aid_high_q   <= aid[CodeSumBits-1:CodeSumLowBits];
  end

  always_comb begin
    logic [CodeSumHighBits-1:0] start_high;
    logic [CodeSumHighBits-1:0] loop_high;
    start_high = CodeSumHighBits'(slot_q[tag_q[StageCodeRate]].code_rate0 >> CodeSumLowBits);
    loop_high  = CodeSumHighBits'(slot_q[tag_q[StageCodeRate]].code_loop >>> CodeSumLowBits);
    code_sum   = {start_high + loop_high + aid_high_q + CodeSumHighBits'(code_carry_q), code_low_q};
  end

  always_ff @(posedge clk_i) begin
    if (code_sum < 0) begin
      code_rate_q <= '0;
    end else if (code_sum > $signed(CodeRateMax)) begin
      code_rate_q <= CodeFractionBits'(CodeRateMax);
    end else begin
      code_rate_q <= code_sum[CodeFractionBits-1:0];
    end
  end

  // Slot buffer
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      slot_q[tag_next_q].pll_k1_shift <= cfg_i.pll_k1.shift;
      slot_q[tag_next_q].pll_k2_shift <= cfg_i.pll_k2.shift;
      slot_q[tag_next_q].pll_k3_shift <= cfg_i.pll_k3.shift;
      slot_q[tag_next_q].fll_k1_shift <= cfg_i.fll_k1.shift;
      slot_q[tag_next_q].fll_k2_shift <= cfg_i.fll_k2.shift;
      slot_q[tag_next_q].dll_k1_shift <= cfg_i.dll_k1.shift;
      slot_q[tag_next_q].dll_k2_shift <= cfg_i.dll_k2.shift;
      slot_q[tag_next_q].aid_ratio <= cfg_i.carrier_aiding ? cfg_i.aid_ratio : '0;
      slot_q[tag_next_q].ext_aiding <= cfg_i.ext_aiding;
      slot_q[tag_next_q].length <= length_i;
      slot_q[tag_next_q].freq_int <= freq_int_i;
      slot_q[tag_next_q].third_int <= cfg_i.pll_third ? third_int_i : '0;
      slot_q[tag_next_q].code_int <= cfg_i.dll_second ? code_int_i : '0;
      slot_q[tag_next_q].rate0 <= rate0_i;
      slot_q[tag_next_q].code_rate0 <= code_rate0_i;
    end
    if (valid_q[StageProduct]) begin
      slot_q[tag_q[StageProduct]].term_pll_k1 <= shifted_term(
          TermBits'(product_pll_k1), slot_q[tag_q[StageProduct]].pll_k1_shift
      );
      slot_q[tag_q[StageProduct]].term_fll_k1 <= shifted_term(
          TermBits'(product_fll_k1), slot_q[tag_q[StageProduct]].fll_k1_shift
      );
      slot_q[tag_q[StageProduct]].term_fll_k2 <= shifted_term(
          TermBits'(product_fll_k2), slot_q[tag_q[StageProduct]].fll_k2_shift
      );
      slot_q[tag_q[StageProduct]].term_dll_k1 <= shifted_term(
          TermBits'(product_dll_k1), slot_q[tag_q[StageProduct]].dll_k1_shift
      );
    end
    if (valid_q[StageSecondSum]) begin
      slot_q[tag_q[StageSecondSum]].code_new <= code_partial;
    end
    if (valid_q[StageThirdSum]) begin
      slot_q[tag_q[StageThirdSum]].third_new <= third_full;
      slot_q[tag_q[StageThirdSum]].code_loop <= $signed(code_full[63:24]);
    end
    if (valid_q[StageFreqSum]) begin
      slot_q[tag_q[StageFreqSum]].freq_new <= freq_new;
    end
    if (valid_q[StageRate]) begin
      slot_q[tag_q[StageRate]].rate <= rate_q;
    end
  end

  // Results
  assign valid_o = valid_q[Stages];
  assign mark_o = mark_q[Stages];
  assign freq_int_o = slot_q[tag_q[Stages]].freq_new;
  assign third_int_o = slot_q[tag_q[Stages]].third_new;
  assign code_int_o = slot_q[tag_q[Stages]].code_new;
  assign rate0_o = slot_q[tag_q[Stages]].rate0;
  assign code_rate0_o = slot_q[tag_q[Stages]].code_rate0;
  assign rate_o = slot_q[tag_q[Stages]].rate;
  assign code_rate_o = code_rate_q;

`ifndef SYNTHESIS
  if (Latency != Stages) begin : gen_latency_check
    $error("bz_loop_filter: latency is %0d cycles, not %0d", Stages, Latency);
  end

  if (IntegLengthBits != 5) begin : gen_length_check
    $error("bz_loop_filter: the L * H' adder tree takes five length bits");
  end

  logic       in_reset;
  logic [5:0] since_valid_q;

  assign in_reset = !rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_valid_q <= '1;
    end else if (valid_i) begin
      since_valid_q <= '0;
    end else if (since_valid_q != '1) begin
      since_valid_q <= since_valid_q + 6'd1;
    end
  end

  // A record can lose one cycle to a dump's settings read, so records may
  // come seven cycles apart. A slot is reused by the fifth record after it,
  // which still comes after the first has left.
  a_record_spacing :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_i |-> since_valid_q >= 6'd6)
  else $error("bz_loop_filter: records closer than seven cycles");

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_i |-> !(valid_q[Stages:1] != '0 && $countones(
      valid_q
  ) >= Slots))
  else $error("bz_loop_filter: slot buffer overrun");
`endif

endmodule

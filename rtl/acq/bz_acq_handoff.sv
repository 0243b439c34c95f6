// Handoff of a passed job to a tracking channel. The target block, the
// carrier and code rates and the code phase at the target are formed one
// step at a time with sequential multipliers and remainders, every wide add
// split into two halves, and the START goes out on a valid/ready port. The
// job ends with the scheduler's answer, as late when the target lies 2^32 or
// more samples after the start of the capture, or as a gap when time was
// lost before the START was offered. A cancel withdraws a START that is not
// taken yet, and for a taken one asks the window to drop or leave it.
module bz_acq_handoff
  import bz_pkg::*;
  import bz_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job and peak
    input logic                                 start_i,
    input logic                                 stop_i,
    input logic                                 cancel_i,
    input logic                                 lost_i,
    input bz_acq_index_t                        tau_i,
    input logic          [      AcqBinBits-1:0] bin_i,
    input logic          [      AcqBinBits-1:0] bin_count_i,
    input logic          [                31:0] bin_center_i,
    input logic          [                31:0] bin_step_i,
    input logic          [                31:0] mix_rate_i,
    input logic          [                31:0] dec_rate_i,
    input logic          [CodeFractionBits-1:0] code_rate_i,
    input logic          [    CodeChipBits-1:0] code_length_i,
    input bz_index_t                            start_index_i,
    input bz_index_t                            block_i,

    // handoff settings
    input logic [        ChanBits-1:0] channel_i,
    input logic [                 7:0] lead_i,
    input logic [                31:0] carrier_if_i,
    input logic [CodeFractionBits-1:0] ho_code_rate_i,
    input logic [                17:0] aid_ratio_i,

    // START to the scheduler and its answer
    output logic                   handoff_valid_o,
    input  logic                   handoff_ready_i,
    output bz_acq_handoff_t        handoff_o,
    output logic                   cancel_o,
    input  logic                   result_valid_i,
    input  bz_acq_handoff_result_t result_i,

    output logic           done_o,
    output logic           idle_o,
    output logic           offered_o,
    output bz_acq_result_e result_o
);

  localparam int unsigned HalfBits = 32;
  localparam int unsigned RateHalfBits = CodeFractionBits / 2;
  localparam int unsigned LengthBits = CodeChipBits;
  localparam int unsigned MinLead = 4;
  localparam int unsigned AidBits = 18;
  localparam int unsigned AidShift = 15;
  localparam int unsigned DopplerBits = 32 + AidBits;

  typedef logic [HalfBits-1:0] half_t;
  typedef logic [RateHalfBits-1:0] rate_half_t;
  typedef logic [CodeFractionBits-1:0] rate_t;

  typedef enum logic [4:0] {
    HO_IDLE,
    HO_TARGET_LOW,
    HO_TARGET_HIGH,
    HO_BIN,
    HO_CARRIER,
    HO_CARRIER_ADD,
    HO_DOPPLER,
    HO_RATE_LOW,
    HO_RATE_HIGH,
    HO_DELTA_LOW,
    HO_DELTA_HIGH,
    HO_PHASE_PRODUCT,
    HO_PHASE_MODULO,
    HO_PHASE_LOW,
    HO_PHASE_HIGH,
    HO_PHASE_WRAP,
    HO_SEND,
    HO_WAIT
  } state_e;

  state_e state_q;
  logic cancel_q;

  // Operands held for the whole handoff
  bz_acq_index_t tau_q;
  logic signed [AcqBinBits:0] bin_offset_q;
  bz_index_t block_q;
  bz_index_t start_index_q;

  // Steps
  half_t target_low_q, target_high_q;
  logic target_carry_q;
  logic [31:0] rate_q;
  logic [31:0] rate_step_q;
  logic rate_down_q;
  logic [31:0] carrier_q;
  rate_half_t code_rate_low_q;
  logic code_rate_carry_q;
  rate_t code_rate_q;
  half_t delta_q;
  logic delta_borrow_q;
  logic [RateHalfBits:0] phase_low_q;
  rate_t phase_fraction_q;
  logic signed [LengthBits+1:0] phase_chip_q;

  logic [HalfBits:0] target_low_sum;
  bz_index_t block_samples;
  logic [HalfBits:0] delta_low;
  logic [HalfBits:0] delta_high;

  assign target_low_sum = {1'b0, block_q[HalfBits-1:0]}
      + (HalfBits + 1)'((lead_i < 8'(MinLead)) ? 8'(MinLead) : lead_i);
  assign block_samples = {target_high_q[HalfBits-7:0], target_low_q, 6'd0};
  assign delta_low = {1'b0, block_samples[HalfBits-1:0]} - {1'b0, start_index_q[HalfBits-1:0]};
  assign delta_high = {1'b0, block_samples[IndexBits-1:HalfBits]}
      - {1'b0, start_index_q[IndexBits-1:HalfBits]} - (HalfBits + 1)'(delta_borrow_q);

  // Sequential units
  logic carrier_start, carrier_busy, carrier_done;
  logic [63:0] carrier_product;
  logic doppler_start, doppler_busy, doppler_done;
  logic [DopplerBits-1:0] doppler_product;
  logic phase_start, advance_busy, advance_done, offset_busy, offset_done;
  logic [HalfBits+CodeFractionBits:0] advance_product;
  logic [AcqIndexBits+CodeFractionBits:0] offset_product;
  logic [HalfBits-1:0] advance_whole;
  logic [AcqIndexBits-1:0] offset_whole;
  rate_t advance_fraction;
  rate_t offset_fraction;
  logic modulo_start, advance_mod_busy, advance_mod_done, offset_mod_busy, offset_mod_done;
  logic [HalfBits-1:0] advance_quotient;
  logic [AcqIndexBits-1:0] offset_quotient;
  logic [LengthBits-1:0] advance_chips;
  logic [LengthBits-1:0] offset_chips;

  bz_acq_mul_seq #(
      .ABits (32),
      .BBits (32),
      .Signed(1'b1)
  ) u_carrier (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (carrier_start),
      .a_i      (rate_q),
      .b_i      (dec_rate_i),
      .busy_o   (carrier_busy),
      .done_o   (carrier_done),
      .product_o(carrier_product)
  );

  bz_acq_mul_seq #(
      .ABits (32),
      .BBits (AidBits),
      .Signed(1'b1)
  ) u_doppler (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (doppler_start),
      .a_i      (carrier_q - carrier_if_i),
      .b_i      (aid_ratio_i),
      .busy_o   (doppler_busy),
      .done_o   (doppler_done),
      .product_o(doppler_product)
  );

  // Each acquisition sample averages the beats it spans, so its peak stands
  // for the middle of them. Both products are therefore taken at the middle
  // of a sample, (2 delta + 1) and (2 tau + 1) times the rates, and carry one
  // more fraction bit, which is dropped.
  bz_acq_mul_seq #(
      .ABits(HalfBits + 1),
      .BBits(CodeFractionBits)
  ) u_advance (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (phase_start),
      .a_i      ({delta_q, 1'b1}),
      .b_i      (code_rate_q),
      .busy_o   (advance_busy),
      .done_o   (advance_done),
      .product_o(advance_product)
  );

  bz_acq_mul_seq #(
      .ABits(AcqIndexBits + 1),
      .BBits(CodeFractionBits)
  ) u_offset (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (phase_start),
      .a_i      ({tau_q, 1'b1}),
      .b_i      (code_rate_i),
      .busy_o   (offset_busy),
      .done_o   (offset_done),
      .product_o(offset_product)
  );

  assign advance_whole = advance_product[HalfBits+CodeFractionBits:CodeFractionBits+1];
  assign advance_fraction = advance_product[CodeFractionBits:1];
  assign offset_whole = offset_product[AcqIndexBits+CodeFractionBits:CodeFractionBits+1];
  assign offset_fraction = offset_product[CodeFractionBits:1];

  bz_acq_div_seq #(
      .DividendBits(HalfBits),
      .DivisorBits (LengthBits)
  ) u_advance_mod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (modulo_start),
      .dividend_i (advance_whole),
      .divisor_i  (code_length_i),
      .busy_o     (advance_mod_busy),
      .done_o     (advance_mod_done),
      .quotient_o (advance_quotient),
      .remainder_o(advance_chips)
  );

  bz_acq_div_seq #(
      .DividendBits(AcqIndexBits),
      .DivisorBits (LengthBits)
  ) u_offset_mod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (modulo_start),
      .dividend_i (offset_whole),
      .divisor_i  (code_length_i),
      .busy_o     (offset_mod_busy),
      .done_o     (offset_mod_done),
      .quotient_o (offset_quotient),
      .remainder_o(offset_chips)
  );

  // Code phase halves: fraction bits first, then whole chips with the borrow
  logic [RateHalfBits:0] fraction_low;
  logic [RateHalfBits:0] fraction_high;
  logic signed [LengthBits+1:0] chip_difference;

  assign fraction_low = {1'b0, advance_fraction[RateHalfBits-1:0]}
      - {1'b0, offset_fraction[RateHalfBits-1:0]};
  assign fraction_high = {1'b0, advance_fraction[CodeFractionBits-1:RateHalfBits]}
      - {1'b0, offset_fraction[CodeFractionBits-1:RateHalfBits]}
      - (RateHalfBits + 1)'(phase_low_q[RateHalfBits]);
  assign chip_difference = $signed(
      {2'b00, advance_chips}
  ) - $signed(
      {2'b00, offset_chips}
  ) - (LengthBits + 2)'(fraction_high[RateHalfBits]);

  // Doppler term, sign-extended to the code rate
  rate_t aid_term;
  logic [RateHalfBits:0] rate_low_sum;

  assign aid_term = rate_t'($signed(doppler_product[DopplerBits-1:AidShift]));
  assign rate_low_sum = {1'b0, ho_code_rate_i[RateHalfBits-1:0]} + {1'b0, aid_term[RateHalfBits-1:0]};

  // Time lost before the START is offered means the target block no longer
  // matches the capture's indices, so the job ends as a gap and sends nothing
  logic lost_before_offer;

  assign offered_o = state_q == HO_SEND || state_q == HO_WAIT;
  assign lost_before_offer = lost_i && ((state_q == HO_IDLE && start_i)
      || (state_q != HO_IDLE && !offered_o));

  // Sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HO_IDLE;
      carrier_start <= 1'b0;
      doppler_start <= 1'b0;
      phase_start <= 1'b0;
      modulo_start <= 1'b0;
      handoff_valid_o <= 1'b0;
      cancel_q <= 1'b0;
      done_o <= 1'b0;
      result_o <= ACQ_RESULT_NONE;
    end else begin
      carrier_start <= 1'b0;
      doppler_start <= 1'b0;
      phase_start <= 1'b0;
      modulo_start <= 1'b0;
      done_o <= 1'b0;
      // A stop ends the arithmetic, and a START once offered takes a cancel
      if (stop_i && !offered_o) begin
        state_q <= HO_IDLE;
      end else if (lost_before_offer) begin
        result_o <= ACQ_RESULT_GAP;
        done_o   <= 1'b1;
        state_q  <= HO_IDLE;
      end else begin
        case (state_q)
          HO_IDLE: begin
            if (start_i) begin
              state_q <= HO_TARGET_LOW;
            end
          end
          HO_TARGET_LOW: state_q <= HO_TARGET_HIGH;
          HO_TARGET_HIGH: state_q <= HO_BIN;
          HO_BIN: begin
            if (bin_offset_q == '0) begin
              if (dec_rate_i == '0) begin
                state_q <= HO_CARRIER_ADD;
              end else begin
                carrier_start <= 1'b1;
                state_q <= HO_CARRIER;
              end
            end
          end
          HO_CARRIER: begin
            if (carrier_done) begin
              state_q <= HO_CARRIER_ADD;
            end
          end
          HO_CARRIER_ADD: begin
            doppler_start <= 1'b1;
            state_q <= HO_DOPPLER;
          end
          HO_DOPPLER: begin
            if (doppler_done) begin
              state_q <= HO_RATE_LOW;
            end
          end
          HO_RATE_LOW: state_q <= HO_RATE_HIGH;
          HO_RATE_HIGH: state_q <= HO_DELTA_LOW;
          HO_DELTA_LOW: state_q <= HO_DELTA_HIGH;
          HO_DELTA_HIGH: begin
            if (delta_high[HalfBits:0] != '0) begin
              result_o <= ACQ_RESULT_HO_LATE;
              done_o   <= 1'b1;
              state_q  <= HO_IDLE;
            end else begin
              phase_start <= 1'b1;
              state_q <= HO_PHASE_PRODUCT;
            end
          end
          HO_PHASE_PRODUCT: begin
            if (!advance_busy && !offset_busy && !phase_start) begin
              modulo_start <= 1'b1;
              state_q <= HO_PHASE_MODULO;
            end
          end
          HO_PHASE_MODULO: begin
            if (!advance_mod_busy && !offset_mod_busy && !modulo_start) begin
              state_q <= HO_PHASE_LOW;
            end
          end
          HO_PHASE_LOW: state_q <= HO_PHASE_HIGH;
          HO_PHASE_HIGH: state_q <= HO_PHASE_WRAP;
          HO_PHASE_WRAP: begin
            handoff_valid_o <= 1'b1;
            state_q <= HO_SEND;
          end
          // A cancel in the cycle of the take counts as after it
          HO_SEND: begin
            if (handoff_ready_i) begin
              handoff_valid_o <= 1'b0;
              cancel_q <= cancel_i;
              state_q <= HO_WAIT;
            end else if (cancel_i) begin
              handoff_valid_o <= 1'b0;
              result_o <= ACQ_RESULT_ABORTED;
              done_o <= 1'b1;
              state_q <= HO_IDLE;
            end
          end
          // An answer in the cycle of a cancel ends the job as it is
          default: begin
            if (result_valid_i) begin
              if (result_i.applied) begin
                result_o <= ACQ_RESULT_HO_APPLIED;
              end else if (result_i.late) begin
                result_o <= ACQ_RESULT_HO_LATE;
              end else if (result_i.lost) begin
                result_o <= ACQ_RESULT_HO_LOST;
              end else if (result_i.withdrawn) begin
                result_o <= ACQ_RESULT_ABORTED;
              end else if (result_i.pending) begin
                result_o <= ACQ_RESULT_HO_ABORTED;
              end else begin
                result_o <= ACQ_RESULT_HO_BUSY;
              end
              cancel_q <= 1'b0;
              done_o   <= 1'b1;
              state_q  <= HO_IDLE;
            end else if (cancel_i) begin
              cancel_q <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign idle_o = state_q == HO_IDLE && !carrier_busy && !doppler_busy && !advance_busy
      && !offset_busy && !advance_mod_busy && !offset_mod_busy;

  // Datapath
  always_ff @(posedge clk_i) begin
    case (state_q)
      HO_IDLE: begin
        if (start_i) begin
          tau_q <= tau_i;
          block_q <= block_i;
          start_index_q <= start_index_i;
          bin_offset_q <= $signed({1'b0, bin_i}) - $signed({2'b00, bin_count_i[AcqBinBits-1:1]});
          rate_q <= bin_center_i;
        end
      end
      // The bin step is inverted here, a cycle ahead of the bin walk, so the
      // walk adds a local register and not the configuration's net. The +1 of
      // the negation goes in as the walk's carry.
      HO_TARGET_LOW: begin
        target_low_q   <= target_low_sum[HalfBits-1:0];
        target_carry_q <= target_low_sum[HalfBits];
        rate_step_q    <= (bin_offset_q < 0) ? ~bin_step_i : bin_step_i;
        rate_down_q    <= bin_offset_q < 0;
      end
      HO_TARGET_HIGH: begin
        target_high_q <= block_q[IndexBits-1:HalfBits] + half_t'(target_carry_q);
      end
      HO_BIN: begin
        if (bin_offset_q != '0) begin
          rate_q <= rate_q + rate_step_q + 32'(rate_down_q);
        end
        if (bin_offset_q > 0) begin
          bin_offset_q <= bin_offset_q - 1'b1;
        end else if (bin_offset_q < 0) begin
          bin_offset_q <= bin_offset_q + 1'b1;
        end
      end
      HO_CARRIER_ADD: begin
        carrier_q <= mix_rate_i + ((dec_rate_i == '0) ? rate_q : carrier_product[63:32]);
      end
      HO_RATE_LOW: begin
        code_rate_low_q   <= rate_low_sum[RateHalfBits-1:0];
        code_rate_carry_q <= rate_low_sum[RateHalfBits];
      end
      HO_RATE_HIGH: begin
        code_rate_q <= {
          ho_code_rate_i[CodeFractionBits-1:RateHalfBits] + aid_term[CodeFractionBits-1:RateHalfBits]
              + rate_half_t'(code_rate_carry_q),
          code_rate_low_q
        };
      end
      HO_DELTA_LOW: begin
        delta_q <= delta_low[HalfBits-1:0];
        delta_borrow_q <= delta_low[HalfBits];
      end
      HO_PHASE_LOW: begin
        phase_low_q <= fraction_low;
      end
      HO_PHASE_HIGH: begin
        phase_fraction_q <= {fraction_high[RateHalfBits-1:0], phase_low_q[RateHalfBits-1:0]};
        phase_chip_q <= chip_difference;
      end
      HO_PHASE_WRAP: begin
        if (phase_chip_q < 0) begin
          phase_chip_q <= phase_chip_q + $signed({2'b00, code_length_i});
        end
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    handoff_o = '0;
    handoff_o.channel = channel_i;
    handoff_o.target_block = target_low_q;
    handoff_o.carrier_rate = carrier_q;
    handoff_o.code_rate = code_rate_q;
    handoff_o.code_chip = phase_chip_q[CodeChipBits-1:0];
    handoff_o.code_fraction = phase_fraction_q[CodeFractionBits-1:8];
  end

  assign cancel_o = cancel_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{advance_done, offset_done, advance_mod_done,
                    offset_mod_done, advance_quotient, offset_quotient, carrier_product[31:0],
                    doppler_product[AidShift-1:0], advance_product[0], offset_product[0],
                    phase_fraction_q[7:0], result_i.busy,
                    bin_count_i[0], target_high_q[HalfBits-1:HalfBits-6]};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_valid_until_ready :
  assert property (@(posedge clk_i) disable iff (in_reset)
    handoff_valid_o && !handoff_ready_i && !cancel_i |=> handoff_valid_o && $stable(
      handoff_o
  ))
  else $error("bz_acq_handoff: START withdrawn before it was taken");

  a_cancel_answered :
  assert property (@(posedge clk_i) disable iff (in_reset)
    result_valid_i && (result_i.withdrawn || result_i.pending) |-> cancel_q)
  else $error("bz_acq_handoff: cancel answer without a cancel");

  a_cancel_waits :
  assert property (@(posedge clk_i) disable iff (in_reset) cancel_q |-> state_q == HO_WAIT)
  else $error("bz_acq_handoff: cancel without a taken START");

  a_one_answer :
  assert property (@(posedge clk_i) disable iff (in_reset) result_valid_i |-> $onehot(
      {
        result_i.applied,
        result_i.late,
        result_i.busy,
        result_i.lost,
        result_i.withdrawn,
        result_i.pending
      }
  ))
  else $error("bz_acq_handoff: answer without exactly one outcome");

  a_answer_after_send :
  assert property (@(posedge clk_i) disable iff (in_reset) result_valid_i |-> state_q == HO_WAIT)
  else $error("bz_acq_handoff: answer without a START in flight");

  a_chip_in_code :
  assert property (@(posedge clk_i) disable iff (in_reset)
    handoff_valid_o |-> phase_chip_q >= 0 && phase_chip_q < $signed(
      {2'b00, code_length_i}
  ))
  else $error("bz_acq_handoff: code chip %0d outside the code", phase_chip_q);
`endif

endmodule

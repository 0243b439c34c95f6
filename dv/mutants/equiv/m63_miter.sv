// The top's acquisition block register against its m63 copy, each feeding a
// copy of the engine's handoff unit, with the same beats and the same handoff
// inputs. The engine passes block_i to its handoff unit alone, so equal
// handoff units give an equal engine. The miter asserts that every flop of
// the two handoff units matches its copy and that both registers match once
// a beat has come since reset.
module m63_miter
  import bz_pkg::*;
  import bz_acq_pkg::*;
(
    input logic clk_i,
    input logic rst_n,

    input logic     beat_valid,
    input bz_beat_t beat,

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

    input logic [        ChanBits-1:0] channel_i,
    input logic [                 7:0] lead_i,
    input logic [                31:0] carrier_if_i,
    input logic [CodeFractionBits-1:0] ho_code_rate_i,
    input logic [                17:0] aid_ratio_i,

    input logic                   handoff_ready_i,
    input logic                   result_valid_i,
    input bz_acq_handoff_result_t result_i
);

  bz_index_t original_block;
  bz_index_t mutant_block;

  m63_register u_original_register (
      .clk_i      (clk_i),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .beat       (beat),
      .acq_block_q(original_block)
  );

  m63_register_mutant u_mutant_register (
      .clk_i      (clk_i),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .beat       (beat),
      .acq_block_q(mutant_block)
  );

  logic            original_valid;
  bz_acq_handoff_t original_handoff;
  logic            original_cancel;
  logic            original_done;
  logic            original_idle;
  logic            original_offered;
  bz_acq_result_e  original_result;
  logic            mutant_valid;
  bz_acq_handoff_t mutant_handoff;
  logic            mutant_cancel;
  logic            mutant_done;
  logic            mutant_idle;
  logic            mutant_offered;
  bz_acq_result_e  mutant_result;

  bz_acq_handoff u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start_i),
      .stop_i         (stop_i),
      .cancel_i       (cancel_i),
      .lost_i         (lost_i),
      .tau_i          (tau_i),
      .bin_i          (bin_i),
      .bin_count_i    (bin_count_i),
      .bin_center_i   (bin_center_i),
      .bin_step_i     (bin_step_i),
      .mix_rate_i     (mix_rate_i),
      .dec_rate_i     (dec_rate_i),
      .code_rate_i    (code_rate_i),
      .code_length_i  (code_length_i),
      .start_index_i  (start_index_i),
      .block_i        (original_block),
      .channel_i      (channel_i),
      .lead_i         (lead_i),
      .carrier_if_i   (carrier_if_i),
      .ho_code_rate_i (ho_code_rate_i),
      .aid_ratio_i    (aid_ratio_i),
      .handoff_valid_o(original_valid),
      .handoff_ready_i(handoff_ready_i),
      .handoff_o      (original_handoff),
      .cancel_o       (original_cancel),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .done_o         (original_done),
      .idle_o         (original_idle),
      .offered_o      (original_offered),
      .result_o       (original_result)
  );

  bz_acq_handoff u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .start_i        (start_i),
      .stop_i         (stop_i),
      .cancel_i       (cancel_i),
      .lost_i         (lost_i),
      .tau_i          (tau_i),
      .bin_i          (bin_i),
      .bin_count_i    (bin_count_i),
      .bin_center_i   (bin_center_i),
      .bin_step_i     (bin_step_i),
      .mix_rate_i     (mix_rate_i),
      .dec_rate_i     (dec_rate_i),
      .code_rate_i    (code_rate_i),
      .code_length_i  (code_length_i),
      .start_index_i  (start_index_i),
      .block_i        (mutant_block),
      .channel_i      (channel_i),
      .lead_i         (lead_i),
      .carrier_if_i   (carrier_if_i),
      .ho_code_rate_i (ho_code_rate_i),
      .aid_ratio_i    (aid_ratio_i),
      .handoff_valid_o(mutant_valid),
      .handoff_ready_i(handoff_ready_i),
      .handoff_o      (mutant_handoff),
      .cancel_o       (mutant_cancel),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .done_o         (mutant_done),
      .idle_o         (mutant_idle),
      .offered_o      (mutant_offered),
      .result_o       (mutant_result)
  );

  // Both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The engine starts a handoff only after a beat since reset
  // (a_handoff_after_beat in the engine, in every run)
  logic beat_seen_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      beat_seen_q <= 1'b0;
    end else if (beat_valid) begin
      beat_seen_q <= 1'b1;
    end
  end

  always_comb begin
    assume (!start_i || beat_seen_q);
  end

  // Ports, and every flop of the two handoff units
  logic ports_same;
  logic control_same;
  logic data_same;
  logic units_same;

  always_comb begin
    ports_same = (original_valid == mutant_valid) && (original_handoff == mutant_handoff)
              && (original_cancel == mutant_cancel) && (original_done == mutant_done)
              && (original_idle == mutant_idle) && (original_offered == mutant_offered)
              && (original_result == mutant_result);

    control_same = (u_original.state_q == u_mutant.state_q)
                && (u_original.cancel_q == u_mutant.cancel_q)
                && (u_original.carrier_start == u_mutant.carrier_start)
                && (u_original.doppler_start == u_mutant.doppler_start)
                && (u_original.phase_start == u_mutant.phase_start)
                && (u_original.modulo_start == u_mutant.modulo_start);

    data_same = (u_original.tau_q == u_mutant.tau_q)
             && (u_original.bin_offset_q == u_mutant.bin_offset_q)
             && (u_original.block_q == u_mutant.block_q)
             && (u_original.start_index_q == u_mutant.start_index_q)
             && (u_original.target_low_q == u_mutant.target_low_q)
             && (u_original.target_high_q == u_mutant.target_high_q)
             && (u_original.target_carry_q == u_mutant.target_carry_q)
             && (u_original.rate_q == u_mutant.rate_q)
             && (u_original.rate_step_q == u_mutant.rate_step_q)
             && (u_original.rate_down_q == u_mutant.rate_down_q)
             && (u_original.carrier_q == u_mutant.carrier_q)
             && (u_original.code_rate_low_q == u_mutant.code_rate_low_q)
             && (u_original.code_rate_carry_q == u_mutant.code_rate_carry_q)
             && (u_original.code_rate_q == u_mutant.code_rate_q)
             && (u_original.delta_q == u_mutant.delta_q)
             && (u_original.delta_borrow_q == u_mutant.delta_borrow_q)
             && (u_original.phase_low_q == u_mutant.phase_low_q)
             && (u_original.phase_fraction_q == u_mutant.phase_fraction_q)
             && (u_original.phase_chip_q == u_mutant.phase_chip_q);

    units_same = (u_original.u_carrier.count_q == u_mutant.u_carrier.count_q)
              && (u_original.u_carrier.done_o == u_mutant.u_carrier.done_o)
              && (u_original.u_doppler.count_q == u_mutant.u_doppler.count_q)
              && (u_original.u_doppler.done_o == u_mutant.u_doppler.done_o)
              && (u_original.u_advance.count_q == u_mutant.u_advance.count_q)
              && (u_original.u_advance.done_o == u_mutant.u_advance.done_o)
              && (u_original.u_offset.count_q == u_mutant.u_offset.count_q)
              && (u_original.u_offset.done_o == u_mutant.u_offset.done_o)
              && (u_original.u_advance_mod.count_q == u_mutant.u_advance_mod.count_q)
              && (u_original.u_advance_mod.done_o == u_mutant.u_advance_mod.done_o)
              && (u_original.u_offset_mod.count_q == u_mutant.u_offset_mod.count_q)
              && (u_original.u_offset_mod.done_o == u_mutant.u_offset_mod.done_o);
  end

  // Datapath flops of the sequential units, none of them reset
  logic sequencers_same;

  always_comb begin
    sequencers_same = (u_original.u_carrier.a_q == u_mutant.u_carrier.a_q)
                   && (u_original.u_carrier.high_q == u_mutant.u_carrier.high_q)
                   && (u_original.u_carrier.low_q == u_mutant.u_carrier.low_q)
                   && (u_original.u_doppler.a_q == u_mutant.u_doppler.a_q)
                   && (u_original.u_doppler.high_q == u_mutant.u_doppler.high_q)
                   && (u_original.u_doppler.low_q == u_mutant.u_doppler.low_q)
                   && (u_original.u_advance.a_q == u_mutant.u_advance.a_q)
                   && (u_original.u_advance.high_q == u_mutant.u_advance.high_q)
                   && (u_original.u_advance.low_q == u_mutant.u_advance.low_q)
                   && (u_original.u_offset.a_q == u_mutant.u_offset.a_q)
                   && (u_original.u_offset.high_q == u_mutant.u_offset.high_q)
                   && (u_original.u_offset.low_q == u_mutant.u_offset.low_q)
                   && (u_original.u_advance_mod.divisor_q == u_mutant.u_advance_mod.divisor_q)
                   && (u_original.u_advance_mod.remainder_q == u_mutant.u_advance_mod.remainder_q)
                   && (u_original.u_advance_mod.quotient_q == u_mutant.u_advance_mod.quotient_q)
                   && (u_original.u_offset_mod.divisor_q == u_mutant.u_offset_mod.divisor_q)
                   && (u_original.u_offset_mod.remainder_q == u_mutant.u_offset_mod.remainder_q)
                   && (u_original.u_offset_mod.quotient_q == u_mutant.u_offset_mod.quotient_q);
  end

  // The flops without a reset power up alike in both copies
  always_comb begin
    if (!started_q) assume (data_same && sequencers_same);
  end

  always_comb begin
    if (started_q) begin
      assert (ports_same && control_same && data_same && units_same && sequencers_same
              && (!beat_seen_q || (original_block == mutant_block)));
    end
  end

endmodule

// Integration state of every channel and the decisions for one record. A
// record popped in phase 0 picks up its channel's state, phase 1 works out
// which integrations end or restart at its code epoch, which secondary chips
// apply and the channel's next state, and phase 7 writes that state back as
// the record moves on to the accumulators. The slice never flags an epoch on
// a block's first sample, so we find that one from the record's period and
// pass the block's sums on as those of the new period. The secondary index
// steps by a remainder that runs over phases 2 and 3, ahead of the reads of
// the next period's chips.
module bz_integ_chan
  import bz_pkg::*;
  import bz_integ_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans      = bz_num_chans(Cfg),
    localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [2:0] phase_i,
    input logic           pop_i,
    input bz_psum_t       head_i,
    input logic           head_round_end_i,

    output logic                          lookup_valid_o,
    output logic                          lookup_running_o,
    output logic           [ChanBits-1:0] channel_o,
    output bz_partial_iq_t [ NumTaps-1:0] current_sums_o,
    output bz_partial_iq_t [ NumTaps-1:0] next_sums_o,
    output bz_chip_index_t                chip_index_o,
    output bz_chip_flags_t                chip_enable_o,
    output bz_chip_flags_t                chip_polarity_o,
    output bz_integ_step_t                step_o,

    output logic chan_live_o[NumChans]
);

  localparam logic [CoastBits-1:0] CoastMax = '1;

  // Restoring steps of the remainder, the upper half in phase 2
  localparam int unsigned RemainderSteps = SecondaryLengthBits;
  localparam int unsigned HighSteps = RemainderSteps / 2;
  localparam logic [2:0] PhaseRemainderHigh = 3'd2;
  localparam logic [2:0] PhaseRemainderLow = 3'd3;

  typedef logic [SecondaryIndexBits-1:0] index_t;
  typedef logic [SecondaryLengthBits-1:0] length_t;

  bz_integ_state_t table_q         [NumChans];
  logic            valid_q;
  bz_psum_t        record_q;
  logic            round_end_q;
  bz_integ_state_t state_q;

  bz_integ_state_t next_state;
  bz_integ_step_t  step;
  bz_chip_index_t  chip_index;
  bz_chip_flags_t  chip_enable;
  bz_chip_flags_t  chip_polarity;

  logic            block_epoch;

  bz_integ_state_t next_state_q;
  bz_integ_step_t  step_q;
  logic            block_epoch_q;
  bz_chip_index_t  chip_index_q;
  bz_chip_flags_t  chip_enable_q;
  bz_chip_flags_t  chip_polarity_q;

  logic            data_step;
  logic            pilot_step;
  length_t         data_rest;
  length_t         pilot_rest;
  length_t         data_divisor;
  length_t         pilot_divisor;
  logic            data_step_q;
  logic            pilot_step_q;
  length_t         data_rest_q;
  length_t         pilot_rest_q;
  length_t         data_divisor_q;
  length_t         pilot_divisor_q;
  length_t         data_rest_high;
  length_t         pilot_rest_high;
  length_t         data_rest_low;
  length_t         pilot_rest_low;

  // Take length times 2^shift off the rest if it fits
  function automatic length_t reduce(length_t rest, length_t length, int unsigned shift);
    logic [2*SecondaryLengthBits-1:0] part;
    part = (2 * SecondaryLengthBits)'(length) << shift;
    return ((2 * SecondaryLengthBits)'(rest) >= part) ? rest - length_t'(part) : rest;
  endfunction

  function automatic length_t reduce_steps(length_t rest, length_t length, int unsigned first,
                                           int unsigned count);
    length_t reduced;
    reduced = rest;
    for (int unsigned k = 0; k < count; k++) begin
      reduced = reduce(reduced, length, first - k);
    end
    return reduced;
  endfunction

  function automatic logic [CoastBits-1:0] add_coast(logic [CoastBits-1:0] count, logic coasted);
    return (coasted && count != CoastMax) ? count + 1'b1 : count;
  endfunction

  function automatic logic integration_full(logic [IntegLengthBits-1:0] count,
                                            logic [IntegLengthBits-1:0] length);
    return ({1'b0, count} + 1'b1) >= {1'b0, length};
  endfunction

  // Record and state pickup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      round_end_q <= 1'b0;
    end else if (phase_i == PhasePop) begin
      valid_q <= pop_i;
      round_end_q <= pop_i && head_round_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop_i) begin
      record_q <= head_i;
      state_q  <= table_q[head_i.channel[ChanIndexBits-1:0]];
    end
  end

  // Decisions for one record
  always_comb begin
    bz_integ_state_t state;
    logic live;
    logic epoch;
    logic [BlockOffsetBits-1:0] epoch_offset;
    logic current_used;
    logic current_nonempty;
    logic sync_now;
    logic unsync_now;
    logic data_end;
    logic pilot_end;
    logic data_restart;
    logic pilot_restart;
    logic [CoastBits-1:0] data_coasted;
    logic [CoastBits-1:0] pilot_coasted;

    live = record_q.active && !record_q.stop && (state_q.active || record_q.start);

    // Epoch on the first sample, seen as a period one above the expected one
    block_epoch = live && !record_q.start && (record_q.period[0] != state_q.period_odd);
    epoch = block_epoch || (live && record_q.code_epoch);
    epoch_offset = block_epoch ? '0 : record_q.code_epoch_offset;
    current_nonempty = !epoch || (epoch_offset != '0);

    // START, then the commands of this block
    state = state_q;
    if (record_q.start) begin
      state = '0;
      state.active = 1'b1;
      state.waiting = 1'b1;
      state.cfg = record_q.integ_cfg;
    end
    if (record_q.settings) begin
      state.pending_cfg = record_q.integ_cfg;
      state.data_cfg_pending = 1'b1;
      state.pilot_cfg_pending = 1'b1;
      state.settings_generation = state.settings_generation + 1'b1;
    end
    // The later of a SYNC and an unsync still waiting for their period wins
    if (record_q.sync) begin
      state.sync_pending = 1'b1;
      state.unsync_pending = 1'b0;
      state.sync_set = record_q.sync_set;
      state.settings_generation = state.settings_generation + 1'b1;
    end
    if (record_q.unsync) begin
      state.sync_pending = 1'b0;
      state.unsync_pending = 1'b1;
      state.settings_generation = state.settings_generation + 1'b1;
    end

    current_used = live && !state.waiting;
    data_rest = length_t'(state.data_index) + 1'b1;
    pilot_rest = length_t'(state.pilot_index) + 1'b1;
    data_divisor = state.cfg.data_secondary_length;
    pilot_divisor = state.cfg.pilot_secondary_length;
    sync_now = state.sync_pending;
    unsync_now = state.unsync_pending;

    // Integrations that end at the epoch. A new SYNC or an unsync cuts the
    // running ones short so that the next ones line up with its period.
    if (state.waiting) begin
      data_end  = 1'b0;
      pilot_end = 1'b0;
    end else if (sync_now || unsync_now || !state.synced) begin
      data_end  = 1'b1;
      pilot_end = 1'b1;
    end else begin
      data_end  = integration_full(state.data_count, state.cfg.data_length);
      pilot_end = integration_full(state.pilot_count, state.cfg.pilot_length);
    end
    data_end = data_end && epoch;
    pilot_end = pilot_end && epoch;
    data_restart = epoch && (data_end || state.waiting);
    pilot_restart = epoch && (pilot_end || state.waiting);

    data_coasted = add_coast(state.data_coasted, record_q.coasted && current_nonempty);
    pilot_coasted = add_coast(state.pilot_coasted, record_q.coasted && current_nonempty);

    // Chips of the period running at the block start
    chip_index.data_current = state.data_index;
    chip_index.pilot_current = state.pilot_index;
    chip_enable.data_current = state.synced && (state.cfg.data_secondary_length != '0);
    chip_enable.pilot_current = state.synced && (state.cfg.pilot_secondary_length != '0);
    chip_polarity.data_current = state.data_polarity;
    chip_polarity.pilot_current = state.pilot_polarity;

    // Next state
    next_state = state;
    data_step = 1'b0;
    pilot_step = 1'b0;
    next_state.period_odd = record_q.period[0] ^ record_q.code_epoch;
    if (!live) begin
      next_state = '0;
    end else if (epoch) begin
      next_state.waiting = 1'b0;

      if (data_restart) begin
        if (state.data_cfg_pending) begin
          next_state.cfg.data_length = state.pending_cfg.data_length;
          next_state.cfg.data_secondary_length = state.pending_cfg.data_secondary_length;
          next_state.data_cfg_pending = 1'b0;
        end
        next_state.data_count   = '0;
        next_state.data_coasted = record_q.coasted ? CoastBits'(1) : '0;
      end else begin
        next_state.data_count   = state.data_count + 1'b1;
        next_state.data_coasted = add_coast(state.data_coasted, record_q.coasted);
      end

      if (pilot_restart) begin
        if (state.pilot_cfg_pending) begin
          next_state.cfg.pilot_length = state.pending_cfg.pilot_length;
          next_state.cfg.pilot_secondary_length = state.pending_cfg.pilot_secondary_length;
          next_state.pilot_cfg_pending = 1'b0;
        end
        next_state.pilot_count   = '0;
        next_state.pilot_coasted = record_q.coasted ? CoastBits'(1) : '0;
      end else begin
        next_state.pilot_count   = state.pilot_count + 1'b1;
        next_state.pilot_coasted = add_coast(state.pilot_coasted, record_q.coasted);
      end

      if (sync_now) begin
        next_state.synced = 1'b1;
        next_state.sync_pending = 1'b0;
        next_state.data_index = state.sync_set.data_index;
        next_state.pilot_index = state.sync_set.pilot_index;
        next_state.data_polarity = state.sync_set.data_polarity;
        next_state.pilot_polarity = state.sync_set.pilot_polarity;
      end else begin
        if (unsync_now) begin
          next_state.synced = 1'b0;
          next_state.unsync_pending = 1'b0;
        end
        // Step with the length of the period that ended, before new settings.
        // The stepped index lands in phase 3, and a length of 0 holds it.
        data_step  = data_divisor != '0;
        pilot_step = pilot_divisor != '0;
      end
    end else if (current_used) begin
      next_state.data_coasted  = add_coast(state.data_coasted, record_q.coasted);
      next_state.pilot_coasted = add_coast(state.pilot_coasted, record_q.coasted);
    end

    // Chips of the period that starts at the epoch
    chip_index.data_next = next_state.data_index;
    chip_index.pilot_next = next_state.pilot_index;
    chip_enable.data_next = next_state.synced && (next_state.cfg.data_secondary_length != '0);
    chip_enable.pilot_next = next_state.synced && (next_state.cfg.pilot_secondary_length != '0);
    chip_polarity.data_next = next_state.data_polarity;
    chip_polarity.pilot_next = next_state.pilot_polarity;

    // Accumulator work and dump header
    step = '0;
    step.channel = record_q.channel;
    step.generation = record_q.generation;
    step.settings_generation = state.settings_generation;
    step.write = current_used || epoch;
    step.use_current = current_used;
    step.use_next = epoch;
    step.data_restart = data_restart;
    step.pilot_restart = pilot_restart;
    step.data_end = data_end;
    step.pilot_end = pilot_end;
    step.data_length = data_end ? state.data_count + 1'b1 : '0;
    step.pilot_length = pilot_end ? state.pilot_count + 1'b1 : '0;
    step.data_wiped = data_end && state.synced;
    step.pilot_wiped = pilot_end && state.synced;
    if (data_end && (!pilot_end || data_coasted >= pilot_coasted)) begin
      step.coasted = data_coasted;
    end else if (pilot_end) begin
      step.coasted = pilot_coasted;
    end
    step.end_coasted = record_q.coasted;
    step.end_index = {
      record_q.block[IndexBits-BlockOffsetBits-1:0],
      record_q.coasted ? BlockOffsetBits'(0) : epoch_offset
    };
    step.period = block_epoch ? record_q.period - 1'b1 : record_q.period;
    step.round_end = round_end_q;
  end

  // Secondary index step, (index + 1) mod length
  assign data_rest_high = reduce_steps(data_rest_q, data_divisor_q, RemainderSteps - 1, HighSteps);
  assign pilot_rest_high = reduce_steps(
      pilot_rest_q, pilot_divisor_q, RemainderSteps - 1, HighSteps
  );
  assign data_rest_low = reduce_steps(
      data_rest_q, data_divisor_q, RemainderSteps - HighSteps - 1, RemainderSteps - HighSteps
  );
  assign pilot_rest_low = reduce_steps(
      pilot_rest_q, pilot_divisor_q, RemainderSteps - HighSteps - 1, RemainderSteps - HighSteps
  );

  always_ff @(posedge clk_i) begin
    if (phase_i == PhaseDecide) begin
      data_step_q <= data_step;
      pilot_step_q <= pilot_step;
      data_rest_q <= data_rest;
      pilot_rest_q <= pilot_rest;
      data_divisor_q <= data_divisor;
      pilot_divisor_q <= pilot_divisor;
    end else if (phase_i == PhaseRemainderHigh) begin
      data_rest_q  <= data_rest_high;
      pilot_rest_q <= pilot_rest_high;
    end
  end

  // Decision registers, stable from phase 2 until the next decision, except
  // for the next period's indices, which are stable from phase 4
  always_ff @(posedge clk_i) begin
    if (phase_i == PhaseDecide) begin
      next_state_q <= next_state;
      step_q <= step;
      block_epoch_q <= block_epoch;
      chip_index_q <= chip_index;
      chip_enable_q <= chip_enable;
      chip_polarity_q <= chip_polarity;
    end else if (phase_i == PhaseRemainderLow) begin
      if (data_step_q) begin
        next_state_q.data_index <= index_t'(data_rest_low);
        chip_index_q.data_next  <= index_t'(data_rest_low);
      end
      if (pilot_step_q) begin
        next_state_q.pilot_index <= index_t'(pilot_rest_low);
        chip_index_q.pilot_next  <= index_t'(pilot_rest_low);
      end
    end
  end

  // State write-back at the handoff
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int channel = 0; channel < NumChans; channel++) begin
        table_q[channel] <= '0;
      end
    end else if (valid_q && (phase_i == PhaseHandoff)) begin
      table_q[record_q.channel[ChanIndexBits-1:0]] <= next_state_q;
    end
  end

  assign lookup_valid_o = valid_q;
  // A channel runs from its START record until its STOP record is written back
  assign lookup_running_o = state_q.active || (record_q.start && !record_q.stop);
  assign channel_o = record_q.channel;
  // The sums of a block that opens with an epoch all belong to the new period
  assign current_sums_o = block_epoch_q ? '0 : record_q.current_sums;
  assign next_sums_o = block_epoch_q ? record_q.current_sums : record_q.next_sums;
  assign chip_index_o = chip_index_q;
  assign chip_enable_o = chip_enable_q;
  assign chip_polarity_o = chip_polarity_q;
  assign step_o = step_q;

  // A channel's pattern stays in use until its STOP record is written back
  for (genvar channel = 0; channel < NumChans; channel++) begin : gen_live
    assign chan_live_o[channel] = table_q[channel].active;
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_pop_in_phase :
  assert property (@(posedge clk_i) disable iff (in_reset) pop_i |-> (phase_i == PhasePop))
  else $error("bz_integ_chan: record popped in phase %0d", phase_i);

  a_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    pop_i |-> int'(head_i.channel) < NumChans)
  else $error("bz_integ_chan: record for channel %0d", head_i.channel);

  a_known_channel :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseDecide && record_q.active && !record_q.start && !record_q.stop)
        |-> state_q.active)
  else
    $error("bz_integ_chan: active record for channel %0d that was never started", record_q.channel);

  // Full period of every channel, to check the one-bit epoch detection
  logic [PeriodBits-1:0] expected_period_q[NumChans];

  always_ff @(posedge clk_i) begin
    if (valid_q && (phase_i == PhaseHandoff)) begin
      expected_period_q[record_q.channel[ChanIndexBits-1:0]] <=
          record_q.period + PeriodBits'(record_q.code_epoch);
    end
  end

  a_period_steps_by_one :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseDecide && record_q.active && !record_q.start && state_q.active)
        |-> (record_q.period - expected_period_q[record_q.channel[ChanIndexBits-1:0]]) <= 1)
  else
    $error(
        "bz_integ_chan: channel %0d period %0d after expected %0d",
        record_q.channel,
        record_q.period,
        expected_period_q[record_q.channel[ChanIndexBits-1:0]]
    );

  // The inject stage leaves a record with a host SYNC alone
  a_sync_or_unsync :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseDecide) |-> !(record_q.sync && record_q.unsync))
  else
    $error(
        "bz_integ_chan: channel %0d has a SYNC and an unsync in block %0d",
        record_q.channel,
        record_q.block
    );

  a_one_epoch_per_block :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseDecide) |-> !(block_epoch && record_q.code_epoch))
  else
    $error(
        "bz_integ_chan: channel %0d has two epochs in block %0d", record_q.channel, record_q.block
    );

  a_count_below_length :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseDecide && state_q.active && state_q.synced
        && state_q.cfg.data_length != '0 && state_q.cfg.pilot_length != '0)
        |-> (state_q.data_count < state_q.cfg.data_length)
            && (state_q.pilot_count < state_q.cfg.pilot_length))
  else $error("bz_integ_chan: channel %0d integrated past its length", record_q.channel);

  // A stepped index is the remainder and below its length
  length_t data_dividend_q;
  length_t pilot_dividend_q;

  always_ff @(posedge clk_i) begin
    if (phase_i == PhaseDecide) begin
      data_dividend_q  <= data_rest;
      pilot_dividend_q <= pilot_rest;
    end
  end

  a_data_step_remainder :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseRemainderLow && data_step_q)
        |-> (data_rest_low == data_dividend_q % data_divisor_q))
  else
    $error(
        "bz_integ_chan: channel %0d data index %0d after %0d with length %0d",
        record_q.channel,
        data_rest_low,
        data_dividend_q,
        data_divisor_q
    );

  a_pilot_step_remainder :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (valid_q && phase_i == PhaseRemainderLow && pilot_step_q)
        |-> (pilot_rest_low == pilot_dividend_q % pilot_divisor_q))
  else
    $error(
        "bz_integ_chan: channel %0d pilot index %0d after %0d with length %0d",
        record_q.channel,
        pilot_rest_low,
        pilot_dividend_q,
        pilot_divisor_q
    );

  // Integration running on across the wrap of its secondary code
  logic data_straddle_q;
  logic pilot_straddle_q;
  logic straddle;

  always_ff @(posedge clk_i) begin
    if (phase_i == PhaseDecide) begin
      data_straddle_q <= valid_q && step.use_next && state_q.synced && !state_q.sync_pending
          && !record_q.sync && !step.data_end && data_step;
      pilot_straddle_q <= valid_q && step.use_next && state_q.synced && !state_q.sync_pending
          && !record_q.sync && !step.pilot_end && pilot_step;
    end
  end

  assign straddle = (phase_i == PhaseRemainderLow)
      && ((data_straddle_q && data_rest_low == '0) || (pilot_straddle_q && pilot_rest_low == '0));

  c_secondary_straddle :
  cover property (@(posedge clk_i) disable iff (in_reset) straddle);
`endif

endmodule

// Dump record assembly and the round drain
module bz_integ_dump
  import bz_pkg::*;
  import bz_integ_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                   turn_valid_i,
    // The accumulator controls in the step are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input bz_integ_step_t         step_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                   word_valid_i,
    input logic             [1:0] word_index_i,
    input bz_acc_word_t           word_i,
    input bz_period_power_t       power_i     [NumComponents],

    output logic     dump_valid_o,
    output bz_dump_t dump_o,
    output logic     drain_o
);

  localparam logic [1:0] LastWord = 2'(AccWords - 1);

  bz_dump_t dump_q;
  logic     dump_valid_q;
  logic     drain_q;
  logic     last_word;

  function automatic logic is_pilot(int unsigned tap);
    return (tap >= TAP_PILOT_VERY_EARLY) && (tap <= TAP_PILOT_VERY_LATE);
  endfunction

  function automatic logic tap_ended(int unsigned tap);
    return is_pilot(tap) ? step_i.pilot_end : step_i.data_end;
  endfunction

  assign last_word = word_valid_i && (word_index_i == LastWord);

  // Sums of a component that did not end stay zero
  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      for (int unsigned word = 0; word < AccWords; word++) begin
        for (int unsigned slot = 0; slot < TapsPerWord; slot++) begin
          if (word_index_i == 2'(word)) begin
            dump_q.sums[TapsPerWord*word+slot] <= tap_ended(TapsPerWord * word + slot) ?
                word_i[slot] : '0;
          end
        end
      end
    end
    if (last_word) begin
      dump_q.channel <= step_i.channel;
      dump_q.generation <= step_i.generation;
      dump_q.settings_generation <= step_i.settings_generation;
      dump_q.data_end <= step_i.data_end;
      dump_q.pilot_end <= step_i.pilot_end;
      dump_q.data_length <= step_i.data_length;
      dump_q.pilot_length <= step_i.pilot_length;
      dump_q.data_wiped <= step_i.data_wiped;
      dump_q.pilot_wiped <= step_i.pilot_wiped;
      dump_q.coasted <= step_i.coasted;
      dump_q.end_coasted <= step_i.end_coasted;
      dump_q.end_index <= step_i.end_index;
      dump_q.period <= step_i.period;
      dump_q.data_power <= step_i.data_end ? power_i[ComponentData] : '0;
      dump_q.pilot_power <= step_i.pilot_end ? power_i[ComponentPilot] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_valid_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      dump_valid_q <= last_word && turn_valid_i && (step_i.data_end || step_i.pilot_end);
      drain_q <= last_word && turn_valid_i && step_i.round_end;
    end
  end

  assign dump_valid_o = dump_valid_q;
  assign dump_o = dump_q;
  assign drain_o = drain_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_dump_has_end :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_o |-> (dump_o.data_end || dump_o.pilot_end))
  else $error("bz_integ_dump: dump of channel %0d ends nothing", dump_o.channel);

  a_idle_component_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_o |-> (dump_o.data_end || (dump_o.data_length == '0 && !dump_o.data_wiped))
                  && (dump_o.pilot_end || (dump_o.pilot_length == '0 && !dump_o.pilot_wiped)))
  else
    $error("bz_integ_dump: fields of a component that did not end on channel %0d", dump_o.channel);

  a_ended_length_nonzero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_o |-> (!dump_o.data_end || dump_o.data_length != '0)
                  && (!dump_o.pilot_end || dump_o.pilot_length != '0))
  else $error("bz_integ_dump: ended integration of zero periods on channel %0d", dump_o.channel);

  // The square of a sum of L terms is at most L times the sum of their squares
  function automatic logic power_bounded(bz_period_power_t power,
                                         logic [IntegLengthBits-1:0] length);
    longint narrow;
    longint wide;
    narrow = longint'(power.narrow_i) * longint'(power.narrow_i)
        + longint'(power.narrow_q) * longint'(power.narrow_q);
    wide = longint'(length) * longint'(power.wide);
    return narrow <= wide;
  endfunction

  a_power_bounded :
  assert property (@(posedge clk_i) disable iff (in_reset) dump_valid_o |-> power_bounded(
      dump_o.data_power, dump_o.data_length
  ) && power_bounded(
      dump_o.pilot_power, dump_o.pilot_length
  ))
  else
    $error(
        "bz_integ_dump: period powers of channel %0d break |sum|^2 <= L sum of squares",
        dump_o.channel
    );

  for (genvar gap = 1; gap < 8; gap++) begin : gen_dump_spacing
    a_one_dump_per_turn :
    assert property (@(posedge clk_i) disable iff (in_reset) dump_valid_o |-> !$past(
        dump_valid_o, gap
    ))
    else $error("bz_integ_dump: two dumps within %0d cycles", gap);
  end
`endif

endmodule

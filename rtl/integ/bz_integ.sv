// Coherent integration and dump records for every channel. Partial-sum
// records from the slices wait in a small queue, and one record is taken
// every eight cycles on a fixed phase: a lookup turn works out the epoch,
// the secondary chips and the channel's next state, then an accumulator turn
// adds the wiped sums into the RAM and assembles the dump.
module bz_integ
  import bz_pkg::*;
  import bz_integ_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned Slices   = Cfg.num_slices,
    localparam int unsigned NumChans = bz_num_chans(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     psum_valid_i    [Slices],
    input bz_psum_t psum_i          [Slices],
    input logic     psum_round_end_i[Slices],

    input  logic              pattern_write_valid_i,
    input  bz_pattern_write_t pattern_write_i,
    output logic              pattern_write_ready_o,
    output logic              pattern_busy_o       [NumChans],

    output logic     dump_valid_o,
    output bz_dump_t dump_o,
    output logic     drain_o
);

  // Two slots of records, so a batch can arrive while the last one drains
  localparam int unsigned QueueDepth = 1 << $clog2(2 * Slices);
  localparam int unsigned QueueCountBits = $clog2(QueueDepth + 1);

  logic             [               2:0] phase_q;

  logic                                  queue_empty;
  bz_psum_t                              queue_head;
  logic                                  queue_head_round_end;
  logic             [QueueCountBits-1:0] queue_count;
  logic                                  pop;

  logic                                  lookup_valid;
  logic                                  lookup_running;
  logic             [      ChanBits-1:0] lookup_channel;
  bz_partial_iq_t   [       NumTaps-1:0] lookup_current_sums;
  bz_partial_iq_t   [       NumTaps-1:0] lookup_next_sums;
  bz_chip_index_t                        chip_index;
  bz_chip_flags_t                        chip_enable;
  bz_chip_flags_t                        chip_polarity;
  bz_chip_flags_t                        chip_bits;
  bz_integ_step_t                        lookup_step;
  logic                                  handoff;

  bz_term_iq_t                           current_terms        [      NumTaps];
  bz_term_iq_t                           next_terms           [      NumTaps];

  logic                                  turn_valid;
  bz_integ_step_t                        acc_step;
  logic                                  word_valid;
  logic             [               1:0] word_index;
  bz_acc_word_t                          word;
  bz_period_power_t                      power                [NumComponents];

  // Turn phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign pop = (phase_q == PhasePop) && !queue_empty;
  assign handoff = lookup_valid && (phase_q == PhaseHandoff);

  bz_integ_queue #(
      .Cfg  (Cfg),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (psum_valid_i),
      .psum_i          (psum_i),
      .round_end_i     (psum_round_end_i),
      .pop_i           (pop),
      .empty_o         (queue_empty),
      .head_o          (queue_head),
      .head_round_end_o(queue_head_round_end),
      .count_o         (queue_count)
  );

  bz_integ_chan #(
      .Cfg(Cfg)
  ) u_chan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_q),
      .pop_i           (pop),
      .head_i          (queue_head),
      .head_round_end_i(queue_head_round_end),
      .lookup_valid_o  (lookup_valid),
      .lookup_running_o(lookup_running),
      .channel_o       (lookup_channel),
      .current_sums_o  (lookup_current_sums),
      .next_sums_o     (lookup_next_sums),
      .chip_index_o    (chip_index),
      .chip_enable_o   (chip_enable),
      .chip_polarity_o (chip_polarity),
      .step_o          (lookup_step),
      .chan_live_o     (pattern_busy_o)
  );

  bz_integ_pattern #(
      .Cfg(Cfg)
  ) u_pattern (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_q),
      .lookup_valid_i  (lookup_valid),
      .lookup_running_i(lookup_running),
      .channel_i       (lookup_channel),
      .index_i         (chip_index),
      .write_valid_i   (pattern_write_valid_i),
      .write_i         (pattern_write_i),
      .write_ready_o   (pattern_write_ready_o),
      .bits_o          (chip_bits)
  );

  bz_integ_wipe u_wipe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_i         (handoff),
      .current_sums_i (lookup_current_sums),
      .next_sums_i    (lookup_next_sums),
      .use_current_i  (lookup_step.use_current),
      .use_next_i     (lookup_step.use_next),
      .chip_bits_i    (chip_bits),
      .chip_enable_i  (chip_enable),
      .chip_polarity_i(chip_polarity),
      .current_terms_o(current_terms),
      .next_terms_o   (next_terms)
  );

  bz_integ_acc #(
      .Cfg(Cfg)
  ) u_acc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase_q),
      .load_i         (handoff),
      .step_i         (lookup_step),
      .current_terms_i(current_terms),
      .next_terms_i   (next_terms),
      .turn_valid_o   (turn_valid),
      .step_o         (acc_step),
      .word_valid_o   (word_valid),
      .word_index_o   (word_index),
      .word_o         (word)
  );

  bz_integ_power #(
      .Cfg(Cfg)
  ) u_power (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase_q),
      .load_i         (handoff),
      .step_i         (lookup_step),
      .current_terms_i(current_terms),
      .next_terms_i   (next_terms),
      .power_o        (power)
  );

  bz_integ_dump u_dump (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .turn_valid_i(turn_valid),
      .step_i      (acc_step),
      .word_valid_i(word_valid),
      .word_index_i(word_index),
      .word_i      (word),
      .power_i     (power),
      .dump_valid_o(dump_valid_o),
      .dump_o      (dump_o),
      .drain_o     (drain_o)
  );

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  // The slice sends its record up to 4 cycles after the slot ends, which
  // leaves 60 of the 64 cycles to the dump.
  localparam int unsigned DumpLimit = 60;
  localparam int unsigned StampAddrBits = $clog2(QueueDepth);
  localparam logic [2:0] PhaseTurnEnd = 3'd6;

  logic [31:0] cycle_q;
  logic [31:0] stamp_q[QueueDepth];
  logic [StampAddrBits-1:0] stamp_write_q;
  logic [StampAddrBits-1:0] stamp_read_q;
  logic [StampAddrBits-1:0] stamp_addr[Slices];
  logic [StampAddrBits-1:0] stamp_write_next;
  logic [31:0] lookup_stamp_q;
  logic [31:0] acc_stamp_q;
  logic turn_end;

  assign turn_end = turn_valid && (phase_q == PhaseTurnEnd);

  always_comb begin
    logic [StampAddrBits-1:0] write_addr;
    write_addr = stamp_write_q;
    for (int slice = 0; slice < Slices; slice++) begin
      stamp_addr[slice] = write_addr;
      if (psum_valid_i[slice]) begin
        write_addr = write_addr + 1'b1;
      end
    end
    stamp_write_next = write_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
      stamp_write_q <= '0;
      stamp_read_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      stamp_write_q <= stamp_write_next;
      for (int slice = 0; slice < Slices; slice++) begin
        if (psum_valid_i[slice]) begin
          stamp_q[stamp_addr[slice]] <= cycle_q;
        end
      end
      if (pop) begin
        lookup_stamp_q <= stamp_q[stamp_read_q];
        stamp_read_q   <= stamp_read_q + 1'b1;
      end
      if (handoff) begin
        acc_stamp_q <= lookup_stamp_q;
      end
    end
  end

  a_dump_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
    turn_end |-> (cycle_q - acc_stamp_q) <= DumpLimit)
  else
    $error(
        "bz_integ: record of channel %0d took %0d cycles to its dump",
        acc_step.channel,
        cycle_q - acc_stamp_q
    );

  for (genvar gap = 1; gap < 8; gap++) begin : gen_pop_spacing
    a_one_record_per_turn :
    assert property (@(posedge clk_i) disable iff (in_reset) pop |-> !$past(pop, gap))
    else $error("bz_integ: two records taken within %0d cycles", gap);
  end

  for (genvar slice = 1; slice < Slices; slice++) begin : gen_lockstep
    a_slices_in_lockstep :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (psum_valid_i[slice] == psum_valid_i[0])
          && (!psum_valid_i[0] || psum_round_end_i[slice] == psum_round_end_i[0]))
    else $error("bz_integ: slice %0d out of step with slice 0", slice);
  end

  // A record's lookup turn ends in its handoff, and its accumulator turn ends
  // in its dump and drain exactly one turn later.
  a_turn_length :
  assert property (@(posedge clk_i) disable iff (in_reset) pop |-> ##7 handoff)
  else $error("bz_integ: record taken without a handoff one turn later");

  a_handoff_needs_pop :
  assert property (@(posedge clk_i) disable iff (in_reset) handoff |-> $past(pop, 7))
  else $error("bz_integ: handoff without a record");

  a_dump_follows_step :
  assert property (@(posedge clk_i) disable iff (in_reset) $past(
      handoff, 7
  ) |-> (dump_valid_o == $past(
      lookup_step.data_end || lookup_step.pilot_end, 7
  )) && (drain_o == $past(
      lookup_step.round_end, 7
  )))
  else $error("bz_integ: dump or drain of channel %0d missing or extra", acc_step.channel);

  a_dump_only_from_turn :
  assert property (@(posedge clk_i) disable iff (in_reset) (dump_valid_o || drain_o) |-> $past(
      handoff, 7
  ))
  else $error("bz_integ: dump or drain without a turn");

  a_dump_matches_step :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_o |-> (dump_o.channel == acc_step.channel)
                  && (dump_o.end_index == acc_step.end_index)
                  && (dump_o.period == acc_step.period))
  else $error("bz_integ: dump header differs from the step of channel %0d", acc_step.channel);

  a_dump_known :
  assert property (@(posedge clk_i) disable iff (in_reset) dump_valid_o |-> !$isunknown(dump_o))
  else $error("bz_integ: dump of channel %0d has unknown bits", dump_o.channel);

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (in_reset) 32'(queue_count) <= QueueDepth)
  else $error("bz_integ: queue holds %0d records", queue_count);
`endif

endmodule

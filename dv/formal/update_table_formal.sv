// Pending update table at two slices of two slots, driven by a sequencer
// that gives every slot one select per round. A round takes the next block,
// or any block at all when it is time-lost, so blocks that never get a round
// are covered. One update, picked by a rigid channel and rate mark, is
// followed to its end.
module update_table_formal
  import bz_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            update_valid_i,
    input bz_rate_update_t update_i,
    input logic            round_start_i,
    input logic            select_i,
    input logic [31:0]     jump_i,
    input logic            time_lost_i,
    input logic [1:0]      watch_channel_i,
    input logic [1:0]      watch_mark_i
);

  localparam bz_cfg_t Cfg = '{
      num_slices: 2,
      chans_per_slice: 2,
      samples_per_block: 64,
      slot_cycles: 32,
      ring_blocks: 4,
      sample_fifo_depth: 4,
      code_ram_chips: 1024,
      fft_points: 256,
      capture_periods: 1
  };
  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned Slots = Cfg.chans_per_slice;
  localparam int unsigned NumChans = Slices * Slots;

  typedef logic [TargetBits-1:0] block_t;

  // Sequencer model
  logic   round_valid_q;
  block_t round_block_q;
  logic   round_time_lost_q;
  logic   round_started_q;
  logic   slot_q;
  logic   slots_done_q;

  logic                               due         [Slices];
  logic        [         GenBits-1:0] generation  [Slices];
  logic        [ BlockOffsetBits-1:0] offset      [Slices];
  logic signed [       PhaseBits-1:0] rate        [Slices];
  logic        [CodeFractionBits-1:0] code_rate   [Slices];
  logic                               late;
  logic                               lane_slot   [Slices];

  for (genvar s = 0; s < Slices; s++) begin : gen_lane
    assign lane_slot[s] = slot_q;
  end

  // Host RATES drops are left out of this proof
  logic no_drop[Slices];

  for (genvar s = 0; s < Slices; s++) begin : gen_no_drop
    assign no_drop[s] = 1'b0;
  end

  bz_update_table #(
      .Cfg(Cfg)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .update_valid_i   (update_valid_i),
      .update_i         (update_i),
      .drop_i           (no_drop),
      .round_start_i    (round_start_i),
      .round_valid_i    (round_valid_q),
      .round_block_i    (round_block_q),
      .round_time_lost_i(round_time_lost_q),
      .select_i         (select_i),
      .slot_i           (slot_q),
      .lane_slot_i      (lane_slot),
      .due_o            (due),
      .generation_o     (generation),
      .offset_o         (offset),
      .rate_o           (rate),
      .code_rate_o      (code_rate),
      .late_o           (late)
  );

  // Reset for the first cycle only, and a rigid watched channel and mark
  logic       initial_q = 1'b1;
  logic [1:0] watch_channel_q;
  logic [1:0] watch_mark_q;

  always @(posedge clk_i) begin
    initial_q       <= 1'b0;
    watch_channel_q <= watch_channel_i;
    watch_mark_q    <= watch_mark_i;
  end

  always @* begin
    assume (rst_ni == !initial_q);
    if (!initial_q) begin
      assume (watch_channel_i == watch_channel_q);
      assume (watch_mark_i == watch_mark_q);
    end
  end

  // A round starts once every slot of the last one was selected, takes its
  // block from the next cycle on and selects slot 0, then slot 1
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      round_valid_q     <= 1'b0;
      round_block_q     <= '0;
      round_time_lost_q <= 1'b0;
      round_started_q   <= 1'b0;
      slot_q            <= 1'b0;
      slots_done_q      <= 1'b1;
    end else begin
      round_started_q <= round_start_i;
      if (round_start_i) begin
        round_valid_q <= 1'b1;
        slots_done_q  <= 1'b0;
        slot_q        <= 1'b0;
      end else if (select_i) begin
        slot_q <= 1'b1;
        if (slot_q) begin
          slots_done_q <= 1'b1;
        end
      end
      // The first round and a time-lost one may take any block
      if (round_start_i) begin
        round_time_lost_q <= time_lost_i;
        round_block_q <= (round_valid_q && !time_lost_i) ? round_block_q + 1'b1 : jump_i;
      end
    end
  end

  always @* begin
    if (rst_ni) begin
      assume (!round_start_i || (slots_done_q && !round_started_q));
      assume (!select_i || (!slots_done_q && !round_start_i));
    end
  end

  // Updates name a channel that exists and a block that is late or less than
  // 2^30 blocks ahead
  block_t arrival_block;
  block_t arrival_distance;

  assign arrival_block = update_i.apply_index[BlockOffsetBits+:TargetBits];
  assign arrival_distance = arrival_block - round_block_q;

  always @* begin
    if (rst_ni && update_valid_i) begin
      assume (round_valid_q);
      assume (update_i.channel < ChanBits'(NumChans));
      assume (!(!arrival_distance[31] && arrival_distance[30]));
    end
  end

  // The watched update is the one update of the watched channel with the
  // watched mark in its rate, and its channel gets no other update until it
  // is settled
  logic                       mark;
  logic                       watch_arrives;
  logic                       seen_q;
  logic                       pending_q;
  logic                       arrived_q;
  logic [GenBits-1:0]         watch_generation_q;
  block_t                     watch_block_q;
  logic [BlockOffsetBits-1:0] watch_offset_q;

  assign mark = update_valid_i && (update_i.channel == ChanBits'(watch_channel_q))
              && (update_i.rate[1:0] == watch_mark_q);
  assign watch_arrives = mark && !seen_q;

  always @* begin
    if (rst_ni && update_valid_i && (update_i.channel == ChanBits'(watch_channel_q))) begin
      assume (!pending_q && !(mark && seen_q));
    end
  end

  // Arrival, one cycle after the valid, against the rounds as the sequencer
  // model sees them: late once a later block's round has begun, or the slot
  // was selected in its own block's round
  logic       watch_slice;
  logic       watch_slot;
  logic       selected_this_round_q;
  logic       watch_select;
  block_t     watch_distance;
  logic       watch_late;
  logic       late_due_q;
  logic       late_check_q;

  assign watch_slice = watch_channel_q[1];
  assign watch_slot = watch_channel_q[0];
  assign watch_select = select_i && (slot_q == watch_slot);
  assign watch_distance = watch_block_q - round_block_q;
  assign watch_late = round_valid_q && (watch_distance[31]
                      || ((watch_distance == '0) && (selected_this_round_q || watch_select)));

  // The first select of a time-lost round drops every update stored before
  // it, but not one stored in that cycle
  logic clear;

  assign clear = select_i && !slot_q && round_time_lost_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      selected_this_round_q <= 1'b0;
    end else if (round_start_i) begin
      selected_this_round_q <= 1'b0;
    end else if (watch_select) begin
      selected_this_round_q <= 1'b1;
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q             <= 1'b0;
      pending_q          <= 1'b0;
      arrived_q          <= 1'b0;
      watch_generation_q <= '0;
      watch_block_q      <= '0;
      watch_offset_q     <= '0;
      late_check_q       <= 1'b0;
      late_due_q         <= 1'b0;
    end else begin
      arrived_q    <= watch_arrives;
      late_check_q <= arrived_q;
      late_due_q   <= arrived_q && watch_late;
      if (watch_arrives) begin
        seen_q             <= 1'b1;
        pending_q          <= 1'b1;
        watch_generation_q <= update_i.generation;
        watch_block_q      <= arrival_block;
        watch_offset_q     <= update_i.apply_index[BlockOffsetBits-1:0];
      end
      if (arrived_q && watch_late) begin
        pending_q <= 1'b0;
      end
      if (pending_q && !arrived_q && watch_select && (watch_distance == '0)) begin
        pending_q <= 1'b0;
      end
      if (pending_q && !arrived_q && clear) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Selects of the watched slot and what the table gave for them
  logic   select_q;
  logic   select_block_match_q;
  logic   select_pending_q;
  logic   rates_q;
  logic   rates_expected_q;
  logic   rates_due_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      select_q             <= 1'b0;
      select_block_match_q <= 1'b0;
      select_pending_q     <= 1'b0;
      rates_q              <= 1'b0;
      rates_expected_q     <= 1'b0;
      rates_due_q          <= 1'b0;
    end else begin
      select_q             <= watch_select;
      select_block_match_q <= watch_distance == '0;
      select_pending_q     <= pending_q && !(arrived_q && watch_late) && !clear;
      rates_q              <= select_q;
      rates_expected_q     <= select_q && select_pending_q && select_block_match_q;
      rates_due_q          <= due[watch_slice];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      // A late update is flagged in the cycle after its arrival
      if (late_check_q) assert (late == late_due_q);
      // An update in time is handed to the select of its own block
      if (select_q && select_pending_q && select_block_match_q) begin
        assert (due[watch_slice]);
        assert (generation[watch_slice] == watch_generation_q);
        assert (offset[watch_slice] == watch_offset_q);
      end
      if (rates_expected_q) assert (rate[watch_slice][1:0] == watch_mark_q);
      // and never to another select: the watched mark appears only there
      if (rates_q && rates_due_q && (rate[watch_slice][1:0] == watch_mark_q)) begin
        assert (rates_expected_q);
      end
    end
  end

  // Table state against the model, which makes the properties inductive.
  // A time-lost round may leave an entry behind its block until its first
  // select clears it.
  logic [1:0] decided_model;
  logic       clear_due;

  assign clear_due = round_time_lost_q && !slots_done_q && !slot_q;

  always @* begin
    if (!round_valid_q) begin
      decided_model = 2'b00;
    end else if (slots_done_q) begin
      decided_model = 2'b11;
    end else begin
      decided_model = {1'b0, slot_q};
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (u_table.decided_q == decided_model);
      assert (selected_this_round_q == decided_model[watch_slot]);
      if (!round_valid_q) assert (slots_done_q && !slot_q && !seen_q);
      if (round_started_q) assert (!slot_q && !slots_done_q);
      if (pending_q) assert (seen_q);
      if (arrived_q) assert (pending_q);
      if (late_check_q || late_due_q) assert (seen_q);
      if (arrived_q) begin
        assert (u_table.arrival_q);
        assert (u_table.update_q.channel == ChanBits'(watch_channel_q));
        assert (u_table.update_q.rate[1:0] == watch_mark_q);
        assert (u_table.update_q.generation == watch_generation_q);
        assert (u_table.update_q.apply_index[BlockOffsetBits+:TargetBits] == watch_block_q);
        assert (u_table.update_q.apply_index[BlockOffsetBits-1:0] == watch_offset_q);
      end
      if (pending_q && !arrived_q && !clear_due) begin
        assert (!watch_distance[31] && !((watch_distance == '0) && selected_this_round_q));
      end
      if (pending_q && !arrived_q) begin
        assert (u_table.valid_q[watch_slice][watch_slot]);
        assert (u_table.generation_q[watch_slice][watch_slot] == watch_generation_q);
        assert (u_table.block_q[watch_slice][watch_slot] == watch_block_q);
        assert (u_table.offset_q[watch_slice][watch_slot] == watch_offset_q);
      end
    end
  end

  // Rates held for the watched slot and read for its select
  logic [1:0] stored_mark;
  logic [1:0] read_mark;

  always @* begin
    if (watch_slice == 1'b0) begin
      stored_mark = u_table.gen_lane[0].u_rates_ram.gen_flops.storage_q[watch_slot].rate[1:0];
      read_mark   = u_table.gen_lane[0].rates_read.rate[1:0];
    end else begin
      stored_mark = u_table.gen_lane[1].u_rates_ram.gen_flops.storage_q[watch_slot].rate[1:0];
      read_mark   = u_table.gen_lane[1].rates_read.rate[1:0];
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (pending_q && !arrived_q) begin
        assert (stored_mark == watch_mark_q);
      end else if (u_table.valid_q[watch_slice][watch_slot]) begin
        assert (stored_mark != watch_mark_q);
      end
      if (select_q && due[watch_slice] && (read_mark == watch_mark_q)) begin
        assert (select_pending_q && select_block_match_q);
      end
      if (select_q && select_pending_q && select_block_match_q) begin
        assert (read_mark == watch_mark_q);
      end
    end
  end

endmodule

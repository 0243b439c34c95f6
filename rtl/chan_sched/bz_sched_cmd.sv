// Channel table and command rules. Every channel has its run state and at
// most one pending command in flops. When a slot is prefetched we compare the
// pending command's target with the round's block (select at tick 28, compare
// at 29, decide at 30) and apply it, reject it or keep it. A command takes
// part only once the loader has copied its shadows, so one written in the
// last few cycles before its prefetch is seen at the next round.
module bz_sched_cmd
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    localparam int unsigned Slices        = Cfg.num_slices,
    localparam int unsigned Slots         = Cfg.chans_per_slice,
    localparam int unsigned NumChans      = Slices * Slots,
    localparam int unsigned SlotIndexBits = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         cmd_valid_i,
    input bz_chan_cmd_t cmd_i,

    input logic                     select_i,
    input logic                     diff_i,
    input logic                     decide_i,
    input logic [SlotIndexBits-1:0] lane_slot_i  [Slices],
    input logic [   TargetBits-1:0] round_block_i,
    input logic                     time_lost_i,

    output logic       [NumChans-1:0] load_request_o,
    output bz_cmd_op_e                load_opcode_o [NumChans],
    input  logic                      load_done_i,
    input  logic       [ChanBits-1:0] load_channel_i,

    output bz_cmd_op_e                       applied_o          [Slices],
    output logic                             stop_o             [Slices],
    output logic                             active_before_o    [Slices],
    output logic                             active_after_o     [Slices],
    output logic       [        GenBits-1:0] generation_before_o[Slices],
    output logic       [        GenBits-1:0] generation_after_o [Slices],
    output logic       [BlockOffsetBits-1:0] rate_offset_o      [Slices],

    output bz_chan_status_t chan_status_o    [NumChans],
    output logic            cmd_rejected_o,
    output logic            channel_stopped_o
);

  typedef logic [TargetBits-1:0] target_t;

  // Channel table
  logic                                 active_q         [Slices] [Slots];
  logic           [        GenBits-1:0] generation_q     [Slices] [Slots];
  logic                                 pending_q        [Slices] [Slots];
  logic                                 loaded_q         [Slices] [Slots];
  bz_cmd_op_e                           opcode_q         [Slices] [Slots];
  target_t                              target_q         [Slices] [Slots];
  logic           [BlockOffsetBits-1:0] offset_q         [Slices] [Slots];
  bz_cmd_result_e                       result_q         [Slices] [Slots];
  logic                                 lost_q           [Slices] [Slots];

  // Prefetch pipeline, one lane per slice
  target_t                              selected_target_q[Slices];
  logic                                 pending_seen_q   [Slices];
  logic                                 due_q            [Slices];
  logic                                 late_q           [Slices];

  // Decide stage outcome per slice
  logic                                 resolve          [Slices];
  bz_cmd_result_e                       outcome          [Slices];
  bz_cmd_op_e                           applied          [Slices];
  logic                                 stop             [Slices];
  logic                                 active_after     [Slices];
  logic           [        GenBits-1:0] generation_after [Slices];
  logic                                 rejected         [Slices];
  logic                                 stopped          [Slices];
  logic                                 mark_lost        [Slices];

  logic                                 cmd_known;
  logic                                 busy_reject;

  assign cmd_known = cmd_i.opcode inside {CMD_START, CMD_STOP, CMD_SETTINGS, CMD_RATES, CMD_SYNC};

  for (genvar s = 0; s < Slices; s++) begin : gen_lane
    target_t                     difference;
    logic    [SlotIndexBits-1:0] slot_i;

    assign slot_i = lane_slot_i[s];
    assign difference = selected_target_q[s] - round_block_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        selected_target_q[s] <= '0;
        pending_seen_q[s]    <= 1'b0;
        due_q[s]             <= 1'b0;
        late_q[s]            <= 1'b0;
      end else begin
        if (select_i) begin
          selected_target_q[s] <= target_q[s][slot_i];
          pending_seen_q[s]    <= pending_q[s][slot_i];
        end
        if (diff_i) begin
          due_q[s]  <= (difference == '0);
          late_q[s] <= difference[TargetBits-1];
        end
      end
    end

    // Outcome of this slot's prefetch
    always_comb begin
      logic       ready;
      logic       active;
      logic       refuse;
      bz_cmd_op_e opcode;

      ready = pending_q[s][slot_i] && loaded_q[s][slot_i];
      active = active_q[s][slot_i];
      opcode = opcode_q[s][slot_i];

      resolve[s] = 1'b0;
      outcome[s] = RESULT_NONE;
      applied[s] = CMD_NONE;
      stop[s] = 1'b0;
      active_after[s] = active;
      generation_after[s] = generation_q[s][slot_i];
      stopped[s] = 1'b0;

      // A START that was pending at the select of a time-lost round and aims
      // past its block was computed for the old time base. One whose shadows
      // are still being copied is marked and refused once they are.
      mark_lost[s] = time_lost_i && pending_seen_q[s] && (opcode == CMD_START)
          && !due_q[s] && !late_q[s];
      refuse = ready && (mark_lost[s] || lost_q[s][slot_i]);

      if (refuse) begin
        resolve[s] = 1'b1;
        outcome[s] = RESULT_START_LOST;
      end else if (ready && late_q[s]) begin
        resolve[s] = 1'b1;
        outcome[s] = RESULT_LATE;
      end else if (ready && due_q[s]) begin
        resolve[s] = 1'b1;
        if (opcode == CMD_START) begin
          outcome[s] = RESULT_APPLIED;
          applied[s] = CMD_START;
          active_after[s] = 1'b1;
          generation_after[s] = generation_q[s][slot_i] + 1'b1;
        end else if (!active) begin
          outcome[s] = RESULT_INACTIVE;
        end else begin
          outcome[s] = RESULT_APPLIED;
          applied[s] = opcode;
          if (opcode == CMD_STOP) begin
            stop[s] = 1'b1;
            active_after[s] = 1'b0;
          end
        end
      end

      rejected[s] = outcome[s] inside {RESULT_LATE, RESULT_INACTIVE, RESULT_START_LOST};

      // A lost time base stops whatever is active once the block's command
      // has been applied, and its status replaces the command's unless the
      // command was a refused START.
      if (time_lost_i && active_after[s]) begin
        outcome[s] = refuse ? RESULT_START_LOST : RESULT_TIME_LOST;
        stop[s] = 1'b1;
        active_after[s] = 1'b0;
        stopped[s] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        applied_o[s]           <= CMD_NONE;
        stop_o[s]              <= 1'b0;
        active_before_o[s]     <= 1'b0;
        active_after_o[s]      <= 1'b0;
        generation_before_o[s] <= '0;
        generation_after_o[s]  <= '0;
        rate_offset_o[s]       <= '0;
      end else if (decide_i) begin
        applied_o[s]           <= applied[s];
        stop_o[s]              <= stop[s];
        active_before_o[s]     <= active_q[s][slot_i];
        active_after_o[s]      <= active_after[s];
        generation_before_o[s] <= generation_q[s][slot_i];
        generation_after_o[s]  <= generation_after[s];
        rate_offset_o[s]       <= offset_q[s][slot_i];
      end
    end

    // Table entries of this slice
    for (genvar k = 0; k < Slots; k++) begin : gen_entry
      localparam logic [ChanBits-1:0] Channel = ChanBits'(s * Slots + k);

      logic hit;
      logic still_pending;
      logic command_here;

      assign hit = decide_i && (slot_i == SlotIndexBits'(k));
      assign still_pending = pending_q[s][k] && !(hit && resolve[s]);
      assign command_here = cmd_valid_i && cmd_known && (cmd_i.channel == Channel);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          active_q[s][k]     <= 1'b0;
          generation_q[s][k] <= '0;
          pending_q[s][k]    <= 1'b0;
          loaded_q[s][k]     <= 1'b0;
          opcode_q[s][k]     <= CMD_NONE;
          target_q[s][k]     <= '0;
          offset_q[s][k]     <= '0;
          result_q[s][k]     <= RESULT_NONE;
          lost_q[s][k]       <= 1'b0;
        end else begin
          if (hit) begin
            active_q[s][k]     <= active_after[s];
            generation_q[s][k] <= generation_after[s];
            if (resolve[s]) begin
              pending_q[s][k] <= 1'b0;
              loaded_q[s][k]  <= 1'b0;
              lost_q[s][k]    <= 1'b0;
            end else if (mark_lost[s]) begin
              lost_q[s][k] <= 1'b1;
            end
            if (outcome[s] != RESULT_NONE) begin
              result_q[s][k] <= outcome[s];
            end
          end

          if (load_done_i && (load_channel_i == Channel)) begin
            loaded_q[s][k] <= 1'b1;
          end

          // The prefetch of this cycle comes first, so a command that meets
          // the resolution of the pending one is accepted.
          if (command_here) begin
            if (still_pending) begin
              result_q[s][k] <= RESULT_BUSY;
            end else begin
              pending_q[s][k] <= 1'b1;
              loaded_q[s][k]  <= 1'b0;
              lost_q[s][k]    <= 1'b0;
              opcode_q[s][k]  <= cmd_i.opcode;
              target_q[s][k]  <= cmd_i.target_block;
              offset_q[s][k]  <= cmd_i.offset;
            end
          end
        end
      end

      assign load_request_o[s*Slots+k] = pending_q[s][k] && !loaded_q[s][k];
      assign load_opcode_o[s*Slots+k] = opcode_q[s][k];
      assign chan_status_o[s*Slots+k] = '{
              active: active_q[s][k],
              pending: pending_q[s][k],
              last_result: result_q[s][k],
              generation: generation_q[s][k]
          };
    end
  end

  // Events
  always_comb begin
    busy_reject = 1'b0;
    for (int s = 0; s < Slices; s++) begin
      for (int k = 0; k < Slots; k++) begin
        if (cmd_valid_i && cmd_known && (cmd_i.channel == ChanBits'(s * Slots + k))
            && pending_q[s][k]
            && !(decide_i && (lane_slot_i[s] == SlotIndexBits'(k)) && resolve[s])) begin
          busy_reject = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_rejected_o    <= 1'b0;
      channel_stopped_o <= 1'b0;
    end else begin
      cmd_rejected_o    <= busy_reject;
      channel_stopped_o <= 1'b0;
      for (int s = 0; s < Slices; s++) begin
        if (decide_i && rejected[s]) begin
          cmd_rejected_o <= 1'b1;
        end
        if (decide_i && stopped[s]) begin
          channel_stopped_o <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  for (genvar s = 0; s < Slices; s++) begin : g_lost_pending
    for (genvar k = 0; k < Slots; k++) begin : g_entry
      a_lost_start_pending :
      assert property (@(posedge clk_i) disable iff (in_reset)
        lost_q[s][k] |-> pending_q[s][k] && (opcode_q[s][k] == CMD_START))
      else $error("slice %0d slot %0d: refusal marked without a pending START", s, k);
    end
  end

  a_command_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    cmd_valid_i |-> int'(cmd_i.channel) < NumChans)
  else $error("command for channel %0d, which does not exist", cmd_i.channel);

  a_load_done_pending :
  assert property (@(posedge clk_i) disable iff (in_reset)
    load_done_i |-> |(load_request_o & (NumChans'(1) << load_channel_i)))
  else $error("shadow load for channel %0d, which has no command waiting", load_channel_i);

  // The target was selected two cycles before the decision, which is safe
  // only because a command needs more than two cycles to load.
  for (genvar s = 0; s < Slices; s++) begin : g_target_stable
    a_target_stable :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (decide_i && pending_q[s][lane_slot_i[s]] && loaded_q[s][lane_slot_i[s]])
      |-> (selected_target_q[s] == target_q[s][lane_slot_i[s]]))
    else $error("slice %0d slot %0d: target changed under its prefetch", s, lane_slot_i[s]);
  end
`endif

endmodule

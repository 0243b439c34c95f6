// Puts the synchronizer's commands into the partial-sum records on their way
// from the slices to the integration unit. Each channel holds one pending
// command, and a newer one replaces it. The record of the target block takes
// the command unless a host command is in the same record, and either way the
// command is used up. A host start, stop or sync in an earlier record of the
// channel also uses it up, because the host's command is the later word. Lateness needs a full subtract, so it is checked one
// cycle after the record, off the record path.
module bz_sync_inject
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         cmd_valid_i,
    input  bz_sync_cmd_t cmd_i,
    // partial-sum records of every slice, as the slices drive them
    input  logic         psum_valid_i    [Cfg.num_slices],
    input  bz_psum_t     psum_i          [Cfg.num_slices],
    input  logic         psum_round_end_i[Cfg.num_slices],
    // the same records one cycle later, with sync or unsync applied
    output logic         psum_valid_o    [Cfg.num_slices],
    output bz_psum_t     psum_o          [Cfg.num_slices],
    output logic         psum_round_end_o[Cfg.num_slices],
    // one-cycle pulse: a command was dropped because its target block had passed
    output logic         late_o
);

  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned ChansPerSlice = Cfg.chans_per_slice;
  localparam int unsigned NumChans = Slices * ChansPerSlice;

  typedef struct packed {
    logic [GenBits-1:0]    generation;
    logic [TargetBits-1:0] target_block;
    bz_sync_op_e           op;
    bz_sync_set_t          sync_set;
  } pending_t;

  logic                  pending_valid_q[NumChans];
  pending_t              pending_q      [NumChans];
  logic                  used           [NumChans];
  logic                  late           [NumChans];

  // Record path
  logic     [Slices-1:0] late_slice;

  for (genvar s = 0; s < Slices; s++) begin : gen_slice
    localparam int unsigned FirstChan = s * ChansPerSlice;

    logic     [ChansPerSlice-1:0] select;
    logic     [ChansPerSlice-1:0] due;
    logic                         hit;
    logic                         host_command;
    pending_t                     entry;
    logic                         apply;
    bz_psum_t                     record;

    always_comb begin
      entry = '0;
      for (int k = 0; k < ChansPerSlice; k++) begin
        select[k] = psum_i[s].channel == ChanBits'(FirstChan + k);
        due[k] = pending_valid_q[FirstChan+k]
              && (pending_q[FirstChan+k].target_block == psum_i[s].block[TargetBits-1:0]);
        if (select[k]) begin
          entry = entry | pending_q[FirstChan+k];
        end
      end
    end

    assign hit = psum_valid_i[s] && ((select & due) != '0);
    assign host_command = psum_valid_i[s] && (psum_i[s].start || psum_i[s].stop || psum_i[s].sync);
    assign apply = hit && (entry.generation == psum_i[s].generation) && psum_i[s].active
                && !psum_i[s].start && !psum_i[s].stop && !psum_i[s].sync;

    for (genvar k = 0; k < ChansPerSlice; k++) begin : gen_used
      assign used[FirstChan+k] = select[k] && pending_valid_q[FirstChan+k] && (hit || host_command);
    end

    always_comb begin
      record = psum_i[s];
      if (apply) begin
        if (entry.op == SYNC_OP_SYNC) begin
          record.sync = 1'b1;
          record.sync_set = entry.sync_set;
        end else begin
          record.unsync = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        psum_valid_o[s] <= 1'b0;
        psum_round_end_o[s] <= 1'b0;
      end else begin
        psum_valid_o[s] <= psum_valid_i[s];
        psum_round_end_o[s] <= psum_round_end_i[s];
      end
    end

    always_ff @(posedge clk_i) begin
      psum_o[s] <= record;
    end

    // Late check, one cycle behind
    logic [ChansPerSlice-1:0] check_select_q;
    logic [   TargetBits-1:0] check_block_q;
    logic [   TargetBits-1:0] check_target;
    logic                     check_pending;
    logic [   TargetBits-1:0] check_ahead;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_select_q <= '0;
        check_block_q  <= '0;
      end else begin
        check_select_q <= psum_valid_i[s] ? select : '0;
        check_block_q  <= psum_i[s].block[TargetBits-1:0];
      end
    end

    always_comb begin
      check_target  = '0;
      check_pending = 1'b0;
      for (int k = 0; k < ChansPerSlice; k++) begin
        if (check_select_q[k]) begin
          check_target  = check_target | pending_q[FirstChan+k].target_block;
          check_pending = check_pending | pending_valid_q[FirstChan+k];
        end
      end
    end

    assign check_ahead   = check_target - check_block_q;
    assign late_slice[s] = check_pending && check_ahead[TargetBits-1];

    for (genvar k = 0; k < ChansPerSlice; k++) begin : gen_late
      assign late[FirstChan+k] = late_slice[s] && check_select_q[k];
    end
  end

  // Pending table. A command in the cycle that uses up the old one stays.
  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_pending
    logic arrive;
    assign arrive = cmd_valid_i && (cmd_i.channel == ChanBits'(chan));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_valid_q[chan] <= 1'b0;
        pending_q[chan] <= '0;
      end else if (arrive) begin
        pending_valid_q[chan] <= 1'b1;
        pending_q[chan] <= '{
            generation: cmd_i.generation,
            target_block: cmd_i.target_block,
            op: cmd_i.op,
            sync_set: cmd_i.sync_set
        };
      end else if (used[chan] || late[chan]) begin
        pending_valid_q[chan] <= 1'b0;
      end
    end
  end

  logic late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= late_slice != '0;
    end
  end

  assign late_o = late_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_never_late :
  assert property (@(posedge clk_i) disable iff (in_reset) !late_o)
  else $error("bz_sync_inject: a sync command reached its channel after its target block");

  a_cmd_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    cmd_valid_i |-> int'(cmd_i.channel) < NumChans)
  else $error("bz_sync_inject: command for channel %0d", cmd_i.channel);

  for (genvar s = 0; s < Slices; s++) begin : gen_slice_checks
    a_record_in_slice :
    assert property (@(posedge clk_i) disable iff (in_reset)
      psum_valid_i[s] |-> (int'(psum_i[s].channel) >= int'(s * ChansPerSlice))
                       && (int'(psum_i[s].channel) < int'((s + 1) * ChansPerSlice)))
    else $error("bz_sync_inject: slice %0d record for channel %0d", s, psum_i[s].channel);

    a_record_not_unsynced :
    assert property (@(posedge clk_i) disable iff (in_reset) psum_valid_i[s] |-> !psum_i[s].unsync);

    logic valid_last_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_last_q <= 1'b0;
      end else begin
        valid_last_q <= psum_valid_i[s];
      end
    end

    a_one_cycle :
    assert property (@(posedge clk_i) disable iff (in_reset) psum_valid_o[s] == valid_last_q);
  end

  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_pending_checks
    a_applied_once :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (used[chan] && !(cmd_valid_i && cmd_i.channel == ChanBits'(chan)))
      |=> !pending_valid_q[chan]);

    a_used_only_when_pending :
    assert property (@(posedge clk_i) disable iff (in_reset) used[chan] |-> pending_valid_q[chan]);
  end
`endif

endmodule

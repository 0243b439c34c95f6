// Pending loop updates, one per channel. An update names the sample from
// which its rates apply, and it is handed to the slot that prefetches that
// block. One that arrives after its block was prefetched is dropped and
// flagged as late. A slot counts as prefetched from its select cycle on.
// A host RATES applied in the slot's job drops the channel's entry,
// whichever block it is due in. Blocks are skipped only ahead of a
// time-lost round, whose first select clears every entry, so an entry
// never waits for a block that will not come and is never handed to a
// block 2^32 later.
module bz_update_table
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

    input logic            update_valid_i,
    input bz_rate_update_t update_i,

    input logic                     round_start_i,
    input logic                     round_valid_i,
    input logic [   TargetBits-1:0] round_block_i,
    input logic                     round_time_lost_i,
    input logic                     select_i,
    input logic [SlotIndexBits-1:0] slot_i,
    input logic [SlotIndexBits-1:0] lane_slot_i      [Slices],
    input logic                     drop_i           [Slices],

    output logic                               due_o       [Slices],
    output logic        [         GenBits-1:0] generation_o[Slices],
    output logic        [ BlockOffsetBits-1:0] offset_o    [Slices],
    output logic signed [       PhaseBits-1:0] rate_o      [Slices],
    output logic        [CodeFractionBits-1:0] code_rate_o [Slices],

    output logic late_o
);

  typedef logic [TargetBits-1:0] block_t;

  typedef struct packed {
    logic signed [PhaseBits-1:0] rate;
    logic [CodeFractionBits-1:0] code_rate;
  } rates_t;

  logic                                  valid_q           [Slices] [Slots];
  logic            [        GenBits-1:0] generation_q      [Slices] [Slots];
  block_t                                block_q           [Slices] [Slots];
  logic            [BlockOffsetBits-1:0] offset_q          [Slices] [Slots];
  logic            [          Slots-1:0] decided_q;

  // Arrival, registered once
  logic                                  arrival_q;
  bz_rate_update_t                       update_q;
  block_t                                arrival_block;
  block_t                                arrival_distance;
  logic                                  arrival_match     [Slices] [Slots];
  logic                                  arrival_in_slice  [Slices];
  logic            [          Slots-1:0] arrival_slot_mask;
  logic            [  SlotIndexBits-1:0] arrival_slot;
  logic                                  arrival_decided;
  logic                                  arrival_late;
  logic                                  store;
  logic                                  clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_q <= 1'b0;
      update_q  <= '0;
    end else begin
      arrival_q <= update_valid_i;
      if (update_valid_i) begin
        update_q <= update_i;
      end
    end
  end

  assign arrival_block = update_q.apply_index[BlockOffsetBits+:TargetBits];

  // Arrival distance as a carry select of two halves. The late check fans
  // out to every entry, and a 32-bit ripple ahead of that tree missed the
  // cycle in the whole block.
  localparam int unsigned HalfBits = TargetBits / 2;

  logic [HalfBits:0] distance_low;
  logic [HalfBits-1:0] distance_high;
  logic [HalfBits-1:0] distance_high_borrow;
  logic arrival_before;
  logic arrival_same;

  assign distance_low = {1'b0, arrival_block[HalfBits-1:0]} - {1'b0, round_block_i[HalfBits-1:0]};
  assign distance_high = arrival_block[TargetBits-1:HalfBits] - round_block_i[TargetBits-1:HalfBits];
  assign distance_high_borrow = arrival_block[TargetBits-1:HalfBits]
                              + ~round_block_i[TargetBits-1:HalfBits];
  assign arrival_distance = {
    distance_low[HalfBits] ? distance_high_borrow : distance_high, distance_low[HalfBits-1:0]
  };
  assign arrival_before = arrival_distance[TargetBits-1];
  assign arrival_same = arrival_block == round_block_i;

  always_comb begin
    arrival_slot_mask = '0;
    arrival_slot = '0;
    for (int s = 0; s < Slices; s++) begin
      arrival_in_slice[s] = 1'b0;
      for (int k = 0; k < Slots; k++) begin
        arrival_match[s][k] = (update_q.channel == ChanBits'(s * Slots + k));
        if (arrival_match[s][k]) begin
          arrival_in_slice[s] = 1'b1;
          arrival_slot_mask[k] = 1'b1;
          arrival_slot = SlotIndexBits'(k);
        end
      end
    end
  end

  assign arrival_decided = |(arrival_slot_mask & decided_q)
                         || (select_i && (arrival_slot == slot_i));
  assign arrival_late = round_valid_i && (arrival_before || (arrival_same && arrival_decided));
  assign store = arrival_q && !arrival_late;

  // Skipped blocks. The first select of a time-lost round hands out no
  // update, because every channel stops there, and clears every entry. An
  // update stored in that cycle is kept, since its block is not before the
  // new round's and the rounds run on from there.
  assign clear = select_i && (slot_i == '0) && round_time_lost_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_o <= 1'b0;
    end else begin
      late_o <= arrival_q && arrival_late;
    end
  end

  // Slots already prefetched in the current round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
    end else if (round_start_i) begin
      decided_q <= '0;
    end else if (select_i) begin
      decided_q[slot_i] <= 1'b1;
    end
  end

  // Entries and the prefetch lane of each slice
  for (genvar s = 0; s < Slices; s++) begin : gen_lane
    logic                       due;
    logic                       selected_q;
    rates_t                     rates_read;
    logic   [SlotIndexBits-1:0] lane_slot;

    assign lane_slot = lane_slot_i[s];
    assign due = select_i && !clear && valid_q[s][lane_slot]
               && (block_q[s][lane_slot] == round_block_i);

    for (genvar k = 0; k < Slots; k++) begin : gen_entry
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[s][k]      <= 1'b0;
          generation_q[s][k] <= '0;
          block_q[s][k]      <= '0;
          offset_q[s][k]     <= '0;
        end else if (drop_i[s] && (lane_slot == SlotIndexBits'(k))) begin
          valid_q[s][k] <= 1'b0;
        end else if (store && arrival_match[s][k]) begin
          valid_q[s][k]      <= 1'b1;
          generation_q[s][k] <= update_q.generation;
          block_q[s][k]      <= arrival_block;
          offset_q[s][k]     <= update_q.apply_index[BlockOffsetBits-1:0];
        end else if (clear || (due && (lane_slot == SlotIndexBits'(k)))) begin
          valid_q[s][k] <= 1'b0;
        end
      end
    end

    bz_ram_1r1w #(
        .T    (rates_t),
        .Depth(Slots)
    ) u_rates_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (store && arrival_in_slice[s]),
        .waddr_i(arrival_slot),
        .wdata_i('{rate: update_q.rate, code_rate: update_q.code_rate}),
        .re_i   (select_i),
        .raddr_i(lane_slot),
        .rdata_o(rates_read)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        selected_q      <= 1'b0;
        due_o[s]        <= 1'b0;
        generation_o[s] <= '0;
        offset_o[s]     <= '0;
        rate_o[s]       <= '0;
        code_rate_o[s]  <= '0;
      end else begin
        selected_q <= select_i;
        if (select_i) begin
          due_o[s]        <= due;
          generation_o[s] <= generation_q[s][lane_slot];
          offset_o[s]     <= offset_q[s][lane_slot];
        end
        if (selected_q) begin
          rate_o[s]      <= rates_read.rate;
          code_rate_o[s] <= rates_read.code_rate;
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_update_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    update_valid_i |-> int'(update_i.channel) < NumChans)
  else $error("loop update for channel %0d, which does not exist", update_i.channel);

  // Between two time-lost rounds every block gets a round, so a stored
  // update is found by the prefetch of its own block or cleared before it
  // goes stale.
  for (genvar s = 0; s < Slices; s++) begin : g_no_stale
    block_t stale_distance;
    assign stale_distance = block_q[s][slot_i] - round_block_i;

    a_no_stale_update :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (select_i && !clear && valid_q[s][slot_i]) |-> !stale_distance[TargetBits-1])
    else $error("slice %0d slot %0d: pending update for an earlier block", s, slot_i);
  end

  // Updates stored in time, followed apart from the entries: each is handed
  // to the select of its own block and to no other. The expected flag is
  // registered here rather than taken with $past, because it is
  // combinational.
  logic   shadow_valid_q[Slices][Slots];
  block_t shadow_block_q[Slices][Slots];
  logic   select_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_seen_q <= 1'b0;
    end else begin
      select_seen_q <= select_i;
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : g_shadow
    logic shadow_due;
    logic shadow_due_q;

    assign shadow_due = select_i && !clear && shadow_valid_q[s][lane_slot_i[s]]
                      && (shadow_block_q[s][lane_slot_i[s]] == round_block_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        shadow_due_q <= 1'b0;
      end else begin
        shadow_due_q <= shadow_due;
      end
    end

    for (genvar k = 0; k < Slots; k++) begin : g_entry
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shadow_valid_q[s][k] <= 1'b0;
          shadow_block_q[s][k] <= '0;
        end else if (drop_i[s] && (lane_slot_i[s] == SlotIndexBits'(k))) begin
          shadow_valid_q[s][k] <= 1'b0;
        end else if (store && arrival_match[s][k]) begin
          shadow_valid_q[s][k] <= 1'b1;
          shadow_block_q[s][k] <= arrival_block;
        end else if (clear || (shadow_due && (lane_slot_i[s] == SlotIndexBits'(k)))) begin
          shadow_valid_q[s][k] <= 1'b0;
        end
      end
    end

    a_update_due_at_its_block :
    assert property (@(posedge clk_i) disable iff (in_reset)
      select_seen_q |-> due_o[s] == shadow_due_q)
    else $error("slice %0d: due flag %0d, expected %0d", s, due_o[s], shadow_due_q);
  end
`endif

endmodule

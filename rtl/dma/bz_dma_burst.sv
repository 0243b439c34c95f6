// Record decisions, burst cutting, the write address channel and the write
// responses of every ring.
// A record is decided when it is offered: it takes the ring's next slot or
// is dropped. An accepted record is cut into bursts of up to 16 beats that
// stop at every 4 KB page, the measurement ring first at every burst
// boundary and the dump and symbol rings by turns, with at most four bursts
// outstanding. Every address and every drop puts an entry into the
// write-data work queue, so the data side follows the address order.
module bz_dma_burst
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input  bz_index_t    ring_base_i   [NumRings],
    input  bz_ring_ptr_t ring_size_i   [NumRings],
    input  logic         ring_enable_i [NumRings],
    input  logic         ring_start_i  [NumRings],
    input  logic         ring_error_i  [NumRings],
    input  bz_ring_ptr_t ring_rd_ptr_i [NumRings],
    output logic         ring_advance_o[NumRings],
    output logic         ring_fault_o  [NumRings],
    output logic         ring_busy_o   [NumRings],
    output logic         ring_drop_o   [NumRings],

    output logic meas_written_o,
    output logic axi_error_o,

    input  logic rec_valid_i,
    output logic rec_take_o,

    input  logic symbol_valid_i,
    output logic symbol_take_o,

    input logic meas_offer_i,
    input logic meas_done_i,

    output logic         work_push_o,
    output bz_dma_work_t work_o,
    input  logic         work_full_i,

    output bz_axi_ax_t aw_o,
    output logic       aw_valid_o,
    input  logic       aw_ready_i,
    input  bz_axi_b_t  b_i,
    input  logic       b_valid_i,
    output logic       b_ready_o
);

  localparam int unsigned MeasBeats = 2 + 2 * NumChans;
  localparam int unsigned HalfBits = IndexBits / 2;
  localparam int unsigned PageBeatBits = $clog2(PageBytes / BeatBytes);
  localparam int unsigned BeatOffsetBits = $clog2(BeatBytes);
  localparam int unsigned TagCountBits = $clog2(MaxOutstanding + 1);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [2:0] AxiSize = 3'($clog2(BeatBytes));
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  localparam bz_record_beats_t RecordBeats[NumRings] = '{
      bz_record_beats_t'(DumpBeats),
      bz_record_beats_t'(MeasBeats),
      bz_record_beats_t'(SymbolBeats)
  };

  typedef logic [HalfBits-1:0] half_t;

  function automatic bz_ring_ptr_t next_slot(bz_ring_ptr_t slot, bz_ring_ptr_t size);
    return (slot == size - 1'b1) ? '0 : slot + 1'b1;
  endfunction

  // Ring and record state
  bz_ring_ptr_t                        alloc_q         [NumRings];
  bz_index_t                           slot_addr_q     [NumRings];
  logic                                slot_carry_q    [NumRings];
  logic                                session_q       [NumRings];

  logic                                active_q        [NumRings];
  logic                                record_session_q[NumRings];
  bz_record_beats_t                    beats_left_q    [NumRings];
  bz_index_t                           addr_q          [NumRings];
  logic                                addr_carry_q    [NumRings];
  logic                                meas_claimed_q;

  logic                                ring_open       [NumRings];
  logic                                ring_full       [NumRings];
  logic                                offered         [NumRings];
  logic                                can_decide      [NumRings];
  logic                                abort           [NumRings];
  logic                                started         [NumRings];
  logic                                ready           [NumRings];
  logic             [             4:0] burst_beats     [NumRings];

  logic                                aw_valid_q;
  bz_axi_ax_t                          aw_q;

  logic                                tag_full;
  logic                                tag_empty;
  logic             [TagCountBits-1:0] outstanding;
  bz_dma_tag_t                         tag_head;
  bz_dma_tag_t                         tag_new;
  logic                                b_fire;

  assign offered[RingDump]   = rec_valid_i && !active_q[RingDump];
  assign offered[RingMeas]   = meas_offer_i && !meas_claimed_q && !active_q[RingMeas];
  assign offered[RingSymbol] = symbol_valid_i && !active_q[RingSymbol];

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_view
    logic [PageBeatBits:0] page_room;
    logic [PageBeatBits:0] beats_wide;

    assign ring_open[r] = ring_enable_i[r] && !ring_error_i[r] && !ring_start_i[r];
    assign ring_full[r] = next_slot(alloc_q[r], ring_size_i[r]) == ring_rd_ptr_i[r];
    assign can_decide[r] = offered[r] && !slot_carry_q[r] && !ring_start_i[r];

    // A record is cut short when its ring closes or starts afresh under it
    assign abort[r] = active_q[r] && (!ring_enable_i[r] || ring_error_i[r]
                                      || (record_session_q[r] != session_q[r]));
    assign ready[r] = active_q[r] && !addr_carry_q[r] && !abort[r];
    assign started[r] = beats_left_q[r] != RecordBeats[r];

    // Burst length
    assign page_room = (PageBeatBits + 1)'(PageBytes / BeatBytes)
                     - (PageBeatBits + 1)'(addr_q[r][BeatOffsetBits+:PageBeatBits]);
    always_comb begin
      beats_wide = (PageBeatBits + 1)'(MaxBurstBeats);
      if ((PageBeatBits + 1)'(beats_left_q[r]) < beats_wide) begin
        beats_wide = (PageBeatBits + 1)'(beats_left_q[r]);
      end
      if (page_room < beats_wide) begin
        beats_wide = page_room;
      end
    end
    assign burst_beats[r] = 5'(beats_wide);
  end

  // One action per cycle, in this order. A measurement record is decided
  // ahead of the next dump or symbol burst, so it waits only for bursts
  // already issued. The dump and symbol rings swap places after every burst
  // that one of them issues.
  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_ABORT,
    ACT_ISSUE,
    ACT_DECIDE
  } action_e;

  action_e                action;
  logic    [RingBits-1:0] action_ring;
  logic                   decide_accept;
  logic                   issue_allowed;
  logic                   symbol_turn_q;
  logic    [RingBits-1:0] first_ring;
  logic    [RingBits-1:0] second_ring;

  assign issue_allowed = !aw_valid_q && !tag_full && !work_full_i;
  assign first_ring = symbol_turn_q ? RingSymbol : RingDump;
  assign second_ring = symbol_turn_q ? RingDump : RingSymbol;

  always_comb begin
    action = ACT_NONE;
    action_ring = RingDump;
    if (!work_full_i && abort[RingMeas]) begin
      action = ACT_ABORT;
      action_ring = RingMeas;
    end else if (!work_full_i && abort[RingDump]) begin
      action = ACT_ABORT;
      action_ring = RingDump;
    end else if (!work_full_i && abort[RingSymbol]) begin
      action = ACT_ABORT;
      action_ring = RingSymbol;
    end else if (issue_allowed && ready[RingMeas]) begin
      action = ACT_ISSUE;
      action_ring = RingMeas;
    end else if (!work_full_i && can_decide[RingMeas]) begin
      action = ACT_DECIDE;
      action_ring = RingMeas;
    end else if (issue_allowed && ready[first_ring]) begin
      action = ACT_ISSUE;
      action_ring = first_ring;
    end else if (!work_full_i && can_decide[first_ring]) begin
      action = ACT_DECIDE;
      action_ring = first_ring;
    end else if (issue_allowed && ready[second_ring]) begin
      action = ACT_ISSUE;
      action_ring = second_ring;
    end else if (!work_full_i && can_decide[second_ring]) begin
      action = ACT_DECIDE;
      action_ring = second_ring;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbol_turn_q <= 1'b0;
    end else if ((action == ACT_ISSUE) && (action_ring != RingMeas)) begin
      symbol_turn_q <= action_ring == RingDump;
    end
  end

  assign decide_accept = ring_open[action_ring] && !ring_full[action_ring];

  // Work for the data side
  always_comb begin
    work_push_o = 1'b0;
    work_o = '{kind: WORK_BURST, ring: action_ring, beats: '0, record_end: 1'b0};
    case (action)
      ACT_ABORT, ACT_DECIDE: begin
        work_push_o = (action == ACT_ABORT) || !decide_accept;
        work_o.kind = (action_ring == RingMeas) ? WORK_SKIP : WORK_RELEASE;
        work_o.record_end = 1'b1;
      end
      ACT_ISSUE: begin
        work_push_o = 1'b1;
        work_o.beats = burst_beats[action_ring];
        work_o.record_end = bz_record_beats_t'(burst_beats[action_ring]) == beats_left_q[action_ring];
      end
      default: ;
    endcase
  end

  assign rec_take_o = (action == ACT_DECIDE) && (action_ring == RingDump);
  assign symbol_take_o = (action == ACT_DECIDE) && (action_ring == RingSymbol);

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_state
    logic              here;
    logic              accept;
    logic              issue;
    logic [HalfBits:0] slot_low_next;
    logic [HalfBits:0] addr_low_next;

    assign here = action_ring == RingBits'(r);
    assign accept = here && (action == ACT_DECIDE) && decide_accept;
    assign issue = here && (action == ACT_ISSUE);
    // A record cut short before its first burst never reached the bus, so it
    // counts as dropped like one refused at its decision.
    assign ring_drop_o[r] = here && (((action == ACT_DECIDE) && !decide_accept)
                                     || ((action == ACT_ABORT) && !started[r]));

    assign slot_low_next = {1'b0, slot_addr_q[r][HalfBits-1:0]}
                         + (HalfBits + 1)'(RecordBeats[r] * BeatBytes);
    assign addr_low_next = {1'b0, addr_q[r][HalfBits-1:0]}
                         + ((HalfBits + 1)'(burst_beats[r]) << BeatOffsetBits);

    // Next slot and its address, the high word one cycle after the low
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_q[r] <= '0;
        slot_addr_q[r] <= '0;
        slot_carry_q[r] <= 1'b0;
        session_q[r] <= 1'b0;
      end else if (ring_start_i[r]) begin
        alloc_q[r] <= '0;
        slot_addr_q[r] <= ring_base_i[r];
        slot_carry_q[r] <= 1'b0;
        session_q[r] <= !session_q[r];
      end else if (accept) begin
        alloc_q[r] <= next_slot(alloc_q[r], ring_size_i[r]);
        if (next_slot(alloc_q[r], ring_size_i[r]) == '0) begin
          slot_addr_q[r] <= ring_base_i[r];
        end else begin
          slot_addr_q[r][HalfBits-1:0] <= slot_low_next[HalfBits-1:0];
          slot_carry_q[r] <= slot_low_next[HalfBits];
        end
      end else if (slot_carry_q[r]) begin
        slot_addr_q[r][IndexBits-1:HalfBits] <= slot_addr_q[r][IndexBits-1:HalfBits] + 1'b1;
        slot_carry_q[r] <= 1'b0;
      end
    end

    // Record in progress
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[r] <= 1'b0;
        record_session_q[r] <= 1'b0;
        beats_left_q[r] <= '0;
        addr_q[r] <= '0;
        addr_carry_q[r] <= 1'b0;
      end else if (accept) begin
        active_q[r] <= 1'b1;
        record_session_q[r] <= session_q[r];
        beats_left_q[r] <= RecordBeats[r];
        addr_q[r] <= slot_addr_q[r];
        addr_carry_q[r] <= 1'b0;
      end else if (here && (action == ACT_ABORT)) begin
        active_q[r] <= 1'b0;
      end else if (issue) begin
        beats_left_q[r] <= beats_left_q[r] - bz_record_beats_t'(burst_beats[r]);
        active_q[r] <= bz_record_beats_t'(burst_beats[r]) != beats_left_q[r];
        addr_q[r][HalfBits-1:0] <= addr_low_next[HalfBits-1:0];
        addr_carry_q[r] <= addr_low_next[HalfBits];
      end else if (addr_carry_q[r]) begin
        addr_q[r][IndexBits-1:HalfBits] <= addr_q[r][IndexBits-1:HalfBits] + 1'b1;
        addr_carry_q[r] <= 1'b0;
      end
    end
  end

  // The measurement stream stays claimed until its last beat has gone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meas_claimed_q <= 1'b0;
    end else if ((action == ACT_DECIDE) && (action_ring == RingMeas)) begin
      meas_claimed_q <= 1'b1;
    end else if (meas_done_i) begin
      meas_claimed_q <= 1'b0;
    end
  end

  // Write address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (action == ACT_ISSUE) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (action == ACT_ISSUE) begin
      aw_q <= '{
          id: '0,
          addr: addr_q[action_ring],
          len: 8'(burst_beats[action_ring] - 5'd1),
          size: AxiSize,
          burst: AxiBurstIncr,
          lock: 1'b0,
          cache: '0,
          prot: '0,
          qos: '0
      };
    end
  end

  assign aw_o = aw_q;
  assign aw_valid_o = aw_valid_q;

  // Write responses, in address order since every burst uses ID 0
  assign tag_new = '{
          ring: action_ring,
          record_end: work_o.record_end,
          session: session_q[action_ring]
      };

  bz_fifo #(
      .T    (bz_dma_tag_t),
      .Depth(MaxOutstanding)
  ) u_tags (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (action == ACT_ISSUE),
      .data_i (tag_new),
      .full_o (tag_full),
      .pop_i  (b_fire),
      .data_o (tag_head),
      .empty_o(tag_empty),
      .count_o(outstanding)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_o <= 1'b0;
    end else begin
      b_ready_o <= 1'b1;
    end
  end

  assign b_fire = b_valid_i && b_ready_o;

  for (genvar r = 0; r < NumRings; r++) begin : gen_response
    logic current;

    // A response from before the ring was last enabled belongs to no record
    assign current = b_fire && (tag_head.ring == RingBits'(r)) && ring_enable_i[r]
                   && !ring_start_i[r] && (tag_head.session == session_q[r]);
    assign ring_fault_o[r] = current && (b_i.resp != RespOkay);
    assign ring_advance_o[r] = current && (b_i.resp == RespOkay) && tag_head.record_end
                             && !ring_error_i[r];
  end

  // Bursts of each ring between the issue decision and the response
  for (genvar r = 0; r < NumRings; r++) begin : gen_busy
    logic                    issue;
    logic                    answered;
    logic [TagCountBits-1:0] count_q;

    assign issue = (action == ACT_ISSUE) && (action_ring == RingBits'(r));
    assign answered = b_fire && (tag_head.ring == RingBits'(r));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (issue && !answered) begin
        count_q <= count_q + 1'b1;
      end else if (answered && !issue) begin
        count_q <= count_q - 1'b1;
      end
    end

    assign ring_busy_o[r] = count_q != '0;
  end

  assign meas_written_o = ring_advance_o[RingMeas];
  assign axi_error_o = b_fire && (b_i.resp != RespOkay);

  // Response ID, always 0
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{b_i.id, tag_empty};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (aw_valid_o && !aw_ready_i) |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("write address changed while waiting");

  a_len_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset) aw_valid_o |-> aw_o.len < 8'(MaxBurstBeats))
  else $error("burst of %0d beats", aw_o.len + 1);

  a_within_page :
  assert property (@(posedge clk_i) disable iff (in_reset) aw_valid_o |->
    (int'(aw_o.addr[BeatOffsetBits+:PageBeatBits]) + int'(aw_o.len)) < (PageBytes / BeatBytes))
  else $error("burst at 0x%0h crosses a 4 KB page", aw_o.addr);

  a_beat_aligned :
  assert property (@(posedge clk_i) disable iff (in_reset)
    aw_valid_o |-> aw_o.addr[BeatOffsetBits-1:0] == '0)
  else $error("burst address 0x%0h not on a beat", aw_o.addr);

  a_outstanding :
  assert property (@(posedge clk_i) disable iff (in_reset) int'(outstanding) <= MaxOutstanding)
  else $error("%0d bursts outstanding", outstanding);

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (in_reset) b_valid_i |-> !tag_empty)
  else $error("write response with no burst outstanding");

  a_work_room :
  assert property (@(posedge clk_i) disable iff (in_reset) work_push_o |-> !work_full_i)
  else $error("work queue overflow");

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_checks
    a_beats_left :
    assert property (@(posedge clk_i) disable iff (in_reset)
      active_q[r] |-> (beats_left_q[r] != '0) && (beats_left_q[r] <= RecordBeats[r]))
    else $error("ring %0d record with %0d beats left", r, beats_left_q[r]);

    a_busy_count :
    assert property (@(posedge clk_i) disable iff (in_reset)
      int'(gen_busy[r].count_q) <= int'(outstanding))
    else $error("ring %0d counts more bursts than are outstanding", r);

    a_no_issue_disabled :
    assert property (@(posedge clk_i) disable iff (in_reset) gen_busy[r].issue |-> ring_enable_i[r])
    else $error("ring %0d burst issued while disabled", r);

    a_alloc_in_ring :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (ring_enable_i[r] && !ring_start_i[r]) |-> alloc_q[r] < ring_size_i[r])
    else $error("ring %0d slot %0d at or above its size", r, alloc_q[r]);
  end
`endif

endmodule

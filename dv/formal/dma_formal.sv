// Record DMA's burst unit with the three rings open from the first cycle, at
// two to four records per ring and bases below 64 KB. The host reads the
// records of a ring in order, each only after its write pointer passed it,
// and the bus answers every burst with OKAY in order.
module dma_formal
  import bz_pkg::*;
  import bz_dma_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input bz_index_t              ring_base_i   [NumRings],
    input bz_ring_ptr_t           ring_size_i   [NumRings],
    input logic        [NumRings-1:0] host_read_i,
    input logic                   rec_valid_i,
    input logic                   symbol_valid_i,
    input logic                   meas_offer_i,
    input logic                   meas_done_i,
    input logic                   work_full_i,
    input logic                   aw_ready_i,
    input logic                   b_valid_i,
    input logic [AxiIdBits-1:0]   b_id_i
);

  localparam bz_cfg_t Cfg = BZ_CFG_SMALL;
  localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice;
  localparam int unsigned MeasBeats = 2 + 2 * NumChans;
  localparam int unsigned RecordBeats[NumRings] = '{DumpBeats, MeasBeats, SymbolBeats};

  typedef logic [19:0] address_t;

  logic         ring_start_q = 1'b0;
  logic         ring_enable   [NumRings];
  logic         ring_start    [NumRings];
  logic         ring_error    [NumRings];
  bz_ring_ptr_t ring_rd_ptr_q [NumRings];
  logic         ring_advance  [NumRings];
  logic         ring_fault    [NumRings];
  logic         ring_drop     [NumRings];
  logic         meas_written;
  logic         axi_error;
  logic         rec_take;
  logic         symbol_take;
  logic         work_push;
  bz_dma_work_t work;
  bz_axi_ax_t   aw;
  logic         aw_valid;
  logic         b_ready;

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_in
    assign ring_enable[r] = 1'b1;
    assign ring_start[r] = ring_start_q;
    assign ring_error[r] = 1'b0;
  end

  bz_dma_burst #(
      .Cfg(Cfg)
  ) u_burst (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_base_i   (ring_base_i),
      .ring_size_i   (ring_size_i),
      .ring_enable_i (ring_enable),
      .ring_start_i  (ring_start),
      .ring_error_i  (ring_error),
      .ring_rd_ptr_i (ring_rd_ptr_q),
      .ring_advance_o(ring_advance),
      .ring_fault_o  (ring_fault),
      .ring_drop_o   (ring_drop),
      .meas_written_o(meas_written),
      .axi_error_o   (axi_error),
      .rec_valid_i   (rec_valid_i),
      .rec_take_o    (rec_take),
      .symbol_valid_i(symbol_valid_i),
      .symbol_take_o (symbol_take),
      .meas_offer_i  (meas_offer_i),
      .meas_done_i   (meas_done_i),
      .work_push_o   (work_push),
      .work_o        (work),
      .work_full_i   (work_full_i),
      .aw_o          (aw),
      .aw_valid_o    (aw_valid),
      .aw_ready_i    (aw_ready_i),
      .b_i           ('{id: b_id_i, resp: 2'b00}),
      .b_valid_i     (b_valid_i),
      .b_ready_o     (b_ready)
  );

  // Reset in the first cycle and the ring start in the second; bases and
  // sizes hold from then on
  logic         initial_q = 1'b1;
  bz_index_t    base_q    [NumRings];
  bz_ring_ptr_t size_q    [NumRings];

  logic running_q = 1'b0;

  always @(posedge clk_i) begin
    initial_q    <= 1'b0;
    ring_start_q <= initial_q;
    running_q    <= !initial_q;
    for (int r = 0; r < NumRings; r++) begin
      base_q[r] <= ring_base_i[r];
      size_q[r] <= ring_size_i[r];
    end
  end

  always @* begin
    assume (rst_ni == !initial_q);
    for (int r = 0; r < NumRings; r++) begin
      assume (ring_base_i[r][IndexBits-1:16] == '0 && ring_base_i[r][3:0] == '0);
      assume (ring_size_i[r] >= 16'd2 && ring_size_i[r] <= 16'd4);
      if (!initial_q) begin
        assume (ring_base_i[r] == base_q[r]);
        assume (ring_size_i[r] == size_q[r]);
      end
    end
  end

  // Bursts outstanding on the bus, and a response only for one of them
  logic [3:0] issued_q;
  logic [3:0] addressed_q;
  logic       issue;
  logic       b_fire;
  logic [1:0] issue_ring;

  assign issue = u_burst.action == 3'd2;
  assign issue_ring = u_burst.action_ring;
  assign b_fire = b_valid_i && b_ready;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q    <= '0;
      addressed_q <= '0;
    end else begin
      issued_q    <= issued_q + 4'(issue) - 4'(b_fire);
      addressed_q <= addressed_q + 4'(aw_valid && aw_ready_i) - 4'(b_fire);
    end
  end

  always @* begin
    if (rst_ni) assume (!b_valid_i || (addressed_q != '0));
  end

  always @(posedge clk_i) begin
    if (!initial_q) assert (ring_start_q != running_q);
    if (ring_start_q) begin
      assert (issued_q == '0 && addressed_q == '0);
      for (int r = 0; r < NumRings; r++) assert (!u_burst.active_q[r]);
    end
    if (rst_ni) begin
      assert (issued_q <= 4'(MaxOutstanding));
      assert (addressed_q <= issued_q);
      assert (32'(u_burst.outstanding) == 32'(issued_q));
      assert (issued_q - addressed_q <= 4'd1);
      assert (aw_valid == (issued_q != addressed_q));
      // No burst crosses a 4 KB page, and none is longer than 16 beats
      if (aw_valid) begin
        assert (9'(aw.addr[11:4]) + 9'(aw.len) < 9'd256);
        assert (aw.len < 8'(MaxBurstBeats) && aw.addr[3:0] == '0);
      end
    end
  end

  // Each ring: the slot the next record takes, the record in progress, and
  // the records taken, written and read by the host
  logic [2:0] tags_end [NumRings];

  always @* begin
    for (int r = 0; r < NumRings; r++) begin
      tags_end[r] = '0;
      for (int k = 0; k < MaxOutstanding; k++) begin
        if (32'(k) < 32'(u_burst.outstanding)) begin
          if (u_burst.u_tags.storage_q[2'(u_burst.u_tags.read_addr_q + 2'(k))].ring == 2'(r)
              && u_burst.u_tags.storage_q[2'(u_burst.u_tags.read_addr_q + 2'(k))].record_end) begin
            tags_end[r] = tags_end[r] + 1'b1;
          end
        end
      end
    end
  end

  // Every tag in flight belongs to a ring's current session
  always @(posedge clk_i) begin
    if (running_q) begin
      assert (u_burst.u_tags.write_addr_q
              == 2'(u_burst.u_tags.read_addr_q + 2'(u_burst.u_tags.count_q)));
      for (int k = 0; k < MaxOutstanding; k++) begin
        if (32'(k) < 32'(u_burst.outstanding)) begin
          assert (u_burst.u_tags.storage_q[2'(u_burst.u_tags.read_addr_q + 2'(k))].ring < 2'd3);
          assert (u_burst.u_tags.storage_q[2'(u_burst.u_tags.read_addr_q + 2'(k))].session
                  == u_burst.session_q[u_burst.u_tags.storage_q[2'(u_burst.u_tags.read_addr_q
                                                                   + 2'(k))].ring]);
        end
      end
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring
    logic         accept;
    logic         here_issue;
    bz_ring_ptr_t slot_q;
    address_t     slot_addr_q;
    logic         active_q;
    address_t     addr_q;
    logic [6:0]   left_q;
    logic [2:0]   taken_q;
    logic [2:0]   written_q;
    logic         host_read;
    address_t     base;
    logic [4:0]   beats;

    logic [2:0]   tag_ends;

    assign tag_ends = tags_end[r];
    assign base = address_t'(ring_base_i[r][15:0]);
    assign accept = (u_burst.action == 3'd3) && (issue_ring == 2'(r)) && u_burst.decide_accept;
    assign here_issue = issue && (issue_ring == 2'(r));
    assign beats = u_burst.burst_beats[r];
    assign host_read = host_read_i[r] && (written_q != '0);

    always @(posedge clk_i) begin
      if (!rst_ni || ring_start_q) begin
        slot_q      <= '0;
        slot_addr_q <= base;
        active_q    <= 1'b0;
        addr_q      <= '0;
        left_q      <= '0;
        taken_q     <= '0;
        written_q   <= '0;
        ring_rd_ptr_q[r] <= '0;
      end else begin
        taken_q   <= taken_q + 3'(accept) - 3'(host_read);
        written_q <= written_q + 3'(ring_advance[r]) - 3'(host_read);
        if (host_read) begin
          ring_rd_ptr_q[r] <= (ring_rd_ptr_q[r] == ring_size_i[r] - 1'b1) ? '0
                                                                            : ring_rd_ptr_q[r] + 1'b1;
        end
        if (accept) begin
          slot_q      <= (slot_q == ring_size_i[r] - 1'b1) ? '0 : slot_q + 1'b1;
          slot_addr_q <= (slot_q == ring_size_i[r] - 1'b1) ? base
                                                          : slot_addr_q + address_t'(RecordBeats[r] * 16);
          active_q    <= 1'b1;
          addr_q      <= slot_addr_q;
          left_q      <= 7'(RecordBeats[r]);
        end else if (here_issue) begin
          addr_q   <= addr_q + address_t'({beats, 4'b0});
          left_q   <= left_q - 7'(beats);
          active_q <= 7'(beats) != left_q;
        end
      end
    end

    // A burst goes to the next address of the record in progress, records
    // take the ring's slots in turn, and a record is never given a slot the
    // host has not read
    logic     issue_q;
    address_t issue_addr_q;

    always @(posedge clk_i) begin
      if (!rst_ni) begin
        issue_q      <= 1'b0;
        issue_addr_q <= '0;
      end else begin
        issue_q      <= here_issue;
        issue_addr_q <= addr_q;
      end
    end

    always @(posedge clk_i) begin
      if (running_q) begin
        if (here_issue) assert (active_q);
        if (issue_q) assert (aw.addr == AxiAddrBits'(issue_addr_q));
        assert (32'(taken_q) <= 32'(ring_size_i[r]) - 1);
        assert (written_q <= taken_q);
        // Design state against the harness
        assert (u_burst.alloc_q[r] == slot_q && slot_q < ring_size_i[r]);
        assert (u_burst.slot_addr_q[r] == IndexBits'(slot_addr_q) && !u_burst.slot_carry_q[r]);
        assert (slot_addr_q == base + address_t'(32'(slot_q) * RecordBeats[r] * 16));
        assert (u_burst.active_q[r] == active_q);
        assert (u_burst.record_session_q[r] == u_burst.session_q[r] || !active_q);
        if (active_q) begin
          assert (u_burst.addr_q[r] == IndexBits'(addr_q) && !u_burst.addr_carry_q[r]);
          assert (32'(u_burst.beats_left_q[r]) == 32'(left_q));
          assert (left_q != '0 && left_q <= 7'(RecordBeats[r]));
          assert (32'(addr_q) + 32'(left_q) * 16 == 32'(slot_addr_q == base ? base
                  + address_t'(32'(ring_size_i[r]) * RecordBeats[r] * 16) : slot_addr_q));
        end
        assert (taken_q - written_q == 3'(active_q) + tag_ends);
        assert (32'(ring_rd_ptr_q[r]) == (32'(slot_q) + 32'(ring_size_i[r]) - 32'(taken_q))
                % 32'(ring_size_i[r]));
      end
    end
  end

endmodule

// One bz_async_fifo with its drivers, scoreboard and probes

module tb_async_fifo_env #(
    parameter int unsigned Depth = 16
) (
    input logic wr_clk_i,
    input logic wr_rst_ni,
    input logic rd_clk_i,
    input logic rd_rst_ni
);

  typedef logic [31:0] word_t;

  typedef enum int {
    ModeIdle,
    ModeTraffic,
    ModeFill,
    ModeDrain
  } mode_e;

  typedef struct {
    word_t       tag;
    int unsigned generation;
  } entry_t;

  localparam int unsigned SettleCycles = 12;

  // Controlled by the testbench top
  mode_e       mode = ModeIdle;
  int unsigned push_percent = 50;
  int unsigned pop_percent = 50;

  // Results read by the testbench top
  int unsigned error_count = 0;
  int unsigned far_clear_count = 0;
  int unsigned push_count = 0;
  int unsigned pop_count = 0;
  int unsigned stale_window_pops = 0;
  int unsigned lost_at_reset = 0;
  int unsigned full_cycles = 0;
  int unsigned closes_with_report_due = 0;

  logic        want_push = 1'b0;
  logic        want_pop = 1'b0;
  word_t       next_tag = 32'd1;

  logic        wr_push;
  logic        wr_full;
  logic        wr_open;
  logic        rd_pop;
  word_t       rd_data;
  logic        rd_empty;
  logic        rd_open;
  logic        rd_far_clear;

  // The user logic gates its own requests, as bz_si_write does
  assign wr_push = want_push && !wr_full;
  assign rd_pop  = want_pop && !rd_empty;

  bz_async_fifo #(
      .T    (word_t),
      .Depth(Depth)
  ) u_dut (
      .wr_clk_i      (wr_clk_i),
      .wr_rst_ni     (wr_rst_ni),
      .wr_push_i     (wr_push),
      .wr_data_i     (next_tag),
      .wr_full_o     (wr_full),
      .wr_open_o     (wr_open),
      .wr_far_close_o(),
      .rd_clk_i      (rd_clk_i),
      .rd_rst_ni     (rd_rst_ni),
      .rd_pop_i      (rd_pop),
      .rd_data_o     (rd_data),
      .rd_empty_o    (rd_empty),
      .rd_open_o     (rd_open),
      .rd_far_clear_o(rd_far_clear)
  );

  // Drivers
  always @(negedge wr_clk_i) begin
    case (mode)
      ModeTraffic: want_push <= $urandom_range(99) < push_percent;
      ModeFill:    want_push <= 1'b1;
      default:     want_push <= 1'b0;
    endcase
  end

  always @(negedge rd_clk_i) begin
    case (mode)
      ModeTraffic: want_pop <= $urandom_range(99) < pop_percent;
      ModeDrain:   want_pop <= 1'b1;
      default:     want_pop <= 1'b0;
    endcase
  end

  // Pointer generations
  // A write generation ends at every restart of the write pointer, on a
  // write reset or when the write side clears for a read reset. Once the read
  // side has cleared, nothing of an older generation may come out. The
  // clears are taken from the DUT because their time is not visible at the
  // ports.
  entry_t      expected                       [$];
  int unsigned wr_generation = 0;
  int unsigned rd_min_generation = 0;
  int unsigned rd_close_count = 0;
  int unsigned wr_generation_at_rd_reset = 0;
  int unsigned rd_close_count_at_wr_reset = 0;
  bit          rd_reset_with_wr_open = 1'b0;
  bit          wr_reset_with_rd_open = 1'b0;
  bit          wr_clearing = 1'b0;
  bit          rd_clearing = 1'b0;

  always @(negedge wr_rst_ni) wr_generation++;

  always @(negedge wr_clk_i) begin
    if (u_dut.wr_far_request && !wr_clearing) begin
      wr_generation++;
      rd_min_generation = wr_generation;
    end
    wr_clearing = u_dut.wr_far_request;
  end

  always @(negedge rd_clk_i) begin
    if (u_dut.rd_far_request && !rd_clearing) begin
      rd_min_generation = wr_generation;
    end
    rd_clearing = u_dut.rd_far_request;
  end

  // A write-side reset must be reported when something was read since the
  // last report, and may be merged into it otherwise.
  bit popped_since_report = 1'b0;

  always @(negedge rd_open) begin
    rd_close_count++;
    if (popped_since_report) closes_with_report_due++;
  end

  always @(negedge rd_rst_ni) begin
    popped_since_report = 1'b0;
    rd_min_generation = wr_generation;
    rd_reset_with_wr_open = wr_open;
    wr_generation_at_rd_reset = wr_generation;
  end

  always @(negedge wr_rst_ni) begin
    wr_reset_with_rd_open = rd_open;
    rd_close_count_at_wr_reset = rd_close_count;
  end

  always @(posedge rd_open) begin
    if (rd_reset_with_wr_open && wr_generation == wr_generation_at_rd_reset) begin
      report_error(
          $sformatf(
          "read side reopened before the write side cleared (generation %0d)", wr_generation));
    end
    rd_reset_with_wr_open = 1'b0;
  end

  always @(posedge wr_open) begin
    if (wr_reset_with_rd_open && rd_close_count == rd_close_count_at_wr_reset) begin
      report_error("write side reopened after its reset before the read side closed");
    end
    wr_reset_with_rd_open = 1'b0;
  end

  // Neither side may be open in the first cycle after its reset ends
  always @(posedge wr_rst_ni) begin
    @(posedge wr_clk_i);
    if (wr_rst_ni && wr_open) begin
      report_error("write side open in the first cycle after its reset");
    end
  end

  always @(posedge rd_rst_ni) begin
    @(posedge rd_clk_i);
    if (rd_rst_ni && rd_open) begin
      report_error("read side open in the first cycle after its reset");
    end
  end

  // Write monitor
  always @(posedge wr_clk_i) begin
    if (wr_rst_ni && wr_full) begin
      full_cycles++;
    end
    if (wr_rst_ni && wr_push) begin
      expected.push_back('{tag: next_tag, generation: wr_generation});
      push_count++;
      next_tag <= next_tag + 1;
    end
  end

  // Read monitor and scoreboard
  always @(posedge rd_clk_i) begin
    if (rd_rst_ni && rd_far_clear) begin
      far_clear_count++;
      popped_since_report = 1'b0;
      if (rd_open) begin
        report_error("rd_far_clear_o while the read side is open");
      end
    end
    if (rd_rst_ni && rd_pop) begin
      pop_count++;
      popped_since_report = 1'b1;
      check_pop(rd_data);
    end
  end

  function automatic void report_error(string message);
    error_count++;
    $display("ERROR: %m t=%0t: %s", $time, message);
  endfunction

  function automatic void check_pop(word_t tag);
    entry_t head;
    bit     found = 1'b0;
    while (expected.size() != 0 && !found) begin
      head = expected.pop_front();
      if (head.tag == tag) begin
        found = 1'b1;
      end else if (head.generation < wr_generation) begin
        lost_at_reset++;
      end else begin
        report_error($sformatf(
                     "entry %0d lost with both sides open (popped %0d, generation %0d of %0d)",
                     head.tag,
                     tag,
                     head.generation,
                     wr_generation
                     ));
      end
    end
    if (!found) begin
      report_error($sformatf(
                   "popped %0d, which is not a pending entry (duplicate, reorder or garbage)", tag
                   ));
    end else if (head.generation < rd_min_generation) begin
      report_error($sformatf(
                   "popped %0d of generation %0d after the read side cleared at generation %0d",
                   tag,
                   head.generation,
                   rd_min_generation
                   ));
    end else if (head.generation < wr_generation) begin
      stale_window_pops++;
    end
  endfunction

  // Clear properties
  // These are the properties of the async_fifo_clear proof, here under the
  // synchronizer jitter. Pushes are counted since the write side last opened
  // and pops since the read side last opened, and whenever both sides are
  // open the FIFO must hold exactly the difference. A pop with both sides
  // open must return the tag after the last one, or the first tag pushed
  // since the write side opened when a clear came in between.
  localparam int unsigned HandshakeStages = 2;

  typedef logic [$clog2(Depth):0] pointer_t;

  pointer_t occupancy;
  pointer_t pushes_q;
  pointer_t pops_q;
  word_t    open_tag_q;
  word_t    next_pop_tag_q;
  logic     clean_q;
  logic     wr_started_q = 1'b0;
  logic     rd_started_q = 1'b0;

  assign occupancy = u_dut.wr_binary_q - u_dut.rd_binary_q;

  // A reset that starts low clears the DUT only at the first clock edge
  always @(posedge wr_clk_i) wr_started_q <= 1'b1;
  always @(posedge rd_clk_i) rd_started_q <= 1'b1;

  always_ff @(posedge wr_clk_i or negedge wr_rst_ni) begin
    if (!wr_rst_ni) begin
      pushes_q <= '0;
    end else if (!wr_open) begin
      pushes_q <= '0;
    end else if (wr_push) begin
      pushes_q <= pushes_q + 1'b1;
    end
  end

  always_ff @(posedge rd_clk_i or negedge rd_rst_ni) begin
    if (!rd_rst_ni) begin
      pops_q <= '0;
    end else if (!rd_open) begin
      pops_q <= '0;
    end else if (rd_pop) begin
      pops_q <= pops_q + 1'b1;
    end
  end

  always @(posedge wr_clk_i) begin
    if (!wr_open) open_tag_q <= next_tag;
  end

  always_ff @(posedge rd_clk_i or negedge wr_rst_ni or negedge rd_rst_ni) begin
    if (!wr_rst_ni || !rd_rst_ni) begin
      clean_q <= 1'b0;
    end else if (!(wr_open && rd_open)) begin
      clean_q <= 1'b0;
    end else if (rd_pop) begin
      clean_q <= 1'b1;
    end
  end

  always @(posedge rd_clk_i) begin
    if (rd_pop) next_pop_tag_q <= rd_data + 1;
  end

  // Stale acknowledges
  // A side reset while the far side still acknowledges its last request
  // takes that acknowledge for the new one. We count those that the clear
  // handshake takes without the acknowledge dropping in between.
  int unsigned wr_stale_acks = 0;
  int unsigned rd_stale_acks = 0;
  bit          wr_ack_stale = 1'b0;
  bit          rd_ack_stale = 1'b0;

  always @(negedge wr_rst_ni) wr_ack_stale = u_dut.rd_ack_q;
  always @(negedge u_dut.rd_ack_q) wr_ack_stale = 1'b0;
  always @(negedge rd_rst_ni) rd_ack_stale = u_dut.wr_ack_q;
  always @(negedge u_dut.wr_ack_q) rd_ack_stale = 1'b0;

  always @(posedge wr_clk_i) begin
    if (wr_ack_stale && u_dut.u_write_clear.state_next != u_dut.u_write_clear.state_q &&
        u_dut.u_write_clear.state_q == u_dut.u_write_clear.StateRequest) begin
      wr_stale_acks++;
      wr_ack_stale = 1'b0;
    end
  end

  always @(posedge rd_clk_i) begin
    if (rd_ack_stale && u_dut.u_read_clear.state_next != u_dut.u_read_clear.state_q &&
        u_dut.u_read_clear.state_q == u_dut.u_read_clear.StateRequest) begin
      rd_stale_acks++;
      rd_ack_stale = 1'b0;
    end
  end

  a_write_closed_in_reset :
  assert property (@(posedge wr_clk_i) disable iff (!wr_started_q) !wr_rst_ni |-> !wr_open)
  else report_error("write side open in its own reset");

  a_read_closed_in_reset :
  assert property (@(posedge rd_clk_i) disable iff (!rd_started_q) !rd_rst_ni |-> !rd_open)
  else report_error("read side open in its own reset");

  a_write_stops_in_read_reset :
  assert property (@(posedge wr_clk_i) disable iff (!wr_rst_ni)
    (!rd_rst_ni) [* HandshakeStages + 1] |=> !wr_push)
  else report_error("push while the read side is in reset");

  a_read_stops_in_write_reset :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    (!wr_rst_ni) [* HandshakeStages + 1] |=> !rd_pop)
  else report_error("pop while the write side is in reset");

  a_pointers_agree :
  assert property (@(posedge rd_clk_i) disable iff (!wr_rst_ni || !rd_rst_ni)
    (wr_open && rd_open) |-> occupancy == pointer_t'(pushes_q - pops_q))
  else
    report_error($sformatf(
                 "%0d entries in the FIFO, %0d pushed and %0d popped since the clear",
                 occupancy,
                 pushes_q,
                 pops_q
                 ));

  a_pop_in_order :
  assert property (@(posedge rd_clk_i) disable iff (!rd_rst_ni)
    (rd_pop && wr_open && rd_open) |-> rd_data == (clean_q ? next_pop_tag_q : open_tag_q))
  else
    report_error($sformatf(
                 "popped %0d, expected %0d", rd_data, clean_q ? next_pop_tag_q : open_tag_q));

  function automatic void start_traffic(int unsigned push_chance, int unsigned pop_chance);
    push_percent = push_chance;
    pop_percent  = pop_chance;
    mode         = ModeTraffic;
  endfunction

  // Probe
  // With no resets, we empty the FIFO, fill it from the write side alone and
  // empty it from the read side alone. Exactly Depth entries must go in and
  // come out, which shows that both pointer pairs are in step.
  task automatic wait_quiet_empty();
    int unsigned quiet = 0;
    while (quiet < SettleCycles) begin
      @(posedge rd_clk_i);
      quiet = (rd_open && rd_empty) ? quiet + 1 : 0;
    end
  endtask

  task automatic probe();
    int unsigned pushes_before;
    int unsigned pops_before;
    int unsigned quiet;

    mode = ModeDrain;
    wait_quiet_empty();
    mode = ModeIdle;
    repeat (SettleCycles) @(posedge wr_clk_i);
    foreach (expected[index]) begin
      if (expected[index].generation >= wr_generation) begin
        report_error($sformatf("entry %0d never came out", expected[index].tag));
      end else begin
        lost_at_reset++;
      end
    end
    expected.delete();

    pushes_before = push_count;
    mode = ModeFill;
    quiet = 0;
    while (quiet < SettleCycles) begin
      @(posedge wr_clk_i);
      quiet = (wr_open && wr_full) ? quiet + 1 : 0;
      if (push_count - pushes_before > Depth) begin
        report_error(
            $sformatf(
            "probe pushed %0d entries into a FIFO of %0d", push_count - pushes_before, Depth));
        break;
      end
    end
    mode = ModeIdle;
    @(posedge wr_clk_i);
    if (push_count - pushes_before != Depth) begin
      report_error($sformatf(
                   "probe: full after %0d pushes, expected %0d", push_count - pushes_before, Depth
                   ));
    end

    pops_before = pop_count;
    mode = ModeDrain;
    wait_quiet_empty();
    mode = ModeIdle;
    if (pop_count - pops_before != Depth || expected.size() != 0) begin
      report_error($sformatf(
                   "probe: %0d pops and %0d entries left, expected %0d and 0",
                   pop_count - pops_before,
                   expected.size(),
                   Depth
                   ));
    end
  endtask

endmodule

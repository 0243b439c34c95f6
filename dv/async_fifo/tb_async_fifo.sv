// Testbench of bz_async_fifo: random traffic with resets of either side

// Clock and reset delays come from plusargs, so Verilator cannot prove them
// nonzero.
/* verilator lint_off ZERODLY */

module tb_async_fifo;

  typedef enum int {
    ResetNone,
    ResetWrite,
    ResetRead,
    ResetBoth
  } reset_kind_e;

  localparam int unsigned Episodes = 60;
  localparam int unsigned ReopenTimeoutCycles = 400;
  localparam longint unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned SweepSteps = 16;
  localparam int unsigned PhaseSteps = 8;
  localparam int unsigned JitterWindow = 400;
  localparam int unsigned SweepEpisodes = 2 * 2 * SweepSteps * SweepSteps;

  string       test_name;
  int unsigned seed;
  string       traffic_mode;
  string       ratio;
  int unsigned wr_period;
  int unsigned rd_period;
  int unsigned slow_period;
  int unsigned wr_resets;
  int unsigned rd_resets;
  int unsigned episode_count = 0;
  int unsigned reset_episode_count = 0;

  logic        wr_clk = 1'b0;
  logic        rd_clk = 1'b0;
  logic        wr_rst_n = 1'b0;
  logic        rd_rst_n = 1'b0;
  bit          clocks_running = 1'b0;
  int unsigned rd_stretch = 0;

  tb_async_fifo_env #(
      .Depth(16)
  ) u_env_deep (
      .wr_clk_i (wr_clk),
      .wr_rst_ni(wr_rst_n),
      .rd_clk_i (rd_clk),
      .rd_rst_ni(rd_rst_n)
  );

  tb_async_fifo_env #(
      .Depth(4)
  ) u_env_small (
      .wr_clk_i (wr_clk),
      .wr_rst_ni(wr_rst_n),
      .rd_clk_i (rd_clk),
      .rd_rst_ni(rd_rst_n)
  );

  // Clocks
  initial begin
    wait (clocks_running);
    #($urandom_range(wr_period));
    forever #(wr_period / 2) wr_clk = ~wr_clk;
  end

  initial begin
    wait (clocks_running);
    #($urandom_range(rd_period));
    forever begin
      #(rd_period / 2) rd_clk = ~rd_clk;
      if (rd_stretch != 0 && rd_clk) begin
        #(rd_stretch);
        rd_stretch = 0;
      end
    end
  end

  // Watchdog
  longint unsigned rd_cycles = 0;
  always @(posedge rd_clk) begin
    rd_cycles++;
    if (rd_cycles > WatchdogCycles) begin
      $fatal(1, "ERROR: watchdog expired after %0d read cycles in %s", rd_cycles, test_name);
    end
  end

  function automatic int unsigned total_errors();
    return u_env_deep.error_count + u_env_small.error_count;
  endfunction

  task automatic fail(string message);
    $display("ERROR: t=%0t %s seed=%0d: %s", $time, test_name, seed, message);
    $fatal(1, "ERROR: %s failed", test_name);
  endtask


  // Resets
  // A glitch is released at a random point, longer pulses one step after an
  // edge of their own clock as a reset synchronizer releases them.
  task automatic pulse_write_reset();
    #($urandom_range(1, wr_period));
    hold_write_reset($urandom_range(3));
  endtask

  task automatic hold_write_reset(int unsigned length);
    wr_rst_n = 1'b0;
    wr_resets++;
    case (length)
      0: #($urandom_range(1, wr_period / 2));
      1: begin
        @(posedge wr_clk);
        #1;
      end
      2: begin
        repeat ($urandom_range(2, 4)) @(posedge wr_clk);
        #1;
      end
      default: begin
        repeat ($urandom_range(5, 60)) @(posedge wr_clk);
        #1;
      end
    endcase
    wr_rst_n = 1'b1;
  endtask

  task automatic pulse_read_reset();
    #($urandom_range(1, rd_period));
    hold_read_reset($urandom_range(3));
  endtask

  task automatic hold_read_reset(int unsigned length);
    rd_rst_n = 1'b0;
    rd_resets++;
    case (length)
      0: #($urandom_range(1, rd_period / 2));
      1: begin
        @(posedge rd_clk);
        #1;
      end
      2: begin
        repeat ($urandom_range(2, 4)) @(posedge rd_clk);
        #1;
      end
      default: begin
        repeat ($urandom_range(5, 60)) @(posedge rd_clk);
        #1;
      end
    endcase
    rd_rst_n = 1'b1;
  endtask

  // A second reset of one side often lands while its first handshake runs,
  // half of the time just after a step of that handshake.
  task automatic write_resets();
    pulse_write_reset();
    if ($urandom_range(1) == 0) begin
      if ($urandom_range(1) == 0) begin
        #($urandom_range(1, 8 * slow_period));
      end else begin
        @(u_env_deep.u_dut.u_write_clear.state_q or u_env_deep.u_dut.wr_far_ack);
        #($urandom_range(0, 2 * wr_period));
      end
      pulse_write_reset();
    end
  endtask

  task automatic read_resets();
    pulse_read_reset();
    if ($urandom_range(1) == 0) begin
      if ($urandom_range(1) == 0) begin
        #($urandom_range(1, 8 * slow_period));
      end else begin
        @(u_env_deep.u_dut.u_read_clear.state_q or u_env_deep.u_dut.rd_far_ack);
        #($urandom_range(0, 2 * rd_period));
      end
      pulse_read_reset();
    end
  endtask

  function automatic bit all_open();
    return u_env_deep.wr_open && u_env_deep.rd_open && u_env_small.wr_open && u_env_small.rd_open;
  endfunction

  task automatic wait_open();
    int unsigned waited = 0;
    while (!all_open()) begin
      #(slow_period);
      waited++;
      if (waited > ReopenTimeoutCycles) begin
        fail($sformatf(
             "FIFO did not reopen within %0d slow cycles (wr %0d%0d rd %0d%0d)",
             ReopenTimeoutCycles,
             u_env_deep.wr_open,
             u_env_small.wr_open,
             u_env_deep.rd_open,
             u_env_small.rd_open
             ));
      end
    end
  endtask

  task automatic set_traffic(int unsigned push_percent, int unsigned pop_percent);
    u_env_deep.start_traffic(push_percent, pop_percent);
    u_env_small.start_traffic(push_percent, pop_percent);
  endtask

  task automatic probe_both();
    fork
      u_env_deep.probe();
      u_env_small.probe();
    join
  endtask

  function automatic int unsigned pick_percent();
    int unsigned choices[5] = '{5, 30, 60, 90, 100};
    return choices[$urandom_range(4)];
  endfunction

  // Far-side clear reports of one episode
  // A write reset alone is reported at least once when something was read
  // since the last report, a read reset alone never.
  task automatic check_far_clear_one(string name, reset_kind_e kind, int unsigned pulses,
                                     int unsigned due);
    int unsigned low = (kind == ResetWrite && due != 0) ? 1 : 0;
    int unsigned high = (kind == ResetRead) ? 0 : wr_resets;
    if (pulses < low || pulses > high) begin
      fail($sformatf(
           "%s episode %0d (%s, %0d write, %0d read resets): %0d far clears, expected %0d to %0d",
           name,
           episode_count,
           kind.name(),
           wr_resets,
           rd_resets,
           pulses,
           low,
           high
           ));
    end
  endtask

  task automatic check_far_clear(reset_kind_e kind, int unsigned deep_before,
                                 int unsigned small_before, int unsigned deep_due_before,
                                 int unsigned small_due_before);
    check_far_clear_one("deep", kind, u_env_deep.far_clear_count - deep_before,
                        u_env_deep.closes_with_report_due - deep_due_before);
    check_far_clear_one("small", kind, u_env_small.far_clear_count - small_before,
                        u_env_small.closes_with_report_due - small_due_before);
  endtask

  task automatic run_episode(reset_kind_e kind);
    int unsigned deep_before;
    int unsigned small_before;
    int unsigned deep_due_before;
    int unsigned small_due_before;

    set_traffic(pick_percent(), pick_percent());
    #($urandom_range(20, 300) * slow_period);

    wr_resets = 0;
    rd_resets = 0;
    deep_before = u_env_deep.far_clear_count;
    small_before = u_env_small.far_clear_count;
    deep_due_before = u_env_deep.closes_with_report_due;
    small_due_before = u_env_small.closes_with_report_due;
    case (kind)
      ResetWrite: write_resets();
      ResetRead: read_resets();
      ResetBoth: begin
        fork
          write_resets();
          begin
            #($urandom_range(0, 6 * slow_period));
            read_resets();
          end
        join
      end
      default: ;
    endcase

    if (kind != ResetNone) begin
      reset_episode_count++;
      wait_open();
      check_far_clear(kind, deep_before, small_before, deep_due_before, small_due_before);
    end
    episode_count++;
  endtask

  // Handshake sweep
  // Every episode resets one side, then either side at a given step of the
  // clear handshake that follows, then the first side again at a given step
  // after that. Each later reset comes within a random slow period of its
  // step or just before an edge of the far clock, where the jitter of the
  // synchronizers can delay the close and request levels. A step is any
  // change of the handshake levels, their synchronized copies, the
  // acknowledges, the quiet cycles, the open flags or the resets of the deep
  // FIFO. Three resets are needed to reach the case where a side takes a
  // stale acknowledge and its short request falls between two edges of a
  // slow far side. The read clock slips by an eighth of its period per
  // episode, so equal clocks meet at every phase too.
  logic [19:0] handshake_steps;

  assign handshake_steps = {
    u_env_deep.u_dut.u_write_clear.state_q,
    u_env_deep.u_dut.u_read_clear.state_q,
    u_env_deep.u_dut.wr_far_close,
    u_env_deep.u_dut.wr_far_request,
    u_env_deep.u_dut.wr_far_ack,
    u_env_deep.u_dut.wr_ack_q,
    u_env_deep.u_dut.wr_far_idle_q,
    u_env_deep.u_dut.wr_open,
    u_env_deep.u_dut.rd_far_close,
    u_env_deep.u_dut.rd_far_request,
    u_env_deep.u_dut.rd_far_ack,
    u_env_deep.u_dut.rd_ack_q,
    u_env_deep.u_dut.rd_far_idle_q,
    u_env_deep.u_dut.rd_open,
    wr_rst_n,
    rd_rst_n
  };

  task automatic first_reset(bit write_side);
    if (write_side) pulse_write_reset();
    else pulse_read_reset();
  endtask

  // A later pulse is a glitch or one cycle long, so it can end inside the
  // handshake it starts.
  int unsigned steps_inside[SweepSteps];

  task automatic later_reset(bit write_side, int unsigned step);
    fork
      repeat (step) @(handshake_steps);
      begin
        do #(slow_period); while (!all_open());
        #(4 * slow_period);
      end
    join_any
    disable fork;
    if ($urandom_range(1) == 0) begin
      #($urandom_range(slow_period));
    end else if (write_side) begin
      @(posedge rd_clk);
      #(rd_period - $urandom_range(1, JitterWindow));
    end else begin
      @(posedge wr_clk);
      #(wr_period - $urandom_range(1, JitterWindow));
    end
    if (!all_open()) steps_inside[step]++;
    if (write_side) hold_write_reset($urandom_range(1));
    else hold_read_reset($urandom_range(1));
  endtask

  task automatic sweep_episode(int unsigned index);
    bit first_write = index[0];
    bit second_write = index[1];
    int unsigned second_step = (index / 4) % SweepSteps;
    int unsigned third_step = index / (4 * SweepSteps);
    int unsigned deep_before;
    int unsigned small_before;
    int unsigned deep_due_before;
    int unsigned small_due_before;
    reset_kind_e kind;

    set_traffic($urandom_range(60, 100), $urandom_range(60, 100));
    #($urandom_range(20, 60) * slow_period);
    rd_stretch = rd_period / PhaseSteps;

    wr_resets = 0;
    rd_resets = 0;
    deep_before = u_env_deep.far_clear_count;
    small_before = u_env_small.far_clear_count;
    deep_due_before = u_env_deep.closes_with_report_due;
    small_due_before = u_env_small.closes_with_report_due;
    first_reset(first_write);
    later_reset(second_write, second_step);
    later_reset(first_write, third_step);
    if (first_write != second_write) kind = ResetBoth;
    else kind = first_write ? ResetWrite : ResetRead;

    reset_episode_count++;
    wait_open();
    check_far_clear(kind, deep_before, small_before, deep_due_before, small_due_before);
    probe_both();
    episode_count++;
  endtask

  function automatic reset_kind_e pick_kind();
    case (traffic_mode)
      "write_reset": return ResetWrite;
      "read_reset": return ResetRead;
      "both_reset": begin
        case ($urandom_range(
            2
        ))
          0: return ResetWrite;
          1: return ResetRead;
          default: return ResetBoth;
        endcase
      end
      default: return ResetNone;
    endcase
  endfunction

  initial begin
    int separator;

    if (!$value$plusargs("test=%s", test_name)) test_name = "traffic_sample_core";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Test name is <mode>_<ratio>
    separator = -1;
    foreach (test_name[index]) begin
      if (test_name.substr(index, index + 5) == "_reset") separator = index + 6;
    end
    if (test_name.substr(0, 7) == "traffic_") separator = 7;
    if (test_name.substr(0, 5) == "sweep_") separator = 5;
    if (separator < 0 || separator >= test_name.len()) fail("unknown test name");
    traffic_mode = test_name.substr(0, separator - 1);
    ratio = test_name.substr(separator + 1, test_name.len() - 1);

    // Periods in ps
    case (ratio)
      "sample_core": begin
        wr_period = 13332;
        rd_period = 1666;
      end
      "core_sample": begin
        wr_period = 1666;
        rd_period = 13332;
      end
      "near": begin
        wr_period = 5000;
        rd_period = 5000 + 2 * $urandom_range(1, 200);
      end
      "equal": begin
        wr_period = 4000;
        rd_period = 4000;
      end
      default: fail($sformatf("unknown clock ratio %s", ratio));
    endcase
    slow_period = (wr_period > rd_period) ? wr_period : rd_period;
    if (!(traffic_mode inside {"traffic", "write_reset", "read_reset", "both_reset", "sweep"})) begin
      fail($sformatf("unknown mode %s", traffic_mode));
    end

    clocks_running = 1'b1;
    #(3 * slow_period);
    @(posedge wr_clk);
    #1 wr_rst_n = 1'b1;
    @(posedge rd_clk);
    #1 rd_rst_n = 1'b1;
    wait_open();
    probe_both();

    if (traffic_mode == "sweep") begin
      for (int unsigned episode = 0; episode < SweepEpisodes; episode++) begin
        sweep_episode(episode);
        if (total_errors() != 0) fail("scoreboard errors");
      end
    end else begin
      for (int unsigned episode = 0; episode < Episodes; episode++) begin
        run_episode(pick_kind());
        if (episode % 10 == 9) begin
          probe_both();
        end
        if (total_errors() != 0) fail("scoreboard errors");
      end
    end
    probe_both();

    // Activity floor, so that a quiet run cannot pass
    if (u_env_deep.pop_count < 1000 || u_env_small.pop_count < 1000) begin
      fail($sformatf(
           "too little traffic: %0d and %0d pops", u_env_deep.pop_count, u_env_small.pop_count));
    end
    if (u_env_deep.full_cycles == 0 || u_env_small.full_cycles == 0) begin
      fail("the FIFO never filled");
    end
    if (traffic_mode == "sweep") begin
      if (reset_episode_count != SweepEpisodes) fail("not every sweep episode applied its resets");
      foreach (steps_inside[step]) begin
        $display("step %0d: %0d later resets while closed", step, steps_inside[step]);
        if (steps_inside[step] == 0)
          fail($sformatf("no later reset at step %0d while closed", step));
      end
      $display("stale acknowledges taken: write side %0d and %0d, read side %0d and %0d",
               u_env_deep.wr_stale_acks, u_env_small.wr_stale_acks, u_env_deep.rd_stale_acks,
               u_env_small.rd_stale_acks);
      if (u_env_deep.wr_stale_acks == 0 || u_env_small.wr_stale_acks == 0 ||
          u_env_deep.rd_stale_acks == 0 || u_env_small.rd_stale_acks == 0) begin
        fail("a clear handshake never took a stale acknowledge");
      end
    end
    if (!(traffic_mode inside {"traffic", "sweep"}) && reset_episode_count != Episodes) begin
      fail("not every episode applied a reset");
    end
    if (total_errors() != 0) fail("scoreboard errors");

    $display("deep: %0d pushes, %0d pops, %0d lost, %0d read in a reset window, %0d far clears",
             u_env_deep.push_count, u_env_deep.pop_count, u_env_deep.lost_at_reset,
             u_env_deep.stale_window_pops, u_env_deep.far_clear_count);
    $display("small: %0d pushes, %0d pops, %0d lost, %0d read in a reset window, %0d far clears",
             u_env_small.push_count, u_env_small.pop_count, u_env_small.lost_at_reset,
             u_env_small.stale_window_pops, u_env_small.far_clear_count);
    $display("TEST PASSED async_fifo %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule

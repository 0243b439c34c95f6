// Testbench of the acquisition unit and its FFT engine against the acquisition model

module tb_acq;
  import bz_pkg::*;
  import bz_acq_pkg::*;

  localparam int unsigned ClockPeriod = 10;

  `include "bz_tb_acq_defs.svh"

  // Model
  import "DPI-C" function chandle bz_am_new(input int unsigned points, input int unsigned periods);
  import "DPI-C" function void bz_am_free(input chandle handle);
  import "DPI-C" function void bz_am_reset(input chandle handle);
  import "DPI-C" function void bz_am_set_channels(input chandle handle,
                                                  input int unsigned channels);
  import "DPI-C" function void bz_am_set_code_ram_chips(input chandle handle,
                                                        input int unsigned chips);
  import "DPI-C" function int bz_am_write(input chandle handle, input int unsigned address,
                                          input int unsigned data);
  import "DPI-C" function int bz_am_write_strobe(input chandle handle, input int unsigned address,
                                                 input int unsigned data,
                                                 input int unsigned strobe);
  import "DPI-C" function int bz_am_read(input chandle handle, input int unsigned address,
                                         output int unsigned data);
  import "DPI-C" function void bz_am_set_cycles(input chandle handle, input int unsigned cycles);
  import "DPI-C" function void bz_am_set_time_base(input chandle handle,
                                                   input longint unsigned offset,
                                                   input longint unsigned prev_offset,
                                                   input longint unsigned switch_index);
  import "DPI-C" function void bz_am_code_ram(input chandle handle, input int unsigned channel,
                                              input int unsigned word, input int unsigned data);
  import "DPI-C" function int bz_am_beat(input chandle handle, input longint unsigned index,
                                         input int i, input int q);
  import "DPI-C" function void bz_am_time_lost(input chandle handle);
  import "DPI-C" function void bz_am_break(input chandle handle);
  import "DPI-C" function int bz_am_busy(input chandle handle);
  import "DPI-C" function int bz_am_phase(input chandle handle);
  import "DPI-C" function int bz_am_result(input chandle handle);
  import "DPI-C" function int bz_am_code(input chandle handle);
  import "DPI-C" function int bz_am_search(input chandle handle);
  import "DPI-C" function void bz_am_abort(input chandle handle);
  import "DPI-C" function int bz_am_handoff(input chandle handle, input longint unsigned block);
  import "DPI-C" function longint unsigned bz_am_handoff_field(input chandle handle,
                                                               input int field);
  import "DPI-C" function void bz_am_handoff_taken(input chandle handle);
  import "DPI-C" function void bz_am_handoff_result(input chandle handle, input int answer);
  import "DPI-C" function int bz_am_peak(input chandle handle, input int rank,
                                         output int unsigned value, output int unsigned tau,
                                         output int unsigned bin);
  import "DPI-C" function int bz_am_cache_hit(input chandle handle);
  import "DPI-C" function int bz_am_cache_entry(input chandle handle);
  import "DPI-C" function void bz_am_scratch_set(input int unsigned index, input int re,
                                                 input int im);
  import "DPI-C" function void bz_am_scratch_fft(input int unsigned points, input int inverse);
  import "DPI-C" function void bz_am_scratch_get(input int unsigned index, output int re,
                                                 output int im);

  // Test selection
  string           test_name;
  int unsigned     seed;
  int unsigned     error_count;
  longint unsigned cycle;
  longint unsigned watchdog_cycles = 2_000_000;

  logic            clk = 1'b0;
  logic            rst_n = 1'b1;

  function automatic void fail(string what);
    error_count++;
    $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  // Clock and watchdog
  always #(ClockPeriod / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles)
      $fatal(1, "ERROR: watchdog expired after %0d cycles in %s", cycle, test_name);
  end

  // Test random numbers
  int unsigned rng = 1;

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rand32() % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand32() % 100) < percent;
  endfunction

  // LFSR states of a handoff, tested on their own
  localparam int unsigned JumpCycles = 80;

  logic jump_start = 1'b0;
  bz_lfsr_cfg_t jump_cfg = '0;
  logic [CodeChipBits-1:0] jump_chip = '0;
  logic [CodeChipBits-1:0] jump_length = '0;
  logic jump_done;
  logic [LfsrBits-1:0] jump_state_a;
  logic [LfsrBits-1:0] jump_state_b;

  bz_acq_lfsr_jump u_jump (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (jump_start),
      .stop_i       (1'b0),
      .cfg_i        (jump_cfg),
      .code_chip_i  (jump_chip),
      .code_length_i(jump_length),
      .busy_o       (),
      .done_o       (jump_done),
      .state_a_o    (jump_state_a),
      .state_b_o    (jump_state_b)
  );

  `include "bz_tb_acq_fft.svh"
  `include "bz_tb_acq_unit.svh"
  `include "bz_tb_acq_tests.svh"

  initial begin
    bit engine_test;

    if (!$value$plusargs("test=%s", test_name)) test_name = "bpsk";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 32'h2545_F491 + 32'h9E37_79B9;
    if (rng == 0) rng = 1;
    engine_test = test_name inside {"fft", "fft_cold", "fft_chain"};
    // Tests named mid_* run on the unit of 1,024 points and three periods
    unit = test_name == "full" ? UnitFull : UnitSmall;
    if (test_name.len() > 4 && test_name.substr(0, 3) == "mid_") begin
      unit = UnitMid;
      test_name = test_name.substr(4, test_name.len() - 1);
    end
    if (test_name == "full") watchdog_cycles = 12_000_000;

    // Every block sees clock edges in reset, except the engines in fft_cold,
    // which checks that the asynchronous reset alone sets them up
    for (int u = 0; u < FftUnits; u++) begin
      fft_job_valid[u] = 1'b0;
      fft_job[u] = '0;
      fft_clk_enable[u] = test_name != "fft_cold";
    end
    for (int u = 0; u < Units; u++) unit_clk_enable[u] = 1'b1;
    beats_on = 1'b0;
    block = '0;
    block_held = 1'b0;
    next_index = {rand32(), rand32()} >> urange(8, 40);
    time_base = '{offset: {rand32(), rand32()}, prev_offset: {rand32(), rand32()}, switch_index: 0};

    model = bz_am_new(points(), periods());
    if (model == null) $fatal(1, "ERROR: no model for %0d points", points());
    bz_am_set_channels(model, channels());
    bz_am_set_code_ram_chips(model, UnitCfg[unit].code_ram_chips);
    bz_am_set_time_base(model, time_base.offset, time_base.prev_offset, time_base.switch_index);
    for (int channel = 0; channel < 64; channel++) begin
      for (int word = 0; word < 256; word++) begin
        code_ram[channel][word] = rand32();
        bz_am_code_ram(model, channel, word, code_ram[channel][word]);
      end
    end

    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    for (int u = 0; u < FftUnits; u++) fft_clk_enable[u] = 1'b0;
    for (int u = 0; u < Units; u++) unit_clk_enable[u] = !engine_test && u == unit;
    repeat (3) @(posedge clk);

    case (test_name)
      "fft", "fft_cold": test_fft();
      "fft_chain": test_fft_chain();
      "regs": test_regs();
      "bpsk": test_bpsk();
      "boc": test_boc();
      "side_peak": test_side_peak();
      "two_path": test_two_path();
      "cache": test_cache();
      "code_wrap": test_code_wrap();
      "cache_handoff": test_cache_handoff();
      "start_index": test_start_index();
      "gap": test_gap();
      "time_lost": test_time_lost();
      "handoff": test_handoff();
      "abort": test_abort();
      "abort_handoff": test_abort_handoff();
      "lfsr_jump": test_lfsr_jump();
      "reset": test_reset();
      "bad_config": test_bad_config();
      "random": test_random();
      "full": test_full();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    error_count += u_apb.errors;
    if (unit == UnitMid) test_name = {"mid_", test_name};
    if (error_count == 0) $display("TEST PASSED acq %s seed=%0d", test_name, seed);
    else $display("ERROR: %0d errors in acq %s seed=%0d", error_count, test_name, seed);
    bz_am_free(model);
    $finish;
  end
endmodule

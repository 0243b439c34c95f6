// Top-level testbench of the FFT acquisition engine inside bz_gnss_top
`ifdef TOP_ACQ_FULL
module tb_top_acq_full;
`else
module tb_top_acq;
`endif
  import bz_pkg::*;

  // Acquisition model
  import "DPI-C" function chandle bz_am_new(input int unsigned points, input int unsigned periods);
  import "DPI-C" function void bz_am_free(input chandle handle);
  import "DPI-C" function void bz_am_reset(input chandle handle);
  import "DPI-C" function void bz_am_set_channels(input chandle handle, input int unsigned channels);
  import "DPI-C" function void bz_am_set_code_ram_chips(input chandle handle,
                                                        input int unsigned chips);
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
  import "DPI-C" function int bz_am_handoff(input chandle handle, input longint unsigned block);
  import "DPI-C" function longint unsigned bz_am_handoff_field(input chandle handle,
                                                               input int field);
  import "DPI-C" function void bz_am_handoff_taken(input chandle handle);
  import "DPI-C" function void bz_am_handoff_result(input chandle handle, input int answer);
  import "DPI-C" function int bz_am_peak(input chandle handle, input int rank,
                                         output int unsigned value, output int unsigned tau,
                                         output int unsigned bin);
  import "DPI-C" function int bz_am_cache_hit(input chandle handle);
  import "DPI-C" function int unsigned bz_am_grid_mean(input chandle handle);

  // Signal generator
  import "DPI-C" function chandle bz_sg_new(int unsigned seed, real sample_rate_hz,
                                            real noise_sigma);
  import "DPI-C" function int bz_sg_add_sat(chandle handle, int code_length);
  import "DPI-C" function void bz_sg_random_code(chandle handle, int sat, int component);
  import "DPI-C" function void bz_sg_lfsr_code(chandle handle, int sat, int component,
                                               int unsigned taps, int unsigned init,
                                               int unsigned stages);
  import "DPI-C" function int unsigned bz_sg_code_word(chandle handle, int sat, int component,
                                                       int word);
  import "DPI-C" function void bz_sg_set_power(chandle handle, int sat, real cn0_dbhz,
                                               real pilot_fraction, int pilot_quadrature);
  import "DPI-C" function void bz_sg_set_subcarrier(chandle handle, int sat, int component,
                                                    int unsigned pattern);
  import "DPI-C" function void bz_sg_set_motion(chandle handle, int sat, real carrier_phase,
                                                real carrier_rate, real code_phase,
                                                real code_rate);
  import "DPI-C" function void bz_sg_set_data(chandle handle, int sat, int periods_per_symbol);
  import "DPI-C" function void bz_sg_set_path2(chandle handle, int sat, real delay,
                                               real amplitude, real phase);
  import "DPI-C" function void bz_sg_next(chandle handle, output int i, output int q);

`ifdef TOP_ACQ_FULL
  localparam bit Full = 1'b1;
  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
`elsif TB_PART_SMALL
  localparam bit Full = 1'b0;
  // One slice of two channels with 1,024-chip code RAMs, and a 256-point,
  // one-period engine
  localparam bz_cfg_t Cfg = BZ_CFG_SMALL;
`else
  localparam bit Full = 1'b0;
  // Default tracking core, short acquisition jobs
  localparam bz_cfg_t Cfg = '{
      num_slices: 4,
      chans_per_slice: 12,
      samples_per_block: 64,
      slot_cycles: 32,
      ring_blocks: 8,
      sample_fifo_depth: 16,
      code_ram_chips: 8192,
      fft_points: 1024,
      capture_periods: 2
  };
`endif
  localparam int NumSlices = Cfg.num_slices;
  localparam int NumChannels = Cfg.num_slices * Cfg.chans_per_slice;
  localparam int Points = Cfg.fft_points;
  localparam int Periods = Cfg.capture_periods;
  localparam int PointBits = $clog2(Cfg.fft_points);

  `include "bz_tb_top_acq_defs.svh"

  // Clocks and resets
  int unsigned core_half_ps = 833;
  int unsigned sample_half_ps = 6667;
  logic        core_clk = 1'b0;
  logic        sample_clk = 1'b0;
  logic        core_rst_n = 1'b1;
  logic        sample_rst_n = 1'b1;
  logic        ref_rst_n = 1'b1;
  bit          core_hold = 1'b0;
  bit          ref_on = 1'b0;

  initial begin
    #1;
    core_rst_n = 1'b0;
    sample_rst_n = 1'b0;
    ref_rst_n = 1'b0;
  end

  // core_hold parks the engine's core clock low, so the sample FIFO overflows
  initial
    forever begin
      #(core_half_ps);
      if (core_clk || !core_hold) core_clk = ~core_clk;
    end
  initial forever #(sample_half_ps) sample_clk = ~sample_clk;

  // The reference instance runs the same tracking without the engine's jobs
  logic ref_core_clk;
  logic ref_sample_clk;
  assign ref_core_clk   = core_clk & ref_on;
  assign ref_sample_clk = sample_clk & ref_on;

  // Devices
  logic        sample_valid = 1'b0;
  logic [3:0]  sample_i = '0;
  logic [3:0]  sample_q = '0;
  bz_apb_req_t apb_req;
  bz_apb_rsp_t apb_rsp;
  bz_axi_req_t axi_req;
  bz_axi_rsp_t axi_rsp;
  logic        irq;
  logic        irq_meas;
  logic        epoch_out;

  bz_gnss_top #(.Cfg(Cfg)) u_dut (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .epoch_i       (1'b0),
      .epoch_o       (epoch_out),
      .clk_i         (core_clk),
      .rst_ni        (core_rst_n),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .irq_meas_o    (irq_meas),
      .irq_o         (irq)
  );

  bz_tb_track_apb u_apb (
      .clk_i (core_clk),
      .rst_ni(core_rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  // The memory sees no request on the first edge after power-on
  bz_axi_req_t mem_req;
  assign mem_req = (cycle == 0) ? '0 : axi_req;

  bz_tb_axi_mem u_mem (
      .clk_i (core_clk),
      .rst_ni(core_rst_n),
      .req_i (mem_req),
      .rsp_o (axi_rsp)
  );

`ifndef TOP_ACQ_FULL
  bz_apb_req_t ref_apb_req;
  bz_apb_rsp_t ref_apb_rsp;
  bz_axi_req_t ref_axi_req;
  bz_axi_rsp_t ref_axi_rsp;
  bz_axi_req_t ref_mem_req;
  logic        ref_irq;
  logic        ref_irq_meas;
  logic        ref_epoch_out;

  bz_gnss_top #(.Cfg(Cfg)) u_ref (
      .sample_clk_i  (ref_sample_clk),
      .sample_rst_ni (ref_rst_n),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .epoch_i       (1'b0),
      .epoch_o       (ref_epoch_out),
      .clk_i         (ref_core_clk),
      .rst_ni        (ref_rst_n),
      .apb_req_i     (ref_apb_req),
      .apb_rsp_o     (ref_apb_rsp),
      .axi_req_o     (ref_axi_req),
      .axi_rsp_i     (ref_axi_rsp),
      .irq_meas_o    (ref_irq_meas),
      .irq_o         (ref_irq)
  );

  bz_tb_track_apb u_ref_apb (
      .clk_i (ref_core_clk),
      .rst_ni(ref_rst_n),
      .req_o (ref_apb_req),
      .rsp_i (ref_apb_rsp)
  );

  assign ref_mem_req = (cycle == 0) ? '0 : ref_axi_req;

  bz_tb_axi_mem u_ref_mem (
      .clk_i (ref_core_clk),
      .rst_ni(ref_rst_n),
      .req_i (ref_mem_req),
      .rsp_o (ref_axi_rsp)
  );
`endif

  // Bookkeeping
  string       bench_name = Full ? "top_acq_full" : "top_acq";
  string       test_name;
  int unsigned seed;
  int unsigned errors = 0;
  longint      cycle = 0;
  longint      watchdog_limit = 40_000_000;
  chandle      model;
  chandle      siggen;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %s (cycle %0d)", what, cycle);
    if (errors > 40 && !$test$plusargs("keep_going")) $fatal(1, "too many errors");
  endfunction

  always @(posedge core_clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "watchdog: %0d core cycles", cycle);
  end

  // Test points: the sample input's beats, its time-lost event and the dumps
  logic     beat_valid;
  bz_beat_t beat;
  logic     time_lost_event;
  logic     dump_valid;
  bz_dump_t dump;

  assign beat_valid      = u_dut.u_sample_in.beat_valid_o;
  assign beat            = u_dut.u_sample_in.beat_o;
  assign time_lost_event = u_dut.u_host.si_event_i.time_lost;
  assign dump_valid      = u_dut.u_integ.dump_valid_o;
  assign dump            = u_dut.u_integ.dump_o;

  `include "bz_tb_top_acq_env.svh"
`ifdef TB_PART_SMALL
  `include "bz_tb_top_acq_small_tests.svh"
`else
  `include "bz_tb_top_acq_tests.svh"
`ifndef TOP_ACQ_FULL
  `include "bz_tb_top_acq_track.svh"
  `include "bz_tb_top_acq_ho_tests.svh"
  `include "bz_tb_top_acq_lost_tests.svh"
`endif
`endif

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "e5a_40";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = bz_am_new(Points, Periods);
    if (model == null) $fatal(1, "no acquisition model for %0d points", Points);
    bz_am_set_channels(model, NumChannels);
    bz_am_set_code_ram_chips(model, Cfg.code_ram_chips);
    siggen = bz_sg_new(seed, SampleRate, NoiseSigma);

    case (test_name)
`ifdef TOP_ACQ_FULL
      "search_cycles": test_search_cycles();
`elsif TB_PART_SMALL
      "ram_base_high": test_ram_base(1'b0);
      "ram_base_wrap": test_ram_base(1'b1);
`else
      "e1_40":         test_signal(KindE1, 40.0);
      "e1_35":         test_signal(KindE1, 35.0);
      "e5a_40":        test_signal(KindE5a, 40.0);
      "e5a_35":        test_signal(KindE5a, 35.0);
      "side_peak":     test_side_peak();
      "two_path":      test_two_path();
      "cache":         test_cache();
      "regs_irq":      test_regs_irq();
      "overflow":      test_overflow();
      "reset_core":    test_reset_core();
      "reset_sample":  test_reset_sample();
      "handoff_lock":  test_handoff_lock();
      "handoff_busy":  test_handoff_busy();
      "handoff_late":  test_handoff_late();
      "handoff_time_lost": test_handoff_time_lost();
      "code_port":     test_code_port();
      "handoff_lfsr":  test_handoff_lfsr();
      "handoff_abort": test_handoff_abort();
      "start_time_lost": test_start_time_lost();
      "reset_capture": test_reset_capture();
`endif
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    errors += u_apb.errors;
`ifndef TOP_ACQ_FULL
    errors += u_ref_apb.errors;
`endif
    if (errors == 0) $display("TEST PASSED %s %s seed=%0d", bench_name, test_name, seed);
    else $display("ERROR: %0d errors in %s seed=%0d", errors, test_name, seed);
    $finish;
  end
endmodule

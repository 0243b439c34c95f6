// Engine tests: transforms through the load and post ports against the model

  localparam int unsigned FftUnits = 2;
  localparam int unsigned FftLoadLatency = 3;
  localparam int unsigned FftPostLatency = 5;
  localparam int unsigned FftDrain = 12;

  localparam bz_cfg_t FftCfg[FftUnits] = '{
      '{
          num_slices: 1,
          chans_per_slice: 2,
          samples_per_block: 64,
          slot_cycles: 32,
          ring_blocks: 4,
          sample_fifo_depth: 4,
          code_ram_chips: 1024,
          fft_points: 256,
          capture_periods: 1
      },
      '{
          num_slices: 1,
          chans_per_slice: 2,
          samples_per_block: 64,
          slot_cycles: 32,
          ring_blocks: 4,
          sample_fifo_depth: 4,
          code_ram_chips: 1024,
          fft_points: 1024,
          capture_periods: 1
      }
  };

  logic               fft_job_valid[FftUnits];
  logic               fft_job_ready[FftUnits];
  bz_acq_fft_job_t    fft_job      [FftUnits];
  logic               fft_done     [FftUnits];
  logic               fft_load_valid[FftUnits];
  bz_acq_lane_index_t fft_load_index[FftUnits];
  bz_acq_lanes_t      fft_load_data[FftUnits];
  logic               fft_post_valid[FftUnits];
  bz_acq_lane_index_t fft_post_index[FftUnits];
  bz_acq_lanes_t      fft_post_data[FftUnits];
  bz_acq_lanes_t      fft_post_back[FftUnits];

  // Each engine runs on its own clock, stopped while another test runs
  logic fft_clk_enable[FftUnits];
  logic fft_clk[FftUnits];

  for (genvar unit = 0; unit < FftUnits; unit++) begin : g_fft
    assign fft_clk[unit] = clk & fft_clk_enable[unit];

    bz_acq_fft #(
        .Cfg        (FftCfg[unit]),
        .LoadLatency(FftLoadLatency),
        .PostLatency(FftPostLatency)
    ) u_fft (
        .clk_i       (fft_clk[unit]),
        .rst_ni      (rst_n),
        .job_valid_i (fft_job_valid[unit]),
        .job_ready_o (fft_job_ready[unit]),
        .job_i       (fft_job[unit]),
        .done_o      (fft_done[unit]),
        .load_valid_o(fft_load_valid[unit]),
        .load_index_o(fft_load_index[unit]),
        .load_data_i (fft_load_data[unit]),
        .post_valid_o(fft_post_valid[unit]),
        .post_index_o(fft_post_index[unit]),
        .post_data_o (fft_post_data[unit]),
        .post_data_i (fft_post_back[unit])
    );
  end

  // Vectors the bench serves and the outputs it collects
  int   fft_in_re  [16384];
  int   fft_in_im  [16384];
  int   fft_back_re[16384];
  int   fft_back_im[16384];
  int   fft_out_re [16384];
  int   fft_out_im [16384];
  int   fft_loaded [16384];
  int   fft_posted [16384];
  int   fft_load_cycles;
  int   fft_post_cycles;
  longint unsigned fft_last_post;
  longint unsigned fft_done_cycle;
  int   fft_lane_last[8];
  int   fft_active = 0;

  // Load and post-back delay lines of the active engine
  logic               load_line_valid[FftLoadLatency+1];
  bz_acq_lane_index_t load_line_index[FftLoadLatency+1];
  logic               back_line_valid[FftPostLatency+1];
  bz_acq_lane_index_t back_line_index[FftPostLatency+1];

  always_comb begin
    load_line_valid[0] = fft_load_valid[fft_active];
    load_line_index[0] = fft_load_index[fft_active];
    back_line_valid[0] = fft_post_valid[fft_active];
    back_line_index[0] = fft_post_index[fft_active];
  end

  always @(posedge clk) begin
    for (int stage = 1; stage <= FftLoadLatency; stage++) begin
      load_line_valid[stage] <= rst_n && load_line_valid[stage-1];
      load_line_index[stage] <= load_line_index[stage-1];
    end
    for (int stage = 1; stage <= FftPostLatency; stage++) begin
      back_line_valid[stage] <= rst_n && back_line_valid[stage-1];
      back_line_index[stage] <= back_line_index[stage-1];
    end
  end

  // Points outside the cycles the engine asks for are random, so that a late
  // or early sample shows up as a mismatch
  always_comb begin
    for (int unit = 0; unit < FftUnits; unit++) begin
      for (int lane = 0; lane < 8; lane++) begin
        fft_load_data[unit][lane] = '{re: 18'h2AAAA, im: 18'h15555};
        fft_post_back[unit][lane] = '{re: 18'h15555, im: 18'h2AAAA};
      end
    end
    for (int lane = 0; lane < 8; lane++) begin
      if (load_line_valid[FftLoadLatency]) begin
        automatic int index = int'(load_line_index[FftLoadLatency][lane]);
        fft_load_data[fft_active][lane].re = 18'(fft_in_re[index]);
        fft_load_data[fft_active][lane].im = 18'(fft_in_im[index]);
      end
      if (back_line_valid[FftPostLatency]) begin
        automatic int index = int'(back_line_index[FftPostLatency][lane]);
        fft_post_back[fft_active][lane].re = 18'(fft_back_re[index]);
        fft_post_back[fft_active][lane].im = 18'(fft_back_im[index]);
      end
    end
  end

  function automatic int lane_of(int index, int bits);
    return 2 * ((index >> (bits - 2)) & 3) + ((index >> (bits - 4)) & 1);
  endfunction

  // Port checks of the active engine
  always @(posedge clk) begin
    if (rst_n && fft_clk_enable[fft_active]) begin
      automatic int points = int'(FftCfg[fft_active].fft_points);
      automatic int bits = $clog2(points);
      if (fft_load_valid[fft_active]) begin
        fft_load_cycles++;
        for (int lane = 0; lane < 8; lane++) begin
          automatic int index = int'(fft_load_index[fft_active][lane]);
          if (index >= points) fail($sformatf("load index %0d out of range", index));
          else begin
            if (lane_of(index, bits) != lane)
              fail($sformatf("load index %0d in lane %0d", index, lane));
            fft_loaded[index]++;
          end
        end
      end
      if (fft_done[fft_active]) fft_done_cycle = cycle;
      if (fft_post_valid[fft_active]) begin
        fft_post_cycles++;
        fft_last_post = cycle;
        for (int lane = 0; lane < 8; lane++) begin
          automatic int index = int'(fft_post_index[fft_active][lane]);
          if (index >= points) fail($sformatf("post index %0d out of range", index));
          else begin
            if (lane_of(index, bits) != lane)
              fail($sformatf("post index %0d in lane %0d", index, lane));
            if (index <= fft_lane_last[lane])
              fail($sformatf("post index %0d after %0d in lane %0d", index, fft_lane_last[lane],
                             lane));
            fft_lane_last[lane] = index;
            fft_posted[index]++;
            fft_out_re[index] = int'(fft_post_data[fft_active][lane].re);
            fft_out_im[index] = int'(fft_post_data[fft_active][lane].im);
          end
        end
      end
    end
  end

  // One transform job, returning its cycles from acceptance to done
  task automatic fft_run(input int unit, input bit inverse, input bit load, input bit writeback,
                         output longint unsigned cycles);
    int points = int'(FftCfg[unit].fft_points);
    longint unsigned accepted;
    longint unsigned limit;
    longint unsigned exact;
    int stages = $clog2(points) / 2;

    fft_load_cycles = 0;
    fft_post_cycles = 0;
    for (int index = 0; index < points; index++) begin
      fft_loaded[index] = 0;
      fft_posted[index] = 0;
    end
    for (int lane = 0; lane < 8; lane++) fft_lane_last[lane] = -1;

    if (!fft_job_ready[unit]) fail("engine not ready when idle");
    fft_job_valid[unit] <= 1'b1;
    fft_job[unit] <= '{inverse: inverse, load: load, writeback: writeback};
    @(posedge clk);
    accepted = cycle;
    fft_job_valid[unit] <= 1'b0;
    fft_job[unit] <= '0;

    // Exact time of the timing section, with a stage drain of 12 cycles
    exact = longint'(stages) * (points / 8 + FftDrain) + FftPostLatency +
            (load ? FftLoadLatency - 2 : 0) + (writeback ? 1 : 0);
    limit = 2 * exact;
    @(posedge clk);
    while (!fft_done[unit]) begin
      if (fft_job_ready[unit]) fail("engine ready while a job runs");
      if (cycle - accepted > limit) begin
        fail("transform never ended");
        break;
      end
      @(posedge clk);
    end
    cycles = cycle - accepted;
    @(posedge clk);
    if (fft_done[unit]) fail("done longer than one cycle");

    if (cycles != exact) fail($sformatf("transform took %0d cycles, expected %0d", cycles, exact));
    if (fft_done_cycle < fft_last_post + FftPostLatency)
      fail($sformatf("done %0d cycles after the last post output, before the write-back",
                     fft_done_cycle - fft_last_post));
    if (fft_load_cycles != (load ? points / 8 : 0))
      fail($sformatf("%0d load cycles", fft_load_cycles));
    if (fft_post_cycles != points / 8) fail($sformatf("%0d post cycles", fft_post_cycles));
    for (int index = 0; index < points; index++) begin
      if (load && fft_loaded[index] != 1)
        fail($sformatf("index %0d loaded %0d times", index, fft_loaded[index]));
      if (fft_posted[index] != 1)
        fail($sformatf("index %0d posted %0d times", index, fft_posted[index]));
    end
  endtask

  // Compare the posted outputs with the model's transform of the given input
  task automatic fft_compare(input int points, input string what);
    int mismatches = 0;
    for (int index = 0; index < points; index++) begin
      int re;
      int im;
      bz_am_scratch_get(index, re, im);
      if (fft_out_re[index] != re || fft_out_im[index] != im) begin
        if (mismatches < 8)
          fail($sformatf("%s N=%0d point %0d: expected (%0d, %0d) seen (%0d, %0d)", what, points,
                         index, re, im, fft_out_re[index], fft_out_im[index]));
        mismatches++;
      end
    end
    if (mismatches > 8) fail($sformatf("%s N=%0d: %0d points wrong", what, points, mismatches));
  endtask

  function automatic void fft_fill(int points, int kind);
    for (int index = 0; index < points; index++) begin
      case (kind)
        0: begin
          fft_in_re[index] = int'(urange(0, 131072)) - 65536;
          fft_in_im[index] = int'(urange(0, 131072)) - 65536;
        end
        1: begin
          fft_in_re[index] = chance(50) ? 65536 : -65536;
          fft_in_im[index] = chance(50) ? 65536 : -65536;
        end
        2: begin
          fft_in_re[index] = index == 0 ? 65536 : 0;
          fft_in_im[index] = 0;
        end
        default: begin
          fft_in_re[index] = int'(urange(0, 14)) - 7;
          fft_in_im[index] = int'(urange(0, 14)) - 7;
        end
      endcase
    end
  endfunction

  task automatic test_fft();
    longint unsigned cycles;
    for (int unit = 0; unit < FftUnits; unit++) begin
      int points = int'(FftCfg[unit].fft_points);
      fft_active = unit;
      fft_clk_enable[unit] = 1'b1;
      repeat (4) @(posedge clk);
      for (int kind = 0; kind < 4; kind++) begin
        for (int inverse = 0; inverse < 2; inverse++) begin
          fft_fill(points, kind);
          for (int index = 0; index < points; index++)
            bz_am_scratch_set(index, fft_in_re[index], fft_in_im[index]);
          bz_am_scratch_fft(points, inverse);
          fft_run(unit, inverse[0], 1'b1, 1'b0, cycles);
          fft_compare(points, inverse ? "inverse" : "forward");
          $display("N=%0d %s input %0d: %0d cycles", points, inverse ? "inverse" : "forward",
                   kind, cycles);
        end
      end
      fft_clk_enable[unit] = 1'b0;
    end
  endtask

  // Forward with write-back of a product, then the inverse from the buffer,
  // as a search runs them
  task automatic test_fft_chain();
    longint unsigned cycles;
    for (int unit = 0; unit < FftUnits; unit++) begin
      int points = int'(FftCfg[unit].fft_points);
      fft_active = unit;
      fft_clk_enable[unit] = 1'b1;
      repeat (4) @(posedge clk);
      for (int round = 0; round < 3; round++) begin
        fft_fill(points, round == 1 ? 1 : 0);
        for (int index = 0; index < points; index++)
          bz_am_scratch_set(index, fft_in_re[index], fft_in_im[index]);
        bz_am_scratch_fft(points, 0);
        for (int index = 0; index < points; index++) begin
          fft_back_re[index] = int'(urange(0, 131072)) - 65536;
          fft_back_im[index] = int'(urange(0, 131072)) - 65536;
        end
        fft_run(unit, 1'b0, 1'b1, 1'b1, cycles);
        fft_compare(points, "forward with write-back");

        for (int index = 0; index < points; index++)
          bz_am_scratch_set(index, fft_back_re[index], fft_back_im[index]);
        bz_am_scratch_fft(points, 1);
        fft_run(unit, 1'b1, 1'b0, 1'b0, cycles);
        fft_compare(points, "inverse from the buffer");
        $display("N=%0d chain %0d: inverse %0d cycles", points, round, cycles);
      end
      fft_clk_enable[unit] = 1'b0;
    end
  endtask

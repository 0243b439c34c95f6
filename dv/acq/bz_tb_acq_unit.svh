// Unit environment: the small and full-size units, their stimulus and port checks

  localparam int unsigned Units = 3;
  localparam int unsigned UnitSmall = 0;
  localparam int unsigned UnitFull = 1;
  localparam int unsigned UnitMid = 2;
  localparam int unsigned AnswerLimit = 2000;

  // The small unit has 40 channels, so that the channel check is seen to
  // follow the configuration
  localparam bz_cfg_t UnitCfg[Units] = '{
      '{
          num_slices: 4,
          chans_per_slice: 10,
          samples_per_block: 64,
          slot_cycles: 32,
          ring_blocks: 4,
          sample_fifo_depth: 4,
          code_ram_chips: 1024,
          fft_points: 256,
          capture_periods: 2
      },
      BZ_CFG_DEFAULT,
      '{
          num_slices: 4,
          chans_per_slice: 12,
          samples_per_block: 64,
          slot_cycles: 32,
          ring_blocks: 4,
          sample_fifo_depth: 4,
          code_ram_chips: 1024,
          fft_points: 1024,
          capture_periods: 3
      }
  };

  // Shared inputs, outputs of each unit
  logic                   unit_clk_enable[Units];
  logic                   unit_clk       [Units];
  bz_apb_req_t            apb_req;
  bz_apb_rsp_t            apb_rsp;
  bz_apb_req_t            unit_apb_req   [Units];
  bz_apb_rsp_t            unit_apb_rsp   [Units];
  logic                   unit_done      [Units];
  logic                   beat_valid;
  bz_beat_t               beat;
  bz_index_t              block;
  bz_time_base_t          time_base;
  logic                   time_lost;
  logic                   unit_code_req_valid[Units];
  logic                   code_req_ready;
  bz_acq_code_req_t       unit_code_req  [Units];
  logic                   code_rsp_valid;
  logic                   unit_code_rsp_ready[Units];
  bz_acq_code_rsp_t       code_rsp;
  logic                   unit_handoff_valid[Units];
  logic                   unit_handoff_cancel[Units];
  logic                   handoff_ready;
  bz_acq_handoff_t        unit_handoff   [Units];
  logic                   handoff_result_valid;
  bz_acq_handoff_result_t handoff_result;
  logic                   unit_result_ready[Units];

  int unsigned            unit = UnitSmall;

  for (genvar u = 0; u < Units; u++) begin : g_unit
    assign unit_clk[u] = clk & unit_clk_enable[u];
    assign unit_apb_req[u] = u == unit ? apb_req : '0;

    bz_acq #(
        .Cfg      (UnitCfg[u]),
        .apb_req_t(bz_apb_req_t),
        .apb_rsp_t(bz_apb_rsp_t)
    ) u_acq (
        .clk_i                 (unit_clk[u]),
        .rst_ni                (rst_n),
        .apb_req_i             (unit_apb_req[u]),
        .apb_rsp_o             (unit_apb_rsp[u]),
        .acq_done_o            (unit_done[u]),
        .beat_valid_i          (beat_valid),
        .beat_i                (beat),
        .block_i               (block),
        .time_base_i           (time_base),
        .time_lost_i           (time_lost),
        .code_req_valid_o      (unit_code_req_valid[u]),
        .code_req_ready_i      (code_req_ready),
        .code_req_o            (unit_code_req[u]),
        .code_rsp_valid_i      (code_rsp_valid),
        .code_rsp_ready_o      (unit_code_rsp_ready[u]),
        .code_rsp_i            (code_rsp),
        .handoff_valid_o       (unit_handoff_valid[u]),
        .handoff_ready_i       (handoff_ready),
        .handoff_o             (unit_handoff[u]),
        .handoff_cancel_o      (unit_handoff_cancel[u]),
        .handoff_result_valid_i(handoff_result_valid),
        .handoff_result_i      (handoff_result)
    );

    // The peak result that starts a handoff
    assign unit_result_ready[u] = u_acq.handoff_start;
  end

  assign apb_rsp = unit_apb_rsp[unit];

  bz_tb_apb_master #(
      .apb_req_t(bz_apb_req_t),
      .apb_rsp_t(bz_apb_rsp_t)
  ) u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  chandle model;

  function automatic int unsigned points();
    return UnitCfg[unit].fft_points;
  endfunction

  function automatic int unsigned periods();
    return UnitCfg[unit].capture_periods;
  endfunction

  function automatic int unsigned channels();
    return bz_num_chans(UnitCfg[unit]);
  endfunction

  function automatic int unsigned code_ram_chips();
    return UnitCfg[unit].code_ram_chips;
  endfunction

  // Signal
  // A BPSK or SinBOC(1,1) code of `code_length` chips spread over `points()`
  // acquisition samples, each of `ratio` beats, on a carrier of `carrier`
  // cycles per beat, with a second path and Gaussian noise. The code period
  // starts at beat index `code_origin`.
  typedef struct {
    int unsigned     ratio;
    longint unsigned code_origin;
    bit              boc;
    real             carrier;
    real             amplitude;
    real             noise;
    real             second_amplitude;
    int unsigned     second_delay;
  } signal_t;

  signal_t     signal;
  bit          chips[16384];
  int unsigned code_length;

  // Chips of a maximal-length sequence from LFSR register A alone
  function automatic void make_chips(int unsigned stages, int unsigned taps, int unsigned length);
    int unsigned state = (1 << stages) - 1;
    code_length = length;
    for (int unsigned chip = 0; chip < length; chip++) begin
      chips[chip] = state[stages-1];
      state = ((state << 1) | int'($countones(state & taps) & 1)) & ((1 << stages) - 1);
    end
  endfunction

  function automatic real gaussian();
    real first = (real'(rand32()) + 1.0) / 4294967297.0;
    real second = real'(rand32()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(first)) * $cos(2.0 * 3.141592653589793 * second);
  endfunction

  function automatic int quantize(real value);
    int rounded = int'(value);
    return rounded < -8 ? -8 : (rounded > 7 ? 7 : rounded);
  endfunction

  function automatic real path_value(longint unsigned index, longint unsigned origin, real amplitude);
    longint unsigned period = longint'(points()) * signal.ratio;
    longint unsigned position = (index + period * 64 - origin) % period;
    real chips_in = real'(position) * code_length / real'(period);
    int unsigned chip = int'($floor(chips_in));
    bit value = chips[chip];
    if (signal.boc && chips_in - chip >= 0.5) value = ~value;
    return value ? -amplitude : amplitude;
  endfunction

  function automatic void make_beat(longint unsigned index, output int i, output int q);
    real value = path_value(index, signal.code_origin, signal.amplitude);
    real angle = 2.0 * 3.141592653589793 * signal.carrier * real'(index % 1_000_000_000);
    if (signal.second_amplitude != 0.0)
      value += path_value(index, signal.code_origin + signal.second_delay * signal.ratio,
                          signal.second_amplitude);
    i = quantize(value * $cos(angle) + signal.noise * gaussian());
    q = quantize(value * $sin(angle) + signal.noise * gaussian());
  endfunction

  // Beat stream
  bit              beats_on;
  int unsigned     beat_percent = 100;
  longint unsigned next_index;
  bit              skip_next;
  bit              lose_next;
  bit              break_next;
  longint unsigned break_index = '1;
  int unsigned     breaks_sent;
  bit              block_held;
  int unsigned     gap_after;
  int unsigned     gap_kind;
  longint unsigned capture_end_cycle;
  longint unsigned capture_first_index;
  int unsigned     beats_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      time_lost <= 1'b0;
    end else begin
      // What the unit takes at this edge goes to the model
      if (beat_valid && unit_clk_enable[unit]) begin
        automatic int phase_before = bz_am_phase(model);
        automatic int phase_after;
        if (beat.after_break) begin
          bz_am_break(model);
          breaks_sent++;
        end
        phase_after = bz_am_beat(model, beat.index, int'(beat.iq.i), int'(beat.iq.q));
        beats_sent++;
        if (phase_before == BZ_AM_PHASE_CAPTURE && phase_after == BZ_AM_PHASE_CODE)
          capture_end_cycle = cycle;
        if (phase_before == BZ_AM_PHASE_WAIT && phase_after != BZ_AM_PHASE_WAIT)
          capture_first_index = beat.index;

        // A gap, a time-lost event or a break a set number of beats into the
        // capture
        if (phase_after == BZ_AM_PHASE_CAPTURE && gap_kind != 0) begin
          if (gap_after == 0) begin
            if (gap_kind == 1) skip_next = 1'b1;
            else if (gap_kind == 2) lose_next = 1'b1;
            else break_next = 1'b1;
            gap_kind = 0;
          end else begin
            gap_after--;
          end
        end
      end
      if (time_lost && unit_clk_enable[unit]) bz_am_time_lost(model);

      time_lost <= lose_next;
      lose_next = 1'b0;
      if (beats_on && chance(beat_percent)) begin
        int i;
        int q;
        if (skip_next) begin
          next_index++;
          skip_next = 1'b0;
        end
        make_beat(next_index, i, q);
        beat_valid <= 1'b1;
        beat.index <= next_index;
        beat.iq.i <= 4'(i);
        beat.iq.q <= 4'(q);
        beat.after_break <= break_next || (next_index == break_index);
        break_next = 1'b0;
        next_index++;
        if (!block_held) block <= (next_index - 1) >> 6;
      end else begin
        beat_valid <= 1'b0;
        beat <= {32'(rand32()), 32'(rand32()), 8'(rand32()), 1'(rand32())};
      end
    end
  end

  // Code RAM of the tracking core, served in request order. Like a slice,
  // it drops the word bits above the unit's code RAM, so a word beyond it is
  // reported here and not through wrong data.
  logic [31:0]     code_ram[64][256];
  logic [31:0]     code_queue[$];
  int unsigned     code_requests;
  int unsigned     code_bad_channel;
  int unsigned     code_words_read[$];
  int unsigned     code_ready_percent = 70;
  int unsigned     code_rsp_percent = 60;
  int unsigned     code_channel_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_req_ready <= 1'b0;
      code_rsp_valid <= 1'b0;
      code_rsp <= '0;
      code_queue.delete();
    end else begin
      automatic bit holding = code_rsp_valid;
      if (code_rsp_valid && unit_code_rsp_ready[unit]) begin
        void'(code_queue.pop_front());
        holding = 1'b0;
      end
      if (unit_code_req_valid[unit] && code_req_ready) begin
        automatic int unsigned word = int'(unit_code_req[unit].word);
        code_requests++;
        code_words_read.push_back(word);
        if (int'(unit_code_req[unit].channel) != code_channel_expected) code_bad_channel++;
        if (word >= code_ram_chips() / 32)
          fail($sformatf("code read of channel %0d word %0d beyond the %0d-chip code RAM",
                         unit_code_req[unit].channel, word, code_ram_chips()));
        code_queue.push_back(code_ram[unit_code_req[unit].channel][word%(code_ram_chips()/32)]);
      end
      code_req_ready <= chance(code_ready_percent);
      if (!holding && code_queue.size() > 0 && chance(code_rsp_percent)) holding = 1'b1;
      code_rsp_valid <= holding;
      code_rsp.data <= holding ? code_queue[0] : rand32();
    end
  end

  // Handoff port and the scheduler's answer
  bit              model_ready;
  bit              handoff_expected;
  int unsigned     handoff_answer = BZ_AM_ANSWER_APPLIED;
  int unsigned     handoff_ready_percent = 50;
  int unsigned     handoff_delay = 20;
  int unsigned     handoffs_seen;
  int              answer_countdown = -1;
  int unsigned     cancel_answer = BZ_AM_ANSWER_WITHDRAWN;
  int unsigned     cancel_delay = 1;
  int              cancel_countdown = -1;
  int unsigned     answer_given;
  bit              handoff_withdrawn;
  bit              abort_written;
  bz_acq_handoff_t handoff_held;
  bz_acq_handoff_t handoff_last;
  bit              handoff_was_stalled;
  bit              handoff_offered;
  longint unsigned handoff_begin_cycle;
  int unsigned     handoff_cycles_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      handoff_ready <= 1'b0;
      handoff_result_valid <= 1'b0;
      handoff_result <= '0;
      handoff_was_stalled = 1'b0;
      handoff_offered = 1'b0;
      answer_countdown = -1;
      cancel_countdown = -1;
    end else begin
      // A START is withdrawn only after an ABORT, which the abort tests check
      if (handoff_was_stalled && !unit_handoff_valid[unit]) begin
        if (!abort_written) fail("handoff withdrawn without an ABORT");
        handoff_withdrawn = 1'b1;
      end
      else if (handoff_was_stalled && unit_handoff[unit] != handoff_held)
        fail("handoff changed before it was taken");
      if (unit_handoff_valid[unit] && handoff_ready) begin
        handoffs_seen++;
        check_handoff(unit_handoff[unit]);
        bz_am_handoff_taken(model);
        answer_countdown = int'(handoff_delay);
      end

      // The window answers a cancel once, unless its own answer comes first
      if (unit_handoff_cancel[unit] && !handoff_result_valid && answer_countdown < 0
          && cancel_countdown < 0)
        fail("cancel without a taken START waiting for its answer");
      if (unit_handoff_cancel[unit] && answer_countdown > 0 && cancel_countdown < 0)
        cancel_countdown = int'(cancel_delay);
      handoff_was_stalled = unit_handoff_valid[unit] && !handoff_ready;
      handoff_held = unit_handoff[unit];

      // Cycles of the handoff arithmetic, from the result to the START offered
      if (unit_result_ready[unit] && unit_clk_enable[unit]) handoff_begin_cycle = cycle;
      if (unit_handoff_valid[unit] && !handoff_offered) check_handoff_time(cycle - handoff_begin_cycle);
      handoff_offered = unit_handoff_valid[unit];
      handoff_ready <= model_ready && chance(handoff_ready_percent);

      handoff_result_valid <= 1'b0;
      handoff_result <= '0;
      if (answer_countdown == 0 || cancel_countdown == 0) begin
        answer_given = answer_countdown == 0 ? handoff_answer : cancel_answer;
        handoff_result_valid <= 1'b1;
        handoff_result <= '{
            applied: answer_given == BZ_AM_ANSWER_APPLIED,
            late: answer_given == BZ_AM_ANSWER_LATE,
            busy: answer_given == BZ_AM_ANSWER_BUSY,
            lost: answer_given == BZ_AM_ANSWER_LOST,
            withdrawn: answer_given == BZ_AM_ANSWER_WITHDRAWN,
            pending: answer_given == BZ_AM_ANSWER_PENDING
        };
        answer_countdown = -1;
        cancel_countdown = -1;
      end
      if (answer_countdown >= 0) answer_countdown--;
      if (cancel_countdown >= 0) cancel_countdown--;
    end
  end

  function automatic void check_handoff(bz_acq_handoff_t seen);
    if (!handoff_expected) begin
      fail("handoff sent when none was due");
      return;
    end
    handoff_expected = 1'b0;
    handoff_last = seen;
    if (longint'(seen.channel) != bz_am_handoff_field(model, BZ_AM_HO_CHANNEL))
      fail($sformatf("handoff channel expected %0d seen %0d",
                     bz_am_handoff_field(model, BZ_AM_HO_CHANNEL), seen.channel));
    if (longint'(seen.target_block) != (bz_am_handoff_field(model, BZ_AM_HO_TARGET) & 64'hFFFF_FFFF))
      fail($sformatf("handoff target expected %0d seen %0d",
                     bz_am_handoff_field(model, BZ_AM_HO_TARGET), seen.target_block));
    if (longint'(unsigned'(seen.carrier_rate)) != bz_am_handoff_field(model, BZ_AM_HO_CARRIER))
      fail($sformatf("handoff carrier rate expected %08h seen %08h",
                     bz_am_handoff_field(model, BZ_AM_HO_CARRIER), seen.carrier_rate));
    if (longint'(seen.code_rate) != bz_am_handoff_field(model, BZ_AM_HO_CODE_RATE))
      fail($sformatf("handoff code rate expected %010h seen %010h",
                     bz_am_handoff_field(model, BZ_AM_HO_CODE_RATE), seen.code_rate));
    if (longint'(seen.code_chip) != bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP))
      fail($sformatf("handoff code chip expected %0d seen %0d",
                     bz_am_handoff_field(model, BZ_AM_HO_CODE_CHIP), seen.code_chip));
    if (longint'(seen.code_fraction) != bz_am_handoff_field(model, BZ_AM_HO_CODE_FRACTION))
      fail($sformatf("handoff code fraction expected %08h seen %08h",
                     bz_am_handoff_field(model, BZ_AM_HO_CODE_FRACTION), seen.code_fraction));
  endfunction

  // Job-done events
  int unsigned     done_count;
  longint unsigned done_cycle;

  always @(posedge clk) begin
    if (rst_n && unit_clk_enable[unit] && unit_done[unit]) begin
      done_count++;
      done_cycle = cycle;
    end
  end

  // Register access, the unit against the model. One process makes every
  // APB transfer, which keeps the tests' code small.
  typedef struct {
    bit          write;
    int unsigned address;
    int unsigned data;
    logic [3:0]  strobe;
  } access_t;

  access_t         access_queue[$];
  int unsigned     access_issued;
  int unsigned     access_done;
  logic     [31:0] access_rdata;
  logic            access_slverr;

  initial begin
    forever begin
      access_t request;
      logic [31:0] rdata;
      logic slverr;
      wait (access_queue.size() > 0);
      request = access_queue.pop_front();
      u_apb.access(request.write, 32'(request.address), request.data, request.strobe, rdata, slverr);
      access_rdata = rdata;
      access_slverr = slverr;
      access_done++;
    end
  end

  task automatic apb(input bit write, input int unsigned address, input int unsigned data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output logic slverr);
    int unsigned ticket = access_issued;
    access_issued++;
    access_queue.push_back('{write: write, address: address, data: data, strobe: strobe});
    wait (access_done > ticket);
    rdata = access_rdata;
    slverr = access_slverr;
  endtask

  task automatic reg_write(input int unsigned address, input int unsigned data,
                           input logic [3:0] strobe = 4'hF);
    logic slverr;
    logic [31:0] unused;
    int expected;
    apb(1'b1, address, data, strobe, unused, slverr);
    expected = bz_am_write_strobe(model, address, data, int'(strobe));
    if (slverr !== expected[0])
      fail($sformatf("write 0x%03h = %08h strobe %b: PSLVERR expected %0d seen %0d", address, data,
                     strobe, expected, slverr));
  endtask

  task automatic reg_read(input int unsigned address, output int unsigned data);
    logic slverr;
    logic [31:0] seen;
    apb(1'b0, address, 0, 4'h0, seen, slverr);
    data = seen;
    if (slverr !== 1'b0) fail($sformatf("read 0x%03h: PSLVERR", address));
  endtask

  // Read one result register and compare it with the model
  task automatic reg_check(input int unsigned address, input string name);
    int unsigned seen;
    int unsigned expected;
    void'(bz_am_read(model, address, expected));
    reg_read(address, seen);
    if (seen !== expected)
      fail($sformatf("%s (0x%03h): expected %08h seen %08h", name, address, expected, seen));
  endtask

  // A job that ends before its search leaves the grid results undefined
  task automatic check_results(input bit with_handoff, input bit with_grid = 1'b1);
    reg_check(BZ_AM_ACQ_STATUS, "ACQ_STATUS");
    reg_check(BZ_AM_CACHE_STATUS, "CACHE_STATUS");
    reg_check(BZ_AM_CACHE_TAGS, "CACHE_TAGS");
    if (!with_grid) return;
    reg_check(BZ_AM_START_INDEX_LO, "START_INDEX_LO");
    reg_check(BZ_AM_START_INDEX_HI, "START_INDEX_HI");
    reg_check(BZ_AM_GRID_MEAN, "GRID_MEAN");
    reg_check(BZ_AM_GRID_SUM_LO, "GRID_SUM_LO");
    reg_check(BZ_AM_GRID_SUM_HI, "GRID_SUM_HI");
    for (int unsigned rank = 0; rank < 4; rank++) begin
      reg_check(BZ_AM_PEAK_VALUE_0 + 8 * rank, $sformatf("PEAK_VALUE[%0d]", rank));
      reg_check(BZ_AM_PEAK_POS_0 + 8 * rank, $sformatf("PEAK_POS[%0d]", rank));
    end
    if (with_handoff) begin
      reg_check(BZ_AM_SENT_TARGET, "SENT_TARGET");
      reg_check(BZ_AM_SENT_CARRIER, "SENT_CARRIER");
      reg_check(BZ_AM_SENT_CODE_RATE_LO, "SENT_CODE_RATE_LO");
      reg_check(BZ_AM_SENT_CODE_RATE_HI, "SENT_CODE_RATE_HI");
      reg_check(BZ_AM_SENT_CODE_CHIP, "SENT_CODE_CHIP");
      reg_check(BZ_AM_SENT_CODE_FRACTION, "SENT_CODE_FRACTION");
    end
  endtask

  // Settings of one job, in register values
  typedef struct {
    int unsigned     capture_ctrl;
    longint unsigned capture_index;
    int unsigned     mix_rate;
    int unsigned     dec_rate;
    int unsigned     bin_center;
    int unsigned     bin_step;
    int unsigned     search_ctrl;
    int unsigned     exclusion;
    int unsigned     threshold;
    int unsigned     code_ctrl;
    int unsigned     code_ram_base;
    int unsigned     lfsr_taps;
    int unsigned     lfsr_init;
    int unsigned     lfsr_stages;
    int unsigned     subcarrier;
    longint unsigned code_rate;
    int unsigned     code_tag;
    int unsigned     ho_ctrl;
    int unsigned     ho_carrier_if;
    longint unsigned ho_code_rate;
    int unsigned     ho_aid_ratio;
  } job_t;

  task automatic write_job(input job_t job);
    reg_write(BZ_AM_CODE_TAG, job.code_tag);
    reg_write(BZ_AM_CAPTURE_CTRL, job.capture_ctrl);
    reg_write(BZ_AM_CAPTURE_INDEX_LO, job.capture_index[31:0]);
    reg_write(BZ_AM_CAPTURE_INDEX_HI, job.capture_index[63:32]);
    reg_write(BZ_AM_MIX_RATE, job.mix_rate);
    reg_write(BZ_AM_DEC_RATE, job.dec_rate);
    reg_write(BZ_AM_BIN_CENTER, job.bin_center);
    reg_write(BZ_AM_BIN_STEP, job.bin_step);
    reg_write(BZ_AM_SEARCH_CTRL, job.search_ctrl);
    reg_write(BZ_AM_EXCLUSION, job.exclusion);
    reg_write(BZ_AM_THRESHOLD, job.threshold);
    reg_write(BZ_AM_HO_CTRL, job.ho_ctrl);
    reg_write(BZ_AM_HO_CARRIER_IF, job.ho_carrier_if);
    reg_write(BZ_AM_HO_CODE_RATE_LO, job.ho_code_rate[31:0]);
    reg_write(BZ_AM_HO_CODE_RATE_HI, job.ho_code_rate[39:32]);
    reg_write(BZ_AM_HO_AID_RATIO, job.ho_aid_ratio);
  endtask

  // Code registers are written only when they change, since each write
  // clears the cache entry of the current tag
  task automatic write_code(input job_t job);
    reg_write(BZ_AM_CODE_TAG, job.code_tag);
    reg_write(BZ_AM_CODE_CTRL, job.code_ctrl);
    reg_write(BZ_AM_CODE_RAM_BASE, job.code_ram_base);
    reg_write(BZ_AM_CODE_LFSR_TAPS, job.lfsr_taps);
    reg_write(BZ_AM_CODE_LFSR_INIT, job.lfsr_init);
    reg_write(BZ_AM_CODE_LFSR_STAGES, job.lfsr_stages);
    reg_write(BZ_AM_CODE_SUBCARRIER, job.subcarrier);
    reg_write(BZ_AM_CODE_RATE_LO, job.code_rate[31:0]);
    reg_write(BZ_AM_CODE_RATE_HI, job.code_rate[39:32]);
  endtask

  // A job on the m-sequence of 63 chips from register A, one code period
  // per FFT, `ratio` beats per acquisition sample, the signal on bin `bin`
  function automatic job_t lfsr_job(int unsigned ratio, int unsigned bin_total, int unsigned bin,
                                    bit boc);
    job_t job;
    int unsigned bits = $clog2(points());
    job = '{default: 0};
    job.code_tag = 16'h0063;
    job.capture_ctrl = 2 << 4;
    job.mix_rate = 32'h1000_0000;
    // Rounded up, so that the first sample ends on its `ratio`th beat
    job.dec_rate = ratio == 1 ? 0 : int'((64'h1_0000_0000 + ratio - 1) / ratio);
    // Bins half a bin apart, so the pre-rotation is used
    job.bin_step = 1 << (31 - bits);
    job.bin_center = 3 << (32 - bits);
    job.search_ctrl = bin_total | (12 << 8) | (0 << 16);
    job.exclusion = 2 | (1 << 16);
    job.threshold = 300 | (1024 << 16);
    job.code_ctrl = 63;
    job.lfsr_taps = 32'h30;
    job.lfsr_init = 32'h3F;
    job.lfsr_stages = 32'h05;
    job.subcarrier = boc ? 32'hFFFF_0000 : 0;
    job.code_rate = (longint'(63) << 40) / points();
    make_chips(6, 32'h30, 63);
    signal.ratio = ratio;
    signal.boc = boc;
    signal.amplitude = 2.0;
    signal.noise = 2.0;
    signal.second_amplitude = 0.0;
    signal.carrier = (real'(job.mix_rate) + real'(bin_rate(job, bin)) / ratio) / 4294967296.0;
    return job;
  endfunction

  function automatic int bin_rate(job_t job, int unsigned bin);
    int unsigned count = job.search_ctrl & 32'h3F;
    return int'(job.bin_center + (int'(bin) - int'(count / 2)) * job.bin_step);
  endfunction

  // Run a job from START to its end. The capture starts at once, or at the
  // job's index, and the code period at acquisition sample `tau`.
  int unsigned     job_requests;
  longint unsigned job_cycles;
  int unsigned     job_search_cycles;

  // Time lost after the capture, or once the handoff arithmetic runs, before
  // the model is told of the search
  bit          lose_after_capture;
  bit          lose_in_handoff;
  bit          lost_while_offered;

  // One process runs every job, again to keep the tests' code small
  job_t        job_argument;
  int unsigned tau_argument;
  bit          busy_argument;
  bit          job_pending;
  bit          poll_status = 1'b1;

  initial begin
    forever begin
      wait (job_pending);
      run_job_body(job_argument, tau_argument, busy_argument);
      job_pending = 1'b0;
    end
  end

  // The arithmetic takes 142 cycles, 34 fewer when DEC_RATE is 0 and no
  // carrier product is needed, and one more per bin between the peak's bin
  // and the centre bin
  localparam int unsigned HandoffCycleLimit = 162;

  function automatic void check_handoff_time(longint unsigned cycles);
    int unsigned value;
    int unsigned tau;
    int unsigned bin;
    int unsigned centre = (job_argument.search_ctrl & 32'h3F) / 2;
    longint unsigned expected;
    void'(bz_am_peak(model, 0, value, tau, bin));
    expected = (job_argument.dec_rate == 0 ? 108 : 142) + (bin > centre ? bin - centre : centre - bin);
    if (cycles > handoff_cycles_max) handoff_cycles_max = int'(cycles);
    $display("handoff arithmetic %0d cycles (bin %0d of %0d), limit %0d", cycles, bin,
             job_argument.search_ctrl & 32'h3F, HandoffCycleLimit);
    if (cycles != expected)
      fail($sformatf("handoff arithmetic took %0d cycles, expected %0d", cycles, expected));
    if (cycles > HandoffCycleLimit)
      fail($sformatf("handoff arithmetic took %0d cycles, limit %0d", cycles, HandoffCycleLimit));
  endfunction

  task automatic run_job(input job_t job, input int unsigned tau, input bit check_busy = 1'b1);
    job_argument = job;
    tau_argument = tau;
    busy_argument = check_busy;
    job_pending = 1'b1;
    wait (!job_pending);
  endtask

  task automatic run_job_body(input job_t job, input int unsigned tau, input bit check_busy);
    int unsigned last_phase;
    longint unsigned first;
    longint unsigned started;
    int unsigned status;
    int unsigned done_before;
    int result;
    bit handoff_due;

    write_job(job);
    code_channel_expected = (job.code_ctrl >> 24) & 32'h3F;

    // No beat in flight around START, so the model and the unit agree on the first one
    beats_on = 1'b0;
    repeat (3) @(posedge clk);
    first = job.capture_ctrl[0] && job.capture_index > next_index ? job.capture_index : next_index;
    signal.code_origin = first + tau * signal.ratio;
    done_before = done_count;
    code_requests = 0;
    model_ready = 1'b0;
    handoff_expected = 1'b0;
    reg_write(BZ_AM_ACQ_COMMAND, 1);
    started = cycle;
    repeat (2) @(posedge clk);
    beats_on = 1'b1;

    // Status while the capture runs
    while (bz_am_phase(model) == BZ_AM_PHASE_WAIT || bz_am_phase(model) == BZ_AM_PHASE_CAPTURE) begin
      reg_read(BZ_AM_ACQ_STATUS, status);
      if (bz_am_phase(model) == BZ_AM_PHASE_WAIT || bz_am_phase(model) == BZ_AM_PHASE_CAPTURE) begin
        if (status[0] !== 1'b1) fail($sformatf("BUSY clear in the capture, status %08h", status));
        if (status[3:1] != 1 && status[3:1] != 2)
          fail($sformatf("PHASE %0d in the capture", status[3:1]));
      end
      if (cycle - started > watchdog_cycles / 2) begin
        fail("capture never ended");
        break;
      end
    end
    beats_on = 1'b0;

    // Reads and refused writes during the search
    if (bz_am_busy(model) && check_busy) begin
      int unsigned value;
      // The last samples take a few cycles to reach the capture RAM
      for (int attempt = 0; attempt < 8; attempt++) begin
        reg_read(BZ_AM_ACQ_STATUS, status);
        if (status[3:1] != 2) break;
      end
      if (status[0] !== 1'b1) fail("BUSY clear after the capture");
      if (status[3:1] < 3) fail($sformatf("PHASE %0d after the capture", status[3:1]));
      reg_write(BZ_AM_BIN_STEP, job.bin_step + 1);
      reg_write(BZ_AM_CODE_TAG, job.code_tag + 1);
      reg_write(BZ_AM_CACHE_CTRL, 3);
      reg_write(BZ_AM_ACQ_COMMAND, 1);
      reg_read(BZ_AM_BIN_STEP, value);
      if (value != job.bin_step) fail("BIN_STEP changed by a write during the search");
      reg_read(BZ_AM_SEARCH_CTRL, value);
      if (value != job.search_ctrl) fail("SEARCH_CTRL read wrong during the search");
    end

    if (lose_after_capture) begin
      lose_next = 1'b1;
      repeat (3) @(posedge clk);
    end
    if (lose_in_handoff) begin
      do reg_read(BZ_AM_ACQ_STATUS, status);
      while (status[3:1] != BZ_AM_PHASE_HANDOFF && done_count == done_before
             && cycle - started < watchdog_cycles);
      if (status[3:1] != BZ_AM_PHASE_HANDOFF) fail("no handoff phase to lose time in");
      lose_next = 1'b1;
      @(posedge clk);
      #1 lost_while_offered = unit_handoff_valid[unit];
      repeat (2) @(posedge clk);
    end

    // The model's result, then the handoff when one is due
    handoff_due = 1'b0;
    if (bz_am_busy(model)) begin
      void'(bz_am_code(model));
      if (bz_am_search(model) == BZ_AM_PHASE_HANDOFF) begin
        handoff_due = 1'b1;
        handoff_expected = bz_am_handoff(model, block) != 0;
      end
    end
    model_ready = 1'b1;

    // PHASE only moves forward and BUSY holds until ACQ_DONE
    last_phase = 3;
    while (done_count == done_before) begin
      if (poll_status) begin
        reg_read(BZ_AM_ACQ_STATUS, status);
        if (done_count == done_before) begin
          if (status[0] !== 1'b1) begin
            repeat (2) @(posedge clk);
            if (done_count == done_before) fail("BUSY clear before ACQ_DONE");
          end else begin
            if (status[3:1] < last_phase || status[3:1] > BZ_AM_PHASE_HANDOFF)
              fail($sformatf("PHASE %0d after %0d", status[3:1], last_phase));
            if (status[3:1] == BZ_AM_PHASE_HANDOFF && !handoff_due)
              fail("handoff phase in a job without handoff");
            last_phase = status[3:1];
          end
        end
      end else begin
        @(posedge clk);
      end
      if (cycle - started > watchdog_cycles) begin
        fail("job never ended");
        break;
      end
    end
    if (handoff_due && handoff_expected) fail("job ended without its handoff");
    if (bz_am_phase(model) == BZ_AM_PHASE_HANDOFF) bz_am_handoff_result(model, int'(answer_given));
    job_requests = code_requests;
    job_cycles = done_cycle - capture_end_cycle;
    model_ready = 1'b0;

    // SEARCH_CYCLES against the bench's own count
    begin
      int unsigned reported;
      reg_read(BZ_AM_SEARCH_CYCLES, reported);
      job_search_cycles = reported;
      bz_am_set_cycles(model, reported);
      result = bz_am_result(model);
      // A handoff job ends on the scheduler's answer, after its result
      if (result == BZ_AM_RESULT_PASS || result == BZ_AM_RESULT_FAIL) begin
        if (longint'(reported) + 16 < job_cycles || longint'(reported) > job_cycles + 16)
          fail($sformatf("SEARCH_CYCLES %0d, the bench counts %0d", reported, job_cycles));
      end else if (handoff_due && longint'(reported) > job_cycles + 16) begin
        fail($sformatf("SEARCH_CYCLES %0d, the bench counts %0d to the handoff's end", reported,
                       job_cycles));
      end
    end
    check_results(handoff_due, result != BZ_AM_RESULT_GAP && result != BZ_AM_RESULT_ABORTED &&
                  result != BZ_AM_RESULT_BAD_CONFIG);
    @(posedge clk);
    if (done_count != done_before + 1)
      fail($sformatf("%0d done events for one job", done_count - done_before));
  endtask

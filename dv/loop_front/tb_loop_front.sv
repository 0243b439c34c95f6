// Testbench of bz_loop_front against a dump-level model of the discriminators

module tb_loop_front;
  import bz_pkg::*;

  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
  localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice;
  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned Latency = 40;
  localparam int unsigned NumUsed = 8;
  localparam int unsigned UsedChans[NumUsed] = '{0, 3, 11, 12, 23, 30, 36, 47};
  localparam int CordicAngle[14] = '{
      8192,
      4836,
      2555,
      1297,
      651,
      326,
      163,
      81,
      41,
      20,
      10,
      5,
      3,
      1
  };

  typedef struct {
    bz_loop_disc_t   disc;
    longint unsigned cycle;
    longint unsigned dump_cycle;
  } expect_t;

  typedef struct {
    bit          valid;
    int          i;
    int          q;
    int unsigned length;
    bit          wiped;
    bit          pilot;
    int unsigned generation;
  } history_t;

  typedef struct {
    int unsigned     generation;
    longint unsigned end_index;
    longint unsigned last_dump;
    int unsigned     data_length;
    int unsigned     pilot_length;
    bit              data_wiped;
    bit              pilot_wiped;
    bit              enable;
    bit              pilot;
    bz_code_disc_e   code_disc;
  } chan_t;

  // Test selection
  string           test_name;
  int unsigned     seed;
  longint unsigned run_cycles;
  int unsigned     edge_percent;
  int unsigned     hold_percent;
  int unsigned     gap_percent;
  int unsigned     drain_per_mille;
  int unsigned     reset_per_10k;
  int unsigned     resets = 0;

  // DUT connections
  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            job_valid = 1'b0;
  bz_slot_job_t    job               [Cfg.num_slices];
  logic            dump_valid = 1'b0;
  bz_dump_t        dump = '0;
  bz_loop_cfg_t    loop_cfg = '0;
  logic            drain = 1'b0;
  logic            disc_valid;
  bz_loop_disc_t   disc;
  logic            drain_out;

  bz_loop_front #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .job_valid_i (job_valid),
      .job_i       (job),
      .dump_valid_i(dump_valid),
      .dump_i      (dump),
      .cfg_i       (loop_cfg),
      .drain_i     (drain),
      .disc_valid_o(disc_valid),
      .disc_o      (disc),
      .drain_o     (drain_out)
  );

  // Clock
  always #(ClockPeriod / 2) clk = ~clk;

  longint unsigned cycle = 0;

  // Model state
  chan_t           chans                      [NumChans];
  history_t        history                    [NumChans];
  longint unsigned last_end                   [NumChans];
  int unsigned     bit_position               [NumChans];
  int unsigned     start_generation           [NumChans];
  expect_t         expected                   [       $];
  longint unsigned drain_queue                [       $];

  // Coverage
  int unsigned     error_count = 0;
  int unsigned     discs_checked = 0;
  int unsigned     held_count = 0;
  int unsigned     fll_count = 0;
  int unsigned     skipped_count = 0;
  int unsigned     stale_count = 0;
  int unsigned     coast_saturated_count = 0;
  int unsigned     component_change_count = 0;
  int unsigned     inside_bit_count = 0;
  int unsigned     mid_bit_count = 0;
  int unsigned     drains_checked = 0;
  int unsigned     mode_count                 [       4];
  int unsigned     saturated_count = 0;
  int unsigned     starts = 0;
  int unsigned     max_shift = 0;

  function automatic int unsigned chance(int unsigned percent);
    return int'($urandom_range(99) < percent);
  endfunction

  function automatic void error(string message);
    error_count++;
    $display("ERROR: cycle %0d %s: %s", cycle, test_name, message);
    if (error_count >= 10) $fatal(1, "ERROR: %s stopped after %0d errors", test_name, error_count);
  endfunction

  function automatic longint wrap(longint value, int bits);
    longint span;
    longint folded;
    span   = 64'sd1 <<< bits;
    folded = value & (span - 1);
    return (folded >= (span >>> 1)) ? folded - span : folded;
  endfunction

  function automatic int bit_length(longint unsigned value);
    int length;
    length = 0;
    while (length < 64 && (value >> length) != 0) length++;
    return length;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Normalization
  function automatic int norm_shift(longint values[]);
    longint largest;
    int length;
    largest = 0;
    foreach (values[k]) begin
      if (magnitude(values[k]) > largest) largest = magnitude(values[k]);
    end
    length = bit_length(64'(largest));
    return (length > 14) ? length - 14 : 0;
  endfunction

  // CORDIC
  function automatic void cordic(input longint x, input longint y, output longint mag,
                                 output longint atan, output longint atan2);
    longint big_x;
    longint big_y;
    longint z;
    longint next_x;
    longint next_y;
    bit flip;
    flip = x < 0;
    big_x = flip ? -x : x;
    big_y = flip ? -y : y;
    z = 0;
    for (int step = 0; step < 14; step++) begin
      if (big_y >= 0) begin
        next_x = big_x + (big_y >>> step);
        next_y = big_y - (big_x >>> step);
        z = z + CordicAngle[step];
      end else begin
        next_x = big_x - (big_y >>> step);
        next_y = big_y + (big_x >>> step);
        z = z - CordicAngle[step];
      end
      big_x = wrap(next_x, 18);
      big_y = wrap(next_y, 18);
      z = wrap(z, 16);
    end
    mag   = big_x;
    atan  = z;
    atan2 = flip ? wrap(z + 32768, 16) : z;
  endfunction

  // Divider
  function automatic longint divide(longint num, longint den);
    longint quotient;
    if (den == 0) return 0;
    if (magnitude(num) >= den) return (num < 0) ? -32767 : 32767;
    quotient = (magnitude(num) <<< 15) / den;
    return (num < 0) ? -quotient : quotient;
  endfunction

  // Jobs
  function automatic void model_start(int unsigned channel, longint unsigned block,
                                      int unsigned generation);
    start_generation[channel] = generation;
    history[channel].valid = 1'b0;
    last_end[channel] = (block * 64) & 64'hFFFF_FFFF;
    bit_position[channel] = 0;
  endfunction

  // One dump through the model
  function automatic void model_dump(bz_dump_t value, bz_loop_cfg_t settings);
    int unsigned channel;
    bit pilot;
    int unsigned length;
    bit wiped;
    longint raw[];
    longint norm[];
    int shift;
    longint span;
    bit hold;
    expect_t item;
    longint mag_e;
    longint mag_l;
    longint mag_ve;
    longint mag_vl;
    longint mag_p;
    longint atan;
    longint atan2;
    longint unused_angle;
    longint num;
    longint den;
    longint cross_term;
    longint dot_term;
    longint pair[];
    int pair_shift;
    bit pilot_arctan;
    bit fll_valid;
    int base;
    int unsigned mode;

    channel = value.channel;
    pilot   = settings.pilot;
    if (!settings.enable || !(pilot ? value.pilot_end : value.data_end)) begin
      skipped_count++;
      return;
    end
    if (value.generation != start_generation[channel]) begin
      stale_count++;
      return;
    end
    length = pilot ? value.pilot_length : value.data_length;
    wiped = pilot ? value.pilot_wiped : value.data_wiped;
    pilot_arctan = pilot && wiped;

    // Taps in the order VE, E, P, L, VL, I then Q; the data taps leave VE
    // and VL at zero, which never changes the shift.
    raw = new[10];
    foreach (raw[k]) raw[k] = 0;
    base = pilot ? TAP_PILOT_VERY_EARLY : TAP_DATA_EARLY;
    for (int tap = 0; tap < 5; tap++) begin
      if (pilot || (tap >= 1 && tap <= 3)) begin
        raw[tap]   = longint'(value.sums[base+(pilot?tap : tap-1)].i);
        raw[5+tap] = longint'(value.sums[base+(pilot?tap : tap-1)].q);
      end
    end
    shift = norm_shift(raw);
    if (shift > int'(max_shift)) max_shift = shift;
    norm = new[10];
    foreach (raw[k]) norm[k] = raw[k] >>> shift;

    span = longint'((value.end_index - last_end[channel]) & 64'hFFFF_FFFF);
    hold = ((256 * longint'(value.coasted)) > span) || (value.coasted == 8'hFF);
    if (value.coasted == 8'hFF && (256 * longint'(value.coasted)) <= span) begin
      coast_saturated_count++;
    end
    last_end[channel] = value.end_index & 64'hFFFF_FFFF;

    item.disc = '0;
    item.disc.channel = value.channel;
    item.disc.generation = value.generation;
    item.disc.end_index = value.end_index;
    item.disc.length = IntegLengthBits'(length);
    item.disc.wiped = wiped;
    item.disc.hold = hold;
    item.disc.inside_bit = !pilot && wiped && (length < settings.cn0_bit);
    item.disc.bit_start = bit_position[channel] == 0;
    item.disc.coasted = value.coasted != '0;
    item.disc.power = pilot ? value.pilot_power : value.data_power;
    item.dump_cycle = cycle;

    // Data bit position, moved by every loop dump, held or not
    if (!pilot && wiped && (bit_position[channel] + length < settings.cn0_bit)) begin
      bit_position[channel] += length;
    end else begin
      bit_position[channel] = 0;
    end
    if (item.disc.inside_bit) inside_bit_count++;
    if (item.disc.inside_bit && !item.disc.bit_start) mid_bit_count++;
    item.cycle = cycle + Latency + 1;

    if (hold) begin
      history[channel].valid = 1'b0;
      held_count++;
      expected.push_back(item);
      return;
    end

    cordic(norm[1], norm[6], mag_e, unused_angle, unused_angle);
    cordic(norm[3], norm[8], mag_l, unused_angle, unused_angle);
    cordic(norm[0], norm[5], mag_ve, unused_angle, unused_angle);
    cordic(norm[4], norm[9], mag_vl, unused_angle, unused_angle);
    cordic(norm[2], norm[7], mag_p, atan, atan2);

    if (settings.code_disc == CODE_DISC_DOT) begin
      num  = (norm[1] - norm[3]) * norm[2] + (norm[6] - norm[8]) * norm[7];
      den  = norm[2] * norm[2] + norm[7] * norm[7];
      mode = 2;
    end else if (settings.code_disc == CODE_DISC_HRC && pilot) begin
      num  = 2 * (mag_e - mag_l) - (mag_ve - mag_vl);
      den  = 2 * mag_p;
      mode = 1;
    end else begin
      num  = mag_e - mag_l;
      den  = mag_e + mag_l;
      mode = 0;
    end
    mode_count[mode]++;
    item.disc.code_err = LoopErrBits'(divide(num, den));
    if (magnitude(num) >= den && den != 0) saturated_count++;
    item.disc.phase_err = LoopErrBits'(pilot_arctan ? atan2 : atan);
    item.disc.prompt_i = LoopErrBits'(norm[2]);
    item.disc.prompt_q = LoopErrBits'(norm[7]);
    item.disc.shift = LoopNormBits'(shift);

    fll_valid = history[channel].valid && history[channel].length == length
             && history[channel].wiped == wiped
             && history[channel].pilot == pilot
             && history[channel].generation == value.generation;
    item.disc.fll_valid = fll_valid;
    if (history[channel].valid && history[channel].length == length
        && history[channel].wiped == wiped && history[channel].generation == value.generation
        && history[channel].pilot != pilot) begin
      component_change_count++;
    end
    if (fll_valid) begin
      fll_count++;
      cross_term = history[channel].i * norm[7] - history[channel].q * norm[2];
      dot_term = history[channel].i * norm[2] + history[channel].q * norm[7];
      pair = new[2];
      pair[0] = dot_term;
      pair[1] = cross_term;
      pair_shift = norm_shift(pair);
      cordic(dot_term >>> pair_shift, cross_term >>> pair_shift, unused_angle, atan, atan2);
      item.disc.freq_err = LoopErrBits'(pilot_arctan ? atan2 : atan);
    end
    history[channel] = '{
        valid: 1'b1,
        i: int'(norm[2]),
        q: int'(norm[7]),
        length: length,
        wiped: wiped,
        pilot: pilot,
        generation: value.generation
    };
    expected.push_back(item);
  endfunction

  // Output checks
  function automatic string disc_text(bz_loop_disc_t value);
    int code_err;
    int phase_err;
    int freq_err;
    int prompt_i;
    int prompt_q;
    code_err  = int'(value.code_err);
    phase_err = int'(value.phase_err);
    freq_err  = int'(value.freq_err);
    prompt_i  = int'(value.prompt_i);
    prompt_q  = int'(value.prompt_q);
    return $sformatf(
        "ch=%0d gen=%0d end=%0d L=%0d W=%0d hold=%0d code=%0d phase=%0d fll=%0d freq=%0d %s",
        value.channel,
        value.generation,
        value.end_index,
        value.length,
        value.wiped,
        value.hold,
        code_err,
        phase_err,
        value.fll_valid,
        freq_err,
        $sformatf(
            "p=(%0d,%0d) s=%0d inside_bit=%0d bit_start=%0d", prompt_i, prompt_q, value.shift,
            value.inside_bit, value.bit_start
        )
    );
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n && disc_valid) begin
      if (expected.size() == 0) begin
        error($sformatf("unexpected output %s", disc_text(disc)));
      end else begin
        expect_t item;
        bit same;
        item = expected.pop_front();
        if (item.cycle != cycle) begin
          error($sformatf("output at cycle %0d, expected at %0d", cycle, item.cycle));
        end
        if (item.disc.hold) begin
          same = disc.channel == item.disc.channel && disc.generation == item.disc.generation
              && disc.end_index == item.disc.end_index && disc.length == item.disc.length
              && disc.wiped == item.disc.wiped && disc.hold && !disc.fll_valid;
        end else if (!item.disc.fll_valid) begin
          bz_loop_disc_t masked;
          masked = disc;
          masked.freq_err = '0;
          same = masked == item.disc;
        end else begin
          same = disc == item.disc;
        end
        if (!same) begin
          error(
              $sformatf(
              "output mismatch\n  seen     %s\n  expected %s", disc_text(disc), disc_text(item.disc)
              ));
        end
        discs_checked++;
      end
    end
    if (rst_n && drain_out) begin
      if (drain_queue.size() == 0) begin
        error("drain out without a drain in");
      end else begin
        longint unsigned drain_cycle;
        drain_cycle = drain_queue.pop_front();
        if (expected.size() != 0 && expected[0].dump_cycle <= drain_cycle) begin
          error($sformatf(
                "drain of cycle %0d passed before the dump of cycle %0d",
                drain_cycle,
                expected[0].dump_cycle
                ));
        end
        drains_checked++;
      end
    end
  end

  // Stimulus
  function automatic bz_acc_iq_t random_sum(int unsigned scale);
    bz_acc_iq_t value;
    longint range;
    range   = 64'sd1 <<< scale;
    value.i = AccBits'(longint'($urandom()) % range);
    value.q = AccBits'(longint'($urandom()) % range);
    if (chance(50)) value.i = -value.i;
    if (chance(50)) value.q = -value.q;
    return value;
  endfunction

  function automatic void new_settings(int unsigned channel);
    chans[channel].enable = chance(95);
    chans[channel].pilot = chance(60);
    chans[channel].code_disc = bz_code_disc_e'($urandom_range(3));
  endfunction

  function automatic bz_dump_t random_dump(int unsigned channel);
    bz_dump_t value;
    int unsigned scale;
    int unsigned advance;
    value = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    if (chance(10)) begin
      chans[channel].data_length = $urandom_range(1, 31);
      chans[channel].data_wiped  = 1'($urandom());
    end
    if (chance(10)) begin
      chans[channel].pilot_length = $urandom_range(1, 31);
      chans[channel].pilot_wiped  = 1'($urandom());
    end

    // Both components alike, so that only a change of component breaks the
    // FLL history
    if (chance(10)) begin
      chans[channel].data_length = chans[channel].pilot_length;
      chans[channel].data_wiped  = chans[channel].pilot_wiped;
    end
    value.channel = ChanBits'(channel);
    value.generation = GenBits'(chans[channel].generation - (chance(4) ? 1 : 0));
    value.data_end = chance(85);
    value.pilot_end = chance(85);
    value.data_length = IntegLengthBits'(chans[channel].data_length);
    value.pilot_length = IntegLengthBits'(chans[channel].pilot_length);
    value.data_wiped = chans[channel].data_wiped;
    value.pilot_wiped = chans[channel].pilot_wiped;

    advance = chance(70) ? 64 * $urandom_range(1, 40) : $urandom_range(0, 4000);
    if (chance(2)) advance = $urandom_range(255 * 256, 200000);
    chans[channel].end_index += advance;
    value.end_index = chans[channel].end_index;
    if (advance >= 255 * 256 && chance(50)) begin
      value.coasted = 8'hFF;
    end else if (chance(hold_percent)) begin
      value.coasted = 8'((advance / 256) + $urandom_range(0, 2) - 1);
    end else if (chance(10)) begin
      value.coasted = 8'($urandom());
    end else begin
      value.coasted = '0;
    end

    scale = $urandom_range(0, 31);
    for (int tap = 0; tap < NumTaps; tap++) begin
      value.sums[tap] = random_sum(chance(20) ? $urandom_range(0, 31) : scale);
      if (chance(edge_percent)) begin
        value.sums[tap].i = chance(50) ? 32'h8000_0000 : 32'h7FFF_FFFF;
      end
      if (chance(edge_percent)) begin
        value.sums[tap].q = chance(50) ? 32'h8000_0000 : 32'h7FFF_FFFF;
      end
    end
    if (chance(edge_percent)) value.sums = '0;

    // Period powers, which the front passes on for its component only
    value.data_power = bz_period_power_t'({$urandom(), $urandom(), $urandom()});
    value.pilot_power = bz_period_power_t'({$urandom(), $urandom(), $urandom()});
    return value;
  endfunction

  task automatic drive_cycle();
    bit start_job;
    job_valid <= 1'b0;
    dump_valid <= 1'b0;
    drain <= 1'b0;
    for (int slice = 0; slice < int'(Cfg.num_slices); slice++) begin
      job[slice] <= '0;
    end

    // A START only for a channel with no dump in flight
    if (cycle % Cfg.slot_cycles == 0) begin
      bz_slot_job_t slice_job[Cfg.num_slices];
      start_job = 1'b0;
      for (int slice = 0; slice < int'(Cfg.num_slices); slice++) begin
        slice_job[slice] = '0;
        if (chance(30)) begin
          int unsigned channel;
          channel = UsedChans[$urandom_range(NumUsed-1)];
          if (channel / Cfg.chans_per_slice == slice) begin
            slice_job[slice].mode = chance(80) ? SLOT_TRACK : SLOT_COAST;
            slice_job[slice].channel = ChanBits'(channel);
            slice_job[slice].block = {$urandom(), $urandom()};
            slice_job[slice].ctx = {$urandom(), $urandom(), $urandom(), $urandom()};
            if (chance(8) && cycle > chans[channel].last_dump + Latency + 4) begin
              slice_job[slice].start = 1'b1;
              chans[channel].generation = (chans[channel].generation + 1) % 16;
              slice_job[slice].ctx.generation = GenBits'(chans[channel].generation);
              chans[channel].end_index = slice_job[slice].block * 64;
              new_settings(channel);
              model_start(channel, slice_job[slice].block, chans[channel].generation);
              starts++;
            end else if (chance(5)) begin
              slice_job[slice].settings = 1'b1;
              new_settings(channel);
            end else if (chance(3)) begin
              slice_job[slice].stop = 1'b1;
            end
            start_job = 1'b1;
          end
        end
      end
      if (start_job) begin
        job_valid <= 1'b1;
        for (int slice = 0; slice < int'(Cfg.num_slices); slice++) begin
          job[slice] <= slice_job[slice];
        end
      end
    end
  endtask

  // Reset with dumps and drains in flight, which are then never to come out
  task automatic core_reset();
    rst_n = 1'b0;
    job_valid <= 1'b0;
    dump_valid <= 1'b0;
    drain <= 1'b0;
    repeat ($urandom_range(1, 4)) @(negedge clk);
    expected.delete();
    drain_queue.delete();
    for (int unsigned channel = 0; channel < NumChans; channel++) begin
      history[channel].valid = 1'b0;
      last_end[channel] = 0;
      bit_position[channel] = 0;
      start_generation[channel] = 0;
    end
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic run_traffic();
    longint unsigned next_dump;
    next_dump = cycle + 3;
    while (cycle < run_cycles) begin
      @(negedge clk);
      if ($urandom_range(9999) < reset_per_10k) begin
        core_reset();
      end
      drive_cycle();
      if (cycle >= next_dump) begin
        int unsigned channel;
        bz_dump_t value;
        bz_loop_cfg_t settings;
        channel = UsedChans[$urandom_range(NumUsed-1)];
        value = random_dump(channel);
        settings = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
        if (chance(3)) chans[channel].pilot = !chans[channel].pilot;
        settings.enable = chans[channel].enable;
        settings.pilot = chans[channel].pilot;
        settings.code_disc = chans[channel].code_disc;
        dump_valid <= 1'b1;
        dump <= value;
        loop_cfg <= settings;
        model_dump(value, settings);
        chans[channel].last_dump = cycle;
        next_dump = cycle + 8 + (chance(gap_percent) ? $urandom_range(1, 30) : 0);
      end
      if ($urandom_range(999) < drain_per_mille) begin
        drain <= 1'b1;
        drain_queue.push_back(cycle);
      end
    end
    @(negedge clk);
    drive_cycle();
    job_valid <= 1'b0;
    repeat (Latency + 10) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    run_cycles = 40000;
    edge_percent = 1;
    hold_percent = 10;
    gap_percent = 40;
    drain_per_mille = 10;
    reset_per_10k = 0;
    case (test_name)
      "random": ;
      "edges": begin
        edge_percent = 15;
        hold_percent = 40;
      end
      "back_to_back": begin
        gap_percent = 0;
        drain_per_mille = 60;
      end
      "reset_mid": begin
        reset_per_10k   = 5;
        drain_per_mille = 40;
      end
      default:  $fatal(1, "ERROR: unknown test %s", test_name);
    endcase

    for (int unsigned channel = 0; channel < NumChans; channel++) begin
      chans[channel] = '{
          generation: 0,
          end_index: 0,
          last_dump: 0,
          data_length: 1,
          pilot_length: 1,
          data_wiped: 1'b0,
          pilot_wiped: 1'b1,
          enable: 1'b1,
          pilot: 1'b1,
          code_disc: CODE_DISC_EML
      };
      history[channel] = '{
          valid: 1'b0,
          i: 0,
          q: 0,
          length: 0,
          wiped: 1'b0,
          pilot: 1'b0,
          generation: 0
      };
      last_end[channel] = 0;
      bit_position[channel] = 0;
      start_generation[channel] = 0;
    end
    for (int slice = 0; slice < int'(Cfg.num_slices); slice++) job[slice] = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    run_traffic();

    if (expected.size() != 0) error($sformatf("%0d outputs never came", expected.size()));
    if (drain_queue.size() != 0) error($sformatf("%0d drains never passed", drain_queue.size()));
    if (discs_checked < 1000 || held_count < 20 || fll_count < 100 || starts < 5 || stale_count < 10
        || coast_saturated_count < 5 || component_change_count < 5
        || inside_bit_count < 20 || mid_bit_count < 5
        || mode_count[0] == 0 || mode_count[1] == 0 || mode_count[2] == 0
        || drains_checked < 10 || max_shift < 17 || resets < reset_per_10k) begin
      error("coverage too low");
    end
    if (error_count != 0) $fatal(1, "ERROR: %s failed with %0d errors", test_name, error_count);
    $display("outputs=%0d held=%0d fll=%0d skipped=%0d stale=%0d starts=%0d drains=%0d resets=%0d",
             discs_checked, held_count, fll_count, skipped_count, stale_count, starts,
             drains_checked, resets);
    $display("eml=%0d hrc=%0d dot=%0d saturated=%0d max_shift=%0d coast_saturated=%0d",
             mode_count[0], mode_count[1], mode_count[2], saturated_count, max_shift,
             coast_saturated_count);
    $display("component_changes=%0d inside_bit=%0d mid_bit=%0d", component_change_count,
             inside_bit_count, mid_bit_count);
    $display("TEST PASSED loop_front %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule

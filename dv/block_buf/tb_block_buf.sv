// Testbench of bz_block_buf against a slot scoreboard

module tb_block_buf;
  import bz_pkg::*;

  localparam int unsigned SamplesPerBlock = 64;
  localparam int unsigned WordsPerBlock = SamplesPerBlock / 2;
  localparam int unsigned MaxSlots = 2 ** SlotBits;
  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  // Descriptors, lost events and status may trail their cause by this many cycles
  localparam longint unsigned MaxLatency = 2;

  typedef enum int {
    ModeRandom,
    ModeRace
  } mode_e;

  typedef enum int {
    ItemBeat,
    ItemDesc
  } item_kind_e;

  typedef struct {
    item_kind_e   kind;
    bz_beat_t     beat;
    bz_blk_desc_t desc;
  } item_t;

  typedef struct {
    bit              valid;
    bit              described;
    longint unsigned block;
    bit              held;
    bit              lost;
    int unsigned     slot;
  } current_t;

  typedef struct {
    bz_blk_desc_t    desc;
    longint unsigned cycle;
  } desc_expect_t;

  typedef struct {
    int unsigned     slot;
    longint unsigned block;
    int unsigned     next_word;
    longint unsigned release_after;
  } ready_t;

  // Test selection
  string               test_name;
  string               base_name;
  int unsigned         seed;
  bit                  use_small;
  int unsigned         ring_blocks;
  mode_e               mode;

  // DUT connections
  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                beat_valid;
  bz_beat_t            beat;
  logic                desc_valid;
  bz_blk_desc_t        desc;
  logic                rd_en;
  bz_slot_t            rd_slot;
  logic          [4:0] rd_word;
  logic                release_en;
  bz_slot_t            release_slot;

  logic                desc_valid_out;
  bz_blk_desc_t        desc_out;
  bz_iq_pair_t         rd_data;
  bz_bb_status_t       status;
  logic                lost_event;

  logic                default_desc_valid;
  bz_blk_desc_t        default_desc;
  bz_iq_pair_t         default_rd_data;
  bz_bb_status_t       default_status;
  logic                default_lost_event;
  logic                small_desc_valid;
  bz_blk_desc_t        small_desc;
  bz_iq_pair_t         small_rd_data;
  bz_bb_status_t       small_status;
  logic                small_lost_event;

  // Both configurations are built, and the one not under test is held in
  // reset with its valids low to keep its input assertions quiet.
  bz_block_buf #(
      .Cfg(BZ_CFG_DEFAULT)
  ) u_dut_default (
      .clk_i         (clk),
      .rst_ni        (rst_n && !use_small),
      .beat_valid_i  (beat_valid && !use_small),
      .beat_i        (beat),
      .desc_valid_i  (desc_valid && !use_small),
      .desc_i        (desc),
      .desc_valid_o  (default_desc_valid),
      .desc_o        (default_desc),
      .rd_en_i       (rd_en && !use_small),
      .rd_slot_i     (rd_slot),
      .rd_word_i     (rd_word),
      .rd_data_o     (default_rd_data),
      .release_i     (release_en && !use_small),
      .release_slot_i(release_slot),
      .status_o      (default_status),
      .lost_event_o  (default_lost_event)
  );

  bz_block_buf #(
      .Cfg(BZ_CFG_SMALL)
  ) u_dut_small (
      .clk_i         (clk),
      .rst_ni        (rst_n && use_small),
      .beat_valid_i  (beat_valid && use_small),
      .beat_i        (beat),
      .desc_valid_i  (desc_valid && use_small),
      .desc_i        (desc),
      .desc_valid_o  (small_desc_valid),
      .desc_o        (small_desc),
      .rd_en_i       (rd_en && use_small),
      .rd_slot_i     (rd_slot),
      .rd_word_i     (rd_word),
      .rd_data_o     (small_rd_data),
      .release_i     (release_en && use_small),
      .release_slot_i(release_slot),
      .status_o      (small_status),
      .lost_event_o  (small_lost_event)
  );

  assign desc_valid_out = use_small ? small_desc_valid : default_desc_valid;
  assign desc_out       = use_small ? small_desc : default_desc;
  assign rd_data        = use_small ? small_rd_data : default_rd_data;
  assign status         = use_small ? small_status : default_status;
  assign lost_event     = use_small ? small_lost_event : default_lost_event;

  // Clock and watchdog
  always #(ClockPeriod / 2) clk = ~clk;

  longint unsigned cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "ERROR: watchdog expired after %0d cycles in %s", cycle, test_name);
    end
  end

  // Slot model
  int unsigned     head;
  int unsigned     occupancy;
  longint unsigned lost_count;
  current_t        current;
  bz_iq_t          slot_data              [MaxSlots] [SamplesPerBlock];
  bz_bb_status_t   status_history         [       $];
  desc_expect_t    desc_queue             [       $];
  longint unsigned lost_queue             [       $];
  ready_t          ready                  [       $];
  bit              read_pending;
  bz_iq_pair_t     read_expected;
  int unsigned     read_slot;
  int unsigned     read_word;
  bit              in_reset;

  // Sample stream
  item_t           stream                 [       $];
  longint unsigned next_index;
  bit              block_erased;
  bit              block_time_lost;
  longint unsigned blocks_to_send;
  longint unsigned blocks_sent;
  bit              stream_done;

  // Traffic settings, changed by phase
  int unsigned     beat_percent;
  int unsigned     desc_percent;
  int unsigned     merge_percent;
  bit              merge_any_beat;
  int unsigned     read_percent;
  int unsigned     gap_per_mille;
  int unsigned     reset_block_percent;
  int unsigned     release_delay_max;
  bit              scheduler_stalled;
  bit              release_at_starts_only;
  longint unsigned phase_end;

  // Coverage
  int unsigned     error_count = 0;
  int unsigned     reads_checked = 0;
  int unsigned     descs_checked = 0;
  int unsigned     held_blocks = 0;
  int unsigned     lost_blocks = 0;
  int unsigned     erased_frees = 0;
  int unsigned     erased_runs = 0;
  int unsigned     offset_starts = 0;
  int unsigned     inner_gaps = 0;
  int unsigned     release_start_full = 0;
  int unsigned     erased_start_full = 0;
  int unsigned     resets_with_state = 0;

  function automatic int unsigned chance(int unsigned percent);
    return int'($urandom_range(99) < percent);
  endfunction

  function automatic bz_blk_desc_t junk_desc();
    bz_blk_desc_t value;
    value.block = {$urandom(), $urandom()};
    {value.count, value.slot_valid, value.slot, value.erased, value.lost} = 17'($urandom());
    {value.epoch, value.epoch_offset, value.sync, value.time_lost} = 20'($urandom());
    return value;
  endfunction

  function automatic bz_beat_t junk_beat();
    bz_beat_t value;
    value.index = {$urandom(), $urandom()};
    value.iq = 8'($urandom());
    value.after_break = 1'($urandom());
    return value;
  endfunction

  function automatic void error(string message);
    error_count++;
    $display("ERROR: cycle %0d %s: %s", cycle, test_name, message);
    if (error_count >= 10) $fatal(1, "ERROR: %s stopped after %0d errors", test_name, error_count);
  endfunction

  function automatic string desc_text(bz_blk_desc_t value);
    return $sformatf(
        "block=%0d count=%0d slot_valid=%0d slot=%0d erased=%0d lost=%0d epoch=%0d offset=%0d sync=%0d time_lost=%0d",
        value.block,
        value.count,
        value.slot_valid,
        value.slot,
        value.erased,
        value.lost,
        value.epoch,
        value.epoch_offset,
        value.sync,
        value.time_lost
    );
  endfunction

  // Stream generation
  function automatic bz_blk_desc_t stream_desc(longint unsigned block, int unsigned count,
                                               bit erased, bit time_lost);
    bz_blk_desc_t value;
    value = '0;
    value.block = block;
    value.count = RunCountBits'(count);
    value.erased = erased;
    value.epoch = 1'($urandom());
    value.epoch_offset = value.epoch ? RunOffsetBits'($urandom_range(count * SamplesPerBlock - 1)) :
        '0;
    value.sync = value.epoch & 1'($urandom());
    value.time_lost = time_lost;
    return value;
  endfunction

  function automatic void push_desc(bz_blk_desc_t value);
    item_t item;
    item.kind = ItemDesc;
    item.beat = '0;
    item.desc = value;
    stream.push_back(item);
  endfunction

  function automatic void push_gap();
    longint unsigned length;
    longint unsigned first;
    longint unsigned after;
    int unsigned     pick;

    pick = $urandom_range(99);
    if (pick < 40) length = $urandom_range(1, 20);
    else if (pick < 70) length = $urandom_range(40, 200);
    else if (pick < 98) length = $urandom_range(1, 20) * SamplesPerBlock;
    else length = 65535;

    first = next_index / SamplesPerBlock;
    after = (next_index + length) / SamplesPerBlock;
    if (after > first) begin
      push_desc(
          stream_desc(
          first, int'(after - first), 1'b1, length == 65535 || block_time_lost || chance(20) != 0));
      block_erased = ((next_index + length) % SamplesPerBlock) != 0;
      block_time_lost = length == 65535;
    end else begin
      if (next_index % SamplesPerBlock != 0) inner_gaps++;
      block_erased = 1'b1;
      block_time_lost = block_time_lost || chance(20) != 0;
    end
    next_index += length;
  endfunction

  function automatic void extend_stream();
    item_t item;

    if (stream_done) return;
    if (next_index % SamplesPerBlock == 0 && blocks_sent >= blocks_to_send) begin
      stream_done = 1'b1;
      return;
    end

    if ($urandom_range(999) < gap_per_mille) begin
      push_gap();
      return;
    end

    if (next_index % SamplesPerBlock == 0 && chance(reset_block_percent)) begin
      block_erased = 1'b1;
      block_time_lost = 1'b1;
    end

    item.kind = ItemBeat;
    item.beat.index = next_index;
    item.beat.iq = 8'($urandom());
    item.beat.after_break = 1'($urandom());
    item.desc = '0;
    stream.push_back(item);
    next_index++;

    if (next_index % SamplesPerBlock == 0) begin
      push_desc(stream_desc(next_index / SamplesPerBlock - 1, 1, block_erased, block_time_lost));
      blocks_sent++;
      block_erased = 1'b0;
      block_time_lost = 1'b0;
    end
  endfunction

  // Model of one input cycle
  function automatic void model_release();
    if (occupancy == 0) begin
      error("bench released with no held slot");
      return;
    end
    head = (head + 1) % ring_blocks;
    occupancy--;
  endfunction

  function automatic void model_desc(bz_blk_desc_t value);
    desc_expect_t expect_entry;
    bit           covered;

    covered = current.valid && !current.described && value.block <= current.block &&
        current.block < value.block + longint'(value.count);
    expect_entry.desc = value;
    expect_entry.desc.slot_valid = covered && current.held && !value.erased;
    expect_entry.desc.slot = expect_entry.desc.slot_valid ? bz_slot_t'(current.slot) : '0;
    expect_entry.desc.lost = covered && current.lost;
    expect_entry.cycle = cycle;
    desc_queue.push_back(expect_entry);

    if (covered) begin
      current.described = 1'b1;
      if (value.erased && current.held) begin
        if ((head + occupancy - 1) % ring_blocks != current.slot) begin
          error("bench slot model lost track of the newest slot");
        end
        occupancy--;
        current.held = 1'b0;
        erased_frees++;
      end
    end
    if (value.erased && value.count > 1) erased_runs++;
  endfunction

  function automatic void model_beat(bz_beat_t value);
    longint unsigned block;
    int unsigned     offset;

    block  = value.index / SamplesPerBlock;
    offset = int'(value.index % SamplesPerBlock);
    if (offset == 0) begin
      current = '{
          valid: 1'b1,
          described: 1'b0,
          block: block,
          held: 1'b0,
          lost: 1'b0,
          slot: 0
      };
      if (occupancy == ring_blocks) begin
        current.lost = 1'b1;
        if (lost_count < 64'hFFFF_FFFF) lost_count++;
        lost_queue.push_back(cycle);
        lost_blocks++;
      end else begin
        current.held = 1'b1;
        current.slot = (head + occupancy) % ring_blocks;
        occupancy++;
        held_blocks++;
      end
    end else if (!(current.valid && !current.described && current.block == block)) begin
      current = '{
          valid: 1'b1,
          described: 1'b0,
          block: block,
          held: 1'b0,
          lost: 1'b0,
          slot: 0
      };
      offset_starts++;
    end
    if (current.held) slot_data[current.slot][offset] = value.iq;
  endfunction

  function automatic void model_clear();
    head = 0;
    occupancy = 0;
    lost_count = 0;
    current = '{valid: 1'b0, described: 1'b0, block: 0, held: 1'b0, lost: 1'b0, slot: 0};
    desc_queue.delete();
    lost_queue.delete();
    ready.delete();
    stream.delete();
    read_pending = 1'b0;
    next_index = 0;
    blocks_sent = 0;
    block_erased = 1'b0;
    block_time_lost = 1'b0;
  endfunction

  // Output checks, done at the falling edge for the inputs of earlier cycles
  task automatic check_outputs();
    bz_bb_status_t model_status;
    bz_blk_desc_t  expected;
    bz_blk_desc_t  seen;
    bit            status_match;

    if (in_reset) begin
      if (status !== '0 || desc_valid_out !== 1'b0 || lost_event !== 1'b0) begin
        error($sformatf(
              "in reset: expected status 0 and no pulses, seen occupancy=%0d lost_blocks=%0d desc_valid=%b lost_event=%b",
              status.occupancy,
              status.lost_blocks,
              desc_valid_out,
              lost_event
              ));
      end
      return;
    end

    // Read data
    if (read_pending) begin
      if (rd_data !== read_expected) begin
        error($sformatf(
              "read slot %0d word %0d: expected odd=%h even=%h, seen odd=%h even=%h",
              read_slot,
              read_word,
              read_expected.odd,
              read_expected.even,
              rd_data.odd,
              rd_data.even
              ));
      end
      reads_checked++;
      read_pending = 1'b0;
    end

    // Descriptors
    if (desc_valid_out === 1'b1) begin
      if (desc_queue.size() == 0) begin
        error($sformatf("descriptor with none expected, seen %s", desc_text(desc_out)));
      end else begin
        expected = desc_queue[0].desc;
        seen = desc_out;
        if (!seen.slot_valid) seen.slot = '0;
        if (seen !== expected || cycle - desc_queue[0].cycle > MaxLatency) begin
          error($sformatf(
                "descriptor in at cycle %0d: expected %s, seen %s",
                desc_queue[0].cycle,
                desc_text(
                    expected
                ),
                desc_text(
                    desc_out
                )
                ));
        end
        desc_queue.pop_front();
        descs_checked++;
        if (expected.slot_valid) begin
          ready.push_back('{slot: expected.slot, block: expected.block, next_word: 0,
                          release_after: cycle + $urandom_range(release_delay_max)});
        end
      end
    end else if (desc_valid_out !== 1'b0) begin
      error($sformatf("desc_valid_o is %b", desc_valid_out));
    end
    if (desc_queue.size() != 0 && cycle - desc_queue[0].cycle >= MaxLatency) begin
      error($sformatf(
            "descriptor in at cycle %0d never came out: expected %s",
            desc_queue[0].cycle,
            desc_text(
                desc_queue[0].desc
            )
            ));
      desc_queue.pop_front();
    end

    // Lost events
    if (lost_event === 1'b1) begin
      if (lost_queue.size() == 0) begin
        error("lost_event_o with no lost block");
      end else begin
        if (cycle - lost_queue[0] > MaxLatency) begin
          error($sformatf(
                "lost_event_o for block start at cycle %0d came %0d cycles late",
                lost_queue[0],
                cycle - lost_queue[0]
                ));
        end
        lost_queue.pop_front();
      end
    end else if (lost_event !== 1'b0) begin
      error($sformatf("lost_event_o is %b", lost_event));
    end
    if (lost_queue.size() != 0 && cycle - lost_queue[0] >= MaxLatency) begin
      error(
          $sformatf(
          "block start at cycle %0d found the ring full but lost_event_o stayed low", lost_queue[0]
          ));
      lost_queue.pop_front();
    end

    // Status, which may trail the model by one or two cycles
    status_match = 1'b0;
    foreach (status_history[i]) begin
      if (i + 1 <= MaxLatency && status === status_history[status_history.size()-1-i]) begin
        status_match = 1'b1;
      end
    end
    if (status_history.size() != 0 && !status_match) begin
      model_status = status_history[$];
      error($sformatf(
            "status: expected occupancy=%0d lost_blocks=%0d, seen occupancy=%0d lost_blocks=%0d",
            model_status.occupancy,
            model_status.lost_blocks,
            status.occupancy,
            status.lost_blocks
            ));
    end
  endtask

  function automatic void record_status();
    bz_bb_status_t model_status;
    model_status.occupancy   = (SlotBits + 1)'(occupancy);
    model_status.lost_blocks = CounterBits'(lost_count);
    status_history.push_back(model_status);
    while (status_history.size() > MaxLatency) void'(status_history.pop_front());
  endfunction

  // Drive one cycle. Idle fields carry junk on purpose.
  task automatic drive_cycle(bit allow_traffic);
    bit          starting;
    bit          releasable;
    int unsigned held_before;
    int unsigned pick;
    int unsigned candidates  [$];

    beat_valid = 1'b0;
    beat = junk_beat();
    desc_valid = 1'b0;
    desc = junk_desc();
    rd_en = 1'b0;
    rd_slot = bz_slot_t'($urandom());
    rd_word = 5'($urandom());
    release_en = 1'b0;
    release_slot = bz_slot_t'($urandom());

    while (stream.size() < 4 && !stream_done) extend_stream();

    // Stream side. A descriptor shares its cycle only with the first beat of
    // a block at offset 0, unless the merge_any test lifts that limit.
    if (allow_traffic && stream.size() != 0 && stream[0].kind == ItemDesc && chance(
            desc_percent
        ) != 0) begin
      desc_valid = 1'b1;
      desc = stream[0].desc;
      void'(stream.pop_front());
      while (stream.size() < 4 && !stream_done) extend_stream();
      if (stream.size() != 0 && stream[0].kind == ItemBeat &&
          (merge_any_beat || stream[0].beat.index % SamplesPerBlock == 0) &&
          chance(
              merge_percent
          ) != 0) begin
        beat_valid = 1'b1;
      end
    end else if (allow_traffic && stream.size() != 0 && stream[0].kind == ItemBeat && chance(
            beat_percent
        ) != 0) begin
      beat_valid = 1'b1;
    end
    if (beat_valid) begin
      beat = stream[0].beat;
      void'(stream.pop_front());
    end
    starting = beat_valid && beat.index % SamplesPerBlock == 0;

    // Scheduler side
    releasable = ready.size() != 0 && ready[0].next_word == WordsPerBlock &&
        cycle >= ready[0].release_after;
    if (releasable && !scheduler_stalled) begin
      if (release_at_starts_only) release_en = starting && chance(70) != 0;
      else release_en = 1'b1;
    end
    if (release_en) begin
      if (ready[0].slot != head) error("bench scheduler disagrees with the slot model");
      release_slot = bz_slot_t'(ready[0].slot);
      void'(ready.pop_front());
    end

    foreach (ready[i]) if (ready[i].next_word < WordsPerBlock) candidates.push_back(i);
    if (!scheduler_stalled && candidates.size() != 0 && chance(read_percent) != 0) begin
      pick = candidates[$urandom_range(candidates.size()-1)];
      rd_en = 1'b1;
      rd_slot = bz_slot_t'(ready[pick].slot);
      rd_word = 5'(ready[pick].next_word);
      read_slot = ready[pick].slot;
      read_word = ready[pick].next_word;
      read_expected.even = slot_data[read_slot][2*read_word];
      read_expected.odd = slot_data[read_slot][2*read_word+1];
      read_pending = 1'b1;
      ready[pick].next_word++;
    end

    // Model, frees before the start of a block
    held_before = occupancy;
    if (release_en) model_release();
    if (desc_valid) model_desc(desc);
    if (starting && held_before == ring_blocks) begin
      if (release_en) release_start_full++;
      if (occupancy < held_before - int'(release_en)) erased_start_full++;
    end
    if (beat_valid) model_beat(beat);
    record_status();
  endtask

  // Traffic phases
  function automatic void new_phase();
    int unsigned pick;

    pick = $urandom_range(99);
    beat_percent = pick < 40 ? 100 : pick < 75 ? 50 : 15;
    desc_percent = $urandom_range(30, 100);
    merge_percent = mode == ModeRace ? 80 : 30;
    read_percent = $urandom_range(20, 100);
    gap_per_mille = chance(50) != 0 ? 0 : $urandom_range(1, 8);
    reset_block_percent = mode == ModeRace ? 25 : 5;
    release_delay_max = chance(50) != 0 ? 4 : 300;
    scheduler_stalled = mode == ModeRandom && chance(20) != 0;
    if (mode == ModeRace) read_percent = 90;
    release_at_starts_only = mode == ModeRace;
    phase_end = cycle + $urandom_range(500, 4000);
  endfunction

  task automatic run_cycles(longint unsigned count);
    repeat (count) begin
      @(negedge clk);
      check_outputs();
      if (cycle >= phase_end) new_phase();
      drive_cycle(1'b1);
    end
  endtask

  task automatic run_stream();
    while (!stream_done || stream.size() != 0) run_cycles(1);
  endtask

  task automatic drain();
    longint unsigned limit;
    limit = cycle + 200_000;
    scheduler_stalled = 1'b0;
    while (!(stream_done && stream.size() == 0 && ready.size() == 0 && desc_queue.size() == 0 &&
             lost_queue.size() == 0) || occupancy != 0) begin
      @(negedge clk);
      check_outputs();
      scheduler_stalled = 1'b0;
      release_at_starts_only = 1'b0;
      release_delay_max = 4;
      read_percent = 80;
      beat_percent = 100;
      desc_percent = 100;
      gap_per_mille = 0;
      drive_cycle(1'b1);
      if (cycle > limit) begin
        error($sformatf(
              "drain did not finish, occupancy %0d, %0d blocks ready", occupancy, ready.size()));
        break;
      end
    end
    repeat (4) begin
      @(negedge clk);
      check_outputs();
      drive_cycle(1'b0);
    end
  endtask

  // Core reset, asserted between clock edges and released so that the first
  // cycle out of reset carries a beat
  task automatic core_reset(int unsigned hold_cycles);
    in_reset = 1'b1;
    rst_n = 1'b0;
    model_clear();
    stream_done = 1'b0;
    repeat (hold_cycles) begin
      @(negedge clk);
      check_outputs();
      beat_valid = 1'b0;
      beat = junk_beat();
      desc_valid = 1'b0;
      desc = junk_desc();
      rd_en = 1'b0;
      rd_slot = bz_slot_t'($urandom());
      rd_word = 5'($urandom());
      release_en = 1'b0;
      release_slot = bz_slot_t'($urandom());
      record_status();
    end
    in_reset = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic first_beat_after_reset();
    beat_percent  = 100;
    gap_per_mille = 0;
    extend_stream();
    if (stream.size() == 0 || stream[0].kind != ItemBeat || stream[0].beat.index != 0) begin
      error("bench stream after reset does not start at index 0");
    end
    drive_cycle(1'b1);
    if (!beat_valid) error("no beat in the first cycle after reset");
  endtask

  // Tests
  task automatic test_random();
    run_stream();
    drain();
    if (lost_blocks == 0 || erased_frees == 0 || erased_runs == 0 || offset_starts == 0 ||
        inner_gaps == 0 || reads_checked < 1000) begin
      error($sformatf(
            "coverage: lost=%0d erased_frees=%0d runs=%0d offset_starts=%0d inner_gaps=%0d reads=%0d",
            lost_blocks,
            erased_frees,
            erased_runs,
            offset_starts,
            inner_gaps,
            reads_checked
            ));
    end
  endtask

  task automatic test_race();
    run_stream();
    drain();
    if (release_start_full < 20 || erased_start_full == 0 || lost_blocks == 0) begin
      error($sformatf(
            "coverage: release_at_full_start=%0d erased_free_at_full_start=%0d lost=%0d",
            release_start_full,
            erased_start_full,
            lost_blocks
            ));
    end
  endtask

  task automatic test_reset_mid(int unsigned episodes);
    for (int unsigned episode = 0; episode < episodes; episode++) begin
      run_cycles($urandom_range(2000, 8000));

      // Fill the ring and lose a few blocks on every other episode
      if (episode % 2 == 0) begin
        scheduler_stalled = 1'b1;
        beat_percent = 100;
        gap_per_mille = 0;
        phase_end = cycle + 100_000;
        run_cycles((ring_blocks + 3) * SamplesPerBlock + $urandom_range(SamplesPerBlock));
      end
      @(negedge clk);
      check_outputs();
      if (occupancy != 0 && lost_count != 0) resets_with_state++;
      core_reset($urandom_range(1, 5));
      first_beat_after_reset();
      new_phase();
    end
    blocks_to_send = blocks_sent + 20;
    run_stream();
    drain();
    if (resets_with_state < episodes / 2) begin
      error(
          $sformatf(
          "coverage: only %0d of %0d resets found held and lost blocks", resets_with_state, episodes
          ));
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    use_small = test_name.len() > 6 &&
        test_name.substr(test_name.len() - 6, test_name.len() - 1) == "_small";
    base_name = use_small ? test_name.substr(0, test_name.len() - 7) : test_name;
    ring_blocks = use_small ? BZ_CFG_SMALL.ring_blocks : BZ_CFG_DEFAULT.ring_blocks;
    mode = base_name == "full_release_race" ? ModeRace : ModeRandom;
    merge_any_beat = base_name == "merge_any";

    case (base_name)
      "random", "merge_any": blocks_to_send = use_small ? 1500 : 3000;
      "full_release_race": blocks_to_send = use_small ? 1000 : 2000;
      default: blocks_to_send = 64'hFFFF_FFFF;
    endcase
    new_phase();

    // Random start, then reset
    beat_valid = 1'($urandom());
    beat = junk_beat();
    desc_valid = 1'($urandom());
    desc = junk_desc();
    rd_en = 1'($urandom());
    rd_slot = bz_slot_t'($urandom());
    rd_word = 5'($urandom());
    release_en = 1'($urandom());
    release_slot = bz_slot_t'($urandom());
    #1;
    core_reset($urandom_range(2, 6));
    first_beat_after_reset();

    case (base_name)
      "random", "merge_any": test_random();
      "full_release_race": test_race();
      "reset_mid": test_reset_mid(8);
      default: $fatal(1, "ERROR: unknown test %s", test_name);
    endcase

    if (error_count != 0) $fatal(1, "ERROR: %s failed with %0d errors", test_name, error_count);
    $display("blocks held=%0d lost=%0d erased_frees=%0d runs=%0d offset_starts=%0d inner_gaps=%0d",
             held_blocks, lost_blocks, erased_frees, erased_runs, offset_starts, inner_gaps);
    $display(
        "reads=%0d descs=%0d release_at_full_start=%0d erased_free_at_full_start=%0d resets=%0d",
        reads_checked, descs_checked, release_start_full, erased_start_full, resets_with_state);
    $display("TEST PASSED block_buf %s seed=%0d", test_name, seed);
    $finish;
  end

endmodule

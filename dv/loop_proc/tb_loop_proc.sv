// Unit testbench of bz_loop_proc against the bit-exact loop model

module tb_loop_proc;
  import bz_pkg::*;

  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned Slots = Cfg.chans_per_slice;
  localparam int unsigned NumChans = Slices * Slots;
  localparam int unsigned SlotCycles = 32;
  localparam int unsigned RoundCycles = Slots * SlotCycles;
  localparam int unsigned SamplesPerBlock = 64;
  localparam int unsigned ClockPeriod = 10;
  localparam longint unsigned WatchdogCycles = 3_000_000;

  // Limits from the specification
  localparam int unsigned UpdateLimit = 256;
  localparam int unsigned WaitLimit = 40;

  // A channel's status is compared once this many cycles have passed since
  // its last dump or command, on the reading that it settles with the update.
  localparam int unsigned SettleCycles = UpdateLimit + 8;

  // Cycles from a command request to its job at the earliest
  localparam int unsigned PendingLead = 48;

  // Register map
  localparam logic [31:0] GlobalBase = 32'h0000_0400;
  localparam logic [31:0] ChanBase = 32'h0000_8000;
  localparam int unsigned ChanStride = 32'h40;
  localparam int unsigned NumSettings = 12;
  localparam int unsigned WordStatus = 12;
  localparam int unsigned WordRate = 13;
  localparam int unsigned WordCodeRateLow = 14;
  localparam int unsigned WordCodeRateHigh = 15;

  // Model interface, as in the model header
  localparam int DumpChannel = 0;
  localparam int DumpGeneration = 1;
  localparam int DumpDataEnd = 2;
  localparam int DumpPilotEnd = 3;
  localparam int DumpDataLength = 4;
  localparam int DumpPilotLength = 5;
  localparam int DumpDataWiped = 6;
  localparam int DumpPilotWiped = 7;
  localparam int DumpCoasted = 8;
  localparam int DumpEndIndex = 9;
  localparam int DumpDataNi = 10;
  localparam int DumpPilotNi = 13;
  localparam int ResultUpdate = 1;
  localparam int ResultHeld = 2;
  localparam int UpdGeneration = 1;
  localparam int UpdApplyIndex = 2;
  localparam int UpdRate = 3;
  localparam int UpdCodeRate = 4;
  localparam int StPhaseLock = 0;
  localparam int StFreqLock = 1;
  localparam int StCodeLock = 2;
  localparam int StCn0 = 3;
  localparam int StEndIndex = 4;
  localparam int StStarted = 5;
  localparam int StEndValid = 6;
  localparam int StRateValid = 7;
  localparam int StCn0Valid = 8;

  // Period powers in the dump record (tracking core specification,
  // Integration and dump)
  localparam int unsigned NarrowBits = 23;
  localparam int unsigned WideBits = 40;
  localparam longint ShareMax = 2 ** 17 - 1;

  import "DPI-C" function chandle bz_lm_new(input int num_chans);
  import "DPI-C" function void bz_lm_reset(input chandle handle);
  import "DPI-C" function int bz_lm_write(
    input chandle handle,
    input int unsigned address,
    input int unsigned data,
    input int strobe,
    input int pending
  );
  import "DPI-C" function int bz_lm_read(
    input chandle handle,
    input int unsigned address,
    output int unsigned data
  );
  import "DPI-C" function void bz_lm_job(
    input chandle handle,
    input int channel,
    input int start,
    input int stop,
    input int settings,
    input int generation,
    input int unsigned rate,
    input longint unsigned code_rate,
    input longint unsigned block
  );
  import "DPI-C" function void bz_lm_dump_field(
    input chandle handle,
    input int field,
    input longint unsigned value
  );
  import "DPI-C" function void bz_lm_dump_sum(
    input chandle handle,
    input int tap,
    input int iq,
    input int unsigned value
  );
  import "DPI-C" function void bz_lm_rates(
    input chandle handle,
    input int channel,
    input int unsigned rate,
    input longint unsigned code_rate
  );
  import "DPI-C" function int bz_lm_dump(input chandle handle);
  import "DPI-C" function longint unsigned bz_lm_update(
    input chandle handle,
    input int field
  );
  import "DPI-C" function longint unsigned bz_lm_disc(
    input chandle handle,
    input int field
  );
  import "DPI-C" function int bz_lm_lock_lost(input chandle handle);
  import "DPI-C" function longint unsigned bz_lm_status(
    input chandle handle,
    input int channel,
    input int field
  );

  typedef enum int {
    CMD_IDLE,
    CMD_DO_START,
    CMD_DO_STOP,
    CMD_DO_SETTINGS,
    CMD_DO_RATES
  } command_e;

  typedef struct {
    bz_rate_update_t update;
    longint unsigned dump_cycle;
    longint unsigned order;
    int              code_error;
    int              phase_error;
    int              freq_error;
    bit              freq_valid;
  } expected_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned last_order;
  } drain_t;

  // A dump planned to be overtaken by its channel's START keeps the
  // generation it was planned with
  typedef struct {
    longint unsigned    cycle;
    int                 channel;
    longint unsigned    block;
    bit                 drain;
    bit                 overtaken;
    logic [GenBits-1:0] generation;
  } planned_t;

  typedef struct {
    bit          write;
    logic [31:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
    int          channel;
    bit          check;
  } access_t;

  // Per-channel signal seen by the taps
  typedef struct {
    bit  random_taps;
    bit  present;
    real amplitude;
    real pilot_share;
    real noise;
    real code_error;
    real phase;
    real frequency;
  } signal_t;

  string test_name;
  int unsigned seed;
  chandle model;

  // DUT connections
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_valid = 1'b0;
  bz_slot_job_t job[Slices];
  logic dump_valid = 1'b0;
  bz_dump_t dump = '0;
  logic drain_in = 1'b0;
  logic update_valid;
  bz_rate_update_t update;
  logic drain_out;
  bz_apb_req_t apb_req = '0;
  bz_apb_rsp_t apb_rsp;
  logic chan_pending[NumChans];
  bz_loop_status_t status[NumChans];
  logic lock_lost;

  bz_loop_proc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .job_valid_i   (job_valid),
      .job_i         (job),
      .dump_valid_i  (dump_valid),
      .dump_i        (dump),
      .drain_i       (drain_in),
      .update_valid_o(update_valid),
      .update_o      (update),
      .drain_o       (drain_out),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .chan_pending_i(chan_pending),
      .status_o      (status),
      .lock_lost_o   (lock_lost)
  );

  always #(ClockPeriod / 2) clk = ~clk;

  // Everything below runs at the falling edge: first the outputs of the
  // cycle now ending are checked, then the inputs of the next are driven.
  // Cycle n is the one whose inputs are driven at falling edge n.
  longint unsigned cycle = 0;
  int unsigned error_count = 0;
  int unsigned coverage[string];

  function automatic void error(string message);
    error_count++;
    $display("ERROR: cycle %0d %s: %s", cycle, test_name, message);
    if (error_count >= 30) $fatal(1, "ERROR: %s stopped after %0d errors", test_name, error_count);
  endfunction

  function automatic void count(string name);
    if (coverage.exists(name)) coverage[name]++;
    else coverage[name] = 1;
  endfunction

  //--------------------------------------------------------------------------
  // Knobs set by the tests
  //--------------------------------------------------------------------------

  bit traffic_on = 1'b0;
  int unsigned dump_percent = 100;
  int unsigned random_tap_percent = 20;
  int unsigned coast_percent = 0;
  int unsigned length_change_percent = 5;
  int unsigned wipe_change_percent = 3;
  int unsigned end_both_percent = 50;
  int unsigned host_percent = 0;
  int unsigned host_write_percent = 0;
  int unsigned host_garbage_percent = 10;
  int unsigned gap_percent = 0;
  int unsigned jitter_percent = 0;
  int unsigned saturate_percent = 0;
  int unsigned stale_percent = 0;
  int unsigned straddle_percent = 0;
  int unsigned dump_phase = 2;
  bit trace = 1'b0;
  longint unsigned last_dump_sent = 0;

  //--------------------------------------------------------------------------
  // Bench state
  //--------------------------------------------------------------------------

  bit active[NumChans];
  logic [GenBits-1:0] generation[NumChans];
  longint unsigned first_dump_round[NumChans];
  longint unsigned last_end[NumChans];
  longint unsigned last_activity[NumChans];
  bit ever_active[NumChans];
  command_e command[NumChans];
  longint unsigned command_cycle[NumChans];
  logic [IntegLengthBits-1:0] data_length[NumChans];
  logic [IntegLengthBits-1:0] pilot_length[NumChans];
  bit data_wiped[NumChans];
  bit pilot_wiped[NumChans];

  // LOOP_CTRL as the last START or SETTINGS made it active
  logic [31:0] active_ctrl[NumChans];

  // Data bits of a channel whose data dumps keep one sign per bit once
  // wiped, as after a bit sync. With data_bit at 0 every data dump takes a
  // sign of its own.
  int unsigned data_bit[NumChans];
  int unsigned bit_position[NumChans];
  real data_sign[NumChans];
  bit data_only[NumChans];
  signal_t signal[NumChans];
  logic signed [PhaseBits-1:0] start_rate[NumChans];
  logic [CodeFractionBits-1:0] start_code_rate[NumChans];

  // Host RATES: the command's rates and the cycle of its job. A channel with
  // zero gains and no external aiding must give back exactly those rates.
  logic signed [PhaseBits-1:0] steer_rate[NumChans];
  logic [CodeFractionBits-1:0] steer_code_rate[NumChans];
  longint unsigned steer_cycle[NumChans];
  bit steered[NumChans];
  bit zero_gains[NumChans];
  int unsigned steer_checks[NumChans];

  // Rounds and slots
  longint unsigned block = 0;
  longint unsigned round_base = 0;
  longint unsigned round_count = 0;
  planned_t dump_plan[$];
  longint unsigned dump_free = 0;

  // Dumps driven ahead of a START that lands while they are in flight. The
  // design drops them, so the model takes them after the START.
  bit overtaken_pending[NumChans];
  bz_dump_t overtaken_dump[NumChans];
  longint unsigned overtaken_cycle[NumChans];
  longint unsigned start_job_cycle[NumChans];
  longint unsigned clear_block[NumChans];
  int unsigned overtaken_ignored = 0;

  // Expected outputs
  expected_t expected[NumChans][$];
  drain_t drains[$];
  longint unsigned lock_lost_due[$];
  longint unsigned order = 0;
  int unsigned worst_latency = 0;
  longint unsigned updates_seen = 0;
  longint unsigned dumps_sent = 0;
  longint unsigned drains_seen = 0;

  // Host
  access_t host_queue[$];
  access_t host_current;
  int unsigned host_state = 0;
  int unsigned host_wait = 0;
  bit host_quiet_start = 1'b0;
  int unsigned worst_wait = 0;
  longint unsigned accesses_done = 0;
  longint unsigned slverr_seen = 0;

  // Reset request from a test
  bit reset_request = 1'b0;
  int unsigned reset_cycles = 0;
  bit access_after_reset = 1'b0;
  int unsigned power_on_cycles = 4;

  //--------------------------------------------------------------------------
  // Helpers
  //--------------------------------------------------------------------------

  function automatic logic [31:0] chan_address(int channel, int word);
    return ChanBase + ChanStride * channel + 4 * word;
  endfunction

  function automatic int unsigned pick(int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic bit channel_quiet(int channel);
    return (cycle > last_activity[channel] + SettleCycles) && (expected[channel].size() == 0);
  endfunction

  function automatic bit all_quiet();
    for (int c = 0; c < NumChans; c++) begin
      if (!channel_quiet(c)) return 1'b0;
    end
    return lock_lost_due.size() == 0;
  endfunction

  function automatic bit channel_busy(int channel);
    if (host_state != 0 && host_current.channel == channel) return 1'b1;
    foreach (host_queue[k]) begin
      if (host_queue[k].channel == channel) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Gaussian sample, Box-Muller
  function automatic real gauss();
    real u1 = (real'($urandom_range(32'hFFFF_FFFE, 0)) + 1.0) / 4294967296.0;
    real u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  function automatic logic [31:0] to_sum(real value);
    if (value > 2147483647.0) return 32'h7FFF_FFFF;
    if (value < -2147483648.0) return 32'h8000_0000;
    return 32'($rtoi(value));
  endfunction

  // Random sum with a random magnitude, corners included
  function automatic logic [31:0] random_sum();
    int unsigned bits = $urandom_range(32, 1);
    logic [31:0] value = $urandom;
    case (pick(16))
      0: return 32'h8000_0000;
      1: return 32'h7FFF_FFFF;
      2: return '0;
      default: begin
        if (bits < 32) begin
          value = value & ((32'd1 << bits) - 1);
          if (value[bits-1]) value = value | ~((32'd1 << bits) - 1);
        end
        return value;
      end
    endcase
  endfunction

  // A period's prompt rounded to a step of 4 for the C/N0 powers
  function automatic longint round_share(longint share);
    longint value = share + 2;
    value = value >= 0 ? value / 4 : -((-value + 3) / 4);
    if (value > ShareMax) return ShareMax;
    if (value < -ShareMax - 1) return -ShareMax - 1;
    return value;
  endfunction

  function automatic void set_powers(ref bz_dump_t record, input bit pilot, input longint sum_i,
                                     input longint sum_q, input longint unsigned power);
    if (pilot) begin
      record.pilot_power.narrow_i = NarrowBits'(sum_i);
      record.pilot_power.narrow_q = NarrowBits'(sum_q);
      record.pilot_power.wide = WideBits'(power);
    end else begin
      record.data_power.narrow_i = NarrowBits'(sum_i);
      record.data_power.narrow_q = NarrowBits'(sum_q);
      record.data_power.wide = WideBits'(power);
    end
  endfunction

  function automatic void get_powers(input bz_dump_t record, input bit pilot,
                                     output longint sum_i, output longint sum_q,
                                     output longint unsigned power);
    bz_period_power_t field = pilot ? record.pilot_power : record.data_power;
    sum_i = longint'(field.narrow_i);
    sum_q = longint'(field.narrow_q);
    power = 64'(field.wide);
  endfunction

  // Random period powers, corners included
  function automatic void random_powers(output longint sum_i, output longint sum_q,
                                        output longint unsigned power);
    sum_i = longint'($signed(NarrowBits'({$urandom, $urandom})));
    sum_q = longint'($signed(NarrowBits'({$urandom, $urandom})));
    power = 64'(WideBits'({$urandom, $urandom})) >> pick(WideBits);
    case (pick(8))
      0: power = 2 ** WideBits - 1;
      1: power = 0;
      2: begin
        sum_i = -(2 ** (NarrowBits - 1));
        sum_q = 2 ** (NarrowBits - 1) - 1;
      end
      default: ;
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Host accesses
  //--------------------------------------------------------------------------

  function automatic void host_push(bit write, logic [31:0] address, logic [31:0] data,
                                    logic [3:0] strobe, int channel, bit check);
    access_t access;
    access.write = write;
    access.address = address;
    access.data = data;
    access.strobe = strobe;
    access.channel = channel;
    access.check = check;
    host_queue.push_back(access);
  endfunction

  function automatic void write_settings(int channel, logic [31:0] words[NumSettings]);
    for (int w = 1; w <= 8; w++) begin
      if (words[w][17]) count(w == 8 ? "aid_ratio_bit17" : "gain_bit17");
      if (w < 8 && words[w][28]) count("wide_shift");
    end
    for (int w = 0; w < NumSettings; w++) begin
      host_push(1'b1, chan_address(channel, w), words[w], 4'hF, channel, 1'b1);
    end
  endfunction

  // A read of a register that the loops change compares only when its
  // channel (or every channel, for the counters) was settled throughout.
  function automatic bit volatile_word(logic [31:0] address);
    logic [19:0] offset = address[19:0];
    if (offset >= 20'h00400 && offset < 20'h00500) return 1'b1;
    return offset[5:2] >= 4'(WordStatus);
  endfunction

  function automatic bit access_settled(access_t access);
    if (access.channel >= 0 && access.channel < NumChans) return channel_quiet(access.channel);
    return all_quiet();
  endfunction

  function automatic void host_complete();
    int unsigned model_data;
    int model_error;
    logic [31:0] seen_data = apb_rsp.prdata;
    logic seen_error = apb_rsp.pslverr;
    int pending = 0;
    bit compare;

    accesses_done++;
    if (seen_error) slverr_seen++;
    if (host_current.channel >= 0 && host_current.channel < NumChans) begin
      pending = chan_pending[host_current.channel] ? 1 : 0;
    end

    if (host_current.write) begin
      model_error = bz_lm_write(model, host_current.address, host_current.data,
                                int'(host_current.strobe), pending);
      if (seen_error !== model_error[0]) begin
        error($sformatf("write 0x%05h = 0x%08h strobe %b pending %0d: PSLVERR %b, expected %0d",
                        host_current.address[19:0], host_current.data, host_current.strobe,
                        pending, seen_error, model_error));
      end
      count(model_error != 0 ? "write_slverr" : "write_ok");
      if (pending != 0) count("write_pending");
    end else begin
      model_error = bz_lm_read(model, host_current.address, model_data);
      compare = host_current.check;
      if (volatile_word(host_current.address)) begin
        compare = compare && host_quiet_start && access_settled(host_current);
      end
      if (compare || model_error != 0) begin
        if (seen_error !== model_error[0] || seen_data !== model_data) begin
          error($sformatf("read 0x%05h: 0x%08h PSLVERR %b, expected 0x%08h PSLVERR %0d",
                          host_current.address[19:0], seen_data, seen_error, model_data,
                          model_error));
        end
        count(model_error != 0 ? "read_slverr" : "read_checked");
      end
    end
  endfunction

  // Setup phase of the next access, if any
  task automatic host_start();
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= 1'b0;
    if (host_queue.size() == 0) return;
    host_current = host_queue.pop_front();
    host_quiet_start = access_settled(host_current);
    apb_req.psel <= 1'b1;
    apb_req.pwrite <= host_current.write;
    apb_req.paddr <= host_current.address;
    apb_req.pwdata <= host_current.write ? host_current.data : 32'($urandom);
    apb_req.pstrb <= host_current.write ? host_current.strobe : 4'h0;
    apb_req.pprot <= 3'($urandom);
    host_state = 1;
    host_wait = 0;
  endtask

  task automatic host_step();
    case (host_state)
      0: host_start();
      1: begin
        apb_req.penable <= 1'b1;
        host_state = 2;
      end
      default: begin
        if (apb_rsp.pready) begin
          host_complete();
          if (host_wait > worst_wait) worst_wait = host_wait;
          host_state = 0;
          // Half the time the next setup follows with no idle cycle
          if (pick(2) == 1) begin
            host_start();
            if (host_state != 0) count("back_to_back");
          end else begin
            apb_req.psel <= 1'b0;
            apb_req.penable <= 1'b0;
          end
        end else begin
          host_wait++;
          if (host_wait > WaitLimit) begin
            error($sformatf("no PREADY %0d cycles into the access to 0x%05h", host_wait,
                            host_current.address[19:0]));
            $fatal(1, "ERROR: APB transfer hung");
          end
        end
      end
    endcase
  endtask

  // Random host traffic: settled reads of the loop registers, reads and
  // writes of staged settings, and accesses that must fail
  function automatic void host_random();
    int channel = pick(NumChans);
    int unsigned kind = pick(100);
    if (host_queue.size() > 8) return;
    if (kind < host_garbage_percent) begin
      case (pick(5))
        0: host_push(1'b0, GlobalBase + 32'h0C + 4 * pick(61) + pick(4), '0, 4'h0, -1, 1'b1);
        1: host_push(1'b1, GlobalBase + 4 * pick(64), $urandom, 4'hF, -1, 1'b1);
        2: host_push(pick(2) == 1, chan_address(NumChans + pick(64 - NumChans), pick(16)),
                     $urandom, 4'hF, -2, 1'b1);
        3: host_push(1'b1, chan_address(channel, WordStatus + pick(4)), $urandom, 4'hF,
                     channel, 1'b1);
        default: host_push(1'b0, GlobalBase + 4 * pick(3), '0, 4'h0, -1, 1'b1);
      endcase
    end else if (kind < host_garbage_percent + host_write_percent) begin
      // Pending channels refuse the write, and that is checked too
      if (command[channel] != CMD_IDLE && !chan_pending[channel]) return;
      host_push(1'b1, chan_address(channel, pick(NumSettings)) + pick(4), $urandom,
                4'($urandom), channel, 1'b1);
    end else if (channel_quiet(channel)) begin
      host_push(1'b0, chan_address(channel, WordStatus), '0, 4'h0, channel, 1'b1);
      host_push(1'b0, chan_address(channel, WordRate), '0, 4'h0, channel, 1'b1);
      host_push(1'b0, chan_address(channel, WordCodeRateLow), '0, 4'h0, channel, 1'b1);
      host_push(1'b0, chan_address(channel, WordCodeRateHigh), '0, 4'h0, channel, 1'b1);
    end else begin
      host_push(1'b0, chan_address(channel, pick(NumSettings)), '0, 4'h0, channel, 1'b1);
    end
  endfunction

  //--------------------------------------------------------------------------
  // Settings
  //--------------------------------------------------------------------------

  function automatic logic [31:0] gain_word(int unsigned gain, int unsigned shift);
    return {3'd0, 5'(shift), 6'd0, 18'(gain)};
  endfunction

  // Loop control word from its fields
  function automatic logic [31:0] ctrl_word(bit enable, bit pilot, int unsigned code_disc,
                                            bit pll_third, bit fll_enable, bit dll_second,
                                            bit aiding, int unsigned lock_k, int unsigned cn0_k,
                                            int unsigned cn0_m);
    return {14'd0, 2'(cn0_m), 4'(cn0_k), 4'(lock_k), aiding, dll_second, fll_enable, pll_third,
            2'(code_disc), pilot, enable};
  endfunction

  // Gains that keep the rates near their start values, or any word at all
  function automatic logic [31:0] random_gain(bit wild);
    if (wild) return $urandom;
    return gain_word($urandom_range(2 ** 18 - 1, 0), $urandom_range(8, 0));
  endfunction

  // Mode bits: [0] PILOT, [2:1] CODE_DISC, [3] PLL_THIRD, [4] FLL_EN,
  // [5] DLL_SECOND, [6] CARRIER_AIDING
  function automatic void random_settings(output logic [31:0] words[NumSettings], input bit wild,
                                          input int unsigned mode);
    words[0] = ctrl_word(1'b1, mode[0], mode[2:1], mode[3], mode[4], mode[5], mode[6],
                         pick(9), pick(7), pick(4));
    for (int w = 1; w < 8; w++) words[w] = random_gain(wild);
    words[8] = $urandom_range(2 ** 18 - 1, 0);
    words[9] = wild ? $urandom : 32'($signed($urandom_range(2000, 0)) - 1000);
    words[10] = {16'($urandom_range(4000, 0)), 16'($urandom_range(4000, 0))};
    words[11] = 32'($signed($urandom_range(6000, 0)) - 2000);
    if (wild) words[0] = words[0] | (32'($urandom) & 32'h0003_FF00);
  endfunction

  // Start code rates near a quarter chip per sample, or any value
  function automatic void random_start_rates(int channel, bit wild);
    start_rate[channel] = $urandom;
    if (wild) start_code_rate[channel] = {1'b0, 7'($urandom), 32'($urandom)};
    else start_code_rate[channel] = 40'd281_474_976 * 1000 + 40'($urandom_range(2 ** 20, 0));
  endfunction

  //--------------------------------------------------------------------------
  // Commands
  //--------------------------------------------------------------------------

  function automatic void request(int channel, command_e kind);
    command[channel] = kind;
    command_cycle[channel] = cycle;
  endfunction

  // Raise PENDING once no access to the channel is in flight, drop it once
  // the job has gone and again no access is in flight
  function automatic void pending_step();
    for (int c = 0; c < NumChans; c++) begin
      if (channel_busy(c)) continue;
      chan_pending[c] = command[c] != CMD_IDLE;
    end
  endfunction

  //--------------------------------------------------------------------------
  // Jobs
  //--------------------------------------------------------------------------

  function automatic bz_slot_job_t job_noise(int channel);
    bz_slot_job_t slot_job;
    slot_job = '0;
    slot_job.ctx.nco.rate = $urandom;
    slot_job.ctx.nco.code_rate = {8'($urandom), 32'($urandom)};
    slot_job.ctx.generation = 4'($urandom);
    slot_job.channel = 6'(channel);
    slot_job.block = block;
    slot_job.rate_update = pick(8) == 0;
    slot_job.new_rate = $urandom;
    slot_job.epoch = pick(8) == 0;
    slot_job.sync = pick(16) == 0;
    return slot_job;
  endfunction

  function automatic bz_slot_job_t make_job(int channel);
    bz_slot_job_t slot_job = job_noise(channel);
    bit start = 1'b0;
    bit stop = 1'b0;
    bit settings = 1'b0;
    bit rates = 1'b0;

    if (chan_pending[channel] && cycle >= command_cycle[channel] + PendingLead) begin
      case (command[channel])
        CMD_DO_START: start = 1'b1;
        CMD_DO_STOP: stop = active[channel];
        CMD_DO_SETTINGS: settings = active[channel];
        CMD_DO_RATES: rates = active[channel];
        default: ;
      endcase
      command[channel] = CMD_IDLE;
    end

    if (start || settings) begin
      int unsigned word;
      void'(bz_lm_read(model, chan_address(channel, 0), word));
      active_ctrl[channel] = word;
    end
    if (start) begin
      generation[channel] = generation[channel] + 1'b1;
      if (active[channel]) ever_active[channel] = 1'b1;
      active[channel] = 1'b1;
      first_dump_round[channel] = round_count + 1 + pick(2);
      last_end[channel] = block * SamplesPerBlock;
      slot_job.ctx.generation = generation[channel];
      slot_job.ctx.nco.rate = start_rate[channel];
      slot_job.ctx.nco.code_rate = start_code_rate[channel];
      slot_job.ctx.active = 1'b1;
      bz_lm_job(model, channel, 1, 0, 0, int'(generation[channel]), start_rate[channel],
                64'(start_code_rate[channel]), block);
      count(ever_active[channel] ? "restart" : "start");
      last_activity[channel] = cycle;
      start_job_cycle[channel] = cycle;
      clear_block[channel] = block;
      if (overtaken_pending[channel]) begin
        overtaken_pending[channel] = 1'b0;
        model_overtaken(overtaken_dump[channel], int'(cycle - overtaken_cycle[channel]));
      end
    end else if (stop || settings) begin
      bz_lm_job(model, channel, 0, stop ? 1 : 0, settings ? 1 : 0, 0, 0, 0, block);
      count(stop ? "stop" : "settings");
      if (stop) clear_block[channel] = block;
      last_activity[channel] = cycle;
    end else if (rates) begin
      slot_job.rates = 1'b1;
      slot_job.rate_update = 1'b1;
      slot_job.rate_offset = 6'(pick(SamplesPerBlock));
      slot_job.new_rate = steer_rate[channel];
      slot_job.new_code_rate = steer_code_rate[channel];
      bz_lm_rates(model, channel, steer_rate[channel], 64'(steer_code_rate[channel]));
      steered[channel] = 1'b1;
      steer_cycle[channel] = cycle;
      count("rates");
      last_activity[channel] = cycle;
    end

    slot_job.start = start;
    slot_job.stop = stop;
    slot_job.settings = settings;
    if (active[channel]) begin
      slot_job.mode = pick(10) == 0 ? SLOT_COAST : SLOT_TRACK;
      slot_job.ctx.active = 1'b1;
      slot_job.ctx.generation = generation[channel];
    end else begin
      slot_job.mode = SLOT_IDLE;
      slot_job.rate_update = 1'b0;
      slot_job.sync = 1'b0;
      slot_job.epoch = 1'b0;
    end
    if (stop) active[channel] = 1'b0;
    if (active[channel] && traffic_on && round_count >= first_dump_round[channel]
        && chance(dump_percent)) begin
      planned_t plan;
      plan.cycle = cycle + SlotCycles + 8 * (channel / Slots) + dump_phase;
      plan.channel = channel;
      plan.block = block;
      plan.drain = 1'b0;
      plan_dump(plan);
    end
    return slot_job;
  endfunction

  //--------------------------------------------------------------------------
  // Dumps
  //--------------------------------------------------------------------------

  function automatic void fill_component(ref bz_dump_t record, input int channel, input bit pilot);
    signal_t sig = signal[channel];
    real spacing[5] = '{0.5, 0.25, 0.0, -0.25, -0.5};
    real share = pilot ? sig.pilot_share : 1.0 - sig.pilot_share;
    real sign = 1.0;
    int first_tap = pilot ? 3 : 0;
    int taps = pilot ? 5 : 3;
    int length = int'(pilot ? record.pilot_length : record.data_length);
    int prompt_tap = pilot ? TAP_PILOT_PROMPT : TAP_DATA_PROMPT;
    int split = length;
    longint sum_i = 0;
    longint sum_q = 0;
    longint unsigned power = 0;
    if (!pilot && record.data_wiped && data_bit[channel] != 0) begin
      if (bit_position[channel] == 0) data_sign[channel] = pick(2) == 1 ? 1.0 : -1.0;
      if (record.data_length < data_bit[channel]) begin
        count(bit_position[channel] == 0 ? "bit_start" : "inside_bit");
      end
      sign = data_sign[channel];
      bit_position[channel] += int'(record.data_length);
      if (bit_position[channel] >= data_bit[channel]) bit_position[channel] = 0;
    end else begin
      if (!pilot) bit_position[channel] = 0;
      if (pilot ? !record.pilot_wiped : 1'b1) sign = pick(2) == 1 ? 1.0 : -1.0;
    end

    // A sign change inside a dump of several periods, as at a data bit or a
    // secondary chip that the wipe-off got wrong
    if (length >= 2 && chance(straddle_percent)) begin
      split = 1 + pick(length - 1);
      count("straddle");
    end

    for (int t = 0; t < taps; t++) begin
      real offset = pilot ? spacing[t] : spacing[t + 1];
      real shape = 1.0 - ((sig.code_error - offset) < 0 ? offset - sig.code_error
                                                        : sig.code_error - offset);
      real level;
      if (shape < 0.0) shape = 0.0;
      level = sig.present ? sign * $sqrt(share) * sig.amplitude * shape : 0.0;
      if (sig.random_taps) begin
        record.sums[first_tap+t].i = random_sum();
        record.sums[first_tap+t].q = random_sum();
      end else if (first_tap + t == prompt_tap && length >= 2) begin
        longint prompt_i = 0;
        longint prompt_q = 0;
        for (int p = 0; p < length; p++) begin
          real period = (p < split ? level : -level) / real'(length);
          real spread = sig.noise / $sqrt(real'(length));
          longint share_i = longint'($rtoi(period * $cos(6.283185307179586 * sig.phase)
                                           + spread * gauss()));
          longint share_q = longint'($rtoi(period * $sin(6.283185307179586 * sig.phase)
                                           + spread * gauss()));
          longint rounded_i = round_share(share_i);
          longint rounded_q = round_share(share_q);
          prompt_i += share_i;
          prompt_q += share_q;
          sum_i += rounded_i;
          sum_q += rounded_q;
          power += 64'(rounded_i * rounded_i + rounded_q * rounded_q);
        end
        record.sums[first_tap+t].i = to_sum(real'(prompt_i));
        record.sums[first_tap+t].q = to_sum(real'(prompt_q));
      end else begin
        if (split < length) level = level * real'(2 * split - length) / real'(length);
        record.sums[first_tap+t].i = to_sum(level * $cos(6.283185307179586 * sig.phase)
                                            + sig.noise * gauss());
        record.sums[first_tap+t].q = to_sum(level * $sin(6.283185307179586 * sig.phase)
                                            + sig.noise * gauss());
      end
    end

    // Period powers of the component, from the period prompts above or, for
    // one period, from the prompt itself
    if (sig.random_taps) begin
      random_powers(sum_i, sum_q, power);
    end else if (length < 2) begin
      sum_i = round_share(longint'($signed(record.sums[prompt_tap].i)));
      sum_q = round_share(longint'($signed(record.sums[prompt_tap].q)));
      power = 64'(sum_i * sum_i + sum_q * sum_q);
    end
    set_powers(record, pilot, sum_i, sum_q, power);
  endfunction

  function automatic bz_dump_t make_dump(int channel, longint unsigned dump_block);
    bz_dump_t record;
    longint unsigned span;
    int unsigned coasted;
    int unsigned ends = pick(100);

    record = '0;
    record.channel = 6'(channel);
    record.generation = generation[channel];
    record.settings_generation = 8'($urandom);
    record.period = $urandom;
    record.sums[TAP_NOISE].i = $urandom;
    record.sums[TAP_NOISE].q = $urandom;

    if (chance(length_change_percent)) data_length[channel] = 5'($urandom_range(20, 1));
    if (chance(length_change_percent)) pilot_length[channel] = 5'($urandom_range(20, 1));
    if (chance(wipe_change_percent)) data_wiped[channel] = !data_wiped[channel];
    if (chance(wipe_change_percent)) pilot_wiped[channel] = !pilot_wiped[channel];

    record.data_end = ends < end_both_percent + (100 - end_both_percent) / 2;
    record.pilot_end = ends < end_both_percent || !record.data_end;
    if (data_only[channel]) begin
      record.data_end = 1'b1;
      record.pilot_end = 1'b0;
    end
    record.end_coasted = pick(16) == 0;
    record.end_index = dump_block * SamplesPerBlock
        + (record.end_coasted ? 0 : pick(SamplesPerBlock));

    // Coasted counts near the hold limit of 256 * coasted > span
    coasted = 0;
    if (chance(coast_percent)) begin
      span = (record.end_index - last_end[channel]) & 64'hFFFF_FFFF;
      coasted = int'(span / 256) + pick(3);
      if (coasted > 0) coasted = coasted - 1;
      if (pick(4) == 0) coasted = pick(256);
      if (coasted > 255) coasted = 255;
      count("coasted");
    end

    // A saturated count holds the dump even over a long span
    if (chance(saturate_percent)) coasted = 255;
    if (coasted == 255) begin
      count("coasted_saturated");
      if (((record.end_index - last_end[channel]) & 64'hFFFF_FFFF) >= 64'd65280) begin
        count("saturated_long_span");
      end
    end
    record.coasted = 8'(coasted);

    signal[channel].phase = signal[channel].phase + signal[channel].frequency *
        real'((record.end_index - last_end[channel]) & 64'hFFFF_FFFF);
    signal[channel].phase = signal[channel].phase - $floor(signal[channel].phase);
    signal[channel].random_taps = chance(random_tap_percent);

    if (record.data_end) begin
      record.data_length = data_length[channel];
      record.data_wiped = data_wiped[channel];
      fill_component(record, channel, 1'b0);
    end
    if (record.pilot_end) begin
      record.pilot_length = pilot_length[channel];
      record.pilot_wiped = pilot_wiped[channel];
      fill_component(record, channel, 1'b1);
    end
    // A dump of another generation leaves the channel's state alone
    if (chance(stale_percent)) begin
      if (pick(2) == 1) record.generation = generation[channel] - 1'b1;
      else record.generation = generation[channel] + GenBits'(1 + pick(2 ** GenBits - 1));
      count("stale_generation");
    end else begin
      last_end[channel] = record.end_index;
    end
    return record;
  endfunction

  // Plans stay in cycle order, a later plan behind an earlier one of the
  // same cycle
  function automatic void plan_dump(planned_t plan);
    int index = dump_plan.size();
    while (index > 0 && dump_plan[index-1].cycle > plan.cycle) index--;
    dump_plan.insert(index, plan);
  endfunction

  // A dump whose START landed while it was in flight, given to the model
  // after that START. The offset counts from the cycle the dump was driven
  // to the cycle the START job was driven.
  function automatic void model_overtaken(bz_dump_t record, int offset);
    int ignored_before = coverage.exists("ignored") ? coverage["ignored"] : 0;
    model_dump(record, 1'b1);
    if (!coverage.exists("ignored") || coverage["ignored"] != ignored_before + 1) begin
      error($sformatf("ch %0d: dump overtaken by its START %0d cycles later not ignored",
                      record.channel, offset));
    end
    overtaken_ignored++;
    count($sformatf("start_in_flight_%0d", offset));
  endfunction

  // C/N0 cases met by a dump the model has taken
  function automatic void cn0_coverage(bz_dump_t record, int result, bit valid_before);
    int channel = int'(record.channel);
    bit pilot = active_ctrl[channel][1];
    int length = int'(pilot ? record.pilot_length : record.data_length);
    bit valid_after = bz_lm_status(model, channel, StCn0Valid) != 0;
    if (result != ResultUpdate) return;
    if (valid_before && !valid_after) count("cn0_valid_cleared");
    if (!valid_before && valid_after) count($sformatf("cn0_valid_l%0d", length));
    if (length >= 2 && record.coasted != 0) count("coasted_periods");
    if (length >= 2 && !valid_after) count("cn0_invalid_periods");
  endfunction

  // Hand the dump to the model and note what the design owes for it
  function automatic void model_dump(bz_dump_t record, bit overtaken = 1'b0);
    int result;
    int channel = int'(record.channel);
    bit valid_before;
    expected_t entry;

    bz_lm_dump_field(model, DumpChannel, 64'(record.channel));
    bz_lm_dump_field(model, DumpGeneration, 64'(record.generation));
    bz_lm_dump_field(model, DumpDataEnd, 64'(record.data_end));
    bz_lm_dump_field(model, DumpPilotEnd, 64'(record.pilot_end));
    bz_lm_dump_field(model, DumpDataLength, 64'(record.data_length));
    bz_lm_dump_field(model, DumpPilotLength, 64'(record.pilot_length));
    bz_lm_dump_field(model, DumpDataWiped, 64'(record.data_wiped));
    bz_lm_dump_field(model, DumpPilotWiped, 64'(record.pilot_wiped));
    bz_lm_dump_field(model, DumpCoasted, 64'(record.coasted));
    bz_lm_dump_field(model, DumpEndIndex, record.end_index);
    for (int pilot = 0; pilot < 2; pilot++) begin
      longint sum_i;
      longint sum_q;
      longint unsigned power;
      get_powers(record, pilot[0], sum_i, sum_q, power);
      bz_lm_dump_field(model, (pilot ? DumpPilotNi : DumpDataNi), 64'(sum_i));
      bz_lm_dump_field(model, (pilot ? DumpPilotNi : DumpDataNi) + 1, 64'(sum_q));
      bz_lm_dump_field(model, (pilot ? DumpPilotNi : DumpDataNi) + 2, power);
    end
    for (int t = 0; t < NumTaps; t++) begin
      bz_lm_dump_sum(model, t, 0, record.sums[t].i);
      bz_lm_dump_sum(model, t, 1, record.sums[t].q);
    end
    valid_before = bz_lm_status(model, channel, StCn0Valid) != 0;
    result = bz_lm_dump(model);
    cn0_coverage(record, result, valid_before);
    if (!overtaken) begin
      dumps_sent++;
      if (cycle < last_dump_sent + 8) error("bench drove two dumps closer than 8 cycles");
      last_dump_sent = cycle;
    end
    if (trace) begin
      $display("TRACE: cycle %0d dump ch %0d gen %0d ends %b%b lengths %0d/%0d wiped %b%b coasted %0d end %0d -> %0d",
               cycle, record.channel, record.generation, record.data_end, record.pilot_end,
               record.data_length, record.pilot_length, record.data_wiped, record.pilot_wiped,
               record.coasted, record.end_index, result);
    end
    last_activity[channel] = cycle;

    case (result)
      ResultUpdate: begin
        order++;
        entry.order = order;
        entry.dump_cycle = cycle;
        entry.update.channel = record.channel;
        entry.update.generation = 4'(bz_lm_update(model, UpdGeneration));
        entry.update.apply_index = bz_lm_update(model, UpdApplyIndex);
        entry.update.rate = 32'(bz_lm_update(model, UpdRate));
        entry.update.code_rate = 40'(bz_lm_update(model, UpdCodeRate));
        entry.code_error = int'(bz_lm_disc(model, 1));
        entry.phase_error = int'(bz_lm_disc(model, 2));
        entry.freq_valid = bz_lm_disc(model, 3) != 0;
        entry.freq_error = int'(bz_lm_disc(model, 4));
        expected[channel].push_back(entry);
        count("update");
        if (bz_lm_disc(model, 3) != 0) count("fll_valid");
        if (bz_lm_lock_lost(model) != 0) begin
          lock_lost_due.push_back(cycle);
          count("lock_lost");
        end
      end
      ResultHeld: count("held");
      default: count("ignored");
    endcase
  endfunction

  //--------------------------------------------------------------------------
  // Output checks
  //--------------------------------------------------------------------------

  function automatic void check_update();
    int channel = int'(update.channel);
    expected_t entry;
    int unsigned latency;
    if (channel >= NumChans || expected[channel].size() == 0) begin
      error($sformatf("unexpected update for channel %0d gen %0d rate 0x%08h code 0x%010h",
                      channel, update.generation, update.rate, update.code_rate));
      return;
    end
    entry = expected[channel].pop_front();
    if (zero_gains[channel] && steered[channel] && entry.dump_cycle > steer_cycle[channel]) begin
      if (update.rate !== steer_rate[channel] || update.code_rate !== steer_code_rate[channel]) begin
        error($sformatf("ch %0d after RATES: rate 0x%08h code 0x%010h, commanded 0x%08h 0x%010h",
                        channel, update.rate, update.code_rate, steer_rate[channel],
                        steer_code_rate[channel]));
      end
      count("rates_held");
      steer_checks[channel]++;
    end
    latency = int'(cycle - entry.dump_cycle);
    if (latency > worst_latency) worst_latency = latency;
    updates_seen++;
    if (update !== entry.update) begin
      error($sformatf({"update ch %0d: gen %0d apply %0d rate 0x%08h code 0x%010h, expected ",
                       "gen %0d apply %0d rate 0x%08h code 0x%010h (model e_code %0d e_phase %0d ",
                       "e_freq %0d valid %0d)"}, channel, update.generation,
                      update.apply_index, update.rate, update.code_rate,
                      entry.update.generation, entry.update.apply_index, entry.update.rate,
                      entry.update.code_rate, entry.code_error, entry.phase_error,
                      entry.freq_error, entry.freq_valid));
    end
  endfunction

  function automatic void check_overdue();
    for (int c = 0; c < NumChans; c++) begin
      if (expected[c].size() != 0 && cycle > expected[c][0].dump_cycle + UpdateLimit) begin
        error($sformatf("no update for channel %0d within %0d cycles of its dump (cycle %0d)",
                        c, UpdateLimit, expected[c][0].dump_cycle));
        void'(expected[c].pop_front());
      end
    end
    if (lock_lost_due.size() != 0 && cycle > lock_lost_due[0] + UpdateLimit) begin
      error($sformatf("no lock_lost_o pulse within %0d cycles of the dump at cycle %0d",
                      UpdateLimit, lock_lost_due[0]));
      void'(lock_lost_due.pop_front());
    end
    if (drains.size() != 0 && cycle > drains[0].cycle + UpdateLimit + 16) begin
      error($sformatf("drain of cycle %0d not passed on", drains[0].cycle));
      void'(drains.pop_front());
    end
  endfunction

  function automatic void check_drain();
    drain_t entry;
    if (drains.size() == 0) begin
      error("drain_o without drain_i");
      return;
    end
    entry = drains.pop_front();
    drains_seen++;
    for (int c = 0; c < NumChans; c++) begin
      if (expected[c].size() != 0 && expected[c][0].order <= entry.last_order) begin
        error($sformatf("drain_o before the update of channel %0d (dump cycle %0d)", c,
                        expected[c][0].dump_cycle));
      end
    end
  endfunction

  function automatic void check_status(int channel);
    bz_loop_status_t seen = status[channel];
    logic [Cn0Bits-1:0] cn0_raw = seen.cn0;
    int cn0_seen = cn0_raw[Cn0Bits-1] ? int'(cn0_raw) - 2 ** Cn0Bits : int'(cn0_raw);
    bit end_valid;
    if (bz_lm_status(model, channel, StStarted) == 0 || !channel_quiet(channel)) return;
    end_valid = bz_lm_status(model, channel, StEndValid) != 0;
    if (seen.phase_lock !== bz_lm_status(model, channel, StPhaseLock)
        || seen.freq_lock !== bz_lm_status(model, channel, StFreqLock)
        || seen.code_lock !== bz_lm_status(model, channel, StCodeLock)
        || seen.cn0 !== 16'(bz_lm_status(model, channel, StCn0))
        || seen.cn0_valid !== bz_lm_status(model, channel, StCn0Valid)
        || (end_valid && seen.end_index !== bz_lm_status(model, channel, StEndIndex))) begin
      error($sformatf({"status_o[%0d]: locks %b%b%b CN0 %0d valid %b end %0d, expected ",
                       "%0d%0d%0d CN0 %0d valid %0d end %0d"}, channel, seen.phase_lock,
                      seen.freq_lock, seen.code_lock, cn0_seen, seen.cn0_valid, seen.end_index,
                      bz_lm_status(model, channel, StPhaseLock),
                      bz_lm_status(model, channel, StFreqLock),
                      bz_lm_status(model, channel, StCodeLock),
                      $signed(16'(bz_lm_status(model, channel, StCn0))),
                      bz_lm_status(model, channel, StCn0Valid),
                      end_valid ? bz_lm_status(model, channel, StEndIndex) : 0));
    end
    count("status_checked");
    if (seen.code_lock) count("code_lock");
    if (seen.phase_lock) count("phase_lock");
    if (seen.freq_lock) count("freq_lock");
  endfunction

  //--------------------------------------------------------------------------
  // Reset
  //--------------------------------------------------------------------------

  function automatic void clear_bench();
    for (int c = 0; c < NumChans; c++) begin
      expected[c].delete();
      active[c] = 1'b0;
      command[c] = CMD_IDLE;
      chan_pending[c] = 1'b0;
      last_activity[c] = cycle;
    end
    drains.delete();
    dump_plan.delete();
    for (int c = 0; c < NumChans; c++) overtaken_pending[c] = 1'b0;
    lock_lost_due.delete();
    host_queue.delete();
    host_state = 0;
    dump_free = 0;
    bz_lm_reset(model);
  endfunction

  //--------------------------------------------------------------------------
  // Engine
  //--------------------------------------------------------------------------

  task automatic engine_step();
    bz_dump_t record;

    // Outputs of the cycle now ending
    if (!rst_n) begin
      if (apb_rsp.pready) error("pready high during reset");
      if (!apb_req.psel && apb_rsp !== '0) error("APB response not zero during reset");
      if (update_valid) error("update_valid_o during reset");
      if (drain_out) error("drain_o during reset");
    end else begin
      if (!apb_req.psel && apb_rsp !== '0) error("APB response not zero while not selected");
      if (update_valid === 1'b1) check_update();
      else if (update_valid !== 1'b0) error("update_valid_o unknown");
      if (drain_out === 1'b1) check_drain();
      else if (drain_out !== 1'b0) error("drain_o unknown");
      if (lock_lost === 1'b1) begin
        if (lock_lost_due.size() == 0) error("lock_lost_o without a CODE_LOCK fall");
        else void'(lock_lost_due.pop_front());
        count("lock_lost_pulse");
      end else if (lock_lost !== 1'b0) begin
        error("lock_lost_o unknown");
      end
      check_overdue();
      check_status(int'(cycle % NumChans));
    end

    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "ERROR: watchdog expired in %s", test_name);

    // Reset, with an access in the first cycle after it
    if (reset_request) begin
      if (rst_n) begin
        rst_n <= 1'b0;
        apb_req <= '0;
        job_valid <= 1'b0;
        dump_valid <= 1'b0;
        drain_in <= 1'b0;
        clear_bench();
        count("reset");
        return;
      end
      if (reset_cycles != 0) begin
        reset_cycles--;
        return;
      end
      reset_request = 1'b0;
      rst_n <= 1'b1;
      round_base = cycle;
      if (access_after_reset) begin
        host_queue.push_front('{1'b0, chan_address(3, 1), '0, 4'h0, 3, 1'b1});
        host_queue.push_front('{1'b1, chan_address(3, 1), 32'h0A01_2345, 4'hF, 3, 1'b1});
        count("access_after_reset");
      end
    end
    if (!rst_n && !reset_request) begin
      if (power_on_cycles != 0) begin
        power_on_cycles--;
        return;
      end
      rst_n <= 1'b1;
      round_base = cycle;
      host_queue.push_front('{1'b0, GlobalBase, '0, 4'h0, -1, 1'b1});
      count("access_after_power_on");
    end

    // Jobs: one per slot, slot k of every slice
    job_valid <= 1'b0;
    for (int s = 0; s < Slices; s++) begin
      bz_slot_job_t noise = job_noise(0);
      noise.start = pick(2) == 1;
      noise.stop = pick(2) == 1;
      noise.settings = pick(2) == 1;
      noise.mode = bz_slot_mode_e'(pick(3));
      job[s] <= noise;
    end
    if (cycle >= round_base && (cycle - round_base) % SlotCycles == 0) begin
      int unsigned slot = int'((cycle - round_base) / SlotCycles);
      if (slot == Slots) begin
        round_base = cycle;
        slot = 0;
        block++;
        round_count++;
      end
      job_valid <= 1'b1;
      for (int s = 0; s < Slices; s++) job[s] <= make_job(s * Slots + slot);
      if (slot == Slots - 1) begin
        planned_t plan;
        plan.cycle = cycle + SlotCycles + 8 * Slices - 7 + dump_phase + pick(7);
        plan.drain = 1'b1;
        plan_dump(plan);
      end
    end

    // Dumps of the slots just closed, one slice every 8 cycles at the
    // most, and the round's drain behind its last dump. Jitter moves the
    // dumps off the 8-cycle grid.
    dump_valid <= 1'b0;
    dump <= make_noise_dump();
    drain_in <= 1'b0;
    if (dump_plan.size() != 0 && dump_plan[0].cycle <= cycle) begin
      if (dump_plan[0].drain) begin
        drain_t entry;
        void'(dump_plan.pop_front());
        entry.cycle = cycle;
        entry.last_order = order;
        drains.push_back(entry);
        drain_in <= 1'b1;
        count("drain");
      end else if (cycle >= dump_free) begin
        planned_t plan = dump_plan.pop_front();
        if (plan.overtaken) begin
          record = make_dump(plan.channel, plan.block);
          record.generation = plan.generation;
          dumps_sent++;
          if (cycle < last_dump_sent + 8) error("bench drove two dumps closer than 8 cycles");
          last_dump_sent = cycle;
          if (generation[plan.channel] != plan.generation) begin
            if (start_job_cycle[plan.channel] != cycle) error("overtaken dump driven after its START");
            model_overtaken(record, 0);
          end else begin
            overtaken_pending[plan.channel] = 1'b1;
            overtaken_dump[plan.channel] = record;
            overtaken_cycle[plan.channel] = cycle;
          end
          dump <= record;
          dump_valid <= 1'b1;
          dump_free = cycle + 8;
        end else if (!chance(gap_percent)) begin
          record = make_dump(plan.channel, plan.block);
          model_dump(record);
          dump <= record;
          dump_valid <= 1'b1;
          dump_free = cycle + 8;
          if (chance(jitter_percent)) begin
            dump_free = dump_free + 1 + pick(5);
            count("jitter");
          end
        end
      end
    end

    // Host
    pending_step();
    if (chance(host_percent)) host_random();
    host_step();
  endtask

  function automatic bz_dump_t make_noise_dump();
    bz_dump_t record;
    record = '0;
    record.channel = 6'($urandom);
    record.data_end = pick(2) == 1;
    record.pilot_end = pick(2) == 1;
    record.data_length = 5'($urandom);
    record.end_index = {$urandom, $urandom};
    record.sums[TAP_PILOT_PROMPT].i = $urandom;
    return record;
  endfunction

  always @(negedge clk) engine_step();

  //--------------------------------------------------------------------------
  // Test sequencing
  //--------------------------------------------------------------------------

  task automatic wait_cycles(longint unsigned cycles);
    longint unsigned deadline = cycle + cycles;
    while (cycle < deadline) @(negedge clk);
  endtask

  task automatic wait_rounds(int unsigned rounds);
    longint unsigned deadline = round_count + rounds;
    while (round_count < deadline) @(negedge clk);
  endtask

  task automatic wait_host();
    while (host_queue.size() != 0 || host_state != 0) @(negedge clk);
  endtask

  task automatic wait_commands();
    bit busy = 1'b1;
    while (busy) begin
      busy = 1'b0;
      for (int c = 0; c < NumChans; c++) begin
        if (command[c] != CMD_IDLE || chan_pending[c]) busy = 1'b1;
      end
      @(negedge clk);
    end
  endtask

  // Stop the dumps and wait deadline every output they owe is out
  task automatic drain_traffic();
    traffic_on = 1'b0;
    host_percent = 0;
    wait_rounds(2);
    while (!all_quiet() || drains.size() != 0) @(negedge clk);
    wait_host();
  endtask

  // Counters and every channel's registers against the model, all settled
  task automatic check_registers();
    for (int w = 0; w < 3; w++) host_push(1'b0, GlobalBase + 4 * w, '0, 4'h0, -1, 1'b1);
    for (int c = 0; c < NumChans; c++) begin
      if (bz_lm_status(model, c, StRateValid) == 0) begin
        host_push(1'b0, chan_address(c, WordStatus), '0, 4'h0, c,
                  bz_lm_status(model, c, StStarted) != 0);
        continue;
      end
      for (int w = WordStatus; w <= WordCodeRateHigh; w++) begin
        host_push(1'b0, chan_address(c, w), '0, 4'h0, c, 1'b1);
      end
    end
    wait_host();
    count("register_sweep");
  endtask

  function automatic void set_signal(int channel, real amplitude, real noise);
    signal[channel].present = 1'b1;
    signal[channel].amplitude = amplitude;
    signal[channel].noise = noise;
    signal[channel].pilot_share = 0.5;
    signal[channel].code_error = (real'(pick(1000)) - 500.0) / 2000.0;
    signal[channel].phase = real'(pick(1000)) / 1000.0;
    signal[channel].frequency = (real'(pick(1000)) - 500.0) * 1.0e-8;
  endfunction

  function automatic void init_bench();
    model = bz_lm_new(NumChans);
    for (int c = 0; c < NumChans; c++) begin
      chan_pending[c] = 1'b0;
      generation[c] = 4'($urandom);
      data_length[c] = 5'($urandom_range(20, 1));
      pilot_length[c] = 5'($urandom_range(20, 1));
      data_wiped[c] = pick(2) == 1;
      pilot_wiped[c] = pick(2) == 1;
      set_signal(c, 2.0 ** real'($urandom_range(26, 6)), 0.0);
      signal[c].noise = signal[c].amplitude / real'($urandom_range(40, 1));
      random_start_rates(c, 1'b0);
      last_activity[c] = 0;
      command[c] = CMD_IDLE;
      data_bit[c] = 0;
      bit_position[c] = 0;
      data_sign[c] = 1.0;
      data_only[c] = 1'b0;
      overtaken_pending[c] = 1'b0;
    end
    // Dumps keep 8 cycles apart, in a phase to the jobs given by the seed
    dump_phase = seed % 8;
    // The block count passes 2^26 early, so the low 32 bits of the end
    // index wrap during the test
    block = 64'h0000_0000_03FF_FFF0 + pick(8);
    for (int s = 0; s < Slices; s++) job[s] = '0;
  endfunction

  `include "bz_tb_loop_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    init_bench();
    run_test(test_name);
    drain_traffic();
    check_registers();
    if (drains_seen == 0) error("no drain passed on");
    $display("INFO: %s: %0d dumps, %0d updates, worst update latency %0d cycles (limit %0d)",
             test_name, dumps_sent, updates_seen, worst_latency, UpdateLimit);
    $display("INFO: %s: dumps in phase %0d of the 8-cycle grid after each job", test_name,
             dump_phase);
    $display("INFO: %s: %0d accesses, %0d with PSLVERR, worst wait %0d cycles", test_name,
             accesses_done, slverr_seen, worst_wait);
    foreach (coverage[name]) $display("INFO: covered %s %0d", name, coverage[name]);
    if (worst_latency > UpdateLimit) error("update latency over the limit");
    if (error_count == 0) $display("TEST PASSED loop_proc %s seed=%0d", test_name, seed);
    $finish;
  end
endmodule

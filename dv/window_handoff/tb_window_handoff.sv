// Acquisition handoff through the channel window into the scheduler's command table
module tb_window_handoff;
  import bz_pkg::*;
  import bz_acq_pkg::*;

  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
  localparam int Slices = Cfg.num_slices;
  localparam int Slots = Cfg.chans_per_slice;
  localparam int NumChans = Slices * Slots;
  localparam int SlotBits = $clog2(Slots);
  localparam int NumWords = 23;
  localparam int AccessBound = 40;

  // The scheduler stand-in visits one slot every four cycles, so a block
  // lasts one sweep of the twelve slots
  localparam int SlotPeriod = 4;
  localparam int RoundCycles = Slots * SlotPeriod;
  localparam int FirstBlock = 1000;

  localparam int WordCode = 0;
  localparam int WordDataTaps = 2;
  localparam int WordDataInit = 3;
  localparam int WordPilotTaps = 4;
  localparam int WordPilotInit = 5;
  localparam int WordStages = 6;
  localparam int WordCarrierRate = 10;
  localparam int WordCodeRateLo = 11;
  localparam int WordCodeRateHi = 12;
  localparam int WordCodeChip = 14;
  localparam int WordCodeFraction = 15;
  localparam int WordTargetBlock = 18;
  localparam int WordCommand = 19;
  localparam int WordStatus = 20;
  localparam int WordDataState = 21;
  localparam int WordPilotState = 22;

  // The START leaves 97 cycles after the take with the read port free. The
  // stand-in's blocks are 48 cycles long, so a handoff target lies this many
  // blocks further out than the engine's four-block lead would put it.
  localparam int StartCycles = 97;
  localparam int PrepareBlocks = 3;

  localparam int MaxCycles = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Scheduler stand-in
  int tick;
  logic select, diff, decide;
  logic [SlotBits-1:0] sweep_slot;
  logic [SlotBits-1:0] lane_slot[Slices];
  logic [31:0] block;

  assign tick = cycle % RoundCycles;
  assign sweep_slot = SlotBits'(tick / SlotPeriod);
  assign select = (tick % SlotPeriod) == 0;
  assign diff = (tick % SlotPeriod) == 1;
  assign decide = (tick % SlotPeriod) == 2;
  assign block = 32'(FirstBlock + cycle / RoundCycles);

  // One round can be marked as the first of a time-lost run
  logic lost_valid = 1'b0;
  logic [31:0] lost_block;
  logic round_lost;
  assign round_lost = lost_valid && (block == lost_block);

  // Units under test
  bz_apb_req_t req;
  bz_apb_rsp_t rsp;
  logic cmd_valid;
  bz_chan_cmd_t cmd;
  bz_chan_status_t status[NumChans];
  logic synced[NumChans], sync_lost[NumChans], pattern_busy[NumChans];
  logic shadow_rd_en;
  logic [ChanBits-1:0] shadow_rd_channel;
  logic [4:0] shadow_rd_word;
  logic [31:0] shadow_rd_data;
  logic code_valid[Slices], code_ready[Slices];
  bz_code_write_t code_write;
  logic ho_valid, ho_ready, answer_valid;
  logic ho_cancel = 1'b0;
  bz_acq_handoff_t ho;
  bz_acq_handoff_result_t answer;
  logic [NumChans-1:0] load_request;
  bz_cmd_op_e load_opcode[NumChans];
  logic load_done;
  logic [ChanBits-1:0] load_channel;
  logic fetch[Slices];
  logic [SlotBits-1:0] fetch_slot[Slices];
  logic cmd_rejected;

  for (genvar c = 0; c < NumChans; c++) begin : g_channel
    assign synced[c] = 1'b0;
    assign sync_lost[c] = 1'b0;
    assign pattern_busy[c] = 1'b0;
  end

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    assign lane_slot[s] = sweep_slot;
    assign fetch[s] = 1'b0;
    assign fetch_slot[s] = '0;
  end

  bz_host_chan #(.Cfg(Cfg)) u_window (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_req_i(req),
      .apb_rsp_o(rsp),
      .cmd_valid_o(cmd_valid),
      .cmd_o(cmd),
      .chan_status_i(status),
      .synced_i(synced),
      .sync_lost_i(sync_lost),
      .shadow_rd_en_i(shadow_rd_en),
      .shadow_rd_channel_i(shadow_rd_channel),
      .shadow_rd_word_i(shadow_rd_word),
      .shadow_rd_data_o(shadow_rd_data),
      .pattern_write_valid_o(),
      .pattern_write_o(),
      .pattern_write_ready_i(1'b1),
      .pattern_busy_i(pattern_busy),
      .code_write_valid_o(code_valid),
      .code_write_o(code_write),
      .code_write_ready_i(code_ready),
      .handoff_valid_i(ho_valid),
      .handoff_ready_o(ho_ready),
      .handoff_i(ho),
      .handoff_cancel_i(ho_cancel),
      .handoff_result_valid_o(answer_valid),
      .handoff_result_o(answer)
  );

  bz_sched_cmd #(.Cfg(Cfg)) u_table (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cmd_valid_i(cmd_valid),
      .cmd_i(cmd),
      .select_i(select),
      .diff_i(diff),
      .decide_i(decide),
      .lane_slot_i(lane_slot),
      .round_block_i(block),
      .time_lost_i(round_lost),
      .load_request_o(load_request),
      .load_opcode_o(load_opcode),
      .load_done_i(load_done),
      .load_channel_i(load_channel),
      .applied_o(),
      .stop_o(),
      .active_before_o(),
      .active_after_o(),
      .generation_before_o(),
      .generation_after_o(),
      .rate_offset_o(),
      .chan_status_o(status),
      .cmd_rejected_o(cmd_rejected),
      .channel_stopped_o()
  );

  bz_cmd_loader #(.Cfg(Cfg)) u_loader (
      .clk_i(clk),
      .rst_ni(rst_n),
      .request_i(load_request),
      .opcode_i(load_opcode),
      .done_o(load_done),
      .done_channel_o(load_channel),
      .shadow_rd_en_o(shadow_rd_en),
      .shadow_rd_channel_o(shadow_rd_channel),
      .shadow_rd_word_o(shadow_rd_word),
      .shadow_rd_data_i(shadow_rd_data),
      .rd_en_i(fetch),
      .rd_slot_i(fetch_slot),
      .start_ctx_o(),
      .integ_cfg_o(),
      .sync_set_o()
  );

  // Event records, each stamped with the cycle it was seen in
  int take_cycle = -1;
  int write_cycle = -1;
  logic writing_seen = 1'b0;
  int answer_cycle = -1;
  int answers = 0;
  bz_acq_handoff_result_t answer_seen;
  int command_cycle[NumChans];
  int start_cycle[NumChans];
  int starts[NumChans];
  bz_chan_cmd_t start_cmd[NumChans];
  logic [31:0] start_target[NumChans];
  bit start_waiting[NumChans];
  int start_resolve[NumChans];
  bz_cmd_result_e start_outcome[NumChans];
  bit pending_at_take;
  int code_cycle[NumChans];
  int code_writes[NumChans];
  int rejected = 0;
  int pready_cycles[$];
  logic [31:0] loaded_word[NumChans][NumWords];
  logic [31:0] start_image[NumChans][NumWords];
  int start_loads[NumChans];
  logic read_due = 1'b0;
  logic [ChanBits-1:0] read_channel;
  logic [4:0] read_word;

  initial begin
    for (int c = 0; c < NumChans; c++) begin
      command_cycle[c] = -1;
      start_cycle[c] = -1;
      starts[c] = 0;
      start_waiting[c] = 0;
      start_resolve[c] = -1;
      start_outcome[c] = RESULT_NONE;
      code_cycle[c] = -1;
      code_writes[c] = 0;
      start_loads[c] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (ho_valid && ho_ready) begin
        take_cycle = cycle;
        pending_at_take = status[ho.channel].pending;
      end
      if (u_window.ho_writing && !writing_seen) write_cycle = cycle;
      writing_seen = u_window.ho_writing;
      if (answer_valid) begin
        answer_cycle = cycle;
        answer_seen = answer;
        answers++;
      end
      if (cmd_valid) begin
        command_cycle[cmd.channel] = cycle;
        if (cmd.opcode == CMD_START) begin
          start_cycle[cmd.channel] = cycle;
          start_cmd[cmd.channel] = cmd;
          starts[cmd.channel]++;
        end
      end

      // A loaded START resolves at the first decide of its slot in its
      // target block, or at once as late when the target has passed, or as
      // lost in a time-lost round before its target
      if (decide) begin
        for (int s = 0; s < Slices; s++) begin
          automatic int c = s * Slots + int'(sweep_slot);
          automatic int lead = int'(start_target[c] - block);
          if (start_waiting[c] && round_lost && lead > 0) begin
            start_waiting[c] = 0;
            start_resolve[c] = cycle;
            start_outcome[c] = RESULT_START_LOST;
          end else if (start_waiting[c] && lead <= 0) begin
            start_waiting[c] = 0;
            start_resolve[c] = cycle;
            start_outcome[c] = (lead == 0) ? RESULT_APPLIED : RESULT_LATE;
          end
        end
      end
      for (int s = 0; s < Slices; s++) begin
        if (code_valid[s] && code_ready[s]) begin
          code_cycle[code_write.channel] = cycle;
          code_writes[code_write.channel]++;
        end
      end
      if (cmd_rejected) rejected++;
      if (rsp.pready) pready_cycles.push_back(cycle);

      // Loader's view of the shadows, data one cycle after the read
      if (read_due) loaded_word[read_channel][read_word] = shadow_rd_data;
      read_due = shadow_rd_en;
      read_channel = shadow_rd_channel;
      read_word = shadow_rd_word;
      if (load_done && load_opcode[load_channel] == CMD_START) begin
        start_image[load_channel] = loaded_word[load_channel];
        start_loads[load_channel]++;
        start_waiting[load_channel] = 1;
        start_target[load_channel] = start_cmd[load_channel].target_block;
      end
    end
  end

  // Checks
  int errors = 0;
  string test;
  int seed = 1;
  int count = 300;

  // Code RAM ready, random while a random test runs
  bit code_ready_random = 0;
  bit trace = $test$plusargs("trace");
  always @(posedge clk) begin
    for (int s = 0; s < Slices; s++) code_ready[s] <= !code_ready_random || $urandom_range(3) != 0;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  initial begin
    #(MaxCycles * 10);
    $display("ERROR: watchdog after %0d cycles", MaxCycles);
    $fatal(1, "watchdog");
  end

  // Shadow model of the specification
  logic [31:0] shadow[NumChans][NumWords];
  bit written[NumChans];

  function automatic logic [31:0] shadow_mask(int word);
    case (word)
      0: return 32'h0003_3FFF;
      1: return 32'h1FFF_1FFF;
      6: return 32'h0000_FFFF;
      9: return 32'h007F_7F7F;
      12: return 32'h0000_00FF;
      14: return 32'h0000_3FFF;
      16: return 32'hFFFF_1F1F;
      17: return 32'h017F_017F;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit start_word(int word);
    return word <= 16 || word == 21 || word == 22;
  endfunction

  function automatic void model_touch(int channel);
    if (!written[channel]) begin
      for (int w = 0; w < NumWords; w++) shadow[channel][w] = '0;
      written[channel] = 1;
    end
  endfunction

  function automatic void model_write(int channel, int word, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] merged;
    model_touch(channel);
    merged = shadow[channel][word];
    for (int b = 0; b < 4; b++) if (strobe[b]) merged[b*8+:8] = data[b*8+:8];
    shadow[channel][word] = merged & shadow_mask(word);
  endfunction

  // LFSR states for a START at code_chip, by stepping each register
  function automatic logic [15:0] stepped_state(logic [15:0] taps, logic [15:0] init, int stages,
                                                int steps);
    logic [15:0] mask = 16'((17'h1 << stages) - 1);
    logic [15:0] state = init & mask;
    for (int n = 0; n < steps; n++) begin
      logic feedback = 1'b0;
      for (int b = 0; b < stages; b++) feedback ^= state[b] & taps[b];
      state = {state[14:0], feedback} & mask;
    end
    return state;
  endfunction

  function automatic logic [31:0] pair_state(logic [31:0] taps, logic [31:0] init,
                                             logic [7:0] stages, int code_chip, int length);
    int steps = (code_chip >= 2 ? code_chip - 2 : code_chip + length - 2) % 16384;
    return {stepped_state(taps[31:16], init[31:16], int'(stages[7:4]) + 1, steps),
            stepped_state(taps[15:0], init[15:0], int'(stages[3:0]) + 1, steps)};
  endfunction

  function automatic void model_handoff(bz_acq_handoff_t h);
    int channel = int'(h.channel);
    int length;
    model_touch(channel);
    length = int'(shadow[channel][WordCode][13:0]);
    shadow[channel][WordDataState] = pair_state(shadow[channel][WordDataTaps],
        shadow[channel][WordDataInit], shadow[channel][WordStages][7:0], int'(h.code_chip), length);
    shadow[channel][WordPilotState] = pair_state(shadow[channel][WordPilotTaps],
        shadow[channel][WordPilotInit], shadow[channel][WordStages][15:8], int'(h.code_chip),
        length);
    shadow[channel][WordCarrierRate] = h.carrier_rate;
    shadow[channel][WordCodeRateLo] = h.code_rate[31:0];
    shadow[channel][WordCodeRateHi] = 32'(h.code_rate[39:32]);
    shadow[channel][WordCodeChip] = 32'(h.code_chip);
    shadow[channel][WordCodeFraction] = h.code_fraction;
    shadow[channel][WordTargetBlock] = h.target_block;
  endfunction

  function automatic bz_acq_handoff_t random_handoff(int channel, logic [31:0] target);
    bz_acq_handoff_t h;
    h.channel = ChanBits'(channel);
    h.target_block = target;
    h.carrier_rate = $urandom;
    h.code_rate = {8'($urandom), 32'($urandom)};
    h.code_chip = 14'($urandom);
    h.code_fraction = $urandom;
    return h;
  endfunction

  function automatic int decide_cycle(int channel, logic [31:0] target);
    return (int'(target) - FirstBlock) * RoundCycles + (channel % Slots) * SlotPeriod + 2;
  endfunction

  function automatic logic [31:0] shadow_address(int channel, int word);
    return 32'h0000_4000 + 32'h80 * channel + 4 * word;
  endfunction

  function automatic logic [31:0] code_address(int channel, int word);
    return 32'h0001_0000 + 32'h400 * channel + 4 * word;
  endfunction

  // Bus
  typedef struct {
    logic write;
    logic [31:0] address;
    logic [31:0] wdata;
    logic [3:0] strobe;
    logic error;
    logic [31:0] rdata;
    int setup;
    int done;
    int waits;
  } transfer_t;

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // The setup phase is in the current cycle, and the task returns in the
  // cycle after PREADY so that a following transfer runs back to back
  task automatic apb(input logic write, input logic [31:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output transfer_t t);
    t.write = write;
    t.address = address;
    t.wdata = data;
    t.strobe = write ? strobe : 4'h0;
    req.paddr = address;
    req.pwrite = write;
    req.pwdata = data;
    req.pstrb = t.strobe;
    req.pprot = '0;
    req.psel = 1'b1;
    req.penable = 1'b0;
    t.setup = cycle;
    t.waits = 0;
    step();
    req.penable = 1'b1;
    while (!rsp.pready) begin
      step();
      t.waits++;
    end
    t.error = rsp.pslverr;
    t.rdata = rsp.prdata;
    t.done = cycle;
    if (t.waits > AccessBound) begin
      fail($sformatf("access to 0x%05h waited %0d cycles, bound %0d", address, t.waits, AccessBound));
    end
    step();
    req.psel = 1'b0;
    req.penable = 1'b0;
  endtask

  task automatic write_shadow(int channel, int word, logic [31:0] data);
    transfer_t t;
    apb(1'b1, shadow_address(channel, word), data, 4'hF, t);
    if (t.error) fail($sformatf("write to channel %0d word %0d ended with PSLVERR", channel, word));
    else model_write(channel, word, data, 4'hF);
  endtask

  task automatic command(int channel, bz_cmd_op_e opcode, output transfer_t t);
    apb(1'b1, shadow_address(channel, WordCommand), 32'(opcode), 4'h1, t);
    if (t.error) fail($sformatf("COMMAND to channel %0d ended with PSLVERR", channel));
  endtask

  task automatic read_status(int channel, output bz_chan_status_t value);
    transfer_t t;
    apb(1'b0, shadow_address(channel, WordStatus), '0, 4'h0, t);
    if (t.error) fail($sformatf("STATUS read of channel %0d ended with PSLVERR", channel));
    value.active = t.rdata[0];
    value.pending = t.rdata[1];
    value.last_result = bz_cmd_result_e'(t.rdata[6:4]);
    value.generation = t.rdata[8+:GenBits];
  endtask

  task automatic check_shadows(int channel);
    transfer_t t;
    for (int w = 0; w < NumWords; w++) begin
      if (w == WordCommand || w == WordStatus) continue;
      apb(1'b0, shadow_address(channel, w), '0, 4'h0, t);
      if (t.error || t.rdata !== (written[channel] ? shadow[channel][w] : 32'h0)) begin
        fail($sformatf("channel %0d word %0d reads 0x%08h (error %0d), model 0x%08h", channel, w,
                       t.rdata, t.error, written[channel] ? shadow[channel][w] : 32'h0));
      end
    end
  endtask

  task automatic wait_quiet();
    int limit = cycle + 200 * RoundCycles;
    bit busy;
    do begin
      step();
      busy = ho_valid || (u_window.u_handoff.state_q != 0);
      for (int c = 0; c < NumChans; c++) if (status[c].pending) busy = 1;
      if (cycle > limit) begin
        fail("commands still pending after 200 blocks");
        return;
      end
    end while (busy);
  endtask

  // Handoff port
  task automatic offer(input bz_acq_handoff_t h, output int offered, output int taken);
    int limit = cycle + 400;
    ho = h;
    ho_valid = 1'b1;
    offered = cycle;
    do begin
      step();
      if (cycle > limit) begin
        fail($sformatf("handoff to channel %0d not taken in 400 cycles", h.channel));
        break;
      end
    end while (take_cycle != cycle - 1);
    taken = cycle - 1;
    ho_valid = 1'b0;
  endtask

  task automatic await_answer(input int after, output bz_acq_handoff_result_t result, output int at);
    int limit = cycle + 40 * RoundCycles;
    while (answer_cycle <= after) begin
      step();
      if (cycle > limit) begin
        fail($sformatf("no handoff answer after the take in cycle %0d", after));
        result = '0;
        at = -1;
        return;
      end
    end
    result = answer_seen;
    at = answer_cycle;
  endtask

  function automatic string answer_name(bz_acq_handoff_result_t r);
    if (r == '{applied: 1'b1, default: 1'b0}) return "applied";
    if (r == '{late: 1'b1, default: 1'b0}) return "late";
    if (r == '{busy: 1'b1, default: 1'b0}) return "busy";
    if (r == '{lost: 1'b1, default: 1'b0}) return "lost";
    if (r == '{withdrawn: 1'b1, default: 1'b0}) return "withdrawn";
    if (r == '{pending: 1'b1, default: 1'b0}) return "pending";
    return $sformatf("invalid %b", r);
  endfunction

  // State of one handoff between its offer and its check
  typedef struct {
    bz_acq_handoff_t h;
    int offered;
    int taken;
    int starts;
    int loads;
    int answers;
    logic [31:0] image[NumWords];
  } trial_t;

  function automatic void trial_begin(bz_acq_handoff_t h, output trial_t trial);
    int channel = int'(h.channel);
    trial.h = h;
    trial.starts = starts[channel];
    trial.loads = start_loads[channel];
    trial.answers = answers;
  endfunction

  // At the take, the model gets the handoff's words, which are then what the
  // START must carry
  function automatic void trial_taken(inout trial_t trial, input bit refused);
    int channel = int'(trial.h.channel);
    if (!refused) model_handoff(trial.h);
    for (int w = 0; w < NumWords; w++) trial.image[w] = written[channel] ? shadow[channel][w] : '0;
  endfunction

  // Answer and START of an accepted handoff. The answer must follow the
  // START's resolution within three cycles.
  task automatic check_started(trial_t trial, string expected, int resolved);
    int channel = int'(trial.h.channel);
    bz_acq_handoff_result_t result;
    int at;
    await_answer(trial.taken, result, at);
    if (answer_name(result) != expected) begin
      fail($sformatf("handoff to channel %0d answered %s, expected %s", channel, answer_name(result),
                     expected));
    end
    if (resolved < 0) resolved = start_resolve[channel];
    if (expected != (start_outcome[channel] == RESULT_APPLIED ? "applied" :
                     start_outcome[channel] == RESULT_START_LOST ? "lost" : "late")) begin
      fail($sformatf("START to channel %0d resolved %s in the scheduler model, expected %s", channel,
                     start_outcome[channel].name(), expected));
    end
    if (resolved <= trial.taken || at < resolved + 1 || at > resolved + 3) begin
      fail($sformatf("handoff to channel %0d answered in cycle %0d, its START resolved in cycle %0d",
                     channel, at, resolved));
    end
    if (starts[channel] != trial.starts + 1) begin
      fail($sformatf("handoff to channel %0d sent %0d STARTs", channel, starts[channel] - trial.starts));
    end else if (start_cmd[channel].target_block != trial.h.target_block || start_cmd[channel].offset != 0) begin
      fail($sformatf("START to channel %0d for block %0d offset %0d, handoff target %0d", channel,
                     start_cmd[channel].target_block, start_cmd[channel].offset, trial.h.target_block));
    end
    if (start_loads[channel] != trial.loads + 1) begin
      fail($sformatf("channel %0d: %0d START loads", channel, start_loads[channel] - trial.loads));
    end else begin
      for (int w = 0; w < NumWords; w++) begin
        if (start_word(w) && start_image[channel][w] !== trial.image[w]) begin
          fail($sformatf("START of channel %0d loaded word %0d = 0x%08h, handoff's 0x%08h", channel, w,
                         start_image[channel][w], trial.image[w]));
        end
      end
    end
    step();
    if (answers != trial.answers + 1) begin
      fail($sformatf("handoff to channel %0d got %0d answers", channel, answers - trial.answers));
    end
  endtask

  task automatic prepare_channels(int first, int last);
    for (int c = first; c <= last; c++) write_shadow(c, WordDataInit, $urandom);
  endtask

  // WR-1. A host COMMAND for the handoff's channel reaches the scheduler in
  // the cycle its START resolves (delta 0) or in the next cycle (delta 1).
  task automatic test_command_at_resolve();
    transfer_t t;
    int latency;
    int channels[6] = '{5, 5, 17, 30, 44, 44};
    int deltas[6] = '{0, 1, 0, 1, 0, 1};
    bz_cmd_op_e opcodes[6] = '{CMD_RATES, CMD_RATES, CMD_STOP, CMD_STOP, CMD_RATES, CMD_STOP};

    prepare_channels(0, NumChans - 1);
    write_shadow(47, WordTargetBlock, 32'd0);
    wait_quiet();
    command(47, CMD_STOP, t);
    latency = command_cycle[47] - t.setup;
    $display("COMMAND reaches the scheduler %0d cycles after its setup", latency);
    wait_quiet();

    for (int i = 0; i < 6; i++) begin
      int channel = channels[i];
      int resolve;
      trial_t trial;
      bz_chan_status_t state;
      bz_acq_handoff_t h = random_handoff(channel, block + 4 + PrepareBlocks);

      trial_begin(h, trial);
      offer(h, trial.offered, trial.taken);
      trial_taken(trial, 0);
      resolve = decide_cycle(channel, h.target_block);
      while (cycle < resolve + deltas[i] - latency) step();
      command(channel, opcodes[i], t);
      if (command_cycle[channel] != resolve + deltas[i]) begin
        fail($sformatf("host COMMAND reached the scheduler in cycle %0d, meant for %0d",
                       command_cycle[channel], resolve + deltas[i]));
      end
      check_started(trial, "applied", resolve);

      // The host's own command answers for itself, late at the next block
      wait_quiet();
      read_status(channel, state);
      if (!state.active || state.pending || state.last_result != RESULT_LATE) begin
        fail($sformatf("channel %0d after the host's late command: %p", channel, state));
      end
      $display("channel %0d, host %s reaching the scheduler %0d cycle(s) after the START's decide",
               channel, opcodes[i].name(), deltas[i]);
    end
  endtask

  // WR-2. A host shadow or code RAM write to the handoff's channel, set up
  // after the take in t: during the reads and the states (t+1 to t+88), in
  // each cycle of the eight shadow writes (t+89 to t+96) and while the START
  // is in flight. Every shadow write ends with PSLVERR, and a code RAM write
  // either reaches the RAM before the START or ends with PSLVERR.
  task automatic test_write_after_take();
    string kinds[4] = '{"CARRIER_RATE", "CODE_FRACTION bytes 0-1", "DATA_INIT", "code RAM"};
    int lags[11] = '{1, 5, 50, 88, 89, 91, 93, 95, 96, 97, 98};
    int refused[4] = '{0, 0, 0, 0};

    prepare_channels(0, NumChans - 1);
    wait_quiet();
    for (int kind = 0; kind < 4; kind++) begin
      for (int index = 0; index < 11; index++) begin
        int lag = lags[index];
        int channel = kind * 11 + index;
        int code_before = code_writes[channel];
        logic [31:0] value = $urandom;
        int word;
        logic [3:0] strobe;
        logic [31:0] address;
        trial_t trial;
        transfer_t t;
        bz_acq_handoff_t h = random_handoff(channel, block + 3 + PrepareBlocks);

        case (kind)
          0: begin word = WordCarrierRate; strobe = 4'hF; end
          1: begin word = WordCodeFraction; strobe = 4'h3; end
          2: begin word = WordDataInit; strobe = 4'hF; end
          default: begin word = 7; strobe = 4'hF; end
        endcase
        address = (kind == 3) ? code_address(channel, word) : shadow_address(channel, word);
        if (status[channel].active || status[channel].pending) fail($sformatf("channel %0d not idle", channel));

        trial_begin(h, trial);
        offer(h, trial.offered, trial.taken);
        trial_taken(trial, 0);
        while (cycle < trial.taken + lag) step();
        apb(1'b1, address, value, strobe, t);
        if (t.setup != trial.taken + lag) begin
          fail($sformatf("write set up in cycle %0d, meant for %0d", t.setup, trial.taken + lag));
        end
        check_started(trial, "applied", -1);
        if (kind != 3 && !t.error) begin
          fail($sformatf("%s write to channel %0d set up at t+%0d ended OKAY", kinds[kind], channel,
                         lag));
        end

        if (t.error) begin
          refused[kind]++;
          if (kind == 3 && code_writes[channel] != code_before) begin
            fail($sformatf("refused code RAM write to channel %0d reached the RAM", channel));
          end
        end else begin
          if (t.done >= start_cycle[channel]) begin
            fail($sformatf("%s write to channel %0d set up at t+%0d ended OKAY in cycle %0d, after its START in cycle %0d",
                           kinds[kind], channel, lag, t.done, start_cycle[channel]));
          end
          if (kind == 3) begin
            if (code_writes[channel] != code_before + 1 || code_cycle[channel] >= start_cycle[channel]) begin
              fail($sformatf("code RAM write to channel %0d ended OKAY but reached the RAM in cycle %0d",
                             channel, code_cycle[channel]));
            end
          end else begin
            model_write(channel, word, value, strobe);
          end
        end
        wait_quiet();
        check_shadows(channel);
      end
      $display("%s written at t+1 to t+98: %0d of 11 ended with PSLVERR, the START carried the handoff's words in all",
               kinds[kind], refused[kind]);
    end
  endtask

  // A host write set up in the very cycle of the take goes first and ends
  // OKAY, and the START carries what it wrote, LFSR states included. A
  // shadow write set up right after it ends with PSLVERR.
  task automatic test_write_at_take();
    string kinds[4] = '{"CARRIER_RATE", "CODE_FRACTION bytes 0-1", "DATA_INIT", "code RAM"};

    prepare_channels(0, NumChans - 1);
    wait_quiet();
    for (int kind = 0; kind < 4; kind++) begin
      int channel = 3 + 9 * kind;
      int code_before = code_writes[channel];
      logic [31:0] value = $urandom;
      int word;
      logic [3:0] strobe;
      logic [31:0] address;
      trial_t trial;
      transfer_t t;
      transfer_t after;
      bz_acq_handoff_t h = random_handoff(channel, block + 3 + PrepareBlocks);

      case (kind)
        0: begin word = WordCarrierRate; strobe = 4'hF; end
        1: begin word = WordCodeFraction; strobe = 4'h3; end
        2: begin word = WordDataInit; strobe = 4'hF; end
        default: begin word = 7; strobe = 4'hF; end
      endcase
      address = (kind == 3) ? code_address(channel, word) : shadow_address(channel, word);

      trial_begin(h, trial);
      fork
        offer(h, trial.offered, trial.taken);
        begin
          apb(1'b1, address, value, strobe, t);
          apb(1'b1, shadow_address(channel, WordPilotInit), $urandom, 4'hF, after);
        end
      join
      if (t.setup != trial.taken) begin
        fail($sformatf("%s write set up in cycle %0d, take in %0d", kinds[kind], t.setup, trial.taken));
      end
      if (t.error) begin
        fail($sformatf("%s write to channel %0d set up with the take ended with PSLVERR", kinds[kind], channel));
      end
      if (!after.error) begin
        fail($sformatf("shadow write to channel %0d set up in cycle %0d after the take ended OKAY", channel,
                       after.setup));
      end
      if (kind == 3) begin
        if (code_writes[channel] != code_before + 1) fail($sformatf("code RAM write to channel %0d lost", channel));
      end else begin
        model_write(channel, word, value, strobe);
      end
      trial_taken(trial, 0);
      check_started(trial, "applied", -1);
      if (kind == 3 && code_cycle[channel] >= start_cycle[channel]) begin
        fail($sformatf("code RAM write to channel %0d reached the RAM in cycle %0d, its START left in %0d",
                       channel, code_cycle[channel], start_cycle[channel]));
      end
      wait_quiet();
      check_shadows(channel);
      $display("%s write set up with the take in cycle %0d ended OKAY in cycle %0d, START in cycle %0d",
               kinds[kind], trial.taken, t.done, start_cycle[channel]);
    end
  endtask

  // WR-4. COMMAND writes back to back to other channels, with the handoff
  // offered at eight successive cycles into the stream
  task automatic test_command_stream();
    int worst = 0;

    prepare_channels(0, NumChans - 1);
    for (int c = 40; c < NumChans; c++) write_shadow(c, WordTargetBlock, 32'd0);
    wait_quiet();
    for (int phase = 0; phase < 8; phase++) begin
      int channel = 8 + phase;
      int stream_end = -1;
      trial_t trial;
      bz_acq_handoff_t h = random_handoff(channel, block + 4 + PrepareBlocks);

      trial_begin(h, trial);
      fork
        begin
          transfer_t t;
          for (int i = 0; i < 30; i++) command(40 + i % 8, (i % 3 == 0) ? CMD_SETTINGS : CMD_STOP, t);
          stream_end = cycle;
        end
        begin
          repeat (25 + phase) step();
          offer(h, trial.offered, trial.taken);
          trial_taken(trial, 0);
        end
      join
      // The take must come no later than the PREADY of the transfer in progress
      while (pready_cycles.size() > 0 && pready_cycles[0] < trial.offered) void'(pready_cycles.pop_front());
      if (pready_cycles.size() == 0 || trial.taken > pready_cycles[0] || trial.taken >= stream_end) begin
        fail($sformatf("handoff offered in cycle %0d during a COMMAND stream was taken in cycle %0d (stream ended %0d)",
                       trial.offered, trial.taken, stream_end));
      end
      if (trial.taken - trial.offered > worst) worst = trial.taken - trial.offered;
      check_started(trial, "applied", -1);
      wait_quiet();
    end
    $display("handoffs offered during COMMAND streams to other channels taken within %0d cycles, by the end of the transfer in progress",
             worst);
  endtask

  // A handoff to a channel with a pending command is refused at once and
  // changes nothing
  task automatic test_busy();
    int channels[3] = '{36, 23, 2};
    bz_cmd_op_e opcodes[3] = '{CMD_SETTINGS, CMD_START, CMD_RATES};

    prepare_channels(0, NumChans - 1);
    wait_quiet();
    for (int i = 0; i < 3; i++) begin
      int channel = channels[i];
      int commands_before;
      int rejected_before;
      bz_chan_status_t status_before, status_after;
      bz_acq_handoff_result_t result;
      int at;
      trial_t trial;
      transfer_t t;
      bz_acq_handoff_t h;

      write_shadow(channel, WordTargetBlock, block + 40);
      command(channel, opcodes[i], t);
      repeat (40) step();
      read_status(channel, status_before);
      if (!status_before.pending) fail($sformatf("channel %0d not pending before the busy handoff", channel));
      commands_before = command_cycle[channel];
      rejected_before = rejected;

      h = random_handoff(channel, block + 4 + PrepareBlocks);
      trial_begin(h, trial);
      offer(h, trial.offered, trial.taken);
      trial_taken(trial, 1);
      await_answer(trial.taken, result, at);
      if (answer_name(result) != "busy" || at != trial.taken + 1) begin
        fail($sformatf("handoff to pending channel %0d answered %s in cycle %0d, taken in %0d", channel,
                       answer_name(result), at, trial.taken));
      end
      repeat (6) step();
      if (command_cycle[channel] != commands_before || starts[channel] != trial.starts) begin
        fail($sformatf("busy handoff sent a command to channel %0d", channel));
      end
      if (rejected != rejected_before) fail($sformatf("busy handoff to channel %0d raised CMD_REJECTED", channel));
      if (answers != trial.answers + 1) fail("busy handoff answered more than once");
      read_status(channel, status_after);
      if (status_after != status_before) fail($sformatf("channel %0d STATUS %p after a busy handoff, before %p", channel, status_after, status_before));
      check_shadows(channel);
    end
    wait_quiet();
    $display("three handoffs to pending channels answered busy in the cycle after the take");
  endtask

  // A target already passed is answered late, as a host START is
  task automatic test_late();
    int offsets[3] = '{1, 5, 100000};

    prepare_channels(0, NumChans - 1);
    wait_quiet();
    for (int i = 0; i < 3; i++) begin
      int channel = 37 + i;
      int rejected_before;
      bz_chan_status_t state;
      trial_t trial;
      bz_acq_handoff_t h = random_handoff(channel, block - offsets[i]);

      rejected_before = rejected;
      trial_begin(h, trial);
      offer(h, trial.offered, trial.taken);
      trial_taken(trial, 0);
      check_started(trial, "late", -1);
      if (rejected != rejected_before + 1) begin
        fail($sformatf("late handoff START to channel %0d raised CMD_REJECTED %0d times", channel,
                       rejected - rejected_before));
      end
      read_status(channel, state);
      if (state.active || state.pending || state.last_result != RESULT_LATE) begin
        fail($sformatf("channel %0d after a late handoff: %p", channel, state));
      end
      check_shadows(channel);
    end
    $display("three handoffs for passed blocks answered late");
  endtask

  // A handoff START refused by a time-lost round before its target is
  // answered lost
  task automatic test_time_lost();
    prepare_channels(0, NumChans - 1);
    wait_quiet();
    for (int i = 0; i < 3; i++) begin
      int channel = 20 + 11 * i;
      int rejected_before;
      bz_chan_status_t state;
      trial_t trial;
      bz_acq_handoff_t h = random_handoff(channel, block + 6 + i + PrepareBlocks);

      rejected_before = rejected;
      trial_begin(h, trial);
      offer(h, trial.offered, trial.taken);
      trial_taken(trial, 0);
      lost_block = block + 2 + PrepareBlocks;
      lost_valid = 1'b1;
      check_started(trial, "lost", -1);
      lost_valid = 1'b0;
      if (rejected != rejected_before + 1) begin
        fail($sformatf("refused handoff START to channel %0d raised CMD_REJECTED %0d times",
                       channel, rejected - rejected_before));
      end
      read_status(channel, state);
      if (state.active || state.pending || state.last_result != RESULT_START_LOST) begin
        fail($sformatf("channel %0d after a refused handoff: %p", channel, state));
      end
    end
    $display("three handoffs refused by a time-lost round answered lost");
  endtask

  // A never-written channel reads 0 and the handoff zeroes it before its
  // own words, also while the host writes other never-written channels or
  // the channel itself
  task automatic test_zero_unwritten();
    int offered_at;
    trial_t trial;
    transfer_t t;
    bz_acq_handoff_t h;

    check_shadows(9);
    h = random_handoff(9, block + 4 + PrepareBlocks);
    trial_begin(h, trial);
    offer(h, trial.offered, trial.taken);
    trial_taken(trial, 0);
    check_started(trial, "applied", -1);
    check_shadows(9);

    h = random_handoff(21, block + 4 + PrepareBlocks);
    trial_begin(h, trial);
    fork
      offer(h, trial.offered, trial.taken);
      for (int w = 0; w < 8; w++) begin
        apb(1'b1, shadow_address(22, w), 32'hA500_0000 + w, 4'hF, t);
        if (t.error) fail("write to a never-written channel ended with PSLVERR");
        model_write(22, w, 32'hA500_0000 + w, 4'hF);
      end
    join
    trial_taken(trial, 0);
    check_started(trial, "applied", -1);
    check_shadows(21);
    check_shadows(22);

    h = random_handoff(33, block + 4 + PrepareBlocks);
    trial_begin(h, trial);
    offered_at = cycle;
    fork
      offer(h, trial.offered, trial.taken);
      begin
        repeat (5) step();
        apb(1'b1, shadow_address(33, WordDataInit), 32'h1234_5678, 4'hF, t);
        if (t.error) fail("write to the channel being zeroed ended with PSLVERR");
        if (take_cycle >= offered_at && take_cycle < t.done) begin
          fail($sformatf("host write to channel 33 in cycles %0d to %0d ended after the take in %0d (offered %0d)", t.setup, t.done, take_cycle, offered_at));
        end
        model_write(33, WordDataInit, 32'h1234_5678, 4'hF);
      end
    join
    trial_taken(trial, 0);
    check_started(trial, "applied", -1);
    check_shadows(33);
    $display("never-written channels zeroed by their handoffs");
  endtask

  // Random host accesses around handoffs. Channels 0 to 39 take handoffs
  // and host shadow accesses and commands, 40 to 47 host commands and code
  // RAM writes.
  task automatic test_random(int count);
    int applied = 0, late = 0, busy = 0, worst = 0, refused = 0, raced = 0;

    for (int c = 0; c < 40; c++) if (c % 7 != 3) write_shadow(c, WordDataInit, $urandom);
    for (int c = 40; c < NumChans; c++) write_shadow(c, WordTargetBlock, 32'd0);
    wait_quiet();

    for (int n = 0; n < count; n++) begin
      int channel = $urandom_range(39);
      bit expect_late = $urandom_range(99) < 15;
      int delay = $urandom_range(12);
      bz_acq_handoff_result_t trial_result;
      int trial_answer_at;
      int take_block;
      int accesses = $urandom_range(8);
      logic [31:0] target;
      trial_t trial;
      transfer_t done[$];
      bz_acq_handoff_t h;
      bit applied_handoff = 0;
      bit commanded = 0;
      bit refused_take;

      target = expect_late ? block - $urandom_range(1, 20) : block + $urandom_range(4, 7) + PrepareBlocks;
      h = random_handoff(channel, target);
      trial_begin(h, trial);
      code_ready_random = 1;
      fork
        begin
          repeat (delay) step();
          offer(h, trial.offered, trial.taken);
        end
        for (int a = 0; a < accesses; a++) begin
          int pick = $urandom_range(99);
          int other = ($urandom_range(99) < 40) ? channel : $urandom_range(39);
          int word = $urandom_range(19);
          transfer_t t;

          // TARGET_BLOCK is left to the handoffs, so that a host command for
          // the channel never waits for a far block
          if (word >= WordTargetBlock) word += 3;
          repeat ($urandom_range(3)) step();
          if (pick < 30) apb(1'b1, shadow_address(other, word), $urandom, 4'hF, t);
          else if (pick < 40) apb(1'b1, shadow_address(other, word), $urandom, 4'($urandom_range(1, 14)), t);
          else if (pick < 65) apb(1'b0, shadow_address(other, word), '0, 4'h0, t);
          else if (pick < 75) apb(1'b0, shadow_address($urandom_range(NumChans - 1), WordStatus), '0, 4'h0, t);
          else if (pick < 80) begin
            commanded = 1;
            apb(1'b1, shadow_address(channel, WordCommand), 32'($urandom_range(1) ? CMD_STOP : CMD_RATES), 4'h1, t);
          end else if (pick < 92) apb(1'b1, shadow_address($urandom_range(40, NumChans - 1), WordCommand),
                                  32'(CMD_STOP), 4'h1, t);
          else apb(1'b1, code_address($urandom_range(40, NumChans - 1), $urandom_range(255)), $urandom,
                   4'($urandom_range(1, 15)), t);
          if (t.waits > worst) worst = t.waits;
          done.push_back(t);
        end
      join
      code_ready_random = 0;

      // A host command for the channel that is still pending when the states
      // are ready refuses the handoff as busy, as one pending at the take does
      await_answer(trial.taken, trial_result, trial_answer_at);
      refused_take = pending_at_take || answer_name(trial_result) == "busy";
      take_block = FirstBlock + trial.taken / RoundCycles;
      if (!refused_take && (expect_late ? int'(target) >= take_block : int'(target) < take_block + 2 + PrepareBlocks)) begin
        fail($sformatf("target %0d too close to block %0d at the take", target, take_block));
      end

      // Replay the host's transfers around the take against the model
      for (int i = 0; i < done.size(); i++) begin
        transfer_t t = done[i];
        int c = int'(t.address[12:7]);
        int w = int'(t.address[6:2]);
        bit shadow_access = t.address[19:13] == 7'h02 && w != WordCommand && w != WordStatus;
        if (trace) $display("trace: handoff %0d taken %0d refused %0d; %s 0x%05h data 0x%08h strobe %h cycles %0d to %0d error %0d read 0x%08h",
                            channel, trial.taken, refused_take, t.write ? "write" : "read", t.address, t.wdata, t.strobe, t.setup, t.done, t.error, t.rdata);
        // The shadows change when the window writes them, after the states
        if (!applied_handoff && write_cycle > trial.taken && t.setup >= write_cycle) begin
          trial_taken(trial, refused_take);
          applied_handoff = 1;
        end
        if (shadow_access && c == channel && t.setup > trial.taken && t.write) begin
          // The START is pending from t+8 until its resolution in cycle p
          int p = start_resolve[channel];
          raced++;
          if (t.error && t.setup + 1 > p && !commanded) fail($sformatf("write to channel %0d set up in cycle %0d after its START resolved in %0d ended with PSLVERR", c, t.setup, p));
          if (!t.error && t.done - 1 <= p) fail($sformatf("write to channel %0d in cycles %0d to %0d ended OKAY, its START resolved in cycle %0d", c, t.setup, t.done, p));
          if (t.error) refused++;
          else model_write(c, w, t.wdata, t.strobe);
        end else if (shadow_access && t.write) begin
          if (t.error && !(c == channel && commanded)) begin
            fail($sformatf("write to idle channel %0d word %0d ended with PSLVERR", c, w));
          end
          if (!t.error) model_write(c, w, t.wdata, t.strobe);
        end else if (shadow_access) begin
          logic [31:0] expected = written[c] ? shadow[c][w] : '0;
          if (t.error || t.rdata !== expected) begin
            fail($sformatf("read of channel %0d word %0d in cycles %0d to %0d: 0x%08h error %0d, model 0x%08h (take %0d)",
                           c, w, t.setup, t.done, t.rdata, t.error, expected, trial.taken));
          end
        end else if (t.error) begin
          fail($sformatf("access to 0x%05h ended with PSLVERR", t.address));
        end
      end
      if (!applied_handoff) trial_taken(trial, refused_take);

      // A host command for the channel still pending at the take refuses it
      if (refused_take) begin
        if (!commanded) fail($sformatf("channel %0d pending at the take without a host command", channel));
        if (answer_name(trial_result) != "busy"
            || (pending_at_take ? trial_answer_at != trial.taken + 1
                                : trial_answer_at < trial.taken + StartCycles - 8)) begin
          fail($sformatf("handoff to pending channel %0d answered %s in cycle %0d, taken in %0d", channel,
                         answer_name(trial_result), trial_answer_at, trial.taken));
        end
        if (starts[channel] != trial.starts) fail($sformatf("busy handoff sent a START to channel %0d", channel));
        busy++;
      end else begin
        check_started(trial, expect_late ? "late" : "applied", -1);
        if (expect_late) late++;
        else applied++;
      end
      wait_quiet();
      if (n % 100 == 99) check_shadows(channel);
    end
    for (int c = 0; c < 40; c++) check_shadows(c);
    $display("%0d handoffs applied, %0d late and %0d busy among random host accesses, %0d host writes to the handoff channel after the take (%0d refused), longest access wait %0d cycles",
             applied, late, busy, raced, refused, worst);
  endtask


  // LFSR states that a handoff START carries, against stepping the registers
  // of the channel's own shadows, with chips near 0, near the code length and
  // in between. The START leaves exactly 97 cycles after the take.
  task automatic test_lfsr_states();
    int lengths[6] = '{10230, 1023, 16383, 128, 4092, 767};
    int cases = 0;

    for (int channel = 0; channel < 24; channel++) begin
      int length = channel < 6 ? lengths[channel] : $urandom_range(128, 16383);
      write_shadow(channel, WordCode, 32'(length) | ($urandom_range(3) << 16));
      write_shadow(channel, WordDataTaps, channel == 0 ? 32'h20A2_2021 : $urandom);
      write_shadow(channel, WordDataInit, channel == 0 ? 32'h3FFF_3FFF : $urandom);
      write_shadow(channel, WordPilotTaps, channel == 0 ? 32'h20A2_2021 : $urandom);
      write_shadow(channel, WordPilotInit, $urandom);
      write_shadow(channel, WordStages, channel == 0 ? 32'hDDDD : $urandom);
    end
    wait_quiet();
    for (int round = 0; round < 4; round++) begin
      for (int channel = 0; channel < 24; channel++) begin
        int length = int'(shadow[channel][WordCode][13:0]);
        int chips[4] = '{round, length - 1 - round, length / 2, $urandom_range(length - 1)};
        trial_t trial;
        bz_acq_handoff_t h = random_handoff(channel, block + 4 + PrepareBlocks);

        h.code_chip = 14'(chips[round]);
        trial_begin(h, trial);
        offer(h, trial.offered, trial.taken);
        trial_taken(trial, 0);
        check_started(trial, "applied", -1);
        if (start_cycle[channel] != trial.taken + StartCycles) begin
          fail($sformatf("handoff START to channel %0d left %0d cycles after the take, expected %0d",
                         channel, start_cycle[channel] - trial.taken, StartCycles));
        end
        check_shadows(channel);
        wait_quiet();
        cases++;
      end
    end
    $display("%0d handoff STARTs carried the stepped LFSR states, each sent %0d cycles after the take",
             cases, StartCycles);
  endtask

  // A cancel from the engine in each phase of a handoff. Up to the cycle the
  // states are ready (t+88) nothing is written or sent and the answer is
  // withdrawn in the next cycle. From the shadow writes on the START is sent
  // and the answer is pending once PENDING shows it, at t+100 at the
  // earliest. Either way the window takes the next handoff at once.
  task automatic cancel_handoff(int channel, int lag, string expected, int expected_lag);
    trial_t trial;
    bz_acq_handoff_result_t result;
    bz_chan_status_t state_before, state_after;
    int at;
    bz_acq_handoff_t h;

    read_status(channel, state_before);
    while (tick != 0) step();
    h = random_handoff(channel, block + 4 + PrepareBlocks);
    trial_begin(h, trial);
    offer(h, trial.offered, trial.taken);
    trial_taken(trial, expected == "withdrawn");
    while (cycle < trial.taken + lag) step();
    ho_cancel = 1'b1;
    await_answer(trial.taken, result, at);
    ho_cancel = 1'b0;
    if (answer_name(result) != expected || at != trial.taken + expected_lag) begin
      fail($sformatf("cancel at t+%0d answered %s at t+%0d, expected %s at t+%0d", lag,
                     answer_name(result), at - trial.taken, expected, expected_lag));
    end
    wait_quiet();
    if (answers != trial.answers + 1) begin
      fail($sformatf("cancel at t+%0d: %0d answers", lag, answers - trial.answers));
    end
    read_status(channel, state_after);
    if (expected == "withdrawn") begin
      if (starts[channel] != trial.starts) begin
        fail($sformatf("withdrawn handoff sent a START to channel %0d", channel));
      end
      if (state_after != state_before) begin
        fail($sformatf("channel %0d STATUS %p after a withdrawn handoff, before %p", channel, state_after,
                       state_before));
      end
    end else begin
      if (starts[channel] != trial.starts + 1) begin
        fail($sformatf("handoff cancelled at t+%0d sent %0d STARTs", lag, starts[channel] - trial.starts));
      end
      if (!state_after.active || state_after.last_result != RESULT_APPLIED
          || state_after.generation != GenBits'(state_before.generation + 1)) begin
        fail($sformatf("channel %0d after a handoff cancelled at t+%0d: %p", channel, lag, state_after));
      end
      for (int w = 0; w < NumWords; w++) begin
        if (start_word(w) && start_image[channel][w] !== trial.image[w]) begin
          fail($sformatf("START of channel %0d loaded word %0d = 0x%08h, handoff's 0x%08h", channel,
                         w, start_image[channel][w], trial.image[w]));
        end
      end
    end
    check_shadows(channel);
    $display("cancel at t+%0d: %s at t+%0d", lag, answer_name(result), at - trial.taken);
  endtask

  task automatic test_cancel();
    int lags[17] = '{1, 3, 6, 7, 8, 9, 50, 87, 88, 89, 90, 93, 96, 97, 98, 99, 130};
    int normal_lag;
    trial_t trial;
    bz_acq_handoff_t h;

    prepare_channels(0, NumChans - 1);
    wait_quiet();
    for (int i = 0; i < 17; i++) begin
      int lag = lags[i];
      if (lag <= StartCycles - 9) cancel_handoff(i, lag, "withdrawn", lag + 1);
      else cancel_handoff(i, lag, "pending", lag < StartCycles + 2 ? StartCycles + 3 : lag + 1);
    end

    // A cancel as the START resolves: one answer, pending state_before the cycle
    // in which the window sees the resolution and applied from it on
    while (tick != 0) step();
    h = random_handoff(20, block + 4 + PrepareBlocks);
    trial_begin(h, trial);
    offer(h, trial.offered, trial.taken);
    trial_taken(trial, 0);
    check_started(trial, "applied", -1);
    normal_lag = answer_cycle - trial.taken;
    wait_quiet();
    for (int k = 3; k >= 0; k--) begin
      int lag = normal_lag - k;
      if (k >= 2) cancel_handoff(20, lag, "pending", lag + 1);
      else cancel_handoff(20, lag, "applied", normal_lag);
    end

    // The next handoff is taken at once after either answer
    cancel_handoff(21, 40, "withdrawn", 41);
    h = random_handoff(22, block + 4 + PrepareBlocks);
    trial_begin(h, trial);
    offer(h, trial.offered, trial.taken);
    if (trial.taken != trial.offered) begin
      fail($sformatf("handoff after a cancel taken %0d cycles after its offer",
                     trial.taken - trial.offered));
    end
    trial_taken(trial, 0);
    check_started(trial, "applied", -1);
    wait_quiet();
  endtask

  // A host COMMAND for the channel while the states are formed is pending
  // when they are ready, so the handoff is answered busy then and sends
  // nothing. A host shadow write to the channel meanwhile ends with PSLVERR.
  task automatic test_prepare_busy();
    int channels[3] = '{30, 7, 45};
    prepare_channels(0, NumChans - 1);
    wait_quiet();
    for (int i = 0; i < 3; i++) begin
      int channel = channels[i];
      bz_chan_status_t state_before, state_after;
      bz_acq_handoff_result_t result;
      int at;
      trial_t trial;
      transfer_t t;
      bz_acq_handoff_t h;

      write_shadow(channel, WordTargetBlock, block + 40);
      wait_quiet();
      while (tick != 0) step();
      h = random_handoff(channel, block + 4 + PrepareBlocks);
      trial_begin(h, trial);
      offer(h, trial.offered, trial.taken);
      trial_taken(trial, 1);
      while (cycle < trial.taken + 10 + 20 * i) step();
      command(channel, CMD_SETTINGS, t);
      apb(1'b1, shadow_address(channel, WordCarrierRate), $urandom, 4'hF, t);
      if (!t.error) fail($sformatf("shadow write to channel %0d during its handoff ended OKAY", channel));
      read_status(channel, state_before);
      await_answer(trial.taken, result, at);
      if (answer_name(result) != "busy" || at != trial.taken + StartCycles - 8) begin
        fail($sformatf("handoff with a host command pending answered %s at t+%0d, expected busy at t+%0d",
                       answer_name(result), at - trial.taken, StartCycles - 8));
      end
      repeat (20) step();
      if (starts[channel] != trial.starts) fail($sformatf("busy handoff sent a START to channel %0d", channel));
      read_status(channel, state_after);
      if (!state_after.pending || state_after != state_before) begin
        fail($sformatf("channel %0d STATUS %p after a busy handoff, before %p", channel, state_after, state_before));
      end
      check_shadows(channel);
      wait_quiet();
      $display("handoff to channel %0d with a host command sent at t+%0d answered busy at t+%0d",
               channel, 10 + 20 * i, at - trial.taken);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("handoffs=%d", count));
    void'($urandom(seed));

    req = '0;
    ho = '0;
    ho_valid = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    repeat (2) step();

    case (test)
      "command_at_resolve": test_command_at_resolve();
      "write_after_take": test_write_after_take();
      "write_at_take": test_write_at_take();
      "command_stream": test_command_stream();
      "busy": test_busy();
      "late": test_late();
      "time_lost": test_time_lost();
      "zero_unwritten": test_zero_unwritten();
      "random": test_random(count);
      "lfsr_states": test_lfsr_states();
      "cancel": test_cancel();
      "prepare_busy": test_prepare_busy();
      default: fail($sformatf("unknown test '%s'", test));
    endcase

    repeat (10) step();
    if (errors == 0) $display("TEST PASSED window_handoff %s seed=%0d", test, seed);
    else $display("TEST FAILED window_handoff %s seed=%0d: %0d errors", test, seed, errors);
    $finish;
  end

endmodule

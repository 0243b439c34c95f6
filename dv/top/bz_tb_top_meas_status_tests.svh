// Status part of the measurement records with tracking loops, included in tb_top

// Loop state after each dump that the loop processor took, by channel. A
// dump is taken when the status port shows its end index. A dump still
// waiting when the channel's next one arrives was ignored by the loops.
typedef struct {
  longint unsigned end_index;
  int              generation;
  bz_loop_status_t status;
} dump_state_t;

typedef struct {
  longint unsigned end_index;
  int              generation;
} dump_wait_t;

dump_state_t dump_states [NumChannels][$];
dump_wait_t  dump_waiting[NumChannels][$];
int          dumps_ignored[NumChannels];
bit          dump_watch;

always @(posedge core_clk[0]) begin
  if (dump_watch && core_rst_n[0] && u_dut.u_integ.dump_valid_o) begin
    int c;
    c = int'(u_dut.u_integ.dump_o.channel);
    if (dump_waiting[c].size() > 0) begin
      dumps_ignored[c]++;
      void'(dump_waiting[c].pop_front());
    end
    dump_waiting[c].push_back('{u_dut.u_integ.dump_o.end_index,
                                int'(u_dut.u_integ.dump_o.generation)});
  end
end

for (genvar c = 0; c < NumChannels; c++) begin : g_dump_state
  always @(posedge core_clk[0]) begin
    if (dump_watch && core_rst_n[0] && dump_waiting[c].size() > 0 &&
        u_dut.u_loop_proc.status_o[c].end_index == dump_waiting[c][0].end_index) begin
      dump_states[c].push_back('{dump_waiting[c][0].end_index, dump_waiting[c][0].generation,
                                 u_dut.u_loop_proc.status_o[c]});
      void'(dump_waiting[c].pop_front());
    end
  end
end

// Index of the last taken dump of a generation ending at or before index, or -1
function automatic int last_dump_state(int channel, int generation, longint unsigned index);
  int found = -1;
  foreach (dump_states[channel][k])
  if (dump_states[channel][k].generation == generation && dump_states[channel][k].end_index <= index)
    found = k;
  return found;
endfunction

// Status part of one channel's beats: VALID, lock flags, generation, CN0_VALID
// and CN0, and the unlisted bits around them. A channel without a generation
// (-1) was inactive at the epoch, so both its beats are 0.
function automatic void check_channel_status(longint unsigned addr, meas_expect_t expected,
                                             int channel, int generation, string what);
  logic [127:0] first = memory_beat(0, addr + 16 * (2 + 2 * channel));
  logic [127:0] second = memory_beat(0, addr + 16 * (3 + 2 * channel));
  int found;
  bz_loop_status_t status;
  logic [15:0] cn0;
  string where = $sformatf("%s (index %0d), channel %0d", what, expected.index, channel);

  if (generation < 0) begin
    if (first !== '0 || second !== '0)
      fail($sformatf("%s: inactive, beats 0x%032h 0x%032h, expected 0", where, first, second));
    return;
  end
  found = last_dump_state(channel, generation, expected.index);
  if (found < 0) begin
    fail($sformatf("bench: %s: no dump of generation %0d at or before the epoch", where,
                   generation));
    return;
  end
  status = dump_states[channel][found].status;
  cn0 = status.cn0;
  if (first[120] !== 1'b1 || first[127:124] !== 4'(generation) || first[47:46] !== '0 ||
      first[123:121] !== {status.code_lock, status.freq_lock, status.phase_lock} ||
      second[104] !== status.cn0_valid || second[127:112] !== cn0 || second[111:105] !== '0)
    fail($sformatf(
         "%s: VALID %b generation %0d PHASE_LOCK %b FREQ_LOCK %b CODE_LOCK %b CN0_VALID %b CN0 %0d, expected 1, %0d, %b %b %b %b %0d after the dump ending at %0d",
         where, first[120], first[127:124], first[121], first[122], first[123], second[104],
         $signed(second[127:112]), generation, status.phase_lock, status.freq_lock,
         status.code_lock, status.cn0_valid, $signed(cn0), dump_states[channel][found].end_index));
endfunction

task automatic program_loop(int channel);
  reg_write(0, loop_addr(channel, LoopCtrl), {9'd0, 5'd0, 2'd0, 4'd1, 4'd2, 8'b0000_0011});
  for (logic [31:0] offset = 'h04; offset <= 'h24; offset += 4)
    reg_write(0, loop_addr(channel, offset), '0);
  reg_write(0, loop_addr(channel, 'h28), 32'hFFFF_FFFF);
  reg_write(0, loop_addr(channel, LoopCn0Thresh), 32'h0000_8000);
endtask

task automatic wait_round_block(logic [31:0] block, string what);
  logic [31:0] now;
  int tries = 0;
  do begin
    core_wait(0, 100);
    round_block(now);
    tries++;
  end while (now < block && tries < 2000);
  if (now < block) fail($sformatf("%s: round block %0d, waited for %0d", what, now, block));
endtask

// Commands for the block after each epoch's block, whose jobs can come
// before the epoch's record closes. At the first epoch the schedule runs in
// real time. For the second the core clock is slowed for a while, so that
// rounds run back to back and more slots of the next round come first.
typedef struct {
  int channel;
  int epoch;
  int opcode;
} status_command_t;

task automatic test_meas_status_start();
  localparam int Slots = 8;
  localparam int Epochs = 2;
  longint unsigned epoch_indices[Epochs] = '{3105, 3988};
  status_command_t commands[$] = '{
      '{0, 0, OpStart},
      '{12, 0, OpStop},
      '{24, 0, OpStart},
      '{36, 0, OpStop},
      '{1, 1, OpStop},
      '{2, 1, OpStart},
      '{15, 1, OpStop},
      '{26, 1, OpStart},
      '{37, 1, OpStart},
      '{39, 1, OpStop}
  };
  int          quiet[$] = '{11, 47};
  int          channels[$];
  logic [39:0] code_rate = 40'h70_0000_0000;
  logic [63:0] base = random_base();
  int          generations[Epochs][NumChannels];
  int          generation[NumChannels];
  int first_edge;
  meas_expect_t expected[$];
  logic [31:0] status;
  logic        slverr;

  watchdog_limit = 400_000;
  foreach (commands[k]) channels.push_back(commands[k].channel);
  foreach (quiet[k]) channels.push_back(quiet[k]);
  reset_all(2'b01);
  use_memory(0, 0);
  ring_setup(0, RingMeas, base, Slots);
  foreach (channels[k]) begin
    int c = channels[k];
    program_channel(c);
    chan_write(c, ChanCode, 32'd128);
    chan_write(c, ChanCodeRateLo, code_rate[31:0]);
    chan_write(c, ChanCodeRateHi, {24'd0, code_rate[39:32]});
    chan_write(c, ChanCodeChip, 32'($urandom_range(127)));
    program_loop(c);
  end
  foreach (dump_states[c]) begin
    dump_states[c].delete();
    dump_waiting[c].delete();
    dumps_ignored[c] = 0;
  end
  dump_watch = 1'b1;

  // index 0 is the first sample of the stream, one per sample edge
  first_edge = sample_edges.size();
  foreach (epoch_indices[k]) epoch_plan[first_edge+1+epoch_indices[k]] = 1'b1;
  start_samples(100);
  foreach (channels[k]) command_ahead(channels[k], OpStart, 4);
  foreach (channels[k]) wait_chan(channels[k], 1'b1, 1'b0, 100, "first START", status);
  foreach (generation[c]) generation[c] = -1;
  foreach (channels[k]) generation[channels[k]] = 1;

  for (int e = 0; e < Epochs; e++) begin
    logic [31:0] block = 32'(epoch_indices[e] / BlockSamples + 1);
    generations[e] = generation;

    // about 0.08 of a block lost per round, so rounds run back to back
    // from a few blocks before the second epoch
    if (e == 1) begin
      wait_round_block(block - 12, "slow core");
      core_half_ps[0] = 1100;
    end
    wait_round_block(block - 6, "commands");
    foreach (commands[k]) begin
      if (commands[k].epoch != e) continue;
      command(commands[k].channel, commands[k].opcode, block, slverr);
      if (slverr)
        fail($sformatf("channel %0d: COMMAND %0d gave PSLVERR", commands[k].channel,
                       commands[k].opcode));
    end
    wait_round_block(block + 1, "commands applied");
    foreach (commands[k]) begin
      int c = commands[k].channel;
      bit started = commands[k].opcode == OpStart;
      if (commands[k].epoch != e) continue;
      expect_chan_status(c, started, 1'b0, ResultApplied, generation[c] + started,
                         "after the second command");
      generation[c] = started ? generation[c] + 1 : -1;
    end
    if (e == 1) begin
      wait_round_block(block + 3, "normal core");
      core_half_ps[0] = 833;
    end
  end
  wait_round_block(epoch_indices[Epochs-1] / BlockSamples + 6, "records");
  wait_reg_at_least(0, ring_reg(RingMeas, RingWrPtr), Epochs, 400, "records written");
  stop_samples();
  dump_watch = 1'b0;
  gather_record_writes(0, base, Slots);

  // headers from the sample log, as in the other record tests
  expected_records(0, first_edge, 0, -1, '0, longint'(sample_edges.size()), expected);
  if (expected.size() != Epochs || expected[0].index != epoch_indices[0] ||
      expected[1].index != epoch_indices[1])
    fail($sformatf("bench: %0d epochs in the stream, the first at index %0d", expected.size(),
                   expected.size() > 0 ? expected[0].index : -1));
  if (record_writes[0].size() != Epochs)
    fail($sformatf("%0d records written, expected %0d", record_writes[0].size(), Epochs));
  expect_reg(0, RegMeasLost, 0, "MEAS_LOST");

  foreach (expected[n]) begin
    longint unsigned addr = base + n * MeasRecordBytes;
    string what = $sformatf("record %0d", n);
    if (n >= Epochs) break;
    if (n < record_writes[0].size() &&
        (record_writes[0][n].beats != MeasRecordBeats || record_writes[0][n].error))
      fail($sformatf("%s written with %0d beats", what, record_writes[0][n].beats));
    check_meas_header(0, addr, expected[n], 1'b0, what);
    for (int c = 0; c < NumChannels; c++) check_channel_status(addr, expected[n], c,
                                                               generations[n][c], what);

    // with these thresholds the commanded channels are locked at their epoch
    foreach (commands[k]) begin
      int c = commands[k].channel;
      int found = last_dump_state(c, generations[n][c], expected[n].index);
      bz_loop_status_t state;
      if (commands[k].epoch != n || found < 0) continue;
      state = dump_states[c][found].status;
      if (!state.phase_lock || !state.freq_lock || !state.code_lock)
        fail($sformatf("bench: channel %0d: lock flags %b%b%b after the dump ending at %0d", c,
                       state.code_lock, state.freq_lock, state.phase_lock,
                       dump_states[c][found].end_index));
      $display("meas_status_start: epoch %0d, channel %0d (slice %0d slot %0d) %s, last dump before it ends at %0d, %0d dumps taken, %0d ignored",
               expected[n].index, c, c / 12, c % 12, commands[k].opcode == OpStart ? "START" : "STOP",
               dump_states[c][found].end_index, dump_states[c].size(), dumps_ignored[c]);
    end
  end
  epoch_plan.delete();
endtask

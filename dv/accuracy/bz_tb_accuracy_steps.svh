// Steps of an accuracy run: signal, set-up, start, sync, records, figures

typedef struct {
  int  count;
  real hw_square;
  real model_square;
  real hw_sum;
  real model_sum;
  real hw_cn0_sum;
  real model_cn0_sum;
  real difference_square;
} tally_t;

tally_t tally[Points];
real    doppler_hz;
real    carrier_hz;
int     records_seen;
int     records_used;
int     ring_read;
bit     index_reported;

// One satellite with a random code pair, half of its power in the pilot.
// The E5a-like pilot is in quadrature, the E1-like one in phase with the
// data, as in the two signals. The code Doppler keeps the real signal's
// ratio to the carrier Doppler, which AID_RATIO gives, although the chip
// rate is scaled down.
task automatic make_signal();
  logic [31:0] subcarrier = point.boc ? 32'hFFFF_0000 : 32'h0000_0000;
  real code_hz = point.boc ? E1CodeHz : E5aCodeHz;

  carrier_hz = point.boc ? E1CarrierHz : E5aCarrierHz;
  doppler_hz = 500.0 + real'($urandom % 1000);
  siggen = bz_sg_new(seed, SampleRate, NoiseSigma);
  sat = bz_sg_add_sat(siggen, CodeLength);
  bz_sg_random_code(siggen, sat, 0);
  bz_sg_random_code(siggen, sat, 1);
  bz_sg_set_subcarrier(siggen, sat, 0, subcarrier);
  bz_sg_set_subcarrier(siggen, sat, 1, subcarrier);
  bz_sg_set_power(siggen, sat, point.cn0_dbhz, PilotFraction, int'(!point.boc));

  truth.carrier_phase = real'($urandom % 1000) / 1000.0;
  truth.carrier_rate = doppler_hz / SampleRate;
  truth.code_phase = 1.0 + real'($urandom % (1000 * (CodeLength - 2))) / 1000.0;
  truth.aid_ratio = code_hz / carrier_hz;
  truth.code_rate = ChipRate / SampleRate + truth.carrier_rate * truth.aid_ratio;
  bz_sg_set_motion(siggen, sat, truth.carrier_phase, truth.carrier_rate, truth.code_phase,
                   truth.code_rate);
  bz_sg_set_data(siggen, sat, 4);
  if (point.two_path) bz_sg_set_path2(siggen, sat, Path2Delay, Path2Amplitude, Path2Phase);

  receiver = bz_dp_new(siggen, sat, Points);
  for (int p = 0; p < Points; p++)
    bz_dp_channel(receiver, p, CodeLength, subcarrier, ElOffset, WideOffset, PilotLength);
  bz_dp_epochs(receiver, EpochFirst, EpochPeriod);
  $display("point %s seed %0d: %s, %0.1f dB-Hz, %s, Doppler %0.1f Hz", point.name, seed,
           point.boc ? "SinBOC(1,1)" : "BPSK", point.cn0_dbhz,
           point.two_path ? "two paths" : "one path", doppler_hz);
endtask

// Both domains out of reset, sample domain first
task automatic reset_design();
  logic [31:0] status;
  repeat (4) @(posedge sample_clk);
  sample_rst_n = 1'b1;
  repeat (4) @(posedge sample_clk);
  @(posedge core_clk);
  core_rst_n <= 1'b1;
  repeat (8) @(posedge core_clk);
  for (int tries = 0; tries < 100; tries++) begin
    reg_read(RegStatus, status);
    if (status[StatusFifoOpen]) return;
  end
  fail("sample FIFO not open after reset");
endtask

// Loop settings: second-order PLL on the wiped pilot, first-order DLL with
// carrier aiding. With 524 samples per dump the largest PLL_K1 corrects
// 1/63 of a phase error per dump, and PLL_K2 gives a damping of about 0.7
// (loop bandwidth near 6 Hz at the notional rate). DLL_K1 gives a code loop
// of about 2 Hz: the largest gain for BPSK, and a quarter of it for
// SinBOC(1,1), whose early-minus-late slope is about four times steeper.
function automatic void loop_words(int code_disc, output logic [31:0] words[LoopWords]);
  foreach (words[w]) words[w] = '0;
  words[0] = CtrlEnable | CtrlPilot | CtrlAiding | 32'(code_disc << 2) | 32'(LockK << 8) |
      32'(Cn0K << 12) | 32'(Cn0M << 16);
  words[1] = gain_word(262143, 15);
  words[2] = gain_word(2048, 15);
  words[6] = point.boc ? gain_word(62415, 15) : gain_word(262143, 15);
  words[8] = 32'(longint'(truth.aid_ratio * 8388608.0 + 0.5));
  words[10] = {16'd3000, 16'd4000};
  words[11] = 32'd2560;
endfunction

task automatic configure();
  logic [31:0] words[LoopWords];
  logic [31:0] subcarrier = point.boc ? 32'hFFFF_0000 : 32'h0000_0000;

  u_mem.set_seed(seed);
  u_mem.set_always_ready();
  reg_write(RegRingMeas + RingBaseLo, RingBase[31:0]);
  reg_write(RegRingMeas + RingBaseHi, RingBase[63:32]);
  reg_write(RegRingMeas + RingSize, RingSlots);
  reg_write(RegRingMeas + RingCtrl, 32'h1);

  for (int p = 0; p < Points; p++) begin
    for (int w = 0; w < CodeLength / 32; w++) begin
      reg_write(CodeRamBase + CodeRamStride * p + 4 * w, bz_sg_code_word(siggen, sat, 0, w));
      reg_write(CodeRamBase + CodeRamStride * p + 4 * (PilotBase / 32 + w),
                bz_sg_code_word(siggen, sat, 1, w));
    end
    reg_write(shadow(p, ChanCode), 32'(CodeLength));
    reg_write(shadow(p, ChanRamBase), 32'(PilotBase) << 16);
    reg_write(shadow(p, ChanDataSubcarrier), subcarrier);
    reg_write(shadow(p, ChanPilotSubcarrier), subcarrier);
    reg_write(shadow(p, ChanSpacing), {9'd0, 7'(WideOffset), 1'b0, 7'(ElOffset), 1'b0,
                                       7'(ElOffset)});
    reg_write(shadow(p, ChanIntegration), {16'd0, 3'd0, 5'(PilotLength), 3'd0, 5'd1});
    reg_write(shadow(p, ChanSync), 32'd0);

    loop_words(disc[p], words);
    for (int w = 0; w < LoopWords; w++) begin
      reg_write(loop_reg(p, w), words[w]);
      bz_dp_loop_word(receiver, p, w, words[w]);
    end
  end
endtask

task automatic wait_applied(int p, string what);
  logic [31:0] status;
  for (int tries = 0; tries < 2000; tries++) begin
    reg_read(shadow(p, ChanStatus), status);
    if (!status[StatusPending]) begin
      if (status[6:4] != 3'd1 || !status[0])
        fail($sformatf("channel %0d: %s not applied, STATUS 0x%08h", p, what, status));
      return;
    end
    repeat (20) @(posedge core_clk);
  end
  fail($sformatf("channel %0d: %s still pending", p, what));
endtask

// Replica 0.01 chip ahead, 1 Hz and 0.02 cycle off the signal
task automatic start_channels();
  longint first = longint'(StartBlock) * BlockSamples;
  real code = true_code(first) + 0.01;
  real phase = truth.carrier_phase + truth.carrier_rate * real'(first) + 0.02 +
      (point.boc ? 0.0 : 0.25);
  real rate = truth.carrier_rate + 1.0 / SampleRate;
  real code_rate = ChipRate / SampleRate + rate * truth.aid_ratio;
  logic [31:0] carrier_phase_word;
  logic [31:0] carrier_rate_word;
  logic [31:0] chip_word;
  logic [31:0] fraction_word;
  logic [39:0] code_rate_word;

  code = code - real'(CodeLength) * $floor(code / real'(CodeLength));
  phase = phase - $floor(phase);
  carrier_phase_word = 32'(longint'(phase * 4294967296.0));
  carrier_rate_word = 32'(longint'(rate * 4294967296.0 + 0.5));
  chip_word = 32'(int'($floor(code)));
  fraction_word = 32'(longint'((code - $floor(code)) * 4294967296.0));
  code_rate_word = 40'(longint'(code_rate * 1099511627776.0 + 0.5));

  for (int p = 0; p < Points; p++) begin
    reg_write(shadow(p, ChanCarrierPhase), carrier_phase_word);
    reg_write(shadow(p, ChanCarrierRate), carrier_rate_word);
    reg_write(shadow(p, ChanCodeChip), chip_word);
    reg_write(shadow(p, ChanCodeFraction), fraction_word);
    reg_write(shadow(p, ChanCodeRateLo), code_rate_word[31:0]);
    reg_write(shadow(p, ChanCodeRateHi), 32'(code_rate_word[39:32]));
    reg_write(shadow(p, ChanTargetBlock), StartBlock);
    reg_write(shadow(p, ChanCommand), OpStart);
    bz_dp_start(receiver, p, StartBlock, carrier_phase_word, carrier_rate_word, chip_word,
                fraction_word, 64'(code_rate_word));
  end
  sample_run = 1'b1;
  for (int p = 0; p < Points; p++) wait_applied(p, "START");
endtask

// SYNC with no secondary code, so the pilot is wiped from then on. The
// samples stop while the command is written, so that its target block is
// known before the receiver reaches it.
task automatic sync_channels();
  longint target;
  repeat (4 * BlockSamples) @(posedge sample_clk);
  @(negedge sample_clk);
  sample_run = 1'b0;
  @(posedge sample_clk);
  target = driven / BlockSamples + 3;
  for (int p = 0; p < Points; p++) begin
    reg_write(shadow(p, ChanTargetBlock), 32'(target));
    reg_write(shadow(p, ChanCommand), OpSync);
    bz_dp_sync(receiver, p, target);
  end
  @(negedge sample_clk);
  sample_run = 1'b1;
  for (int p = 0; p < Points; p++) wait_applied(p, "SYNC");
endtask

// One measurement record from the ring
task automatic take_record(int slot);
  longint unsigned addr = RingBase + longint'(slot) * RecordBytes;
  logic [127:0] head = u_mem.read_beat(addr);
  logic [127:0] info = u_mem.read_beat(addr + 16);
  longint index = longint'(head[127:64]);
  int record_number = int'(info[31:0]);
  longint expected = longint'(EpochFirst) + longint'(record_number) * EpochPeriod;
  longint settled = longint'(StartBlock) * BlockSamples +
      longint'(real'(SettleIntegrations * PilotLength * CodeLength) * SampleRate / ChipRate);

  records_seen++;
  if (index != expected) begin
    if (!index_reported)
      fail($sformatf("record %0d: epoch index %0d, driven at sample %0d", record_number, index,
                     expected));
    index_reported = 1'b1;
    return;
  end
  if (index < settled || records_used >= Records) return;
  records_used++;

  for (int p = 0; p < Points; p++) begin
    logic [127:0] state = u_mem.read_beat(addr + 16 * (2 + 2 * p));
    logic [127:0] rates = u_mem.read_beat(addr + 16 * (3 + 2 * p));
    real hw_code = real'(state[45:32]) + real'(state[87:48]) / 1099511627776.0;
    real hw_cn0 = real'($signed(rates[127:112])) / 256.0;
    real model_code;
    real model_cn0;
    real hw_error;
    real model_error;

    if (!state[120]) fail($sformatf("record %0d: channel %0d not valid", record_number, p));
    if (bz_dp_epoch(receiver, p, record_number, model_code, model_cn0) == 0)
      fail($sformatf("record %0d: no receiver state for channel %0d", record_number, p));
    hw_error = wrap_chips(hw_code - true_code(index));
    model_error = wrap_chips(model_code - true_code(index));
    tally[p].count++;
    tally[p].hw_square += hw_error * hw_error;
    tally[p].model_square += model_error * model_error;
    tally[p].hw_sum += hw_error;
    tally[p].model_sum += model_error;
    tally[p].difference_square += (hw_error - model_error) * (hw_error - model_error);
    tally[p].hw_cn0_sum += hw_cn0;
    tally[p].model_cn0_sum += model_cn0 / 256.0;
  end
endtask

task automatic drain_ring();
  logic [31:0] write_pointer;
  reg_read(RegRingMeas + RingWrPtr, write_pointer);
  if (int'(write_pointer) == ring_read) return;
  while (ring_read != int'(write_pointer)) begin
    take_record(ring_read);
    ring_read = (ring_read + 1) % RingSlots;
  end
  reg_write(RegRingMeas + RingRdPtr, 32'(ring_read));
endtask

task automatic collect();
  while (records_used < Records && errors == 0) begin
    repeat (2000) @(posedge core_clk);
    drain_ring();
  end
  sample_run = 1'b0;
endtask

// Figures of each point. C/N0 is reported for the whole signal, so the
// pilot's estimate is raised by its share of the power. With two paths the
// reference is the power that reaches the prompt at the receiver's mean code
// error, since the estimator cannot tell the paths apart.
task automatic report();
  logic [31:0] value;
  real period_db = 10.0 * $log10(ChipRate / real'(CodeLength));
  real share_db = -10.0 * $log10(PilotFraction);

  reg_read(RegMeasLost, value);
  if (value != 0) $display("note: %0d epochs lost by the measurement latch", value);
  reg_read(RegRingMeas + RingDrops, value);
  if (value != 0) $display("note: %0d measurement records dropped", value);
  reg_read(RegLoopHeld, value);
  if (value != 0) fail($sformatf("LOOP_HELD %0d: a dump was coasted", value));
  reg_read(RegSchedStatus, value);
  if (value[0]) fail("late loop update");
  if (records_used < Records) begin
    fail($sformatf("%0d records used of %0d needed (%0d seen)", records_used, Records,
                   records_seen));
    return;
  end

  for (int p = 0; p < Points; p++) begin
    real n = real'(tally[p].count);
    real hw_rmse = $sqrt(tally[p].hw_square / n);
    real model_rmse = $sqrt(tally[p].model_square / n);
    real model_bias = tally[p].model_sum / n;
    real ratio = hw_rmse / model_rmse;
    real cn0 = tally[p].hw_cn0_sum / n + period_db + share_db;
    real model_cn0 = tally[p].model_cn0_sum / n + period_db + share_db;
    real reference = point.cn0_dbhz;
    real cn0_error;
    bit pass;
    string name = $sformatf("%s_%s", point.name, disc[p] == DiscEml ? "eml" : "hrc");

    if (point.two_path) begin
      real shape_direct = bz_dp_acf(int'(point.boc), model_bias);
      real shape_path = bz_dp_acf(int'(point.boc), model_bias + Path2Delay);
      real in_phase = shape_direct + Path2Amplitude * $cos(6.283185307179586 * Path2Phase) *
          shape_path;
      real quadrature = Path2Amplitude * $sin(6.283185307179586 * Path2Phase) * shape_path;
      reference += 10.0 * $log10(in_phase * in_phase + quadrature * quadrature);
    end
    cn0_error = cn0 - reference;
    pass = ratio <= RmseRatioLimit && cn0_error <= Cn0ErrorLimit && cn0_error >= -Cn0ErrorLimit;
    $display(
        "ACCURACY %s hw_rmse=%.5f model_rmse=%.5f ratio=%.3f cn0=%.2f cn0_ref=%.2f cn0_error=%.2f model_cn0=%.2f hw_bias=%.5f model_bias=%.5f difference=%.5f records=%0d dumps=%0d result=%s",
        name, hw_rmse, model_rmse, ratio, cn0, reference, cn0_error, model_cn0,
        tally[p].hw_sum / n, model_bias, $sqrt(tally[p].difference_square / n), tally[p].count,
        bz_dp_dumps(receiver, p),
        pass ? "PASS" : "FAIL");
    if (!pass) fail($sformatf("%s misses its target", name));
  end
endtask

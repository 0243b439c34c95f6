// Steps of an accuracy run: signal, set-up, start, sync, records, figures

typedef struct {
  int  count;
  real hw_square;
  real model_square;
  real difference_square;
  real hw_sum;
  real model_sum;
  real hw_cn0_sum;
  real model_cn0_sum;
} tally_t;

tally_t total              [Points];
tally_t segment_now        [Points];
tally_t segments           [Points] [$];
real    doppler_hz;
real    carrier_hz;
longint settled;
int     records_seen;
int     records_used;
int     ring_read;
bit     index_reported;

// Channels of a point. Each gain and shift corrects 0.1 of the code error
// per period at that discriminator's slope near the peak.
task automatic plan_trackers();
  if (point.data_only) begin
    tracker[0] = make_tracker("1ms", DiscEml, 1, 89600, 20);
    tracker[1] = make_tracker("20ms", DiscEml, BitPeriods, 89600, 20);
  end else if (point.long_dumps && point.boc) begin
    tracker[0] = make_tracker("eml", DiscEml, BitPeriods, 85333, 18);
    tracker[1] = make_tracker("hrc", DiscHrc, BitPeriods, 68267, 19);
  end else if (point.long_dumps) begin
    tracker[0] = make_tracker("2ms", DiscEml, 2, 89600, 20);
    tracker[1] = make_tracker("4ms", DiscEml, 4, 89600, 20);
  end else if (point.boc) begin
    tracker[0] = make_tracker("eml", DiscEml, 1, 85333, 18);
    tracker[1] = make_tracker("hrc", DiscHrc, 1, 68267, 19);
  end else begin
    tracker[0] = make_tracker("eml", DiscEml, 1, 89600, 20);
    tracker[1] = make_tracker("hrc", DiscHrc, 1, 102400, 20);
  end
  foreach (tracker[p])
    $display("channel %s: %0d periods per dump, DLL_K1 %0d, %0d, share %.4f, CN0_M %0d",
             tracker[p].suffix, tracker[p].length, tracker[p].dll_gain, tracker[p].dll_shift,
             tracker[p].share, tracker[p].cn0_m);
endtask

function automatic bit near_zero(int sum);
  return sum >= -2 && sum <= 2;
endfunction

function automatic int correlation(logic [CodeLength-1:0] a, logic [CodeLength-1:0] b,
                                   int lag);
  int sum = 0;
  for (int j = 0; j < CodeLength; j++) sum += a[j] ^ b[(j+lag+CodeLength)%CodeLength] ? -1 : 1;
  return sum;
endfunction

// Random code pair whose cross-correlation at lags -1, 0 and 1 and
// autocorrelations at lag 1 are at most 2 chips in 128. Taps within a chip
// of the prompt only see those lags, and a random pair would leak about 9%
// of the data into the pilot prompt and tilt the peak, differently for
// every seed.
task automatic make_codes();
  logic [CodeLength-1:0] data;
  logic [CodeLength-1:0] pilot;
  for (int tries = 0; tries < 1_000_000; tries++) begin
    for (int w = 0; w < CodeLength / 32; w++) begin
      data[32*w+:32] = $urandom;
      pilot[32*w+:32] = $urandom;
    end
    if (near_zero(correlation(data, pilot, -1)) && near_zero(correlation(data, pilot, 0)) &&
        near_zero(correlation(data, pilot, 1)) && near_zero(correlation(data, data, 1)) &&
        near_zero(correlation(pilot, pilot, 1))) begin
      for (int j = 0; j < CodeLength; j++) begin
        bz_sg_set_code_chip(siggen, sat, 0, j, int'(data[j]));
        bz_sg_set_code_chip(siggen, sat, 1, j, int'(pilot[j]));
      end
      return;
    end
  end
  $fatal(1, "no code pair found");
endtask

// One satellite with a random code pair. A pilot signal has half of its
// power in the pilot, in quadrature for E5a and in phase with the data for
// E1. A data-only signal has bits of 20 periods and no pilot power. The
// code Doppler keeps the real signal's ratio to the carrier Doppler, which
// AID_RATIO gives, although the chip rate is scaled down.
task automatic make_signal();
  logic [31:0] subcarrier = point.boc ? 32'hFFFF_0000 : 32'h0000_0000;
  real code_hz = point.boc || point.data_only ? E1CodeHz : E5aCodeHz;

  carrier_hz = point.boc || point.data_only ? E1CarrierHz : E5aCarrierHz;
  doppler_hz = 500.0 + real'($urandom % 1000);
  siggen = bz_sg_new(seed, SampleRate, NoiseSigma);
  sat = bz_sg_add_sat(siggen, CodeLength);
  make_codes();
  bz_sg_set_subcarrier(siggen, sat, 0, subcarrier);
  bz_sg_set_subcarrier(siggen, sat, 1, subcarrier);
  bz_sg_set_power(siggen, sat, point.cn0_dbhz, point.data_only ? 0.0 : PilotFraction,
                  int'(!point.boc && !point.data_only));

  truth.carrier_phase = real'($urandom % 1000) / 1000.0;
  truth.carrier_rate = doppler_hz / SampleRate;
  truth.code_phase = 1.0 + real'($urandom % (1000 * (CodeLength - 2))) / 1000.0;
  truth.aid_ratio = code_hz / carrier_hz;
  truth.code_rate = ChipRate / SampleRate + truth.carrier_rate * truth.aid_ratio;
  bz_sg_set_motion(siggen, sat, truth.carrier_phase, truth.carrier_rate, truth.code_phase,
                   truth.code_rate);
  bz_sg_set_data(siggen, sat, point.data_only ? BitPeriods : PilotSymbolPeriods);
  if (point.two_path) bz_sg_set_path2(siggen, sat, Path2Delay, Path2Amplitude, Path2Phase);

  receiver = bz_dp_new(siggen, sat, Points);
  // Steps of the hardware swapped into the receiver, to find a loss
  bz_dp_carrier_table(receiver, int'($test$plusargs("dp_table")));
  if ($test$plusargs("dp_fixed")) bz_dp_fixed_loops(receiver);
  for (int p = 0; p < Points; p++) begin
    if (point.data_only)
      bz_dp_data_channel(receiver, p, CodeLength, subcarrier, ElOffset, tracker[p].length);
    else
      bz_dp_channel(receiver, p, CodeLength, subcarrier, ElOffset, WideOffset, tracker[p].length);
  end
  bz_dp_epochs(receiver, EpochFirst, EpochPeriod);
  $display("point %s seed %0d: %s, %0.1f dB-Hz, %s, Doppler %0.1f Hz", point.name, seed,
           point.data_only ? "BPSK data only" : point.boc ? "SinBOC(1,1)" : "BPSK",
           point.cn0_dbhz, point.two_path ? "two paths" : "one path", doppler_hz);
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

// Loop settings: second-order PLL, first-order DLL with carrier aiding. At
// one period per dump PLL_K1 corrects 1/63 of a phase error per dump and
// PLL_K2 gives a damping of about 0.7. At 20 periods per dump the same
// words correct 0.32 of it, again with a damping of 0.7. A data-only
// channel gives the estimator its bit length (CN0_BIT), so that the C/N0
// windows of 1 ms dumps stay inside a bit.
function automatic void loop_words(tracker_t chosen, output logic [31:0] words[LoopWords]);
  logic [31:0] pilot = point.data_only ? 32'h0 : CtrlPilot;
  logic [31:0] bit_length = point.data_only ? 32'(BitPeriods << 18) : 32'h0;
  foreach (words[w]) words[w] = '0;
  words[0] = CtrlEnable | pilot | CtrlAiding | 32'(chosen.code_disc << 2) | 32'(LockK << 8) |
      32'(Cn0K << 12) | 32'(chosen.cn0_m << 16) | bit_length;
  words[1] = gain_word(131071, 16);
  words[2] = gain_word(2048, 15);
  words[6] = gain_word(chosen.dll_gain, chosen.dll_shift);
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
    int data_length = point.data_only ? tracker[p].length : 1;
    int pilot_length = point.data_only ? 1 : tracker[p].length;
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
    reg_write(shadow(p, ChanIntegration), {16'd0, 3'd0, 5'(pilot_length), 3'd0, 5'(data_length)});
    reg_write(shadow(p, ChanSync), 32'd0);

    loop_words(tracker[p], words);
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

// Replica 0.01 chip ahead, 1 Hz and 0.02 cycle off the signal. The E5a
// pilot sits a quarter cycle after the carrier.
task automatic start_channels();
  longint first = longint'(StartBlock) * BlockSamples;
  real code = true_code(first) + 0.01;
  real phase = truth.carrier_phase + truth.carrier_rate * real'(first) + 0.02 +
      (point.boc || point.data_only ? 0.0 : 0.25);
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

// SYNC at a target block, to both channels and the receiver, or three
// blocks ahead for a target of 0. The samples stop while the commands are
// written, so that the target is still ahead.
task automatic send_sync(longint target);
  @(negedge sample_clk);
  sample_run = 1'b0;
  @(posedge sample_clk);
  if (target == 0) target = driven / BlockSamples + 3;
  if (driven / BlockSamples + 3 > target)
    fail($sformatf("SYNC for block %0d written at sample %0d", target, driven));
  for (int p = 0; p < Points; p++) begin
    reg_write(shadow(p, ChanTargetBlock), 32'(target));
    reg_write(shadow(p, ChanCommand), OpSync);
    bz_dp_sync(receiver, p, target);
  end
  @(negedge sample_clk);
  sample_run = 1'b1;
  for (int p = 0; p < Points; p++) wait_applied(p, "SYNC");
endtask

// A pilot point takes a SYNC with no secondary code a few blocks after the
// START, so the pilot is wiped from then on and the loop runs the pilot
// arctangent. A data-only point takes its SYNC at a bit start that the
// bench knows from the generator, as a driver does once its own bit
// search has found the bit timing. Both data channels then integrate
// whole bits or periods from that bit on.
task automatic sync_channels();
  longint start_sample = longint'(StartBlock) * BlockSamples;
  real bit_chips = real'(BitPeriods * CodeLength);
  real chips;
  longint bit_start;
  longint target;

  if (!point.data_only) begin
    repeat (4 * BlockSamples) @(posedge sample_clk);
    send_sync(0);
    settled = start_sample + longint'(real'(PilotSettleConstants * slowest_constant() *
        CodeLength) * SampleRate / ChipRate);
    return;
  end

  chips = true_code(start_sample) + real'(BitSyncPeriods * CodeLength);
  chips = bit_chips * $ceil(chips / bit_chips);
  bit_start = longint'($ceil((chips - truth.code_phase) / truth.code_rate));
  target = (bit_start - BlockSamples / 2) / BlockSamples;
  while (driven < BlockSamples * (target - 4)) @(posedge sample_clk);
  send_sync(target);
  settled = bit_start + longint'(real'(DataSettleConstants * slowest_constant() * CodeLength) *
      SampleRate / ChipRate);
endtask

function automatic tally_t add_record(tally_t tally, real hw_error, real model_error,
                                     real hw_cn0, real model_cn0);
  tally.count++;
  tally.hw_square += hw_error * hw_error;
  tally.model_square += model_error * model_error;
  tally.difference_square += (hw_error - model_error) * (hw_error - model_error);
  tally.hw_sum += hw_error;
  tally.model_sum += model_error;
  tally.hw_cn0_sum += hw_cn0;
  tally.model_cn0_sum += model_cn0;
  return tally;
endfunction

// One measurement record from the ring
task automatic take_record(int slot);
  longint unsigned addr = RingBase + longint'(slot) * RecordBytes;
  logic [127:0] head = u_mem.read_beat(addr);
  logic [127:0] info = u_mem.read_beat(addr + 16);
  longint index = longint'(head[127:64]);
  int record_number = int'(info[31:0]);
  longint expected = longint'(EpochFirst) + longint'(record_number) * EpochPeriod;

  records_seen++;
  if (index != expected) begin
    if (!index_reported)
      fail($sformatf("record %0d: epoch index %0d, driven at sample %0d", record_number, index,
                     expected));
    index_reported = 1'b1;
    return;
  end
  if (index < settled || records_used >= records_wanted) return;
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
    if (!rates[104]) fail($sformatf("record %0d: channel %0d without CN0_VALID", record_number, p));
    if (bz_dp_epoch(receiver, p, record_number, model_code, model_cn0) == 0)
      fail($sformatf("record %0d: no receiver state for channel %0d", record_number, p));
    hw_error = wrap_chips(hw_code - true_code(index));
    model_error = wrap_chips(model_code - true_code(index));
    total[p] = add_record(total[p], hw_error, model_error, hw_cn0, model_cn0 / 256.0);
    segment_now[p] = add_record(segment_now[p], hw_error, model_error, hw_cn0, model_cn0 / 256.0);
    if (segment_now[p].count == tracker[p].segment) begin
      $display("SEGMENT %s_%s %0d %0d %.9e %.9e %.9e %.9e %.9e %.6e %.6e", point.name,
               tracker[p].suffix, segments[p].size(), segment_now[p].count,
               segment_now[p].hw_square, segment_now[p].model_square,
               segment_now[p].difference_square, segment_now[p].hw_sum,
               segment_now[p].model_sum, segment_now[p].hw_cn0_sum,
               segment_now[p].model_cn0_sum);
      segments[p].push_back(segment_now[p]);
      segment_now[p] = '{default: 0};
    end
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
  while (records_used < records_wanted && errors == 0) begin
    repeat (2000) @(posedge core_clk);
    drain_ring();
  end
  sample_run = 1'b0;
endtask

// Upper 97.5% point of Student's t, from a table up to 30 degrees of
// freedom and the Cornish-Fisher expansion above
function automatic real student_t(int freedom);
  real quantile[30] = '{
      12.706, 4.303, 3.182, 2.776, 2.571, 2.447, 2.365, 2.306, 2.262, 2.228,
      2.201, 2.179, 2.160, 2.145, 2.131, 2.120, 2.110, 2.101, 2.093, 2.086,
      2.080, 2.074, 2.069, 2.064, 2.060, 2.056, 2.052, 2.048, 2.045, 2.042
  };
  real z = 1.959964;
  real n = real'(freedom);
  if (freedom <= 30) return quantile[freedom-1];
  return z + (z ** 3 + z) / (4.0 * n) + (5.0 * z ** 5 + 16.0 * z ** 3 + 3.0 * z) / (96.0 * n * n);
endfunction

// Figures of a channel. The ratio of RMSEs is pooled over whole segments,
// and its interval comes from the spread of the segments about it (the
// variance of a ratio of sums). C/N0 is reported for the whole signal, so
// the pilot's estimate is raised by its share of the power. With two
// paths the reference is the power that reaches the prompt at the
// receiver's mean code error, since the estimator cannot tell the paths
// apart.
task automatic report();
  logic [31:0] value;
  real period_db = 10.0 * $log10(ChipRate / real'(CodeLength));
  real share_db = point.data_only ? 0.0 : -10.0 * $log10(PilotFraction);

  reg_read(RegMeasLost, value);
  if (value != 0) $display("note: %0d epochs lost by the measurement latch", value);
  reg_read(RegRingMeas + RingDrops, value);
  if (value != 0) $display("note: %0d measurement records dropped", value);
  reg_read(RegLoopHeld, value);
  if (value != 0) fail($sformatf("LOOP_HELD %0d: a dump was coasted", value));
  reg_read(RegSchedStatus, value);
  if (value[0]) fail("late loop update");
  if (records_used < records_wanted) begin
    fail($sformatf("%0d records used of %0d needed (%0d seen)", records_used, records_wanted,
                   records_seen));
    return;
  end

  for (int p = 0; p < Points; p++) begin
    int k = segments[p].size();
    real hw_square = 0.0;
    real model_square = 0.0;
    real spread = 0.0;
    real ratio_square;
    real half_width;
    real n = real'(total[p].count);
    real hw_rmse = $sqrt(total[p].hw_square / n);
    real model_rmse = $sqrt(total[p].model_square / n);
    real model_bias = total[p].model_sum / n;
    real cn0 = total[p].hw_cn0_sum / n + period_db + share_db;
    real model_cn0 = total[p].model_cn0_sum / n + period_db + share_db;
    real reference = point.cn0_dbhz;
    real low;
    real high;
    real cn0_error;
    bit pass;
    string name = $sformatf("%s_%s", point.name, tracker[p].suffix);

    if (k < 2) begin
      fail($sformatf("%s: %0d segments, no interval", name, k));
      continue;
    end
    foreach (segments[p][j]) begin
      hw_square += segments[p][j].hw_square;
      model_square += segments[p][j].model_square;
    end
    ratio_square = hw_square / model_square;
    foreach (segments[p][j])
      spread += (segments[p][j].hw_square - ratio_square * segments[p][j].model_square) ** 2;
    half_width = student_t(k - 1) * $sqrt(real'(k) / real'(k - 1) * spread) / model_square;
    low = ratio_square > half_width ? $sqrt(ratio_square - half_width) : 0.0;
    high = $sqrt(ratio_square + half_width);

    if (point.two_path) begin
      real shape_direct = bz_dp_acf(int'(point.boc), model_bias);
      real shape_path = bz_dp_acf(int'(point.boc), model_bias + Path2Delay);
      real in_phase = shape_direct + Path2Amplitude * $cos(6.283185307179586 * Path2Phase) *
          shape_path;
      real quadrature = Path2Amplitude * $sin(6.283185307179586 * Path2Phase) * shape_path;
      reference += 10.0 * $log10(in_phase * in_phase + quadrature * quadrature);
    end
    cn0_error = cn0 - reference;
    pass = $sqrt(ratio_square) <= RmseRatioLimit && cn0_error <= Cn0ErrorLimit &&
        cn0_error >= -Cn0ErrorLimit;
    $display(
        "ACCURACY %s hw_rmse=%.5f model_rmse=%.5f ratio=%.3f low=%.3f high=%.3f segments=%0d cn0=%.2f cn0_ref=%.2f cn0_error=%.2f model_cn0=%.2f hw_bias=%.5f model_bias=%.5f difference=%.5f records=%0d dumps=%0d result=%s",
        name, $sqrt(hw_square / (real'(k * tracker[p].segment))),
        $sqrt(model_square / (real'(k * tracker[p].segment))), $sqrt(ratio_square), low, high,
        k, cn0, reference, cn0_error, model_cn0, total[p].hw_sum / n, model_bias,
        $sqrt(total[p].difference_square / n), total[p].count, bz_dp_dumps(receiver, p),
        pass ? "PASS" : "FAIL");
    if (!pass) fail($sformatf("%s misses its target", name));
  end
endtask

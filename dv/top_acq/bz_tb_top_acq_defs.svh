// Register map and signal settings of the top-level acquisition bench

  `include "bz_tb_acq_defs.svh"

  // Global and tracking registers
  localparam logic [31:0] RegIrqStatus = 'h010;
  localparam logic [31:0] RegIrqEnable = 'h014;
  localparam logic [31:0] RegStatus = 'h020;
  localparam logic [31:0] RegIndexOffsetLo = 'h128;
  localparam logic [31:0] RegRoundBlockLo = 'h304;
  localparam logic [31:0] RegRoundBlockHi = 'h308;
  localparam logic [31:0] ChannelBase = 'h04000;
  localparam logic [31:0] CodeBase = 'h10000;
  localparam logic [31:0] LoopChannelBase = 'h08000;
  localparam int IrqChannelStopped = 10;
  localparam int IrqAcqDone = 16;

  // Channel shadow words
  localparam int WordCode = 0;
  localparam int WordRamBase = 1;
  localparam int WordDataTaps = 2;
  localparam int WordDataInit = 3;
  localparam int WordPilotTaps = 4;
  localparam int WordPilotInit = 5;
  localparam int WordStages = 6;
  localparam int WordDataSub = 7;
  localparam int WordPilotSub = 8;
  localparam int WordSpacing = 9;
  localparam int WordCarrierRate = 10;
  localparam int WordCodeRateLo = 11;
  localparam int WordCodeRateHi = 12;
  localparam int WordCarrierPhase = 13;
  localparam int WordCodeChip = 14;
  localparam int WordCodeFraction = 15;
  localparam int WordIntegration = 16;
  localparam int WordSync = 17;
  localparam int WordTarget = 18;
  localparam int WordCommand = 19;
  localparam int WordStatus = 20;
  localparam int WordDataState = 21;
  localparam int WordPilotState = 22;
  localparam int ChannelWords = 23;

  // Loop block words
  localparam int LoopWordCtrl = 0;
  localparam int LoopWordPllK1 = 1;
  localparam int LoopWordPllK2 = 2;
  localparam int LoopWordFllK1 = 4;
  localparam int LoopWordDllK1 = 6;
  localparam int LoopWordAidRatio = 8;
  localparam int LoopWordLockThresh = 10;
  localparam int LoopWordCn0Thresh = 11;
  localparam int LoopWordStatus = 12;
  localparam int LoopWordRate = 13;
  localparam int LoopSettingWords = 12;

  localparam int SubBpsk = 32'h0000_0000;
  localparam int SubBoc = 32'hFFFF_0000;

  // Signals. One code period of 255 chips spans 2,048 samples, which the
  // capture decimates by two, so an FFT period holds exactly one code period
  // and a dump covers 32 blocks. The notional sample rate of 256 kHz makes a
  // period 8 ms long, which is what C/N0 is counted against. The 256-point
  // engine of the small configuration takes a code of 127 chips over 512
  // samples instead, to stay below half a chip per acquisition sample.
  typedef enum int {
    KindE1,
    KindE5a
  } kind_e;

  localparam real SampleRate = Full ? 2.048e6 : 256.0e3;
  localparam real NoiseSigma = 2.0;
  localparam int CodeLength = Full ? 1023 : (Cfg.fft_points == 256 ? 127 : 255);
  localparam int Ratio = Full ? 1 : 2;
  localparam int PeriodSamples = Points * Ratio;
  localparam real ChipsPerSample = real'(CodeLength) / real'(PeriodSamples);
  // Code Doppler in chips per carrier cycle, as HO_AID_RATIO times 2^-23
  localparam int AidRatio = 10894;
  localparam real AidChips = real'(AidRatio) / 8388608.0;
  // Carrier at zero Doppler, cycles per sample
  localparam real CarrierIf = 0.0625;
  // Bins a quarter bin apart
  localparam int BinStep = 1 << (32 - PointBits - 2);
  localparam int LfsrStages = 32'hDD;

  // E5a-like signal with 10,230-chip LFSR codes on both components, made of
  // two 14-stage maximal-length registers each. A code period of 20,480
  // samples keeps the code rate just under half a chip per sample, and the
  // capture takes one sample per beat, so the 1,024-point search covers
  // about 512 chips from the start of the code.
  localparam int LongCodeLength = 10230;
  localparam int LongPeriodSamples = 20480;
  localparam real LongChipsPerSample = real'(LongCodeLength) / real'(LongPeriodSamples);
  localparam logic [31:0] LongDataTaps = 32'h22DB_2165;
  localparam logic [31:0] LongPilotTaps = 32'h219F_2239;
  localparam logic [31:0] LongStages = 32'h0000_DDDD;

// Types shared by the synchronizer stages
package bz_sync_pkg;

  import bz_pkg::*;

  localparam int unsigned HistoryBits = SecondaryChips;
  localparam int unsigned LengthBits = SecondaryLengthBits;
  localparam int unsigned FillBits = 8;
  localparam int unsigned ToleranceBits = 7;
  localparam int unsigned ConfirmBits = 4;
  localparam int unsigned LossBits = 4;
  localparam int unsigned RotationBits = 2;
  localparam int unsigned SymbolPeriodsBits = 5;
  localparam int unsigned BitPeriodsBits = 5;
  localparam int unsigned BitCountBits = 8;
  localparam int unsigned BitFactorBits = 8;
  localparam int unsigned MaxBitPeriods = 20;
  localparam int unsigned MaxSymbolPeriods = 20;
  localparam int unsigned BitCounterBits = 8;
  localparam int unsigned ScoreBits = 8;
  localparam int unsigned SymbolCountBits = 16;
  localparam int unsigned SymbolsMadeBits = 32;

  // A symbol adds at most 20 dumps of 32 bits, and its period count can pass
  // SYMBOL_PERIODS by one integration of up to 31 periods.
  localparam int unsigned SymbolSumBits = SymbolBits + $clog2(MaxSymbolPeriods);
  localparam int unsigned SymbolTallyBits = $clog2(MaxSymbolPeriods + 2 ** IntegLengthBits);

  localparam int unsigned CountersBits = MaxBitPeriods * BitCounterBits;
  localparam int unsigned WorkBits = (CountersBits > HistoryBits) ? CountersBits : HistoryBits;

  typedef enum logic [1:0] {
    MODE_OFF   = 2'd0,
    MODE_PILOT = 2'd1,
    MODE_BIT   = 2'd2
  } bz_sync_mode_e;

  typedef enum logic [2:0] {
    SYNC_IDLE    = 3'd0,
    SYNC_SEARCH  = 3'd1,
    SYNC_CONFIRM = 3'd2,
    SYNC_ALIGN   = 3'd3,
    SYNC_PENDING = 3'd4,
    SYNC_SYNCED  = 3'd5,
    SYNC_LOSING  = 3'd6
  } bz_sync_state_e;

  // Settings of one channel, staged by the host and taken at a start
  typedef struct packed {
    logic [1:0]                    mode;
    logic                          symbols;
    logic [RotationBits-1:0]       rotation;
    logic [ToleranceBits-1:0]      tolerance;
    logic [ConfirmBits-1:0]        confirm;
    logic [LossBits-1:0]           loss;
    logic [SecondaryIndexBits-1:0] data_index;
    logic [SymbolPeriodsBits-1:0]  symbol_periods;
    logic [BitPeriodsBits-1:0]     bit_periods;
    logic [BitCountBits-1:0]       bit_count;
    logic [BitFactorBits-1:0]      bit_factor;
  } bz_sync_settings_t;

  localparam bz_sync_settings_t SettingsReset = '{
      mode: 2'd0,
      symbols: 1'b0,
      rotation: '0,
      tolerance: '0,
      confirm: '0,
      loss: '0,
      data_index: '0,
      symbol_periods: SymbolPeriodsBits'(1),
      bit_periods: BitPeriodsBits'(MaxBitPeriods),
      bit_count: BitCountBits'(1),
      bit_factor: BitFactorBits'(8)
  };

  typedef logic [MaxBitPeriods-1:0][BitCounterBits-1:0] bz_sync_counters_t;

  typedef struct packed {
    logic signed [SymbolSumBits-1:0] i;
    logic signed [SymbolSumBits-1:0] q;
  } bz_sync_sum_t;

  // State of one channel in the state RAM. The sign history, the bit counters
  // and the symbol sums are never needed at once, so they share work.
  typedef struct packed {
    bz_sync_state_e                state;
    logic                          polarity;
    logic                          prev_valid;
    logic [PeriodBits-1:0]         prev_period;
    logic [FillBits-1:0]           fill;
    logic [SecondaryIndexBits-1:0] next_index;
    logic [ConfirmBits-1:0]        confirms;
    logic [BitCountBits-1:0]       bits_done;
    logic                          prev_sign;
    logic                          prev_sign_valid;
    logic [BitPeriodsBits-1:0]     bit_offset;
    logic [PeriodBits-1:0]         target_period;
    logic [LossBits-1:0]           mismatches;
    logic [SymbolTallyBits-1:0]    tally;
    logic                          symbol_coasted;
    logic [SymbolCountBits-1:0]    symbol_count;
    logic [WorkBits-1:0]           work;
  } bz_sync_word_t;

  // What the host reads of a channel
  typedef struct packed {
    bz_sync_state_e             state;
    logic                       lost;
    logic                       polarity;
    logic [BitPeriodsBits-1:0]  bit_offset;
    logic [ScoreBits-1:0]       score;
    logic [SymbolsMadeBits-1:0] symbols;
  } bz_sync_status_t;

  // The fields of a dump that the synchronizer uses
  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    logic [GenBits-1:0]         generation;
    logic                       data_end;
    logic                       pilot_end;
    logic [IntegLengthBits-1:0] data_length;
    logic                       data_wiped;
    logic                       pilot_wiped;
    logic                       coasted;
    bz_index_t                  end_index;
    logic [PeriodBits-1:0]      period;
    logic                       pilot_negative;
    logic                       data_negative;
    logic signed [AccBits-1:0]  data_i;
    logic signed [AccBits-1:0]  data_q;
  } bz_sync_dump_t;

  // A finished symbol before saturation and rotation
  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    logic [GenBits-1:0]         generation;
    logic                       polarity;
    logic                       coasted;
    logic [SymbolCountBits-1:0] count;
    bz_index_t                  end_index;
    logic [RotationBits-1:0]    rotation;
    bz_sync_sum_t               total;
  } bz_sync_raw_symbol_t;

  // A dump on its way to the decision, with its channel's state and what the
  // stages before the decision worked out
  typedef struct packed {
    bz_sync_dump_t                 dump;
    bz_sync_settings_t             settings;
    logic                          wiped;
    logic continuous;
    logic                          compare_ready;
    logic [FillBits-1:0]           fill;
    logic [SecondaryIndexBits-1:0] index_next;
    logic                          pilot_last;
    logic                          pilot_align;
    logic                          bit_last;
    logic                          bit_align;
    logic                          bit_end;
    logic                          reached;
    logic                          entering;
    logic                          symbol_add;
    logic                          symbol_ready;
    logic [SymbolTallyBits-1:0]    tally;
    logic                          loss_check;
    logic [LossBits-1:0]           mismatches;
    logic                          loss_hit;
    logic [TargetBits-1:0]         target_block;
    logic [PeriodBits-1:0]         target_period;
    bz_sync_word_t                 word;
  } bz_sync_ctx_t;

  function automatic bz_sync_state_e bz_sync_first_state(logic running, logic [1:0] mode);
    if (running && (mode == MODE_PILOT || mode == MODE_BIT)) begin
      return SYNC_SEARCH;
    end
    return SYNC_IDLE;
  endfunction

endpackage

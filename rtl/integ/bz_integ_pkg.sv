// Types shared by the integration and dump stages
package bz_integ_pkg;

  import bz_pkg::*;

  localparam int unsigned TapsPerWord = 3;
  localparam int unsigned AccWords = NumTaps / TapsPerWord;
  localparam int unsigned TermBits = PartialBits + 1;
  localparam int unsigned CoastBits = 8;
  localparam int unsigned SettingsGenBits = 8;

  // Code-period powers: components, and the rounding of a period sum to a
  // step of 4 before it is squared
  localparam int unsigned NumComponents = 2;
  localparam int unsigned ComponentData = 0;
  localparam int unsigned ComponentPilot = 1;
  localparam int unsigned PeriodRoundBits = 18;
  localparam int unsigned PeriodRoundShift = 2;
  localparam int unsigned PeriodRoundBias = 2;
  localparam int unsigned PowerSquareBits = 2 * PeriodRoundBits - 1;

  // Turn phases, counted by a free-running 3-bit counter
  localparam logic [2:0] PhasePop = 3'd0;
  localparam logic [2:0] PhaseDecide = 3'd1;
  localparam logic [2:0] PhaseHandoff = 3'd7;

  // One accumulator RAM word holds three taps, I and Q each
  typedef bz_acc_iq_t [TapsPerWord-1:0] bz_acc_word_t;

  typedef struct packed {
    logic signed [TermBits-1:0] i;
    logic signed [TermBits-1:0] q;
  } bz_term_iq_t;

  // Integration state of one channel. period_odd is the low bit of the period
  // that the channel's next record is expected to start in.
  typedef struct packed {
    logic                          active;
    logic                          waiting;
    logic                          period_odd;
    logic                          synced;
    logic                          sync_pending;
    logic                          unsync_pending;
    bz_sync_set_t                  sync_set;
    bz_integ_cfg_t                 cfg;
    bz_integ_cfg_t                 pending_cfg;
    logic                          data_cfg_pending;
    logic                          pilot_cfg_pending;
    logic [SecondaryIndexBits-1:0] data_index;
    logic [SecondaryIndexBits-1:0] pilot_index;
    logic                          data_polarity;
    logic                          pilot_polarity;
    logic [IntegLengthBits-1:0]    data_count;
    logic [IntegLengthBits-1:0]    pilot_count;
    logic [CoastBits-1:0]          data_coasted;
    logic [CoastBits-1:0]          pilot_coasted;
    logic [SettingsGenBits-1:0]    settings_generation;
  } bz_integ_state_t;

  // Secondary chips to look up for one record, current period then next
  typedef struct packed {
    logic [SecondaryIndexBits-1:0] data_current;
    logic [SecondaryIndexBits-1:0] pilot_current;
    logic [SecondaryIndexBits-1:0] data_next;
    logic [SecondaryIndexBits-1:0] pilot_next;
  } bz_chip_index_t;

  // Chip enables and polarities, same order. A disabled chip is +1.
  typedef struct packed {
    logic data_current;
    logic pilot_current;
    logic data_next;
    logic pilot_next;
  } bz_chip_flags_t;

  // What the accumulator stage does with one record
  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    logic [GenBits-1:0]         generation;
    logic [SettingsGenBits-1:0] settings_generation;
    logic                       write;
    logic                       use_current;
    logic                       use_next;
    logic                       data_restart;
    logic                       pilot_restart;
    logic                       data_end;
    logic                       pilot_end;
    logic [IntegLengthBits-1:0] data_length;
    logic [IntegLengthBits-1:0] pilot_length;
    logic                       data_wiped;
    logic                       pilot_wiped;
    logic [CoastBits-1:0]       coasted;
    logic                       end_coasted;
    bz_index_t                  end_index;
    logic [PeriodBits-1:0]      period;
    logic                       round_end;
  } bz_integ_step_t;

endpackage

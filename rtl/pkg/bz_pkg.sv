// Shared configuration, records and bus types of the Batz-GNSS baseband
package bz_pkg;

  // Sizes
  typedef struct packed {
    int unsigned num_slices;
    int unsigned chans_per_slice;
    int unsigned samples_per_block;
    int unsigned slot_cycles;
    int unsigned ring_blocks;
    int unsigned sample_fifo_depth;
    int unsigned code_ram_chips;
    int unsigned fft_points;
    int unsigned capture_periods;
  } bz_cfg_t;

  localparam bz_cfg_t BZ_CFG_DEFAULT = '{
      num_slices: 4,
      chans_per_slice: 12,
      samples_per_block: 64,
      slot_cycles: 32,
      ring_blocks: 8,
      sample_fifo_depth: 16,
      code_ram_chips: 8192,
      fft_points: 16384,
      capture_periods: 4
  };

  // Proofs and fast unit tests: one slice of two channels, a four-block ring
  // and a four-entry sample FIFO that overflows quickly.
  localparam bz_cfg_t BZ_CFG_SMALL = '{
      num_slices: 1,
      chans_per_slice: 2,
      samples_per_block: 64,
      slot_cycles: 32,
      ring_blocks: 4,
      sample_fifo_depth: 4,
      code_ram_chips: 1024,
      fft_points: 256,
      capture_periods: 1
  };

  // Record field widths at the largest supported configuration
  localparam int unsigned SampleBits = 4;
  localparam int unsigned IndexBits = 64;
  localparam int unsigned BlockOffsetBits = 6;
  localparam int unsigned SlotBits = 3;
  localparam int unsigned ChanBits = 6;
  localparam int unsigned GenBits = 4;
  localparam int unsigned GapCountBits = 16;
  localparam int unsigned RunCountBits = 11;
  localparam int unsigned RunOffsetBits = 17;
  localparam int unsigned HistBins = 9;
  localparam int unsigned CounterBits = 32;

  typedef logic [IndexBits-1:0] bz_index_t;
  typedef logic [BlockOffsetBits-1:0] bz_block_offset_t;
  typedef logic [SlotBits-1:0] bz_slot_t;
  typedef logic [CounterBits-1:0] bz_counter_t;

  // One complex sample, two's complement
  typedef struct packed {
    logic signed [SampleBits-1:0] i;
    logic signed [SampleBits-1:0] q;
  } bz_iq_t;

  typedef struct packed {
    bz_iq_t odd;
    bz_iq_t even;
  } bz_iq_pair_t;

  // Sample FIFO entry, written in the sample domain
  typedef enum logic {
    BZ_ENTRY_SAMPLE = 1'b0,
    BZ_ENTRY_GAP    = 1'b1
  } bz_entry_kind_e;

  // start: first marked sample of a run of epoch marks
  // cont: a marked sample that follows a marked sample
  localparam int unsigned EntryPayloadBits = 2 * GapCountBits + 5;

  typedef struct packed {
    logic [EntryPayloadBits-2*SampleBits-3:0] pad;
    logic                                     start;
    logic                                     cont;
    bz_iq_t                                   iq;
  } bz_entry_sample_t;

  // A run of dropped samples. epoch_pos is the position in the run of the
  // first epoch start among them; later starts in the run are discarded and
  // flagged in epoch_lost.
  typedef struct packed {
    logic [GapCountBits-1:0] count;
    logic [GapCountBits-1:0] epoch_pos;
    logic                    saturated;
    logic                    epoch;
    logic                    epoch_sync;
    logic                    first_cont;
    logic                    epoch_lost;
  } bz_entry_gap_t;

  typedef struct packed {
    bz_entry_kind_e kind;
    logic [EntryPayloadBits-1:0] payload;
  } bz_fifo_entry_t;

  // Processed sample to the block buffer and the acquisition capture
  typedef struct packed {
    bz_index_t index;
    bz_iq_t    iq;
    logic      after_break;
  } bz_beat_t;

  // One descriptor per block or per run of erased blocks. epoch_offset counts
  // samples from the first sample of block `block`.
  typedef struct packed {
    bz_index_t                block;
    logic [RunCountBits-1:0]  count;
    logic                     slot_valid;
    bz_slot_t                 slot;
    logic                     erased;
    logic                     lost;
    logic                     epoch;
    logic [RunOffsetBits-1:0] epoch_offset;
    logic                     sync;
    logic                     time_lost;
  } bz_blk_desc_t;

  // Offset between internal and reported index. A record for internal index
  // i takes offset when i >= switch_index, else prev_offset.
  typedef struct packed {
    bz_index_t offset;
    bz_index_t prev_offset;
    bz_index_t switch_index;
  } bz_time_base_t;

  // Sample input settings
  typedef struct packed {
    logic                   dc_enable;
    logic [3:0]             dc_shift;
    logic                   blank_enable;
    logic [3:0]             blank_threshold;
    logic [2:0]             blank_pre;
    logic [7:0]             blank_hold;
    logic [23:0]            agc_window;
    logic                   epoch_internal;
    logic                   timer_enable;
    logic [CounterBits-1:0] timer_period;
    bz_index_t              sync_value;
  } bz_si_cfg_t;

  // Host commands, one-cycle pulses
  typedef struct packed {
    logic sync_arm;
    logic sync_disarm;
    logic sync_send;
    logic agc_restart;
  } bz_si_cmd_t;

  typedef bz_counter_t [HistBins-1:0] bz_hist_t;

  typedef struct packed {
    bz_index_t     sample_count;
    bz_time_base_t time_base;
    bz_counter_t   dropped_samples;
    bz_counter_t   gap_events;
    bz_counter_t   blanked_samples;
    bz_counter_t   epoch_count;
    bz_hist_t      hist_i;
    bz_hist_t      hist_q;
    logic          sync_armed;
    logic          sync_send_pending;
    logic          timer_running;
    logic          time_lost;
    logic          fifo_open;
  } bz_si_status_t;

  // One-cycle event pulses for sticky interrupt sources
  typedef struct packed {
    logic overflow;
    logic time_lost;
    logic agc_done;
    logic sync_done;
    logic sync_unarmed;
    logic epoch_lost;
    logic sample_reset;
  } bz_si_event_t;

  typedef struct packed {
    bz_counter_t lost_blocks;
    logic [SlotBits:0] occupancy;
  } bz_bb_status_t;

  // Tracking core
  localparam int unsigned NumTaps = 9;
  localparam int unsigned CodeChipBits = 14;
  localparam int unsigned CodeRamAddrBits = 13;
  localparam int unsigned CodeFractionBits = 40;
  localparam int unsigned PhaseBits = 32;
  localparam int unsigned PeriodBits = 32;
  localparam int unsigned PartialBits = 16;
  localparam int unsigned AccBits = 32;
  localparam int unsigned SpacingBits = 7;
  localparam int unsigned LfsrBits = 16;
  localparam int unsigned WindowChips = 64;
  localparam int unsigned SecondaryChips = 128;
  localparam int unsigned IntegLengthBits = 5;
  localparam int unsigned SecondaryLengthBits = 8;
  localparam int unsigned SecondaryIndexBits = 7;
  localparam int unsigned TargetBits = 32;

  typedef enum logic [3:0] {
    TAP_DATA_EARLY       = 4'd0,
    TAP_DATA_PROMPT      = 4'd1,
    TAP_DATA_LATE        = 4'd2,
    TAP_PILOT_VERY_EARLY = 4'd3,
    TAP_PILOT_EARLY      = 4'd4,
    TAP_PILOT_PROMPT     = 4'd5,
    TAP_PILOT_LATE       = 4'd6,
    TAP_PILOT_VERY_LATE  = 4'd7,
    TAP_NOISE            = 4'd8
  } bz_tap_e;

  typedef struct packed {
    logic [LfsrBits-1:0] taps_a;
    logic [LfsrBits-1:0] taps_b;
    logic [LfsrBits-1:0] init_a;
    logic [LfsrBits-1:0] init_b;
    logic [3:0]          stages_a;
    logic [3:0]          stages_b;
  } bz_lfsr_cfg_t;

  typedef struct packed {
    logic [CodeChipBits-1:0]    code_length;
    logic                       data_lfsr;
    logic                       pilot_lfsr;
    logic [CodeRamAddrBits-1:0] data_base;
    logic [CodeRamAddrBits-1:0] pilot_base;
    bz_lfsr_cfg_t               data_lfsr_cfg;
    bz_lfsr_cfg_t               pilot_lfsr_cfg;
    logic [31:0]                data_subcarrier;
    logic [31:0]                pilot_subcarrier;
  } bz_code_cfg_t;

  typedef struct packed {
    logic [SpacingBits-1:0] data_el;
    logic [SpacingBits-1:0] pilot_el;
    logic [SpacingBits-1:0] pilot_wide;
  } bz_spacing_t;

  // Carrier and code NCO state as the next sample will use it
  typedef struct packed {
    logic [PhaseBits-1:0]        phase;
    logic signed [PhaseBits-1:0] rate;
    logic [31:0]                 cycles;
    logic [CodeChipBits-1:0]     chip;
    logic [CodeFractionBits-1:0] fraction;
    logic [CodeFractionBits-1:0] code_rate;
    logic [PeriodBits-1:0]       period;
  } bz_nco_t;

  // Code window of one component from first_chip on, wrapped at the code
  // length, with the LFSR state that produces chip lfsr_chip. Only the chips
  // before lfsr_chip are valid and the rest are 0. The slice fills 40 more
  // before each block, which covers every chip a block can reach. A RAM
  // component's window is rebuilt from the code RAM every slot.
  typedef struct packed {
    logic [CodeChipBits-1:0] first_chip;
    logic [WindowChips-1:0]  chips;
    logic [LfsrBits-1:0]     lfsr_a;
    logic [LfsrBits-1:0]     lfsr_b;
    logic [CodeChipBits-1:0] lfsr_chip;
  } bz_code_window_t;

  typedef struct packed {
    logic               active;
    logic [GenBits-1:0] generation;
    bz_nco_t            nco;
    bz_code_cfg_t       code;
    bz_spacing_t        spacing;
    bz_code_window_t    data_window;
    bz_code_window_t    pilot_window;
  } bz_chan_ctx_t;

  typedef struct packed {
    logic [IntegLengthBits-1:0]     data_length;
    logic [IntegLengthBits-1:0]     pilot_length;
    logic [SecondaryLengthBits-1:0] data_secondary_length;
    logic [SecondaryLengthBits-1:0] pilot_secondary_length;
  } bz_integ_cfg_t;

  typedef struct packed {
    logic [SecondaryIndexBits-1:0] pilot_index;
    logic                          pilot_polarity;
    logic [SecondaryIndexBits-1:0] data_index;
    logic                          data_polarity;
  } bz_sync_set_t;

  typedef enum logic [1:0] {
    SLOT_IDLE  = 2'd0,
    SLOT_TRACK = 2'd1,
    SLOT_COAST = 2'd2
  } bz_slot_mode_e;

  // One slot's work, scheduler to slice. The context already holds what a
  // START loaded; start tells the slice to build its code windows afresh.
  // rates marks a rate change that came from a host RATES, not the loop.
  typedef struct packed {
    bz_slot_mode_e               mode;
    logic [ChanBits-1:0]         channel;
    bz_index_t                   block;
    logic                        start;
    logic                        stop;
    logic                        rates;
    logic                        rate_update;
    logic [BlockOffsetBits-1:0]  rate_offset;
    logic signed [PhaseBits-1:0] new_rate;
    logic [CodeFractionBits-1:0] new_code_rate;
    logic                        settings;
    bz_integ_cfg_t               integ_cfg;
    logic                        sync;
    bz_sync_set_t                sync_set;
    logic                        epoch;
    logic [BlockOffsetBits-1:0]  epoch_offset;
    bz_chan_ctx_t                ctx;
  } bz_slot_job_t;

  typedef struct packed {
    logic signed [PartialBits-1:0] i;
    logic signed [PartialBits-1:0] q;
  } bz_partial_iq_t;

  typedef struct packed {
    logic signed [AccBits-1:0] i;
    logic signed [AccBits-1:0] q;
  } bz_acc_iq_t;

  // Rounded code-period sums of one prompt and their squares, added over an
  // integration for the C/N0 estimate of long dumps
  localparam int unsigned PowerNarrowBits = 23;
  localparam int unsigned PowerWideBits = 40;

  typedef struct packed {
    logic signed [PowerNarrowBits-1:0] narrow_i;
    logic signed [PowerNarrowBits-1:0] narrow_q;
    logic [PowerWideBits-1:0]          wide;
  } bz_period_power_t;

  // Partial sums of one channel over one block, slice to integration
  typedef struct packed {
    logic [ChanBits-1:0]          channel;
    logic [GenBits-1:0]           generation;
    bz_index_t                    block;
    logic                         active;
    logic                         start;
    logic                         stop;
    logic                         coasted;
    logic                         settings;
    bz_integ_cfg_t                integ_cfg;
    logic                         sync;
    bz_sync_set_t                 sync_set;
    logic                         unsync;
    logic                         code_epoch;
    logic [BlockOffsetBits-1:0]   code_epoch_offset;
    logic [PeriodBits-1:0]        period;
    bz_partial_iq_t [NumTaps-1:0] current_sums;
    bz_partial_iq_t [NumTaps-1:0] next_sums;
  } bz_psum_t;

  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    logic [GenBits-1:0]         generation;
    logic [7:0]                 settings_generation;
    logic                       data_end;
    logic                       pilot_end;
    logic [IntegLengthBits-1:0] data_length;
    logic [IntegLengthBits-1:0] pilot_length;
    logic                       data_wiped;
    logic                       pilot_wiped;
    logic [7:0]                 coasted;
    logic                       end_coasted;
    bz_index_t                  end_index;
    logic [PeriodBits-1:0]      period;
    bz_acc_iq_t [NumTaps-1:0]   sums;
    bz_period_power_t           data_power;
    bz_period_power_t           pilot_power;
  } bz_dump_t;

  // Alignment found by the synchronizer. It applies to the channel's
  // partial-sum record of target_block as a SYNC command would, or with
  // unsync ends secondary wipe-off there.
  typedef enum logic {
    SYNC_OP_SYNC   = 1'b0,
    SYNC_OP_UNSYNC = 1'b1
  } bz_sync_op_e;

  typedef struct packed {
    logic [ChanBits-1:0]   channel;
    logic [GenBits-1:0]    generation;
    logic [TargetBits-1:0] target_block;
    bz_sync_op_e           op;
    bz_sync_set_t          sync_set;
  } bz_sync_cmd_t;

  // Soft symbol, synchronizer to the record DMA. end_index is the internal
  // index of the code epoch that ends the symbol.
  localparam int unsigned SymbolBits = 32;

  typedef struct packed {
    logic [ChanBits-1:0]          channel;
    logic [GenBits-1:0]           generation;
    logic                         polarity;
    logic                         coasted;
    logic [15:0]                  count;
    bz_index_t                    end_index;
    logic signed [SymbolBits-1:0] i;
    logic signed [SymbolBits-1:0] q;
  } bz_symbol_t;

  // New rates from the loop processor
  typedef struct packed {
    logic [ChanBits-1:0]         channel;
    logic [GenBits-1:0]          generation;
    bz_index_t                   apply_index;
    logic signed [PhaseBits-1:0] rate;
    logic [CodeFractionBits-1:0] code_rate;
  } bz_rate_update_t;

  // Loop processor
  localparam int unsigned LoopGainBits = 18;
  localparam int unsigned LoopShiftBits = 5;
  localparam int unsigned LoopErrBits = 16;
  localparam int unsigned LoopNormBits = 5;
  localparam int unsigned Cn0Bits = 16;
  localparam int unsigned BitPeriodBits = 5;

  typedef enum logic [1:0] {
    CODE_DISC_EML = 2'd0,
    CODE_DISC_HRC = 2'd1,
    CODE_DISC_DOT = 2'd2,
    CODE_DISC_EML_ALT = 2'd3
  } bz_code_disc_e;

  typedef struct packed {
    logic [LoopShiftBits-1:0] shift;
    logic [LoopGainBits-1:0]  gain;
  } bz_loop_gain_t;

  // Active loop settings of one channel, as in LOOP_CTRL to CN0_THRESH
  typedef struct packed {
    logic                        enable;
    logic                        pilot;
    bz_code_disc_e               code_disc;
    logic                        pll_third;
    logic                        fll_enable;
    logic                        dll_second;
    logic                        carrier_aiding;
    logic [3:0]                  lock_k;
    logic [3:0]                  cn0_k;
    logic [1:0]                  cn0_m;
    logic [BitPeriodBits-1:0]    cn0_bit;
    bz_loop_gain_t               pll_k1;
    bz_loop_gain_t               pll_k2;
    bz_loop_gain_t               pll_k3;
    bz_loop_gain_t               fll_k1;
    bz_loop_gain_t               fll_k2;
    bz_loop_gain_t               dll_k1;
    bz_loop_gain_t               dll_k2;
    logic [LoopGainBits-1:0]     aid_ratio;
    logic signed [PhaseBits-1:0] ext_aiding;
    logic [15:0]                 phase_thresh;
    logic [15:0]                 freq_thresh;
    logic signed [Cn0Bits-1:0]   cn0_thresh;
  } bz_loop_cfg_t;

  // Discriminator outputs of one loop dump, front half to filter half.
  // fll_valid also tells that the C/N0 window carries on. inside_bit marks a
  // synced data dump shorter than a data bit and bit_start the first of a bit.
  // coasted marks a dump with any coasted block, and power carries the loop
  // component's code-period powers.
  typedef struct packed {
    logic [ChanBits-1:0]           channel;
    logic [GenBits-1:0]            generation;
    bz_index_t                     end_index;
    logic [IntegLengthBits-1:0]    length;
    logic                          wiped;
    logic                          hold;
    logic signed [LoopErrBits-1:0] code_err;
    logic signed [LoopErrBits-1:0] phase_err;
    logic                          fll_valid;
    logic signed [LoopErrBits-1:0] freq_err;
    logic signed [LoopErrBits-1:0] prompt_i;
    logic signed [LoopErrBits-1:0] prompt_q;
    logic [LoopNormBits-1:0]       shift;
    logic                          inside_bit;
    logic                          bit_start;
    logic                          coasted;
    bz_period_power_t              power;
  } bz_loop_disc_t;

  // Loop state that the host and the measurement latch see. end_index is
  // that of the last dump that changed it, or the first sample of the block
  // of a later START or STOP.
  typedef struct packed {
    logic                      phase_lock;
    logic                      freq_lock;
    logic                      code_lock;
    logic                      cn0_valid;
    logic signed [Cn0Bits-1:0] cn0;
    bz_index_t                 end_index;
  } bz_loop_status_t;

  // NCO state captured at the epoch sample
  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    logic [GenBits-1:0]         generation;
    logic                       active;
    bz_index_t                  block;
    logic [BlockOffsetBits-1:0] offset;
    bz_nco_t                    nco;
  } bz_latch_t;

  typedef enum logic [2:0] {
    CMD_NONE     = 3'd0,
    CMD_START    = 3'd1,
    CMD_STOP     = 3'd2,
    CMD_SETTINGS = 3'd3,
    CMD_RATES    = 3'd4,
    CMD_SYNC     = 3'd5
  } bz_cmd_op_e;

  typedef enum logic [2:0] {
    RESULT_NONE       = 3'd0,
    RESULT_APPLIED    = 3'd1,
    RESULT_LATE       = 3'd2,
    RESULT_BUSY       = 3'd3,
    RESULT_INACTIVE   = 3'd4,
    RESULT_TIME_LOST  = 3'd5,
    RESULT_START_LOST = 3'd6
  } bz_cmd_result_e;

  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    bz_cmd_op_e                 opcode;
    logic [TargetBits-1:0]      target_block;
    logic [BlockOffsetBits-1:0] offset;
  } bz_chan_cmd_t;

  typedef struct packed {
    logic               active;
    logic               pending;
    bz_cmd_result_e     last_result;
    logic [GenBits-1:0] generation;
  } bz_chan_status_t;

  // Host writes into the code RAM and the secondary pattern window
  typedef struct packed {
    logic [ChanBits-1:0] channel;
    logic [7:0]          word;
    logic [31:0]         data;
    logic [3:0]          strobe;
  } bz_code_write_t;

  typedef struct packed {
    logic [ChanBits-1:0] channel;
    logic [2:0]          word;
    logic [31:0]         data;
    logic [3:0]          strobe;
  } bz_pattern_write_t;

  // Acquisition reads of the code RAM, one 32-bit word of a channel
  typedef struct packed {
    logic [ChanBits-1:0] channel;
    logic [7:0]          word;
  } bz_code_read_t;

  // APB4 target, 32-bit data
  typedef struct packed {
    logic [31:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } bz_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } bz_apb_rsp_t;

  // AXI4 manager, 128-bit data
  localparam int unsigned AxiAddrBits = 64;
  localparam int unsigned AxiDataBits = 128;
  localparam int unsigned AxiIdBits = 4;

  typedef struct packed {
    logic [AxiIdBits-1:0]   id;
    logic [AxiAddrBits-1:0] addr;
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
  } bz_axi_ax_t;

  typedef struct packed {
    logic [AxiDataBits-1:0]   data;
    logic [AxiDataBits/8-1:0] strb;
    logic                     last;
  } bz_axi_w_t;

  typedef struct packed {
    logic [AxiIdBits-1:0] id;
    logic [1:0]           resp;
  } bz_axi_b_t;

  typedef struct packed {
    logic [AxiIdBits-1:0]   id;
    logic [AxiDataBits-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } bz_axi_r_t;

  typedef struct packed {
    bz_axi_ax_t aw;
    logic       aw_valid;
    bz_axi_w_t  w;
    logic       w_valid;
    logic       b_ready;
    bz_axi_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } bz_axi_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    bz_axi_b_t b;
    logic      b_valid;
    logic      ar_ready;
    bz_axi_r_t r;
    logic      r_valid;
  } bz_axi_rsp_t;

  function automatic int unsigned bz_num_chans(bz_cfg_t cfg);
    return cfg.num_slices * cfg.chans_per_slice;
  endfunction

  // One step of a code LFSR, with the bits above its stages cleared
  function automatic logic [LfsrBits-1:0] bz_lfsr_step(
      logic [LfsrBits-1:0] state, logic [LfsrBits-1:0] taps, logic [LfsrBits-1:0] mask);
    return {state[LfsrBits-2:0], ^(state & taps)} & mask;
  endfunction

endpackage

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

endpackage

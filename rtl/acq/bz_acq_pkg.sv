// Types and index maps of the FFT acquisition engine
package bz_acq_pkg;

  import bz_pkg::*;

  // Sizes at the largest configuration
  localparam int unsigned AcqLanes = 8;
  localparam int unsigned AcqPointBits = 18;
  localparam int unsigned AcqIndexBits = 14;
  // verilator lint_off UNUSEDPARAM
  // Limits of the units around the engine
  localparam int unsigned AcqMaxBins = 41;
  localparam int unsigned AcqBinBits = 6;
  localparam int unsigned AcqValueBits = 32;
  localparam int unsigned AcqTagBits = 16;
  localparam int unsigned AcqCodeWordBits = 32;
  localparam int unsigned AcqCodeAddrBits = 8;
  localparam int unsigned AcqNumPeaks = 4;
  // verilator lint_on UNUSEDPARAM

  typedef logic [AcqIndexBits-1:0] bz_acq_index_t;
  typedef bz_acq_index_t [AcqLanes-1:0] bz_acq_lane_index_t;

  // One complex point, two's complement
  typedef struct packed {
    logic signed [AcqPointBits-1:0] re;
    logic signed [AcqPointBits-1:0] im;
  } bz_acq_point_t;

  typedef bz_acq_point_t [AcqLanes-1:0] bz_acq_lanes_t;

  // One transform for the engine
  typedef struct packed {
    logic inverse;
    logic load;
    logic writeback;
  } bz_acq_fft_job_t;

  // Code read port into the tracking code RAM
  typedef struct packed {
    logic [ChanBits-1:0]        channel;
    logic [AcqCodeAddrBits-1:0] word;
  } bz_acq_code_req_t;

  typedef struct packed {logic [AcqCodeWordBits-1:0] data;} bz_acq_code_rsp_t;

  // START for a tracking channel
  typedef struct packed {
    logic [ChanBits-1:0]         channel;
    logic [TargetBits-1:0]       target_block;
    logic signed [PhaseBits-1:0] carrier_rate;
    logic [CodeFractionBits-1:0] code_rate;
    logic [CodeChipBits-1:0]     code_chip;
    logic [31:0]                 code_fraction;
  } bz_acq_handoff_t;

  // Withdrawn and pending answer only a cancel
  typedef struct packed {
    logic applied;
    logic late;
    logic busy;
    logic lost;
    logic withdrawn;
    logic pending;
  } bz_acq_handoff_result_t;

  typedef struct packed {
    logic                    valid;
    logic [AcqValueBits-1:0] value;
    bz_acq_index_t           tau;
    logic [AcqBinBits-1:0]   bin;
  } bz_acq_peak_t;

  typedef enum logic [3:0] {
    ACQ_RESULT_NONE       = 4'd0,
    ACQ_RESULT_PASS       = 4'd1,
    ACQ_RESULT_FAIL       = 4'd2,
    ACQ_RESULT_GAP        = 4'd3,
    ACQ_RESULT_ABORTED    = 4'd4,
    ACQ_RESULT_HO_APPLIED = 4'd5,
    ACQ_RESULT_HO_LATE    = 4'd6,
    ACQ_RESULT_HO_BUSY    = 4'd7,
    ACQ_RESULT_BAD_CONFIG = 4'd8,
    ACQ_RESULT_HO_LOST    = 4'd9,
    ACQ_RESULT_HO_ABORTED = 4'd10
  } bz_acq_result_e;

  // Lane of an index at the first stage's read and the last stage's write
  function automatic logic [2:0] bz_acq_lane(bz_acq_index_t index, int unsigned bits);
    return {index[bits-1], index[bits-2], index[bits-4]};
  endfunction

  function automatic bz_acq_index_t bz_acq_lane_addr(bz_acq_index_t index, int unsigned bits);
    bz_acq_index_t addr;
    addr = '0;
    for (int unsigned bit_pos = 0; bit_pos < bits - 4; bit_pos++) begin
      addr[bit_pos] = index[bit_pos];
    end
    addr[bits-4] = index[bits-3];
    return addr;
  endfunction

  // Bank of an index in the engine's buffers
  function automatic logic [2:0] bz_acq_bank(bz_acq_index_t index, int unsigned bits);
    logic [1:0] digits;
    digits = '0;
    for (int unsigned digit = 0; digit < bits / 2; digit++) begin
      digits ^= index[2*digit+:2];
    end
    return {index[bits-1] ^ index[bits-2], digits};
  endfunction

  function automatic bz_acq_index_t bz_acq_bank_addr(bz_acq_index_t index, int unsigned bits);
    bz_acq_index_t addr;
    addr = '0;
    for (int unsigned bit_pos = 2; bit_pos < bits - 2; bit_pos++) begin
      addr[bit_pos-2] = index[bit_pos];
    end
    addr[bits-4] = index[bits-1];
    return addr;
  endfunction

endpackage

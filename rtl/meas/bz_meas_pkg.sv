// Types shared by the measurement latch stages
package bz_meas_pkg;

  import bz_pkg::*;

  localparam int unsigned MeasBeatBits = 128;

  typedef logic [MeasBeatBits-1:0] bz_meas_beat_t;

  // Lock flags and C/N0 of one channel as the record reports them
  typedef struct packed {
    logic                      phase_lock;
    logic                      freq_lock;
    logic                      code_lock;
    logic                      cn0_valid;
    logic signed [Cn0Bits-1:0] cn0;
  } bz_meas_loop_t;

endpackage

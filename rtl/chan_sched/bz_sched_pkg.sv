// Scheduler status as the host registers show it
package bz_sched_pkg;

  localparam int unsigned QueueCountBits = 6;

  typedef struct packed {
    logic                      late_update;
    logic                      queue_overflow;
    logic [QueueCountBits-1:0] queued;
    bz_pkg::bz_index_t         round_block;
    bz_pkg::bz_counter_t       rounds;
    bz_pkg::bz_counter_t       coast_rounds;
    bz_pkg::bz_counter_t       round_cycles_max;
  } bz_sched_status_t;

endpackage

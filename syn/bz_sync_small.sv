// Synchronizer at the small configuration, as a flow top for make pnr
module bz_sync_small
  import bz_pkg::*;
#(
    localparam int unsigned NumSlices = BZ_CFG_SMALL.num_slices,
    localparam int unsigned NumChans  = NumSlices * BZ_CFG_SMALL.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         job_valid_i,
    input bz_slot_job_t [NumSlices-1:0] job_i,

    input logic     dump_valid_i,
    input bz_dump_t dump_i,

    input logic              pattern_write_valid_i,
    input bz_pattern_write_t pattern_write_i,
    input logic              pattern_write_ready_i,

    output logic         cmd_valid_o,
    output bz_sync_cmd_t cmd_o,
    output logic         symbol_valid_o,
    output bz_symbol_t   symbol_o,

    input  bz_apb_req_t apb_req_i,
    output bz_apb_rsp_t apb_rsp_o,

    input  logic                late_i,
    output logic [NumChans-1:0] synced_o,
    output logic [NumChans-1:0] lost_o,
    output logic                sync_lost_o
);

  // Unpacked ports of the unit
  bz_slot_job_t job   [NumSlices];
  logic         synced[ NumChans];
  logic         lost  [ NumChans];

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    assign job[slice] = job_i[slice];
  end

  for (genvar chan = 0; chan < NumChans; chan++) begin : g_chan
    assign synced_o[chan] = synced[chan];
    assign lost_o[chan]   = lost[chan];
  end

  bz_sync #(
      .Cfg(BZ_CFG_SMALL)
  ) u_sync (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .job_valid_i          (job_valid_i),
      .job_i                (job),
      .dump_valid_i         (dump_valid_i),
      .dump_i               (dump_i),
      .pattern_write_valid_i(pattern_write_valid_i),
      .pattern_write_i      (pattern_write_i),
      .pattern_write_ready_i(pattern_write_ready_i),
      .cmd_valid_o          (cmd_valid_o),
      .cmd_o                (cmd_o),
      .symbol_valid_o       (symbol_valid_o),
      .symbol_o             (symbol_o),
      .apb_req_i            (apb_req_i),
      .apb_rsp_o            (apb_rsp_o),
      .late_i               (late_i),
      .synced_o             (synced),
      .lost_o               (lost),
      .sync_lost_o          (sync_lost_o)
  );

endmodule

// Measurement latch at the small configuration, as a flow top for make pnr
module bz_meas_small
  import bz_pkg::*;
#(
    localparam int unsigned NumSlices = BZ_CFG_SMALL.num_slices,
    localparam int unsigned NumChans  = NumSlices * BZ_CFG_SMALL.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         desc_valid_i,
    input bz_blk_desc_t desc_i,

    input logic                         job_valid_i,
    input bz_slot_job_t [NumSlices-1:0] job_i,

    input logic      [NumSlices-1:0] latch_valid_i,
    input bz_latch_t [NumSlices-1:0] latch_i,

    input logic round_end_i,
    input logic drain_i,

    input bz_loop_status_t [NumChans-1:0] loop_status_i,
    input bz_time_base_t                  time_base_i,
    input logic                           time_lost_i,

    output logic         meas_valid_o,
    output logic [127:0] meas_beat_o,
    output logic         meas_first_o,
    output logic         meas_last_o,
    input  logic         meas_ready_i,

    input  bz_apb_req_t apb_req_i,
    output bz_apb_rsp_t apb_rsp_o
);

  // Unpacked ports of the unit
  bz_slot_job_t    job        [NumSlices];
  logic            latch_valid[NumSlices];
  bz_latch_t       latch      [NumSlices];
  bz_loop_status_t loop_status[ NumChans];

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_slice
    assign job[slice] = job_i[slice];
    assign latch_valid[slice] = latch_valid_i[slice];
    assign latch[slice] = latch_i[slice];
  end

  for (genvar chan = 0; chan < NumChans; chan++) begin : g_chan
    assign loop_status[chan] = loop_status_i[chan];
  end

  bz_meas #(
      .Cfg(BZ_CFG_SMALL)
  ) u_meas (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_valid_i (desc_valid_i),
      .desc_i       (desc_i),
      .job_valid_i  (job_valid_i),
      .job_i        (job),
      .latch_valid_i(latch_valid),
      .latch_i      (latch),
      .round_end_i  (round_end_i),
      .drain_i      (drain_i),
      .loop_status_i(loop_status),
      .time_base_i  (time_base_i),
      .time_lost_i  (time_lost_i),
      .meas_valid_o (meas_valid_o),
      .meas_beat_o  (meas_beat_o),
      .meas_first_o (meas_first_o),
      .meas_last_o  (meas_last_o),
      .meas_ready_i (meas_ready_i),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o)
  );

endmodule

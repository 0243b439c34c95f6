// Sample input at the small configuration with its reset synchronizers, as a flow top for make pnr
module bz_sample_in_small
  import bz_pkg::*;
(
    input  logic                  sample_clk_i,
    input  logic                  sample_rst_ni,
    input  logic                  sample_valid_i,
    input  logic [SampleBits-1:0] sample_i_i,
    input  logic [SampleBits-1:0] sample_q_i,
    input  logic                  epoch_i,
    output logic                  epoch_o,

    input  logic          clk_i,
    input  logic          rst_ni,
    input  bz_si_cfg_t    cfg_i,
    input  bz_si_cmd_t    cmd_i,
    output bz_si_status_t status_o,
    output bz_si_event_t  event_o,
    output logic          beat_valid_o,
    output bz_beat_t      beat_o,
    output logic          desc_valid_o,
    output bz_blk_desc_t  desc_o
);

  logic sample_rst_n;
  logic rst_n;

  // Reset synchronizers, as in the top level
  bz_rst_sync u_sample_rst_sync (
      .clk_i (sample_clk_i),
      .rst_ni(sample_rst_ni),
      .rst_no(sample_rst_n)
  );

  bz_rst_sync u_core_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  bz_sample_in #(
      .Cfg(BZ_CFG_SMALL)
  ) u_sample_in (
      .sample_clk_i  (sample_clk_i),
      .sample_rst_ni (sample_rst_n),
      .sample_valid_i(sample_valid_i),
      .sample_i_i    (sample_i_i),
      .sample_q_i    (sample_q_i),
      .epoch_i       (epoch_i),
      .epoch_o       (epoch_o),
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg_i),
      .cmd_i         (cmd_i),
      .status_o      (status_o),
      .event_o       (event_o),
      .beat_valid_o  (beat_valid_o),
      .beat_o        (beat_o),
      .desc_valid_o  (desc_valid_o),
      .desc_o        (desc_o)
  );

endmodule

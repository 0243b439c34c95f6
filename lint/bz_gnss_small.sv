// Lint-only wrapper that builds the top with the small configuration
module bz_gnss_small (
    input  logic                                         sample_clk_i,
    input  logic                                         sample_rst_ni,
    input  logic                                         sample_valid_i,
    input  logic                [bz_pkg::SampleBits-1:0] sample_i_i,
    input  logic                [bz_pkg::SampleBits-1:0] sample_q_i,
    input  logic                                         epoch_i,
    output logic                                         epoch_o,
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  bz_pkg::bz_apb_req_t                          apb_req_i,
    output bz_pkg::bz_apb_rsp_t                          apb_rsp_o,
    output bz_pkg::bz_axi_req_t                          axi_req_o,
    input  bz_pkg::bz_axi_rsp_t                          axi_rsp_i,
    output logic                                         irq_meas_o,
    output logic                                         irq_o
);

  bz_gnss_top #(
      .Cfg(bz_pkg::BZ_CFG_SMALL)
  ) u_top (
      .sample_clk_i  (sample_clk_i),
      .sample_rst_ni (sample_rst_ni),
      .sample_valid_i(sample_valid_i),
      .sample_i_i    (sample_i_i),
      .sample_q_i    (sample_q_i),
      .epoch_i       (epoch_i),
      .epoch_o       (epoch_o),
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .irq_meas_o    (irq_meas_o),
      .irq_o         (irq_o)
  );

endmodule

// Record DMA at the small configuration, as a flow top for make pnr
module bz_dma_small
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          dump_valid_i,
    input bz_dump_t      dump_i,
    input logic          symbol_valid_i,
    input bz_symbol_t    symbol_i,
    input bz_time_base_t time_base_i,

    input  logic         meas_valid_i,
    input  logic [127:0] meas_beat_i,
    input  logic         meas_first_i,
    input  logic         meas_last_i,
    output logic         meas_ready_o,

    output bz_axi_req_t axi_req_o,
    input  bz_axi_rsp_t axi_rsp_i,

    input  bz_apb_req_t apb_req_i,
    output bz_apb_rsp_t apb_rsp_o,

    output logic meas_written_o,
    output logic record_dropped_o,
    output logic axi_error_o
);

  bz_dma #(
      .Cfg(BZ_CFG_SMALL)
  ) u_dma (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dump_valid_i    (dump_valid_i),
      .dump_i          (dump_i),
      .symbol_valid_i  (symbol_valid_i),
      .symbol_i        (symbol_i),
      .time_base_i     (time_base_i),
      .meas_valid_i    (meas_valid_i),
      .meas_beat_i     (meas_beat_i),
      .meas_first_i    (meas_first_i),
      .meas_last_i     (meas_last_i),
      .meas_ready_o    (meas_ready_o),
      .axi_req_o       (axi_req_o),
      .axi_rsp_i       (axi_rsp_i),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .meas_written_o  (meas_written_o),
      .record_dropped_o(record_dropped_o),
      .axi_error_o     (axi_error_o)
  );

endmodule

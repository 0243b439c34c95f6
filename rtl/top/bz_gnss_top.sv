// Batz-GNSS baseband top level
module bz_gnss_top
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_pkg::bz_apb_req_t,
    parameter type apb_rsp_t = bz_pkg::bz_apb_rsp_t,
    parameter type axi_req_t = bz_pkg::bz_axi_req_t,
    parameter type axi_rsp_t = bz_pkg::bz_axi_rsp_t
) (
    input  logic                  sample_clk_i,
    input  logic                  sample_rst_ni,
    input  logic                  sample_valid_i,
    input  logic [SampleBits-1:0] sample_i_i,
    input  logic [SampleBits-1:0] sample_q_i,
    input  logic                  epoch_i,
    output logic                  epoch_o,

    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic irq_meas_o,
    output logic irq_o
);

  logic          sample_rst_n;
  logic          rst_n;

  bz_si_cfg_t    si_cfg;
  bz_si_cmd_t    si_cmd;
  bz_si_status_t si_status;
  bz_si_event_t  si_event;

  logic          beat_valid;
  bz_beat_t      beat;
  logic          raw_desc_valid;
  bz_blk_desc_t  raw_desc;
  logic          desc_valid;
  bz_blk_desc_t  desc;

  bz_bb_status_t bb_status;
  logic          bb_lost_event;
  bz_iq_pair_t   bb_rd_data;

  // Reset synchronizers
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

  // Sample input
  bz_sample_in #(
      .Cfg(Cfg)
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
      .cfg_i         (si_cfg),
      .cmd_i         (si_cmd),
      .status_o      (si_status),
      .event_o       (si_event),
      .beat_valid_o  (beat_valid),
      .beat_o        (beat),
      .desc_valid_o  (raw_desc_valid),
      .desc_o        (raw_desc)
  );

  // Block buffer
  // No consumer until the scheduler exists, so read and release stay idle.
  bz_block_buf #(
      .Cfg(Cfg)
  ) u_block_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .beat_valid_i  (beat_valid),
      .beat_i        (beat),
      .desc_valid_i  (raw_desc_valid),
      .desc_i        (raw_desc),
      .desc_valid_o  (desc_valid),
      .desc_o        (desc),
      .rd_en_i       (1'b0),
      .rd_slot_i     ('0),
      .rd_word_i     ('0),
      .rd_data_o     (bb_rd_data),
      .release_i     (1'b0),
      .release_slot_i('0),
      .status_o      (bb_status),
      .lost_event_o  (bb_lost_event)
  );

  // Host interface
  bz_host #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_host (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .si_cfg_o       (si_cfg),
      .si_cmd_o       (si_cmd),
      .si_status_i    (si_status),
      .si_event_i     (si_event),
      .bb_status_i    (bb_status),
      .bb_lost_event_i(bb_lost_event),
      .irq_o          (irq_o),
      .irq_meas_o     (irq_meas_o)
  );

  // Idle AXI manager
  always_comb begin
    axi_req_o = '0;
    axi_req_o.b_ready = 1'b1;
  end

  // Descriptors, ring reads and the AXI responses have no consumer until the
  // scheduler and the record DMA are built.
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{desc_valid, desc, bb_rd_data, axi_rsp_i};
  // verilator lint_on UNUSEDSIGNAL

endmodule

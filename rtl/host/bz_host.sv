// Host interface: APB4 register file and interrupts
module bz_host
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output bz_si_cfg_t    si_cfg_o,
    output bz_si_cmd_t    si_cmd_o,
    input  bz_si_status_t si_status_i,
    input  bz_si_event_t  si_event_i,
    input  bz_bb_status_t bb_status_i,
    input  logic          bb_lost_event_i,

    output logic irq_o,
    output logic irq_meas_o
);

  localparam int unsigned NumIrqSources = 8;

  logic [NumIrqSources-1:0] irq_status;
  logic [NumIrqSources-1:0] irq_enable;
  logic [NumIrqSources-1:0] irq_clear;
  logic                     irq_enable_we;
  logic [NumIrqSources-1:0] irq_enable_wdata;

  bz_host_regs #(
      .Cfg          (Cfg),
      .apb_req_t    (apb_req_t),
      .apb_rsp_t    (apb_rsp_t),
      .NumIrqSources(NumIrqSources)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .si_cfg_o       (si_cfg_o),
      .si_cmd_o       (si_cmd_o),
      .si_status_i    (si_status_i),
      .bb_status_i    (bb_status_i),
      .irq_status_i   (irq_status),
      .irq_enable_i   (irq_enable),
      .irq_clear_o    (irq_clear),
      .irq_enable_we_o(irq_enable_we),
      .irq_enable_o   (irq_enable_wdata)
  );

  bz_host_irq #(
      .NumSources(NumIrqSources)
  ) u_irq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .si_event_i     (si_event_i),
      .bb_lost_event_i(bb_lost_event_i),
      .clear_i        (irq_clear),
      .enable_we_i    (irq_enable_we),
      .enable_i       (irq_enable_wdata),
      .status_o       (irq_status),
      .enable_o       (irq_enable),
      .irq_o          (irq_o),
      .irq_meas_o     (irq_meas_o)
  );

endmodule

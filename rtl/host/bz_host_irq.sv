// Sticky interrupt sources, their enables and the interrupt outputs
module bz_host_irq
  import bz_pkg::*;
#(
    parameter int unsigned NumSources = 17
) (
    input logic clk_i,
    input logic rst_ni,

    input bz_si_event_t si_event_i,
    input logic         bb_lost_event_i,
    input logic         cmd_rejected_i,
    input logic         late_update_i,
    input logic         channel_stopped_i,
    input logic         lock_lost_i,
    input logic         meas_written_i,
    input logic         record_dropped_i,
    input logic         axi_error_i,
    input logic         sync_lost_i,
    input logic         acq_done_i,

    input logic [NumSources-1:0] clear_i,
    input logic                  enable_we_i,
    input logic [NumSources-1:0] enable_i,

    output logic [NumSources-1:0] status_o,
    output logic [NumSources-1:0] enable_o,
    output logic                  irq_o,
    output logic                  irq_meas_o
);

  localparam int unsigned MeasWrittenBit = 12;

  logic [NumSources-1:0] set;
  logic [NumSources-1:0] status_q;
  logic [NumSources-1:0] enable_q;
  logic                  irq_q;
  logic                  irq_meas_q;
  logic [NumSources-1:0] general_mask;

  // Source bit order of IRQ_STATUS
  always_comb begin
    set = '0;
    set[0] = si_event_i.overflow;
    set[1] = si_event_i.time_lost;
    set[2] = si_event_i.agc_done;
    set[3] = si_event_i.sync_done;
    set[4] = si_event_i.sync_unarmed;
    set[5] = si_event_i.epoch_lost;
    set[6] = si_event_i.sample_reset;
    set[7] = bb_lost_event_i;
    set[8] = cmd_rejected_i;
    set[9] = late_update_i;
    set[10] = channel_stopped_i;
    set[11] = lock_lost_i;
    set[12] = meas_written_i;
    set[13] = record_dropped_i;
    set[14] = axi_error_i;
    set[15] = sync_lost_i;
    set[16] = acq_done_i;
  end

  // MEAS_WRITTEN has its own output
  always_comb begin
    general_mask = '1;
    general_mask[MeasWrittenBit] = 1'b0;
  end

  // A source that fires in the cycle of a clear keeps its bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~clear_i) | set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else if (enable_we_i) begin
      enable_q <= enable_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
      irq_meas_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & enable_q & general_mask);
      irq_meas_q <= status_q[MeasWrittenBit] && enable_q[MeasWrittenBit];
    end
  end

  assign status_o = status_q;
  assign enable_o = enable_q;
  assign irq_o = irq_q;

  assign irq_meas_o = irq_meas_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  if (NumSources < 17) begin : g_sources_check
    $error("IRQ_STATUS has seventeen sources");
  end

  a_set_wins :
  assert property (@(posedge clk_i) disable iff (in_reset) (|set) |=> ((status_q & $past(
      set
  )) == $past(
      set
  )));

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (in_reset) irq_o == $past(
      |(status_q & enable_q & general_mask)
  ));

  a_irq_meas_level :
  assert property (@(posedge clk_i) disable iff (in_reset) irq_meas_o == $past(
      status_q[MeasWrittenBit] && enable_q[MeasWrittenBit]
  ));
`endif

endmodule

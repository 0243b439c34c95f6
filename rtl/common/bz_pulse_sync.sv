// Pulse synchronizer with a four-phase level handshake
//
// The source raises a level request on a pulse and drops it once the
// destination has returned it, and the destination pulses on the rising edge
// of the synchronized request. We use a return-to-zero level instead of a
// toggle so that a reset of one side alone can never create a pulse on the
// other side. A pulse in flight at a source reset can be lost. One in flight
// at a destination reset is held by the source and delivered after it, and
// a destination reset just after delivery can deliver it once more.

module bz_pulse_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic src_clk_i,
    // The reset also disables the assertions, which Verilator counts as a
    // synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic src_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic src_pulse_i,
    output logic src_busy_o,
    input  logic dst_clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input  logic dst_rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic dst_pulse_o
);

  logic src_request_q;
  logic src_ack;
  logic dst_request;
  logic dst_request_q;

  // Source side
  assign src_busy_o = src_request_q | src_ack;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_request_q <= 1'b0;
    end else if (src_request_q) begin
      src_request_q <= !src_ack;
    end else begin
      src_request_q <= src_pulse_i && !src_ack;
    end
  end

  bz_cdc_sync #(
      .Width (1),
      .Stages(Stages)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_request),
      .q_o   (src_ack)
  );

  // Destination side
  bz_cdc_sync #(
      .Width (1),
      .Stages(Stages)
  ) u_request_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_request_q),
      .q_o   (dst_request)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_request_q <= 1'b0;
    end else begin
      dst_request_q <= dst_request;
    end
  end

  assign dst_pulse_o = dst_request && !dst_request_q;

`ifndef SYNTHESIS
  // Pulses closer than one round trip are lost
  a_src_pulse_spaced :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_pulse_i |-> !src_busy_o)
  else $error("bz_pulse_sync: source pulse while busy");

  a_dst_pulse_single :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_pulse_o |=> !dst_pulse_o)
  else $error("bz_pulse_sync: destination pulse longer than one cycle");
`endif

endmodule

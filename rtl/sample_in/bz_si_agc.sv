// Magnitude histogram of the raw samples for the AGC. Each sample adds one
// to bin |I| and to bin |Q|; after AGC_WINDOW samples the live counts,
// including that last sample, are copied to the snapshot and start again
// from zero. A restart zeroes the live counts and reloads the window, and
// the sample counted in the restart cycle is discarded with the old window.
module bz_si_agc
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [23:0] window_i,
    input logic        restart_i,

    input logic           valid_i,
    input bz_fifo_entry_t entry_i,

    output bz_hist_t hist_i_o,
    output bz_hist_t hist_q_o,
    output logic     done_o
);

  localparam int unsigned WindowBits = 24;

  typedef logic [WindowBits-1:0] bin_count_t;
  typedef logic [HistBins-1:0] bin_select_t;

  // Only I and Q are taken from the payload
  /* verilator lint_off UNUSEDSIGNAL */
  bz_entry_sample_t                input_sample;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            sample_valid_q;
  bin_select_t                     bin_i_q;
  bin_select_t                     bin_q_q;

  bin_count_t       [HistBins-1:0] live_i_q;
  bin_count_t       [HistBins-1:0] live_q_q;
  bin_count_t       [HistBins-1:0] snapshot_i_q;
  bin_count_t       [HistBins-1:0] snapshot_q_q;
  bin_count_t                      remaining_q;

  logic                            count_sample;
  logic                            window_end;

  function automatic bin_select_t magnitude_bin(logic signed [SampleBits-1:0] x);
    logic [SampleBits:0] magnitude;
    magnitude = x[SampleBits-1] ? -(SampleBits + 1)'(x) : (SampleBits + 1)'(x);
    return bin_select_t'(1) << magnitude;
  endfunction

  // Bin decode
  assign input_sample = bz_entry_sample_t'(entry_i.payload);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      bin_i_q <= '0;
      bin_q_q <= '0;
    end else begin
      sample_valid_q <= valid_i && (entry_i.kind == BZ_ENTRY_SAMPLE);
      bin_i_q <= magnitude_bin(input_sample.iq.i);
      bin_q_q <= magnitude_bin(input_sample.iq.q);
    end
  end

  // Window
  assign count_sample = sample_valid_q && (remaining_q != '0) && !restart_i;
  assign window_end   = count_sample && (remaining_q == bin_count_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= window_end;
      if (restart_i || window_end) begin
        remaining_q <= window_i;
      end else if (count_sample) begin
        remaining_q <= remaining_q - 1'b1;
      end
    end
  end

  // Live counts and snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_i_q <= '0;
      live_q_q <= '0;
      snapshot_i_q <= '0;
      snapshot_q_q <= '0;
    end else if (restart_i) begin
      live_i_q <= '0;
      live_q_q <= '0;
    end else if (count_sample) begin
      for (int unsigned bin = 0; bin < HistBins; bin++) begin
        if (window_end) begin
          live_i_q[bin] <= '0;
          live_q_q[bin] <= '0;
          snapshot_i_q[bin] <= live_i_q[bin] + bin_count_t'(bin_i_q[bin]);
          snapshot_q_q[bin] <= live_q_q[bin] + bin_count_t'(bin_q_q[bin]);
        end else begin
          live_i_q[bin] <= live_i_q[bin] + bin_count_t'(bin_i_q[bin]);
          live_q_q[bin] <= live_q_q[bin] + bin_count_t'(bin_q_q[bin]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned bin = 0; bin < HistBins; bin++) begin
      hist_i_o[bin] = CounterBits'(snapshot_i_q[bin]);
      hist_q_o[bin] = CounterBits'(snapshot_q_q[bin]);
    end
  end

`ifndef SYNTHESIS
  logic [WindowBits:0] live_total_i;
  always_comb begin
    live_total_i = '0;
    for (int unsigned bin = 0; bin < HistBins; bin++) begin
      live_total_i += (WindowBits + 1)'(live_i_q[bin]);
    end
  end

  // Between restarts the live counts and the samples still to come add up
  // to the window
  a_live_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!restart_i && (remaining_q != '0))
    |-> (live_total_i + (WindowBits + 1)'(remaining_q) == (WindowBits + 1)'(window_i)))
  else
    $error("AGC live counts %0d with %0d to go, window %0d", live_total_i, remaining_q, window_i);

  a_one_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid_q |-> $onehot(
      bin_i_q
  ) && $onehot(
      bin_q_q
  ));
`endif

endmodule

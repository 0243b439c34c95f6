// Loop state of every channel as of its last dump at or before the epoch.
// A channel's status changes only with a later end_index, at one of its
// dumps or at a START or STOP (the first sample of the job's block), so we
// copy it while its end_index is at or before the epoch and stop once it
// has moved past. The 64-bit compare takes one stage per 32-bit half.
module bz_meas_status
  import bz_pkg::*;
  import bz_meas_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            follow_i,
    input bz_index_t       epoch_i,
    input bz_loop_status_t loop_status_i[NumChans],

    output bz_meas_loop_t snapshot_o[NumChans]
);

  localparam int unsigned HalfBits = IndexBits / 2;

  for (genvar c = 0; c < NumChans; c++) begin : gen_chan
    bz_meas_loop_t status_q;
    logic          follow_q;
    logic          high_before_q;
    logic          high_equal_q;
    logic          low_at_or_before_q;
    bz_meas_loop_t snapshot_q;

    // Compare
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q <= '0;
        follow_q <= 1'b0;
        high_before_q <= 1'b0;
        high_equal_q <= 1'b0;
        low_at_or_before_q <= 1'b0;
      end else begin
        status_q <= '{
            phase_lock: loop_status_i[c].phase_lock,
            freq_lock: loop_status_i[c].freq_lock,
            code_lock: loop_status_i[c].code_lock,
            cn0_valid: loop_status_i[c].cn0_valid,
            cn0: loop_status_i[c].cn0
        };
        follow_q <= follow_i;
        high_before_q <= loop_status_i[c].end_index[IndexBits-1:HalfBits]
                       < epoch_i[IndexBits-1:HalfBits];
        high_equal_q <= loop_status_i[c].end_index[IndexBits-1:HalfBits]
                      == epoch_i[IndexBits-1:HalfBits];
        low_at_or_before_q <= loop_status_i[c].end_index[HalfBits-1:0] <= epoch_i[HalfBits-1:0];
      end
    end

    // Copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snapshot_q <= '0;
      end else if (follow_q && (high_before_q || (high_equal_q && low_at_or_before_q))) begin
        snapshot_q <= status_q;
      end
    end

    assign snapshot_o[c] = snapshot_q;
  end

`ifndef SYNTHESIS
  logic      in_reset;
  logic      window_q;
  bz_index_t last_epoch_q;
  logic      epoch_moved;

  assign in_reset = !rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      last_epoch_q <= '0;
    end else begin
      window_q <= follow_i;
      last_epoch_q <= epoch_i;
    end
  end

  // The epoch is loaded before the window opens and held while it is open
  assign epoch_moved = window_q && follow_i && (epoch_i != last_epoch_q);

  a_epoch_held :
  assert property (@(posedge clk_i) disable iff (in_reset) !epoch_moved)
  else $error("epoch index changed while following the loop status");
`endif

endmodule

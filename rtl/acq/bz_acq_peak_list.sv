// One list of the best four grid points with exclusion. A point that a
// better entry conflicts with is dropped, otherwise every entry in conflict
// with it goes and the point takes its place by order, all in one cycle.
module bz_acq_peak_list
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            clear_i,
    input logic                            insert_i,
    input bz_acq_peak_t                    point_i,
    input logic         [AcqIndexBits-1:0] exclusion_code_i,
    input logic         [  AcqBinBits-1:0] exclusion_bins_i,

    output bz_acq_peak_t [AcqNumPeaks-1:0] list_o
);

  localparam int unsigned PointBits = $clog2(Cfg.fft_points);

  typedef logic [PointBits-1:0] tau_t;
  typedef logic [2:0] slot_t;

  // Both functions ignore the valid bit, and the conflict test the value
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic better(bz_acq_peak_t a, bz_acq_peak_t b);
    if (a.value != b.value) begin
      return a.value > b.value;
    end else if (a.tau != b.tau) begin
      return a.tau < b.tau;
    end
    return a.bin < b.bin;
  endfunction

  function automatic logic conflict(bz_acq_peak_t a, bz_acq_peak_t b,
                                    logic [AcqIndexBits-1:0] code_limit,
                                    logic [AcqBinBits-1:0] bin_limit);
    tau_t forward;
    tau_t backward;
    logic [AcqBinBits-1:0] bin_distance;
    forward = tau_t'(a.tau) - tau_t'(b.tau);
    backward = tau_t'(b.tau) - tau_t'(a.tau);
    bin_distance = (a.bin > b.bin) ? a.bin - b.bin : b.bin - a.bin;
    return (AcqIndexBits'(forward) <= code_limit || AcqIndexBits'(backward) <= code_limit)
        && bin_distance <= bin_limit;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  bz_acq_peak_t [AcqNumPeaks-1:0] list_q;
  bz_acq_peak_t [AcqNumPeaks-1:0] list_d;
  logic [AcqNumPeaks-1:0] hit;
  logic [AcqNumPeaks-1:0] ahead;
  logic [AcqNumPeaks-1:0] keep;
  slot_t [AcqNumPeaks-1:0] slot;
  slot_t point_slot;
  logic dropped;

  // Rank of the kept entries and of the point
  always_comb begin
    slot_t kept;
    kept = '0;
    point_slot = '0;
    for (int unsigned entry = 0; entry < AcqNumPeaks; entry++) begin
      hit[entry] = list_q[entry].valid &&
          conflict(list_q[entry], point_i, exclusion_code_i, exclusion_bins_i);
      ahead[entry] = better(list_q[entry], point_i);
      keep[entry] = list_q[entry].valid && !hit[entry];
      slot[entry] = kept + slot_t'(!ahead[entry]);
      if (keep[entry]) begin
        kept = kept + 1'b1;
        if (ahead[entry]) begin
          point_slot = point_slot + 1'b1;
        end
      end
    end
    dropped = |(hit & ahead);
  end

  always_comb begin
    list_d = '0;
    for (int unsigned position = 0; position < AcqNumPeaks; position++) begin
      if (point_slot == slot_t'(position)) begin
        list_d[position] = point_i;
        list_d[position].valid = 1'b1;
      end
      for (int unsigned entry = 0; entry < AcqNumPeaks; entry++) begin
        if (keep[entry] && slot[entry] == slot_t'(position)) begin
          list_d[position] = list_q[entry];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (clear_i) begin
      list_q <= '0;
    end else if (insert_i && !dropped) begin
      list_q <= list_d;
    end
  end

  assign list_o = list_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  function automatic logic ordered(bz_acq_peak_t [AcqNumPeaks-1:0] list);
    for (int unsigned entry = 1; entry < AcqNumPeaks; entry++) begin
      if (list[entry].valid && !(list[entry-1].valid && better(list[entry-1], list[entry]))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_list_ordered :
  assert property (@(posedge clk_i) disable iff (in_reset) ordered(list_q))
  else $error("bz_acq_peak_list: list out of order");

  a_point_in_grid :
  assert property (@(posedge clk_i) disable iff (in_reset)
    insert_i |-> int'(point_i.tau) < Cfg.fft_points)
  else $error("bz_acq_peak_list: tau %0d outside the grid", point_i.tau);
`endif

endmodule

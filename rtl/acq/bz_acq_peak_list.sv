// One list of the best four grid points with exclusion. A point that a
// better entry conflicts with is dropped, otherwise every entry in conflict
// with it goes and the point takes its place by order. The code window and
// bin range of a point are formed in the stage before the insert and kept
// with the entry, so the insert itself only compares.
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

  localparam int unsigned Points = Cfg.fft_points;
  localparam int unsigned PointBits = $clog2(Points);
  localparam int unsigned RangeBits = AcqBinBits + 1;

  typedef logic [PointBits-1:0] tau_t;
  typedef logic [RangeBits-1:0] range_t;
  typedef logic [2:0] slot_t;

  // Code phases within EXCLUSION.CODE of tau, circular, and bins within
  // EXCLUSION.BINS of bin
  typedef struct packed {
    bz_acq_peak_t point;
    logic         all_codes;
    tau_t         code_low;
    tau_t         code_high;
    range_t       bin_low;
    range_t       bin_high;
  } entry_t;

  // The order ignores the valid bit, and the conflict test the value
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic better(bz_acq_peak_t a, bz_acq_peak_t b);
    if (a.value != b.value) begin
      return a.value > b.value;
    end else if (a.tau != b.tau) begin
      return a.tau < b.tau;
    end
    return a.bin < b.bin;
  endfunction

  function automatic logic conflict(entry_t entry, bz_acq_peak_t point);
    tau_t   tau;
    range_t bin;
    logic   code_near;
    tau = tau_t'(point.tau);
    bin = range_t'(point.bin);
    if (entry.all_codes) begin
      code_near = 1'b1;
    end else if (entry.code_low <= entry.code_high) begin
      code_near = tau >= entry.code_low && tau <= entry.code_high;
    end else begin
      code_near = tau >= entry.code_low || tau <= entry.code_high;
    end
    return code_near && bin >= entry.bin_low && bin <= entry.bin_high;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Window of the point
  logic   insert_q;
  entry_t point_q;
  tau_t   code_limit;
  range_t bin_limit;
  logic   wide_code;

  assign wide_code  = 2 * int'(exclusion_code_i) + 1 >= Points;
  assign code_limit = tau_t'(exclusion_code_i);
  assign bin_limit  = range_t'(exclusion_bins_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_q <= 1'b0;
    end else begin
      insert_q <= insert_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_i) begin
      point_q.point <= point_i;
      point_q.point.valid <= 1'b1;
      point_q.all_codes <= wide_code;
      point_q.code_low <= tau_t'(point_i.tau) - code_limit;
      point_q.code_high <= tau_t'(point_i.tau) + code_limit;
      point_q.bin_low <= (range_t'(point_i.bin) > bin_limit) ? range_t'(point_i.bin) - bin_limit : '0;
      point_q.bin_high <= range_t'(point_i.bin) + bin_limit;
    end
  end

  // Insert
  entry_t [AcqNumPeaks-1:0] list_q;
  entry_t [AcqNumPeaks-1:0] list_d;
  logic [AcqNumPeaks-1:0] hit;
  logic [AcqNumPeaks-1:0] ahead;
  logic [AcqNumPeaks-1:0] keep;
  slot_t [AcqNumPeaks-1:0] slot;
  slot_t point_slot;
  logic dropped;

  always_comb begin
    slot_t kept;
    kept = '0;
    point_slot = '0;
    for (int unsigned entry = 0; entry < AcqNumPeaks; entry++) begin
      hit[entry]   = list_q[entry].point.valid && conflict(list_q[entry], point_q.point);
      ahead[entry] = better(list_q[entry].point, point_q.point);
      keep[entry]  = list_q[entry].point.valid && !hit[entry];
      slot[entry]  = kept + slot_t'(!ahead[entry]);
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
        list_d[position] = point_q;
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
    end else if (insert_q && !dropped) begin
      list_q <= list_d;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < AcqNumPeaks; entry++) begin
      list_o[entry] = list_q[entry].point;
    end
  end

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  function automatic logic ordered(entry_t [AcqNumPeaks-1:0] list);
    for (int unsigned entry = 1; entry < AcqNumPeaks; entry++) begin
      if (list[entry].point.valid && !(list[entry-1].point.valid && better(
              list[entry-1].point, list[entry].point
          ))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic apart(entry_t [AcqNumPeaks-1:0] list);
    for (int unsigned first = 0; first < AcqNumPeaks; first++) begin
      for (int unsigned second = first + 1; second < AcqNumPeaks; second++) begin
        if (list[second].point.valid && conflict(list[first], list[second].point)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_list_ordered :
  assert property (@(posedge clk_i) disable iff (in_reset) ordered(list_q))
  else $error("bz_acq_peak_list: list out of order");

  a_list_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) apart(list_q))
  else $error("bz_acq_peak_list: two entries in conflict");

  a_point_in_grid :
  assert property (@(posedge clk_i) disable iff (in_reset) insert_i |-> int'(point_i.tau) < Points)
  else $error("bz_acq_peak_list: tau %0d outside the grid", point_i.tau);
`endif

endmodule

// Capture of the acquisition snapshot. Taken beats are mixed down by the
// carrier table, summed until the decimation phase carries, requantized to
// 4-bit samples and packed four to a word into eight banks by FFT lane. The
// start waits for the first beat or for the start index, and any index that
// does not follow its predecessor, or a beat after a break, ends the capture
// as a gap.
module bz_acq_capture
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // job control
    input  logic             start_i,
    input  logic             stop_i,
    input  logic             at_index_i,
    input  bz_index_t        capture_index_i,
    input  logic      [ 3:0] req_shift_i,
    input  logic      [31:0] mix_rate_i,
    input  logic      [31:0] dec_rate_i,
    output logic             started_o,
    output bz_index_t        start_index_o,
    output logic             done_o,
    output logic             gap_o,

    // processed samples
    input logic     beat_valid_i,
    input bz_beat_t beat_i,
    input logic     time_lost_i,

    // reads for the pre-rotation, samples two cycles after the index
    input  logic                              read_valid_i,
    input  bz_acq_lane_index_t                read_index_i,
    input  logic               [         1:0] read_period_i,
    output bz_iq_t             [AcqLanes-1:0] read_sample_o
);

  localparam int unsigned Points = Cfg.fft_points;
  localparam int unsigned PointBits = $clog2(Points);
  localparam int unsigned Periods = Cfg.capture_periods;
  localparam int unsigned BankDepth = Periods * Points / 32;
  localparam int unsigned BankAddrBits = $clog2(BankDepth);
  localparam int unsigned SampleCountBits = PointBits + 2;
  localparam int unsigned SumBits = 20;
  localparam int unsigned HalfBits = IndexBits / 2;
  localparam logic [SampleCountBits-1:0] LastSample = SampleCountBits'(Periods * Points - 1);

  typedef logic signed [SumBits-1:0] sum_t;
  typedef logic [HalfBits-1:0] half_t;
  typedef bz_iq_t [3:0] word_t;
  typedef logic [BankAddrBits-1:0] bank_addr_t;

  typedef enum logic [1:0] {
    CAP_IDLE,
    CAP_WAIT,
    CAP_RUN,
    CAP_FLUSH
  } state_e;

  // Carrier table of the tracking core
  function automatic logic signed [2:0] carrier_cos(logic [2:0] octant);
    case (octant)
      3'd0, 3'd7: return 3'sd3;
      3'd1, 3'd6: return 3'sd1;
      3'd2, 3'd5: return -3'sd1;
      default: return -3'sd3;
    endcase
  endfunction

  function automatic logic signed [2:0] carrier_sin(logic [2:0] octant);
    case (octant)
      3'd0, 3'd3: return 3'sd1;
      3'd1, 3'd2: return 3'sd3;
      3'd4, 3'd7: return -3'sd1;
      default: return -3'sd3;
    endcase
  endfunction

  // Input register
  logic     beat_valid_q;
  bz_beat_t beat_q;
  logic     time_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      time_lost_q  <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
      time_lost_q  <= time_lost_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      beat_q <= beat_i;
    end
  end

  // Start and gap checks
  state_e    state_q;
  half_t     expected_low_q;
  half_t     expected_high_q;
  logic      at_start;
  logic      in_sequence;
  logic      take;
  logic      gap;
  logic      sample_end;
  logic      sample_last;
  logic      last_written;

  // Local copy of the start index, loaded while idle like the rates below,
  // so the compare does not hang on the parent's configuration nets
  logic      at_index_q;
  bz_index_t capture_index_q;

  always_ff @(posedge clk_i) begin
    if (state_q == CAP_IDLE) begin
      at_index_q      <= at_index_i;
      capture_index_q <= capture_index_i;
    end
  end

  assign at_start = !at_index_q
      || (beat_q.index[IndexBits-1:HalfBits] > capture_index_q[IndexBits-1:HalfBits])
      || ((beat_q.index[IndexBits-1:HalfBits] == capture_index_q[IndexBits-1:HalfBits])
          && (beat_q.index[HalfBits-1:0] >= capture_index_q[HalfBits-1:0]));
  // A beat after a break in the stream cuts the capture even when its index
  // follows, since a sample-domain reset keeps the indices contiguous.
  assign in_sequence = (beat_q.index[HalfBits-1:0] == expected_low_q)
      && (beat_q.index[IndexBits-1:HalfBits] == expected_high_q) && !beat_q.after_break;
  assign take = beat_valid_q
      && ((state_q == CAP_WAIT && at_start) || (state_q == CAP_RUN && in_sequence));
  // Time lost while waiting ends the job as well, since a start index no
  // longer marks the moment it was meant to. A time-lost event beside the
  // last beat comes after it, and the top keeps it for the handoff.
  assign gap = (state_q == CAP_WAIT && time_lost_q)
      || (state_q == CAP_RUN && ((beat_valid_q && !in_sequence)
                                 || (time_lost_q && !(take && sample_end && sample_last))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CAP_IDLE;
    end else if (stop_i) begin
      state_q <= CAP_IDLE;
    end else begin
      case (state_q)
        CAP_IDLE: begin
          if (start_i) begin
            state_q <= CAP_WAIT;
          end
        end
        CAP_WAIT: begin
          if (gap) begin
            state_q <= CAP_IDLE;
          end else if (take) begin
            state_q <= CAP_RUN;
          end
        end
        CAP_RUN: begin
          if (gap) begin
            state_q <= CAP_IDLE;
          end else if (take && sample_end && sample_last) begin
            state_q <= CAP_FLUSH;
          end
        end
        default: begin
          if (last_written) begin
            state_q <= CAP_IDLE;
          end
        end
      endcase
    end
  end

  // The successor is loaded on every beat and not only on a take, which
  // keeps the take decision out of its enable. In the run state a beat that
  // is not taken is a gap, and the next run starts with a take, so the
  // compare never sees a value that the take would not have loaded.
  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      expected_low_q  <= beat_q.index[HalfBits-1:0] + half_t'(1);
      expected_high_q <= beat_q.index[IndexBits-1:HalfBits] + half_t'(&beat_q.index[HalfBits-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_o <= 1'b0;
      gap_o <= 1'b0;
    end else begin
      started_o <= state_q == CAP_WAIT && take && !stop_i;
      gap_o <= gap && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CAP_WAIT && take) begin
      start_index_o <= beat_q.index;
    end
  end

  // Mixer and decimation
  logic [31:0] theta_q;
  logic [32:0] decimation_q;
  logic unit_ratio_q;
  sum_t sum_i_q, sum_q_q;
  sum_t mixed_i, mixed_q;
  sum_t total_i, total_q;
  logic [SampleCountBits-1:0] sample_count_q;
  logic signed [2:0] cos_value, sin_value;

  assign cos_value = carrier_cos(theta_q[31:29]);
  assign sin_value = carrier_sin(theta_q[31:29]);
  assign mixed_i = sum_t'(beat_q.iq.i * cos_value) + sum_t'(beat_q.iq.q * sin_value);
  assign mixed_q = sum_t'(beat_q.iq.q * cos_value) - sum_t'(beat_q.iq.i * sin_value);
  assign total_i = sum_i_q + mixed_i;
  assign total_q = sum_q_q + mixed_q;
  assign sample_end = decimation_q[32] || unit_ratio_q;

  // Local copies of the rates and the shift, loaded while idle. The
  // configuration is held while a job runs, and the copies keep the nets of
  // the parent out of the phase adds and the requantization.
  logic [31:0] mix_rate_q;
  logic [31:0] dec_rate_q;
  logic [ 3:0] req_shift_q;

  always_ff @(posedge clk_i) begin
    if (state_q == CAP_IDLE) begin
      mix_rate_q  <= mix_rate_i;
      dec_rate_q  <= dec_rate_i;
      req_shift_q <= req_shift_i;
    end
  end

  // Phase adds in four 8-bit sections. Each section is summed for both
  // carries in and the section carries then pick in turn, so the longest
  // chain is 8 bits and three selects. The small configuration's top missed
  // the cycle with two 16-bit halves.
  function automatic logic [32:0] section_add(logic [31:0] phase, logic [31:0] rate);
    logic [32:0] result;
    logic        carry;
    logic [ 8:0] sum_zero;
    // The low bit of the carry-in sum is the forced carry
    // verilator lint_off UNUSEDSIGNAL
    logic [ 9:0] sum_one;
    // verilator lint_on UNUSEDSIGNAL
    carry = 1'b0;
    for (int unsigned section = 0; section < 4; section++) begin
      sum_zero = {1'b0, phase[8*section+:8]} + {1'b0, rate[8*section+:8]};
      sum_one = {1'b0, phase[8*section+:8], 1'b1} + {1'b0, rate[8*section+:8], 1'b1};
      result[8*section+:8] = carry ? sum_one[8:1] : sum_zero[7:0];
      carry = carry ? sum_one[9] : sum_zero[8];
    end
    result[32] = carry;
    return result;
  endfunction

  logic [32:0] decimation_next;
  logic [32:0] theta_next;

  assign decimation_next = section_add(decimation_q[31:0], dec_rate_q);
  assign theta_next = section_add(theta_q, mix_rate_q);
  assign sample_last = sample_count_q == LastSample;

  // The first taken beat is I0, so mixer, decimation and sums start from zero.
  // The decimation register holds the phase after the next beat, so its carry
  // comes from a flop and not through the take path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      theta_q <= '0;
      decimation_q <= '0;
      unit_ratio_q <= 1'b0;
      sum_i_q <= '0;
      sum_q_q <= '0;
    end else if (state_q == CAP_IDLE) begin
      theta_q <= '0;
      decimation_q <= {1'b0, dec_rate_i};
      unit_ratio_q <= dec_rate_i == '0;
      sum_i_q <= '0;
      sum_q_q <= '0;
    end else if (take) begin
      theta_q <= theta_next[31:0];
      decimation_q <= decimation_next;
      sum_i_q <= sample_end ? '0 : total_i;
      sum_q_q <= sample_end ? '0 : total_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
    end else if (state_q == CAP_IDLE) begin
      sample_count_q <= '0;
    end else if (take && sample_end) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  // Requantization
  logic                         sum_valid_q;
  sum_t                         sum_out_i_q;
  sum_t                         sum_out_q_q;
  logic   [SampleCountBits-1:0] sum_count_q;
  logic                         sample_valid_q;
  bz_iq_t                       sample_q;
  logic   [SampleCountBits-1:0] sample_index_q;

  function automatic logic signed [SampleBits-1:0] requantize(sum_t value, logic [3:0] shift);
    logic signed [SumBits:0] rounded;
    rounded = (shift == '0) ? (SumBits + 1)'(value) :
        ((SumBits + 1)'(value) + ((SumBits + 1)'(1) <<< (shift - 4'd1))) >>> shift;
    if (rounded > 7) begin
      return 4'sd7;
    end else if (rounded < -7) begin
      return -4'sd7;
    end
    return rounded[SampleBits-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sample_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= take && sample_end && !stop_i && !gap;
      sample_valid_q <= sum_valid_q && !stop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && sample_end) begin
      sum_out_i_q <= total_i;
      sum_out_q_q <= total_q;
      sum_count_q <= sample_count_q;
    end
    if (sum_valid_q) begin
      sample_q.i <= requantize(sum_out_i_q, req_shift_q);
      sample_q.q <= requantize(sum_out_q_q, req_shift_q);
      sample_index_q <= sum_count_q;
    end
  end

  // Word packing
  logic [PointBits-1:0] period_index;
  logic [1:0] period;
  logic [2:0] write_lane;
  logic [PointBits-4:0] write_lane_addr;
  logic [AcqLanes-1:0] write_q;

  assign period_index = sample_index_q[PointBits-1:0];
  assign period = (Periods > 1) ? 2'(sample_index_q >> PointBits) : 2'd0;
  assign write_lane = bz_acq_lane(bz_acq_index_t'(period_index), PointBits);
  assign write_lane_addr = (PointBits - 3)'(bz_acq_lane_addr(
      bz_acq_index_t'(period_index), PointBits
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_written <= 1'b0;
    end else begin
      last_written <= sample_valid_q && (sample_index_q == LastSample) && !stop_i;
    end
  end

  assign done_o = last_written;

  // Banks by lane
  word_t [AcqLanes-1:0] bank_rdata;
  logic [1:0] element_q;
  word_t [AcqLanes-1:0] held_q;
  bank_addr_t read_addr;

  bz_acq_index_t first_index;
  logic [PointBits-4:0] read_lane_addr;

  assign first_index = read_index_i[0];
  assign read_lane_addr = (PointBits - 3)'(bz_acq_lane_addr(first_index, PointBits));
  assign read_addr = bank_addr_t'({read_period_i, read_lane_addr[PointBits-4:2]});

  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_bank
    logic reading;
    logic writing;
    word_t word_q;
    bank_addr_t write_addr_q;

    // Each bank has its own copy of the write registers, so that no macro
    // pin hangs on a register shared by all eight. Synthesis would merge the
    // equal copies without the attribute.
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (sample_valid_q) begin
        word_q[period_index[1:0]] <= sample_q;
        write_addr_q <= bank_addr_t'({period, write_lane_addr[PointBits-4:2]});
      end
    end

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q[lane] <= 1'b0;
      end else begin
        write_q[lane] <= sample_valid_q && (period_index[1:0] == 2'd3)
            && (write_lane == 3'(lane)) && !stop_i;
      end
    end

    // Every lane reads the same address, since the eight indices differ only in
    // the lane bits
    assign reading = read_valid_i && (first_index[1:0] == 2'd0);
    assign writing = write_q[lane];

    bz_ram_sp #(
        .T    (word_t),
        .Depth(BankDepth)
    ) u_bank (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (reading || writing),
        .we_i   (writing),
        .addr_i (writing ? write_addr_q : read_addr),
        .wdata_i(word_q),
        .rdata_o(bank_rdata[lane])
    );
  end

  // Element select, the word is read with element 0 and held for 1 to 3
  logic read_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    element_q <= first_index[1:0];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      if (read_valid_q && element_q == 2'd0) begin
        held_q[lane] <= bank_rdata[lane];
      end
      read_sample_o[lane] <= (element_q == 2'd0) ? bank_rdata[lane][0] : held_q[lane][element_q];
    end
  end

  // Index bits above the element and lanes other than lane 0
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{read_index_i, write_lane_addr[1:0], read_lane_addr[1:0], theta_next[32]};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_no_write_during_read :
  assert property (@(posedge clk_i) disable iff (in_reset) !(read_valid_i && |write_q))
  else $error("bz_acq_capture: pre-rotation read during the capture");

  a_same_word_in_lanes :
  assert property (@(posedge clk_i) disable iff (in_reset)
    read_valid_i |-> read_index_i[AcqLanes-1][1:0] == read_index_i[0][1:0])
  else $error("bz_acq_capture: lanes read different elements");

  a_period_in_capture :
  assert property (@(posedge clk_i) disable iff (in_reset) read_valid_i |-> int'(read_period_i) < Periods)
  else $error("bz_acq_capture: period %0d beyond the capture", read_period_i);

  a_rates_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    state_q != CAP_IDLE
    |-> mix_rate_i == mix_rate_q && dec_rate_i == dec_rate_q && req_shift_i == req_shift_q)
  else $error("bz_acq_capture: configuration changed during the capture");

  a_start_before_done :
  assert property (@(posedge clk_i) disable iff (in_reset) done_o |-> state_q != CAP_WAIT)
  else $error("bz_acq_capture: done while waiting for the start");
`endif

endmodule

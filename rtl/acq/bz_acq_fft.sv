// Radix-4 FFT engine of the acquisition unit, forward or inverse, at two
// butterflies per cycle. A transform runs its stages between two ping-pong
// buffers of eight one-port banks, reading eight points a cycle from one and
// writing eight into the other, and lets each stage drain before the next one
// reads. Stage 0 can read through the load port instead of a buffer, and the
// last stage's outputs leave on the post port, from which a writeback job
// takes back the points to store.
module bz_acq_fft
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t     Cfg         = BZ_CFG_DEFAULT,
    parameter int unsigned LoadLatency = 4,
    parameter int unsigned PostLatency = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            job_valid_i,
    output logic            job_ready_o,
    input  bz_acq_fft_job_t job_i,
    output logic            done_o,

    output logic               load_valid_o,
    output bz_acq_lane_index_t load_index_o,
    input  bz_acq_lanes_t      load_data_i,

    output logic               post_valid_o,
    output bz_acq_lane_index_t post_index_o,
    output bz_acq_lanes_t      post_data_o,
    input  bz_acq_lanes_t      post_data_i
);

  localparam int unsigned Points = Cfg.fft_points;
  localparam int unsigned PointBits = $clog2(Points);
  localparam int unsigned Stages = PointBits / 2;
  localparam int unsigned CountBits = PointBits - 3;
  localparam int unsigned BankDepth = Points / AcqLanes;
  localparam int unsigned BankAddrBits = PointBits - 3;
  localparam int unsigned LoadDelay = LoadLatency - 2;
  localparam int unsigned TwiddleLatency = 6;
  localparam int unsigned CmulLatency = 3;
  localparam int unsigned LaneStage = 4;
  localparam int unsigned OutputStage = TwiddleLatency + CmulLatency + 1;
  localparam int unsigned ExponentShift = AcqIndexBits - PointBits;
  localparam bz_acq_point_t TwiddleOne = '{re: 18'sd65536, im: 18'sd0};

  typedef logic [CountBits-1:0] count_t;
  typedef logic [2:0] stage_t;
  typedef logic [2:0] bank_t;
  typedef logic [PointBits-1:0] index_t;
  typedef logic [BankAddrBits-1:0] bank_addr_t;

  typedef enum logic [1:0] {
    FFT_IDLE,
    FFT_ISSUE,
    FFT_DRAIN
  } state_e;

  typedef struct packed {
    logic   valid;
    count_t count;
  } tag_t;

  typedef struct packed {
    bank_addr_t    addr;
    bz_acq_point_t data;
  } bank_write_t;

  // Index maps
  function automatic index_t butterfly_index(count_t count, logic upper);
    index_t index;
    index = '0;
    index[PointBits-5:0] = count[PointBits-5:0];
    index[PointBits-4] = upper;
    index[PointBits-3] = count[PointBits-4];
    return index;
  endfunction

  function automatic index_t low_mask(stage_t stage);
    return (index_t'(1) << (2 * stage)) - index_t'(1);
  endfunction

  function automatic index_t read_index(count_t count, int unsigned lane);
    return butterfly_index(count, lane[0]) | (index_t'(lane >> 1) << (PointBits - 2));
  endfunction

  function automatic index_t write_index(count_t count, stage_t stage, int unsigned lane);
    index_t butterfly;
    index_t mask;
    butterfly = butterfly_index(count, lane[0]);
    mask = low_mask(stage);
    return ((butterfly & ~mask) << 2) | (index_t'(lane >> 1) << (2 * stage)) | (butterfly & mask);
  endfunction

  function automatic bz_acq_index_t twiddle_exponent(count_t count, stage_t stage,
                                                     int unsigned lane);
    index_t base;
    index_t exponent;
    base = butterfly_index(count, lane[0]) & ~low_mask(stage);
    exponent = index_t'((lane >> 1) * base);
    return bz_acq_index_t'(exponent) << ExponentShift;
  endfunction

  function automatic bank_t bank_of(index_t index);
    return bz_acq_bank(bz_acq_index_t'(index), PointBits);
  endfunction

  function automatic bank_addr_t bank_addr_of(index_t index);
    return bank_addr_t'(bz_acq_bank_addr(bz_acq_index_t'(index), PointBits));
  endfunction

  state_e state_q, state_d;
  bz_acq_fft_job_t job_q, job_d;
  stage_t stage_q, stage_d;
  count_t count_q, count_d;
  logic current_q, current_d;
  logic done_q, done_d;
  logic issue;
  logic stage_load;
  logic stage_last;
  logic stage_writes;
  logic pipe_busy;

  tag_t issue_tag;
  tag_t twiddle_tag;
  logic load_busy;
  tag_t [OutputStage-1:0] tag_pipe_q;

  logic read_valid_q;
  logic load_valid_q;
  index_t [AcqLanes-1:0] read_index_q;
  bank_t [AcqLanes-1:0] read_bank_q, read_bank_d1_q, read_bank_d2_q;
  logic [AcqLanes-1:0] read_lane_valid;
  bank_addr_t [AcqLanes-1:0] read_lane_addr;
  logic [AcqLanes-1:0] read_bank_valid;
  bank_addr_t [AcqLanes-1:0] read_bank_addr;

  bz_acq_point_t [1:0][AcqLanes-1:0] ram_rdata;
  bz_acq_lanes_t bank_data_q;
  bz_acq_lanes_t lane_data_q;
  bz_acq_lanes_t butterfly_data;
  bz_acq_lanes_t twiddles;
  bz_acq_lanes_t product;

  logic out_valid_q;
  index_t [AcqLanes-1:0] out_index_q;

  tag_t [PostLatency-1:0] post_tag_q;
  tag_t write_tag;
  bz_acq_lanes_t write_source;
  logic write_valid_q;
  bank_t [AcqLanes-1:0] write_bank_q;
  bank_write_t [AcqLanes-1:0] write_lane_q;
  logic [AcqLanes-1:0] write_bank_valid;
  bank_write_t [AcqLanes-1:0] write_bank;

  assign stage_load   = job_q.load && (stage_q == '0);
  assign stage_last   = stage_q == stage_t'(Stages - 1);
  assign stage_writes = !stage_last || job_q.writeback;

  // Sequencer
  always_comb begin
    state_d = state_q;
    job_d = job_q;
    stage_d = stage_q;
    count_d = count_q;
    current_d = current_q;
    done_d = 1'b0;
    issue = 1'b0;
    job_ready_o = 1'b0;
    case (state_q)
      FFT_IDLE: begin
        job_ready_o = 1'b1;
        if (job_valid_i) begin
          job_d   = job_i;
          stage_d = '0;
          count_d = '0;
          state_d = FFT_ISSUE;
        end
      end
      FFT_ISSUE: begin
        issue   = 1'b1;
        count_d = count_q + count_t'(1);
        if (count_q == '1) begin
          state_d = FFT_DRAIN;
        end
      end
      default: begin
        if (!pipe_busy) begin
          if (stage_writes) begin
            current_d = !current_q;
          end
          if (stage_last) begin
            done_d  = 1'b1;
            state_d = FFT_IDLE;
          end else begin
            stage_d = stage_q + stage_t'(1);
            state_d = FFT_ISSUE;
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FFT_IDLE;
      job_q <= '0;
      stage_q <= '0;
      count_q <= '0;
      current_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      job_q <= job_d;
      stage_q <= stage_d;
      count_q <= count_d;
      current_q <= current_d;
      done_q <= done_d;
    end
  end

  assign done_o = done_q;

  // Read addresses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      load_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue && !stage_load;
      load_valid_q <= issue && stage_load;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      read_index_q[lane] <= read_index(count_q, lane);
      read_bank_q[lane]  <= bank_of(read_index(count_q, lane));
    end
    read_bank_d1_q <= read_bank_q;
    read_bank_d2_q <= read_bank_d1_q;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      read_lane_valid[lane] = read_valid_q;
      read_lane_addr[lane]  = bank_addr_of(read_index_q[lane]);
      load_index_o[lane]    = bz_acq_index_t'(read_index_q[lane]);
    end
  end

  assign load_valid_o = load_valid_q;

  bz_acq_fft_xbar #(
      .T(bank_addr_t)
  ) u_read_xbar (
      .valid_i(read_lane_valid),
      .bank_i (read_bank_q),
      .data_i (read_lane_addr),
      .valid_o(read_bank_valid),
      .data_o (read_bank_addr)
  );

  // Bank accesses a cycle ahead. The buffers hold their own copies of the
  // final register, so that no macro pin hangs on a crossbar shared by both
  // buffers. The current buffer only flips with the pipeline empty, so it is
  // the same in both cycles of an access.
  logic [AcqLanes-1:0] read_lane_valid_ahead;
  bank_t [AcqLanes-1:0] read_bank_ahead;
  bank_addr_t [AcqLanes-1:0] read_lane_addr_ahead;
  logic [AcqLanes-1:0] read_bank_valid_ahead;
  bank_addr_t [AcqLanes-1:0] read_bank_addr_ahead;
  bank_t [AcqLanes-1:0] write_bank_ahead;
  bank_write_t [AcqLanes-1:0] write_lane_ahead;
  logic [AcqLanes-1:0] write_bank_valid_ahead;
  bank_write_t [AcqLanes-1:0] write_bank_ahead_data;

  always_comb begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      read_lane_valid_ahead[lane] = issue && !stage_load;
      read_bank_ahead[lane] = bank_of(read_index(count_q, lane));
      read_lane_addr_ahead[lane] = bank_addr_of(read_index(count_q, lane));
      write_bank_ahead[lane] = bank_of(write_index(write_tag.count, stage_q, lane));
      write_lane_ahead[lane] = '{
          addr: bank_addr_of(write_index(write_tag.count, stage_q, lane)),
          data: write_source[lane]
      };
    end
  end

  bz_acq_fft_xbar #(
      .T(bank_addr_t)
  ) u_read_xbar_ahead (
      .valid_i(read_lane_valid_ahead),
      .bank_i (read_bank_ahead),
      .data_i (read_lane_addr_ahead),
      .valid_o(read_bank_valid_ahead),
      .data_o (read_bank_addr_ahead)
  );

  bz_acq_fft_xbar #(
      .T(bank_write_t)
  ) u_write_xbar_ahead (
      .valid_i({AcqLanes{write_tag.valid}}),
      .bank_i (write_bank_ahead),
      .data_i (write_lane_ahead),
      .valid_o(write_bank_valid_ahead),
      .data_o (write_bank_ahead_data)
  );

  // Buffers
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < AcqLanes; bank++) begin : g_bank
      logic reading;

      assign reading = current_q == 1'(buffer);

      bz_ram_sp #(
          .T             (bz_acq_point_t),
          .Depth         (BankDepth),
          .RegisterInputs(1'b1)
      ) u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (reading ? read_bank_valid_ahead[bank] : write_bank_valid_ahead[bank]),
          .we_i   (!reading),
          .addr_i (reading ? read_bank_addr_ahead[bank] : write_bank_ahead_data[bank].addr),
          .wdata_i(write_bank_ahead_data[bank].data),
          .rdata_o(ram_rdata[buffer][bank])
      );
    end
  end

  // Read data to lanes
  always_ff @(posedge clk_i) begin
    bank_data_q <= ram_rdata[current_q];
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      lane_data_q[lane] <= stage_load ? load_data_i[lane] : bank_data_q[read_bank_d2_q[lane]];
    end
  end

  // Tags from the twiddle start on
  assign issue_tag = '{valid: issue, count: count_q};

  if (LoadDelay > 0) begin : g_load_delay
    tag_t [LoadDelay-1:0] load_tag_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        load_tag_q <= '0;
      end else begin
        load_tag_q[0] <= stage_load ? issue_tag : '0;
        for (int unsigned delay = 1; delay < LoadDelay; delay++) begin
          load_tag_q[delay] <= load_tag_q[delay-1];
        end
      end
    end

    assign twiddle_tag = stage_load ? load_tag_q[LoadDelay-1] : issue_tag;

    always_comb begin
      load_busy = 1'b0;
      for (int unsigned delay = 0; delay < LoadDelay; delay++) begin
        load_busy |= load_tag_q[delay].valid;
      end
    end
  end else begin : g_no_load_delay
    assign twiddle_tag = issue_tag;
    assign load_busy   = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_pipe_q <= '0;
    end else begin
      tag_pipe_q[0] <= twiddle_tag;
      for (int unsigned stage = 1; stage < OutputStage; stage++) begin
        tag_pipe_q[stage] <= tag_pipe_q[stage-1];
      end
    end
  end

  // Twiddles, exactly one for the first output of each butterfly
  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_twiddle
    if (lane < 2) begin : g_one
      assign twiddles[lane] = TwiddleOne;
    end else begin : g_generator
      bz_acq_fft_twiddle u_twiddle (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .valid_i   (twiddle_tag.valid),
          .inverse_i (job_q.inverse),
          .exponent_i(twiddle_exponent(twiddle_tag.count, stage_q, lane)),
          .twiddle_o (twiddles[lane])
      );
    end
  end

  // Butterflies on lanes b, b + 2, b + 4, b + 6
  for (genvar upper = 0; upper < 2; upper++) begin : g_butterfly
    bz_acq_point_t [3:0] butterfly_in;
    bz_acq_point_t [3:0] butterfly_out;

    for (genvar leg = 0; leg < 4; leg++) begin : g_leg
      assign butterfly_in[leg] = lane_data_q[2*leg+upper];
      assign butterfly_data[2*leg+upper] = butterfly_out[leg];
    end

    bz_acq_fft_bfly u_butterfly (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (tag_pipe_q[LaneStage-1].valid),
        .inverse_i(job_q.inverse),
        .data_i   (butterfly_in),
        .data_o   (butterfly_out)
    );
  end

  // Twiddle products
  for (genvar lane = 0; lane < AcqLanes; lane++) begin : g_product
    bz_acq_fft_cmul u_cmul (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .valid_i  (tag_pipe_q[TwiddleLatency-1].valid),
        .a_i      (butterfly_data[lane]),
        .b_i      (twiddles[lane]),
        .product_o(product[lane])
    );
  end

  // Stage outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= tag_pipe_q[OutputStage-2].valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      out_index_q[lane] <= write_index(tag_pipe_q[OutputStage-2].count, stage_q, lane);
    end
    post_data_o <= product;
  end

  assign post_valid_o = out_valid_q && stage_last;

  always_comb begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      post_index_o[lane] = bz_acq_index_t'(out_index_q[lane]);
    end
  end

  // Returns of the post port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_tag_q <= '0;
    end else begin
      post_tag_q[0] <= stage_last ? tag_pipe_q[OutputStage-1] : '0;
      for (int unsigned delay = 1; delay < PostLatency; delay++) begin
        post_tag_q[delay] <= post_tag_q[delay-1];
      end
    end
  end

  // Writes
  always_comb begin
    if (stage_last) begin
      write_tag = post_tag_q[PostLatency-1];
      write_tag.valid = write_tag.valid && job_q.writeback;
      write_source = post_data_i;
    end else begin
      write_tag = tag_pipe_q[OutputStage-1];
      write_source = post_data_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_tag.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      write_bank_q[lane] <= bank_of(write_index(write_tag.count, stage_q, lane));
      write_lane_q[lane] <= '{
          addr: bank_addr_of(write_index(write_tag.count, stage_q, lane)),
          data: write_source[lane]
      };
    end
  end

  bz_acq_fft_xbar #(
      .T(bank_write_t)
  ) u_write_xbar (
      .valid_i({AcqLanes{write_valid_q}}),
      .bank_i (write_bank_q),
      .data_i (write_lane_q),
      .valid_o(write_bank_valid),
      .data_o (write_bank)
  );

  // Drain
  always_comb begin
    pipe_busy = read_valid_q || load_valid_q || load_busy || out_valid_q || write_valid_q;
    for (int unsigned stage = 0; stage < OutputStage; stage++) begin
      pipe_busy |= tag_pipe_q[stage].valid;
    end
    for (int unsigned delay = 0; delay < PostLatency; delay++) begin
      pipe_busy |= post_tag_q[delay].valid;
    end
  end

  if (Points < 64 || Points > 16384 || (1 << PointBits) != Points || PointBits % 2 != 0)
  begin : g_points_check
    $error("fft_points must be a power of four from 64 to 16384");
  end

  if (LoadLatency < 2 || LoadLatency > 8 || PostLatency < 2 || PostLatency > 8)
  begin : g_latency_check
    $error("load and post latencies must be 2 to 8 cycles");
  end

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  function automatic logic banks_distinct(bank_t [AcqLanes-1:0] banks);
    logic [AcqLanes-1:0] seen;
    seen = '0;
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      if (seen[banks[lane]]) begin
        return 1'b0;
      end
      seen[banks[lane]] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic logic lanes_in_place(bz_acq_lane_index_t indices);
    for (int unsigned lane = 0; lane < AcqLanes; lane++) begin
      if (int'(bz_acq_lane(indices[lane], PointBits)) != lane) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic read_banks_ok;
  logic write_banks_ok;
  logic load_lanes_ok;
  logic post_lanes_ok;

  assign read_banks_ok  = banks_distinct(read_bank_q);
  assign write_banks_ok = banks_distinct(write_bank_q);
  assign load_lanes_ok  = lanes_in_place(load_index_o);
  assign post_lanes_ok  = lanes_in_place(post_index_o);

  a_read_banks_distinct :
  assert property (@(posedge clk_i) disable iff (in_reset) read_valid_q |-> read_banks_ok)
  else $error("bz_acq_fft: read bank conflict in stage %0d", stage_q);

  a_write_banks_distinct :
  assert property (@(posedge clk_i) disable iff (in_reset) write_valid_q |-> write_banks_ok)
  else $error("bz_acq_fft: write bank conflict in stage %0d", stage_q);

  a_stage_drained :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (state_q == FFT_ISSUE && count_q == '0) |-> !pipe_busy)
  else $error("bz_acq_fft: stage %0d starts before the previous one drained", stage_q);

  a_load_in_place :
  assert property (@(posedge clk_i) disable iff (in_reset)
    load_valid_o |-> stage_load && load_lanes_ok)
  else $error("bz_acq_fft: load outside stage 0 or off its lanes");

  a_post_in_place :
  assert property (@(posedge clk_i) disable iff (in_reset) post_valid_o |-> post_lanes_ok)
  else $error("bz_acq_fft: post index off its lane");

  a_job_taken_idle :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_i && job_ready_o |-> state_q == FFT_IDLE)
  else $error("bz_acq_fft: job taken while busy");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) done_o |=> !done_o)
  else $error("bz_acq_fft: done longer than one cycle");

  // The early accesses are the ones the buffers took from the crossbars before
  logic [AcqLanes-1:0] read_bank_valid_ahead_q;
  bank_addr_t [AcqLanes-1:0] read_bank_addr_ahead_q;
  logic [AcqLanes-1:0] write_bank_valid_ahead_q;
  bank_write_t [AcqLanes-1:0] write_bank_ahead_q;
  logic current_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_valid_ahead_q  <= '0;
      write_bank_valid_ahead_q <= '0;
    end else begin
      read_bank_valid_ahead_q  <= read_bank_valid_ahead;
      write_bank_valid_ahead_q <= write_bank_valid_ahead;
    end
  end

  always_ff @(posedge clk_i) begin
    read_bank_addr_ahead_q <= read_bank_addr_ahead;
    write_bank_ahead_q <= write_bank_ahead_data;
    current_ahead_q <= current_q;
  end

  a_read_ahead :
  assert property (@(posedge clk_i) disable iff (in_reset)
    read_bank_valid == read_bank_valid_ahead_q
    && (read_bank_valid == '0 || read_bank_addr == read_bank_addr_ahead_q))
  else $error("bz_acq_fft: early read access differs");

  a_write_ahead :
  assert property (@(posedge clk_i) disable iff (in_reset)
    write_bank_valid == write_bank_valid_ahead_q
    && (write_bank_valid == '0 || write_bank == write_bank_ahead_q))
  else $error("bz_acq_fft: early write access differs");

  a_buffer_steady :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (read_valid_q || write_valid_q) |-> current_q == current_ahead_q)
  else $error("bz_acq_fft: buffer flipped during an access");
`endif

endmodule

// Measurement latch: builds one record per epoch from the NCO captures of the
// epoch's round and streams it to the record DMA.
// The record opens at the first job of a round that carries an epoch, if the
// record buffer is free, and closes at that round's drain, counted against
// the round starts. Captures are written into the buffer as they arrive,
// while lock flags and C/N0 are followed per channel and merged in as the
// beats are read out. An epoch that finds the buffer busy is lost and counted.
module bz_meas
  import bz_pkg::*;
  import bz_meas_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         desc_valid_i,
    input bz_blk_desc_t desc_i,

    input logic         job_valid_i,
    input bz_slot_job_t job_i      [Cfg.num_slices],

    input logic      latch_valid_i[Cfg.num_slices],
    input bz_latch_t latch_i      [Cfg.num_slices],

    input logic round_end_i,
    input logic drain_i,

    input bz_loop_status_t loop_status_i[NumChans],
    input bz_time_base_t   time_base_i,
    input logic            time_lost_i,

    output logic         meas_valid_o,
    output logic [127:0] meas_beat_o,
    output logic         meas_first_o,
    output logic         meas_last_o,
    input  logic         meas_ready_i,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned HeaderBeats = 2;
  localparam int unsigned RecordBeats = HeaderBeats + 2 * NumChans;
  localparam int unsigned BufferBeats = 2 * NumChans;
  localparam int unsigned BeatIndexBits = $clog2(RecordBeats);
  localparam int unsigned BufferAddrBits = $clog2(BufferBeats);
  localparam int unsigned SliceBits = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1;
  localparam int unsigned RoundCountBits = 3;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam logic [BeatIndexBits-1:0] LastBeat = BeatIndexBits'(RecordBeats - 1);
  localparam bz_counter_t CountMax = '1;

  typedef logic [BeatIndexBits-1:0] beat_index_t;
  typedef logic [BufferAddrBits-1:0] buffer_addr_t;
  typedef logic [RoundCountBits-1:0] round_count_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_COLLECT,
    ST_HEADER,
    ST_SEND
  } state_e;

  state_e                             state_q;

  // Rounds
  logic                               round_start;
  logic                               epoch_round;
  logic                               open_record;
  logic                               lose_record;
  logic                               close_record;
  round_count_t                       rounds_started_q;
  round_count_t                       rounds_drained_q;
  round_count_t                       target_round_q;

  // Jobs are taken through one flop stage
  logic                               job_first_q;
  logic                               job_epoch_q;
  logic                               job_coast_q;
  bz_index_t                          job_block_q;
  logic         [BlockOffsetBits-1:0] job_offset_q;
  logic                               coast_job;

  always_comb begin
    coast_job = 1'b0;
    for (int s = 0; s < NumSlices; s++) begin
      coast_job = coast_job || (job_i[s].mode == SLOT_COAST);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_first_q <= 1'b0;
      job_epoch_q <= 1'b0;
      job_coast_q <= 1'b0;
    end else begin
      job_first_q <= job_valid_i && (job_i[0].channel == '0);
      job_epoch_q <= job_i[0].epoch;
      job_coast_q <= job_valid_i && coast_job;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      job_block_q  <= job_i[0].block;
      job_offset_q <= job_i[0].epoch_offset;
    end
  end

  assign round_start = job_first_q;
  assign epoch_round = round_start && job_epoch_q;
  assign open_record = epoch_round && (state_q == ST_IDLE);
  assign lose_record = epoch_round && (state_q != ST_IDLE);
  assign close_record = (state_q == ST_COLLECT) && drain_i
                     && (rounds_drained_q + 1'b1 == target_round_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounds_started_q <= '0;
      rounds_drained_q <= '0;
      target_round_q   <= '0;
    end else begin
      if (round_start) begin
        rounds_started_q <= rounds_started_q + 1'b1;
      end
      if (drain_i) begin
        rounds_drained_q <= rounds_drained_q + 1'b1;
      end
      if (open_record) begin
        target_round_q <= rounds_started_q + 1'b1;
      end
    end
  end

  // Record header fields
  bz_index_t   epoch_q;
  bz_index_t   block_q;
  logic        in_round_q;
  logic        coasted_q;
  logic        time_lost_q;
  bz_counter_t sequence_q;
  bz_counter_t record_sequence_q;
  bz_counter_t records_q;
  bz_counter_t lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      block_q <= '0;
      in_round_q <= 1'b0;
      coasted_q <= 1'b0;
      time_lost_q <= 1'b0;
      sequence_q <= '0;
      record_sequence_q <= '0;
    end else begin
      if (open_record) begin
        epoch_q <= {job_block_q[IndexBits-BlockOffsetBits-1:0], job_offset_q};
        block_q <= job_block_q;
        record_sequence_q <= sequence_q;
      end
      if (epoch_round) begin
        sequence_q <= sequence_q + 1'b1;
      end

      // Every slot of the round tells whether the block was coasted
      if (open_record) begin
        in_round_q <= 1'b1;
        coasted_q  <= job_coast_q;
      end else if (round_start) begin
        in_round_q <= 1'b0;
      end else if (in_round_q && job_coast_q) begin
        coasted_q <= 1'b1;
      end

      if (close_record) begin
        time_lost_q <= time_lost_i;
      end
    end
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_q <= '0;
      lost_q <= '0;
    end else begin
      if (close_record && (records_q != CountMax)) begin
        records_q <= records_q + 1'b1;
      end
      if (lose_record && (lost_q != CountMax)) begin
        lost_q <= lost_q + 1'b1;
      end
    end
  end

  // Captures, two buffer beats each
  bz_latch_t                     capture_q     [NumSlices];
  logic                          capture_pend_q[NumSlices];
  logic          [ NumChans-1:0] valid_q;
  logic                          write_half_q;
  logic                          write_en;
  logic          [SliceBits-1:0] write_slice;
  bz_latch_t                     write_latch;
  buffer_addr_t                  write_addr;
  bz_meas_beat_t                 write_data;

  logic          [SliceBits-1:0] held_slice_q;

  // The second beat of a capture stays with the slice of the first
  always_comb begin
    write_en = 1'b0;
    write_slice = '0;
    if (write_half_q) begin
      write_en = 1'b1;
      write_slice = held_slice_q;
    end else begin
      for (int s = NumSlices - 1; s >= 0; s--) begin
        if (capture_pend_q[s]) begin
          write_en = 1'b1;
          write_slice = SliceBits'(s);
        end
      end
    end
  end

  assign write_latch = capture_q[write_slice];
  assign write_addr  = buffer_addr_t'({write_latch.channel, write_half_q});

  always_comb begin
    write_data = '0;
    if (!write_half_q) begin
      write_data[31:0] = write_latch.nco.period;
      write_data[45:32] = write_latch.nco.chip;
      write_data[87:48] = write_latch.nco.fraction;
      write_data[119:88] = write_latch.nco.cycles;
      write_data[127:124] = write_latch.generation;
    end else begin
      write_data[31:0]   = write_latch.nco.phase;
      write_data[63:32]  = write_latch.nco.rate;
      write_data[103:64] = write_latch.nco.code_rate;
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : gen_capture
    logic take;

    // A capture belongs to the record only if it comes from the epoch block
    assign take = latch_valid_i[s] && (state_q == ST_COLLECT) && (latch_i[s].block == block_q)
                && (int'(latch_i[s].channel) < NumChans);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        capture_pend_q[s] <= 1'b0;
      end else if (take) begin
        capture_pend_q[s] <= 1'b1;
      end else if (write_en && (write_slice == SliceBits'(s)) && write_half_q) begin
        capture_pend_q[s] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take) begin
        capture_q[s] <= latch_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_half_q <= 1'b0;
      held_slice_q <= '0;
      valid_q <= '0;
    end else begin
      if (write_en) begin
        write_half_q <= !write_half_q;
        held_slice_q <= write_slice;
      end
      if (open_record) begin
        valid_q <= '0;
      end else if (write_en && !write_half_q) begin
        valid_q[write_latch.channel[ChanIndexBits-1:0]] <= write_latch.active;
      end
    end
  end

  // Loop state and sync flag
  bz_meas_loop_t snapshot     [NumChans];
  logic          sync;
  logic          sync_settled;

  bz_meas_status #(
      .Cfg(Cfg)
  ) u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .follow_i     (state_q == ST_COLLECT),
      .epoch_i      (epoch_q),
      .loop_status_i(loop_status_i),
      .snapshot_o   (snapshot)
  );

  bz_meas_sync u_sync (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .desc_valid_i(desc_valid_i),
      .desc_i      (desc_i),
      .start_i     (open_record),
      .check_i     ((state_q == ST_COLLECT) || (state_q == ST_HEADER)),
      .epoch_i     (epoch_q),
      .sync_o      (sync),
      .settled_o   (sync_settled)
  );

  // Reported index at the close
  logic      reported_valid;
  bz_index_t reported;
  bz_index_t reported_q;
  logic      reported_done_q;

  bz_reported_index u_reported (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (close_record),
      .index_i    (epoch_q),
      .time_base_i(time_base_i),
      .valid_o    (reported_valid),
      .reported_o (reported)
  );

  always_ff @(posedge clk_i) begin
    if (reported_valid) begin
      reported_q <= reported;
    end
  end

  // Read-out
  typedef struct packed {
    bz_meas_beat_t beat;
    logic          first;
    logic          last;
  } out_t;

  beat_index_t                      issue_q;
  logic                             issue_done_q;
  logic                             pipe_valid_q;
  beat_index_t                      pipe_index_q;
  logic                             out_full;
  logic                             out_empty;
  logic          [OutCountBits-1:0] out_count;
  out_t                             out_head;
  out_t                             out_in;
  logic                             issue;
  logic                             read_en;
  buffer_addr_t                     read_addr;
  bz_meas_beat_t                    read_data;
  logic                             send_done;

  assign issue = (state_q == ST_SEND) && !issue_done_q
               && ((int'(out_count) + int'(pipe_valid_q)) < OutDepth);
  assign read_en = issue && (issue_q >= beat_index_t'(HeaderBeats));
  assign read_addr = buffer_addr_t'(issue_q - beat_index_t'(HeaderBeats));
  assign send_done = (state_q == ST_SEND) && issue_done_q && !pipe_valid_q && out_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      issue_done_q <= 1'b0;
      pipe_valid_q <= 1'b0;
      pipe_index_q <= '0;
    end else begin
      if (state_q != ST_SEND) begin
        issue_q <= '0;
        issue_done_q <= 1'b0;
      end else if (issue) begin
        issue_q <= issue_q + 1'b1;
        issue_done_q <= issue_q == LastBeat;
      end
      pipe_valid_q <= issue;
      if (issue) begin
        pipe_index_q <= issue_q;
      end
    end
  end

  bz_ram_1r1w #(
      .T    (bz_meas_beat_t),
      .Depth(BufferBeats)
  ) u_buffer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_en),
      .waddr_i(write_addr),
      .wdata_i(write_data),
      .re_i   (read_en),
      .raddr_i(read_addr),
      .rdata_o(read_data)
  );

  // Flags and C/N0 join the stored beats here
  always_comb begin
    beat_index_t                       buffer_beat;
    logic          [ChanIndexBits-1:0] channel;
    bz_meas_beat_t                     beat;

    buffer_beat = pipe_index_q - beat_index_t'(HeaderBeats);
    channel = ChanIndexBits'(buffer_beat >> 1);
    beat = '0;
    if (pipe_index_q == beat_index_t'(0)) begin
      beat[63:0]   = reported_q;
      beat[127:64] = epoch_q;
    end else if (pipe_index_q == beat_index_t'(1)) begin
      beat[31:0] = record_sequence_q;
      beat[39:32] = 8'(NumChans);
      beat[40] = sync;
      beat[41] = coasted_q;
      beat[42] = time_lost_q;
    end else if (valid_q[channel]) begin
      beat = read_data;
      if (!buffer_beat[0]) begin
        beat[120] = 1'b1;
        beat[121] = snapshot[channel].phase_lock;
        beat[122] = snapshot[channel].freq_lock;
        beat[123] = snapshot[channel].code_lock;
      end else begin
        beat[104] = snapshot[channel].cn0_valid;
        beat[127:112] = snapshot[channel].cn0;
      end
    end
    out_in = '{
        beat: beat,
        first: pipe_index_q == beat_index_t'(0),
        last: pipe_index_q == LastBeat
    };
  end

  bz_fifo #(
      .T    (out_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pipe_valid_q),
      .data_i (out_in),
      .full_o (out_full),
      .pop_i  (meas_ready_i && !out_empty),
      .data_o (out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign meas_valid_o = !out_empty;
  assign meas_beat_o  = out_head.beat;
  assign meas_first_o = out_head.first;
  assign meas_last_o  = out_head.last;

  // Record state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      reported_done_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (open_record) begin
            state_q <= ST_COLLECT;
          end
        end
        ST_COLLECT: begin
          reported_done_q <= 1'b0;
          if (close_record) begin
            state_q <= ST_HEADER;
          end
        end
        ST_HEADER: begin
          if (reported_valid) begin
            reported_done_q <= 1'b1;
          end
          if (reported_done_q && sync_settled) begin
            state_q <= ST_SEND;
          end
        end
        default: begin
          if (send_done) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  bz_meas_regs #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .records_i(records_q),
      .lost_i   (lost_q)
  );

  // The capture's labels other than channel, generation and active, and the
  // round ends, which only the checks use
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{round_end_i, out_full, write_latch};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  // Round ends come between the starts and the drains
  round_count_t rounds_ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rounds_ended_q <= '0;
    end else if (round_end_i) begin
      rounds_ended_q <= rounds_ended_q + 1'b1;
    end
  end

  a_round_ends_after_start :
  assert property (@(posedge clk_i) disable iff (in_reset)
    round_end_i |-> rounds_ended_q != rounds_started_q)
  else $error("round end without a round in progress");

  a_drain_after_round_end :
  assert property (@(posedge clk_i) disable iff (in_reset)
    drain_i |-> (rounds_drained_q != rounds_ended_q) || round_end_i)
  else $error("drain before its round ended");

  round_count_t rounds_in_flight;

  assign rounds_in_flight = rounds_started_q - rounds_drained_q;

  a_rounds_in_flight :
  assert property (@(posedge clk_i) disable iff (in_reset)
    int'(rounds_in_flight) < (1 << RoundCountBits) - 1)
  else $error("too many rounds waiting for their drain");

  for (genvar s = 0; s < NumSlices; s++) begin : gen_capture_checks
    a_capture_written :
    assert property (@(posedge clk_i) disable iff (in_reset)
      gen_capture[s].take |-> !capture_pend_q[s])
    else $error("slice %0d capture before the previous one was written", s);
  end

  logic any_pending;

  always_comb begin
    any_pending = write_half_q;
    for (int s = 0; s < NumSlices; s++) begin
      any_pending = any_pending || capture_pend_q[s];
    end
  end

  a_captures_before_close :
  assert property (@(posedge clk_i) disable iff (in_reset) close_record |-> !any_pending)
  else $error("record closed with a capture still to be written");

  a_out_room :
  assert property (@(posedge clk_i) disable iff (in_reset) pipe_valid_q |-> !out_full)
  else $error("record beat pushed into a full output FIFO");

  a_stream_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (meas_valid_o && !meas_ready_i) |=> meas_valid_o && $stable(
      meas_beat_o
  ) && $stable(
      meas_first_o
  ) && $stable(
      meas_last_o
  ))
  else $error("record beat changed while waiting");

  a_write_in_record :
  assert property (@(posedge clk_i) disable iff (in_reset)
    write_en |-> (state_q == ST_COLLECT) || (state_q == ST_HEADER))
  else $error("buffer written outside a record");

  a_no_write_while_sending :
  assert property (@(posedge clk_i) disable iff (in_reset) (state_q == ST_SEND) |-> !write_en)
  else $error("capture written while the record is read out");
`endif

endmodule

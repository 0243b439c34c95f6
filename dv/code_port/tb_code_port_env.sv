// Code RAMs of every slice of one configuration, with their acquisition router
module tb_code_port_env
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t Cfg          = BZ_CFG_DEFAULT,
    parameter string   Label        = "default",
    // Whole idle slices instead of their code RAMs, for the ports' wiring
    parameter bit      ThroughSlice = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output bit          done_o,
    output int unsigned errors_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned ChansPerSlice = Cfg.chans_per_slice;
  localparam int unsigned NumChans = NumSlices * ChansPerSlice;
  localparam int unsigned Words = Cfg.code_ram_chips / 32;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned ChanIndexBits = (ChansPerSlice > 1) ? $clog2(ChansPerSlice) : 1;
  localparam int unsigned BurstWords = 12;

  // Cycles from a read taken at the slice to its word at the slice output.
  // The router's response follows one cycle later, which the router model
  // checks edge by edge.
  localparam longint unsigned ReadLatency = 2;

  localparam int unsigned StopAfterErrors = 10;

  typedef logic [WordBits-1:0] word_t;

  typedef enum int {
    MergeIdle,
    MergeGap,
    MergeWrite
  } merge_e;

  typedef enum int {
    PortIdle,
    PortToSlice,
    PortInSlice,
    PortToEngine
  } port_e;

  typedef struct {
    longint unsigned edge_number;
    logic [31:0]     data;
  } slice_expect_t;

  // Burst inputs and outputs
  logic                                 read_start          [NumSlices];
  logic             [ChanIndexBits-1:0] read_channel        [NumSlices];
  logic             [              1:0] read_enable         [NumSlices];
  word_t                                first_word          [NumSlices] [    2];
  word_t                                zero_word           [NumSlices] [    2];
  logic                                 rd_valid            [NumSlices];
  logic                                 rd_component        [NumSlices];
  logic             [              2:0] rd_index            [NumSlices];
  logic             [             31:0] rd_data             [NumSlices];

  // Host writes
  logic                                 write_valid         [NumSlices];
  bz_code_write_t                       write               [NumSlices];
  logic                                 write_ready         [NumSlices];

  // Engine side and slice side of the router
  logic                                 req_valid;
  logic                                 req_ready;
  bz_acq_code_req_t                     req;
  logic                                 rsp_valid;
  logic                                 rsp_ready;
  bz_acq_code_rsp_t                     rsp;
  logic                                 read_valid          [NumSlices];
  bz_code_read_t                        read;
  logic                                 read_ready          [NumSlices];
  logic                                 read_data_valid     [NumSlices];
  logic             [             31:0] read_data           [NumSlices];

  // Reference copy of every channel's code RAM
  logic             [             31:0] reference           [ NumChans] [Words];

  // Model of each slice's port, as it stands for the cycle ending at the next edge
  bit                                   burst_active_m      [NumSlices];
  int unsigned                          burst_count_m       [NumSlices];
  int unsigned                          burst_channel_m     [NumSlices];
  logic             [              1:0] burst_enable_m      [NumSlices];
  word_t                                burst_first_m       [NumSlices] [    2];
  word_t                                burst_zero_m        [NumSlices] [    2];
  merge_e                               merge_m             [NumSlices];
  bit                                   rd_expect           [NumSlices];
  logic                                 rd_component_e      [NumSlices];
  logic             [              2:0] rd_index_e          [NumSlices];
  logic             [             31:0] rd_data_e           [NumSlices];
  slice_expect_t                        slice_expect_q      [NumSlices] [    $];
  bit                                   read_was_held       [NumSlices];
  bit                                   held_by_burst       [NumSlices];
  bit                                   held_by_write       [NumSlices];

  // Model of the router
  port_e                                port_m;
  int unsigned                          port_slice_m;
  bz_code_read_t                        port_read_m;
  logic             [             31:0] port_data_m;
  longint unsigned                      port_taken_edge;

  // Handshakes seen on the last edge, for the drivers
  bit                                   write_done          [NumSlices];
  bit                                   req_done;

  // Test knobs
  string                                test_name;
  longint unsigned                      edge_count;
  bit                                   init_writes;
  int unsigned                          init_position       [NumSlices];
  int unsigned                          burst_percent;
  int unsigned                          write_percent;
  int unsigned                          partial_percent;
  int unsigned                          request_percent;
  int unsigned                          rsp_ready_percent;
  bit                                   sweep;
  int unsigned                          sweep_position;
  bit                                   sweep_done;

  // Coverage
  int unsigned                          reads_by_channel    [ NumChans];
  int unsigned                          reads_by_slice      [NumSlices];
  int unsigned                          reads_after_burst;
  int unsigned                          reads_after_write;
  int unsigned                          reads_in_merge_gap;
  int unsigned                          reads_inside_burst;
  int unsigned                          reads_next_to_burst;
  int unsigned                          responses_held;
  int unsigned                          full_writes;
  int unsigned                          partial_writes;
  int unsigned                          burst_count;
  int unsigned                          burst_words;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic burst_component(int unsigned count);
    return count >= 6;
  endfunction

  function automatic word_t burst_word(int unsigned slice, int unsigned count);
    int unsigned component;
    int unsigned index;
    component = (count >= 6) ? 1 : 0;
    index = count - 6 * component;
    if (index < 3) begin
      return burst_first_m[slice][component] + word_t'(index);
    end
    return burst_zero_m[slice][component] + word_t'(index - 3);
  endfunction

  function automatic bit burst_reads(int unsigned slice);
    return burst_active_m[slice] && burst_enable_m[slice][burst_component(burst_count_m[slice])];
  endfunction

  // A host write claims the port except in the cycle after its merge read
  function automatic bit write_claims(int unsigned slice);
    return write_valid[slice] && ((&write[slice].strobe) || merge_m[slice] != MergeGap);
  endfunction

  task automatic fail(string message);
    $display("ERROR: %s %s edge %0d: %s", Label, test_name, edge_count, message);
    errors_o++;
    if (errors_o >= StopAfterErrors) begin
      $fatal(1, "ERROR: %s stopped after %0d errors", Label, errors_o);
    end
  endtask

  // Devices under test
  bz_acq_code_port #(
      .Cfg(Cfg)
  ) u_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_i            (req),
      .rsp_valid_o      (rsp_valid),
      .rsp_ready_i      (rsp_ready),
      .rsp_o            (rsp),
      .read_valid_o     (read_valid),
      .read_o           (read),
      .read_ready_i     (read_ready),
      .read_data_valid_i(read_data_valid),
      .read_data_i      (read_data)
  );

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
    word_t first_words[2];
    word_t zero_words [2];

    assign first_words[0] = first_word[s][0];
    assign first_words[1] = first_word[s][1];
    assign zero_words[0]  = zero_word[s][0];
    assign zero_words[1]  = zero_word[s][1];

    if (ThroughSlice) begin : gen_corr_slice
      bz_corr_slice #(
          .Cfg  (Cfg),
          .Slice(s)
      ) u_corr_slice (
          .clk_i                 (clk_i),
          .rst_ni                (rst_ni),
          .job_valid_i           (1'b0),
          .job_i                 ('0),
          .sample_valid_i        (1'b0),
          .sample_word_i         ('0),
          .sample_pair_i         ('0),
          .ctx_wb_valid_o        (),
          .ctx_wb_o              (),
          .psum_valid_o          (),
          .psum_o                (),
          .psum_round_end_o      (),
          .latch_valid_o         (),
          .latch_o               (),
          .code_write_valid_i    (write_valid[s]),
          .code_write_i          (write[s]),
          .code_write_ready_o    (write_ready[s]),
          .code_read_valid_i     (read_valid[s]),
          .code_read_ready_o     (read_ready[s]),
          .code_read_i           (read),
          .code_read_data_valid_o(read_data_valid[s]),
          .code_read_data_o      (read_data[s])
      );

      assign rd_valid[s] = 1'b0;
      assign rd_component[s] = 1'b0;
      assign rd_index[s] = '0;
      assign rd_data[s] = '0;
    end else begin : gen_code_ram
      bz_rep_code_ram #(
          .Cfg  (Cfg),
          .Slice(s)
      ) u_code_ram (
          .clk_i                 (clk_i),
          .rst_ni                (rst_ni),
          .read_start_i          (read_start[s]),
          .read_channel_i        (read_channel[s]),
          .read_enable_i         (read_enable[s]),
          .read_first_word_i     (first_words),
          .read_zero_word_i      (zero_words),
          .rd_valid_o            (rd_valid[s]),
          .rd_component_o        (rd_component[s]),
          .rd_index_o            (rd_index[s]),
          .rd_data_o             (rd_data[s]),
          .code_write_valid_i    (write_valid[s]),
          .code_write_i          (write[s]),
          .code_write_ready_o    (write_ready[s]),
          .code_read_valid_i     (read_valid[s]),
          .code_read_ready_o     (read_ready[s]),
          .code_read_i           (read),
          .code_read_data_valid_o(read_data_valid[s]),
          .code_read_data_o      (read_data[s])
      );
    end
  end

  // Checks and models on the rising edge
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlices; s++) begin
        burst_active_m[s] = 1'b0;
        burst_count_m[s] = 0;
        merge_m[s] = MergeIdle;
        rd_expect[s] = 1'b0;
        slice_expect_q[s].delete();
        read_was_held[s] = 1'b0;
        write_done[s] = 1'b0;
      end
      port_m   = PortIdle;
      req_done = 1'b0;
    end else begin
      edge_count++;
      check_router();
      for (int s = 0; s < NumSlices; s++) begin
        check_slice(s);
      end
      for (int s = 0; s < NumSlices; s++) begin
        step_slice(s);
      end
      step_router();
    end
  end

  task automatic check_router();
    if (req_ready !== (port_m == PortIdle)) begin
      fail($sformatf("req_ready %b with the router %s", req_ready, port_m.name()));
    end
    for (int s = 0; s < NumSlices; s++) begin
      if (read_valid[s] !== (port_m == PortToSlice && s == port_slice_m)) begin
        fail($sformatf(
             "read_valid[%0d] %b with the router %s to slice %0d",
             s,
             read_valid[s],
             port_m.name(),
             port_slice_m
             ));
      end
    end
    if (port_m == PortToSlice && read !== port_read_m) begin
      fail($sformatf(
           "read channel %0d word %0d, expected channel %0d word %0d",
           read.channel,
           read.word,
           port_read_m.channel,
           port_read_m.word
           ));
    end
    if (rsp_valid !== (port_m == PortToEngine)) begin
      fail($sformatf("rsp_valid %b with the router %s", rsp_valid, port_m.name()));
    end
    if (port_m == PortToEngine && rsp.data !== port_data_m) begin
      fail($sformatf("response %08h, expected %08h", rsp.data, port_data_m));
    end
  endtask

  task automatic check_slice(int unsigned s);
    logic expected_ready;
    logic expected_write_ready;
    bit   full;

    // Port priority
    expected_ready = !burst_reads(s) && !write_claims(s);
    if (read_ready[s] !== expected_ready) begin
      fail($sformatf(
           "slice %0d read ready %b, expected %b (burst %b, write %b, merge %s)",
           s,
           read_ready[s],
           expected_ready,
           burst_reads(
               s
           ),
           write_valid[s],
           merge_m[s].name()
           ));
    end

    // Host writes keep their timing
    if (write_valid[s]) begin
      full = &write[s].strobe;
      expected_write_ready = !burst_reads(s) && (full || merge_m[s] == MergeWrite);
      if (write_ready[s] !== expected_write_ready) begin
        fail($sformatf(
             "slice %0d write ready %b, expected %b", s, write_ready[s], expected_write_ready));
      end
    end

    // Window burst words
    if (rd_valid[s] !== rd_expect[s]) begin
      fail($sformatf("slice %0d burst word valid %b, expected %b", s, rd_valid[s], rd_expect[s]));
    end else if (rd_expect[s]) begin
      if (rd_component[s] !== rd_component_e[s] || rd_index[s] !== rd_index_e[s]
          || rd_data[s] !== rd_data_e[s]) begin
        fail($sformatf(
             "slice %0d burst word component %0d index %0d data %08h, expected %0d %0d %08h",
             s,
             rd_component[s],
             rd_index[s],
             rd_data[s],
             rd_component_e[s],
             rd_index_e[s],
             rd_data_e[s]
             ));
      end
    end

    // Acquisition words, a fixed time after the read was taken
    if (slice_expect_q[s].size() != 0 && slice_expect_q[s][0].edge_number < edge_count) begin
      fail($sformatf(
           "slice %0d word due at edge %0d did not come", s, slice_expect_q[s][0].edge_number));
      void'(slice_expect_q[s].pop_front());
    end
    if (read_data_valid[s] === 1'b1) begin
      if (slice_expect_q[s].size() == 0 || slice_expect_q[s][0].edge_number != edge_count) begin
        fail($sformatf(
             "slice %0d word %08h without a read taken %0d cycles before",
             s,
             read_data[s],
             ReadLatency
             ));
      end else begin
        if (read_data[s] !== slice_expect_q[s][0].data) begin
          fail($sformatf(
               "slice %0d word %08h, expected %08h", s, read_data[s], slice_expect_q[s][0].data));
        end
        void'(slice_expect_q[s].pop_front());
      end
    end else if (read_data_valid[s] !== 1'b0) begin
      fail($sformatf("slice %0d word valid %b", s, read_data_valid[s]));
    end
  endtask

  task automatic step_slice(int unsigned s);
    int unsigned channel;
    int unsigned word;
    int unsigned component;
    logic [31:0] merged;

    // Burst word read in this cycle
    rd_expect[s] = burst_reads(s);
    if (burst_reads(s)) begin
      component = burst_component(burst_count_m[s]) ? 1 : 0;
      word = int'(burst_word(s, burst_count_m[s]));
      rd_component_e[s] = logic'(component);
      rd_index_e[s] = 3'(burst_count_m[s] - 6 * component);
      rd_data_e[s] = reference[burst_channel_m[s]][word];
      burst_words++;
    end

    // Acquisition read taken in this cycle
    if (read_valid[s] && read_ready[s]) begin
      if (int'(read.channel) >= ChansPerSlice || int'(read.word) >= Words) begin
        fail($sformatf("slice %0d read of channel %0d word %0d", s, read.channel, read.word));
      end else begin
        channel = s * ChansPerSlice + int'(read.channel);
        slice_expect_q[s].push_back('{edge_count + ReadLatency, reference[channel][int'(read.word)]
                                    });
        reads_by_slice[s]++;
        reads_by_channel[channel]++;
        if (read_was_held[s] && held_by_burst[s]) reads_after_burst++;
        if (read_was_held[s] && held_by_write[s]) reads_after_write++;
        if (write_valid[s] && merge_m[s] == MergeGap) reads_in_merge_gap++;
        if (burst_active_m[s]) reads_inside_burst++;
        else if (burst_count_m[s] == BurstWords) reads_next_to_burst++;
      end
      read_was_held[s] = 1'b0;
    end else if (read_valid[s]) begin
      if (!read_was_held[s]) begin
        held_by_burst[s] = 1'b0;
        held_by_write[s] = 1'b0;
      end
      read_was_held[s] = 1'b1;
      if (burst_reads(s)) held_by_burst[s] = 1'b1;
      else held_by_write[s] = 1'b1;
    end

    // Host write taken in this cycle
    write_done[s] = write_valid[s] && write_ready[s];
    if (write_done[s]) begin
      channel = int'(write[s].channel);
      word = int'(write[s].word);
      if (channel / ChansPerSlice != s || word >= Words) begin
        fail($sformatf("slice %0d took a write to channel %0d word %0d", s, channel, word));
      end else begin
        merged = reference[channel][word];
        for (int b = 0; b < 4; b++) begin
          if (write[s].strobe[b]) merged[b*8+:8] = write[s].data[b*8+:8];
        end
        reference[channel][word] = merged;
      end
      if (&write[s].strobe) full_writes++;
      else partial_writes++;
    end

    // Merge of a partial write
    if (write_valid[s] && !(&write[s].strobe)) begin
      case (merge_m[s])
        MergeIdle: if (!burst_reads(s)) merge_m[s] = MergeGap;
        MergeGap:  merge_m[s] = MergeWrite;
        default:   if (!burst_reads(s)) merge_m[s] = MergeIdle;
      endcase
    end else if (merge_m[s] != MergeIdle) begin
      fail($sformatf("slice %0d partial write dropped in %s", s, merge_m[s].name()));
      merge_m[s] = MergeIdle;
    end

    // Burst sequence
    if (read_start[s]) begin
      if (burst_active_m[s]) fail($sformatf("slice %0d burst started while one runs", s));
      burst_active_m[s] = 1'b1;
      burst_count_m[s] = 0;
      burst_channel_m[s] = s * ChansPerSlice + int'(read_channel[s]);
      burst_enable_m[s] = read_enable[s];
      burst_first_m[s] = first_word[s];
      burst_zero_m[s] = zero_word[s];
      burst_count++;
    end else if (burst_active_m[s]) begin
      if (burst_count_m[s] == BurstWords - 1) begin
        burst_active_m[s] = 1'b0;
      end
      burst_count_m[s]++;
    end else begin
      burst_count_m[s] = BurstWords + 1;
    end
  endtask

  task automatic step_router();
    int unsigned channel;

    req_done = 1'b0;
    case (port_m)
      PortIdle: begin
        if (req_valid && req_ready) begin
          channel = int'(req.channel);
          port_slice_m = channel / ChansPerSlice;
          port_read_m.channel = ChanBits'(channel % ChansPerSlice);
          port_read_m.word = req.word;
          port_m = PortToSlice;
          req_done = 1'b1;
        end
      end
      PortToSlice: begin
        if (read_ready[port_slice_m]) begin
          port_taken_edge = edge_count;
          port_m = PortInSlice;
        end
      end
      PortInSlice: begin
        if (read_data_valid[port_slice_m]) begin
          if (edge_count != port_taken_edge + ReadLatency) begin
            fail($sformatf(
                 "word after %0d cycles, expected %0d", edge_count - port_taken_edge, ReadLatency));
          end
          port_data_m = read_data[port_slice_m];
          port_m = PortToEngine;
        end else if (edge_count > port_taken_edge + ReadLatency) begin
          fail("word for the engine did not come");
          port_m = PortIdle;
        end
      end
      default: begin
        if (rsp_ready) begin
          port_m = PortIdle;
        end else begin
          responses_held++;
        end
      end
    endcase
  endtask

  // Stimulus on the falling edge
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlices; s++) begin
        read_start[s] = 1'b0;
        read_channel[s] = '0;
        read_enable[s] = '0;
        first_word[s] = '{default: '0};
        zero_word[s] = '{default: '0};
        write_valid[s] = 1'b0;
        write[s] = '0;
      end
      req_valid = 1'b0;
      req = '0;
      rsp_ready = 1'b0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        drive_burst(s);
        drive_write(s);
      end
      drive_engine();
    end
  end

  task automatic drive_burst(int unsigned s);
    read_start[s] = 1'b0;
    if (!ThroughSlice && !burst_active_m[s] && !init_writes && chance(burst_percent)) begin
      read_start[s]   = 1'b1;
      read_channel[s] = ChanIndexBits'($urandom_range(ChansPerSlice - 1));
      read_enable[s]  = 2'($urandom_range(1, 3));
      for (int component = 0; component < 2; component++) begin
        first_word[s][component] = word_t'($urandom());
        zero_word[s][component]  = word_t'($urandom());
      end
    end else begin
      // Inputs other than the start are free between starts
      read_channel[s]  = ChanIndexBits'($urandom_range(ChansPerSlice - 1));
      first_word[s][0] = word_t'($urandom());
      zero_word[s][1]  = word_t'($urandom());
    end
  endtask

  task automatic drive_write(int unsigned s);
    int unsigned index;

    if (write_valid[s] && write_done[s]) begin
      write_valid[s] = 1'b0;
    end
    if (write_valid[s]) return;

    if (init_writes) begin
      if (init_position[s] < ChansPerSlice * Words) begin
        index = init_position[s];
        write[s].channel = ChanBits'(s * ChansPerSlice + index / Words);
        write[s].word = 8'(index % Words);
        write[s].data = $urandom();
        write[s].strobe = 4'hF;
        write_valid[s] = 1'b1;
        init_position[s]++;
      end
    end else if (chance(write_percent)) begin
      write[s].channel = ChanBits'(s * ChansPerSlice + $urandom_range(ChansPerSlice - 1));
      write[s].word = 8'($urandom_range(Words - 1));
      write[s].data = $urandom();
      write[s].strobe = chance(partial_percent) ? 4'($urandom_range(1, 14)) : 4'hF;
      write_valid[s] = 1'b1;
    end
  endtask

  task automatic drive_engine();
    int unsigned channel;

    if (req_valid && req_done) begin
      req_valid = 1'b0;
    end
    if (!req_valid && !init_writes) begin
      if (sweep) begin
        if (sweep_position < NumChans * Words) begin
          channel = sweep_position / Words;
          req.channel = ChanBits'(channel);
          req.word = 8'(sweep_position % Words);
          req_valid = 1'b1;
          sweep_position++;
        end else begin
          sweep_done = 1'b1;
        end
      end else if (chance(request_percent)) begin
        req.channel = ChanBits'($urandom_range(NumChans - 1));
        req.word = 8'($urandom_range(Words - 1));
        req_valid = 1'b1;
      end
    end
    rsp_ready = chance(rsp_ready_percent);
  endtask

  // Test sequence
  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic set_knobs(int unsigned bursts, int unsigned writes, int unsigned partial,
                           int unsigned requests, int unsigned rsp_ready);
    burst_percent = bursts;
    write_percent = writes;
    partial_percent = partial;
    request_percent = requests;
    rsp_ready_percent = rsp_ready;
  endtask

  task automatic fill_reference();
    bit filling;

    init_writes = 1'b1;
    do begin
      @(posedge clk_i);
      filling = 1'b0;
      for (int s = 0; s < NumSlices; s++) begin
        if (init_position[s] < ChansPerSlice * Words || write_valid[s]) filling = 1'b1;
      end
    end while (filling);
    init_writes = 1'b0;
  endtask

  task automatic drain();
    bit busy;

    set_knobs(0, 0, 0, 0, 100);
    sweep = 1'b0;
    do begin
      @(posedge clk_i);
      busy = (port_m != PortIdle) || req_valid;
      for (int s = 0; s < NumSlices; s++) begin
        if (write_valid[s] || burst_active_m[s] || slice_expect_q[s].size() != 0) busy = 1'b1;
      end
    end while (busy);
    run_cycles(4);
  endtask

  task automatic expect_at_least(string name, int unsigned count, int unsigned minimum);
    if (count < minimum) begin
      fail($sformatf("%s happened %0d times, the test needs %0d", name, count, minimum));
    end
  endtask

  task automatic check_coverage(bit contended, bit merge_gaps, bit bursts_with_gaps,
                                bit held_responses);
    for (int s = 0; s < NumSlices; s++) begin
      expect_at_least($sformatf("a read of slice %0d", s), reads_by_slice[s], 1);
    end
    for (int c = 0; c < NumChans; c++) begin
      expect_at_least($sformatf("a read of channel %0d", c), reads_by_channel[c], 1);
    end
    if (!ThroughSlice) expect_at_least("a window burst", burst_count, 1);
    expect_at_least("a full host write", full_writes, 1);
    if (contended) begin
      expect_at_least("a partial host write", partial_writes, 1);
      if (!ThroughSlice) expect_at_least("a read held by a burst", reads_after_burst, 1);
      expect_at_least("a read held by a host write", reads_after_write, 1);
    end
    if (merge_gaps) expect_at_least("a read between merge read and write", reads_in_merge_gap, 1);
    if (bursts_with_gaps && !ThroughSlice) begin
      expect_at_least("a read inside a burst", reads_inside_burst, 1);
      expect_at_least("a read in the cycle after a burst", reads_next_to_burst, 1);
    end
    if (held_responses) expect_at_least("a response held", responses_held, 1);

    $display(
        "%s: reads %0d (held by bursts %0d, by writes %0d, in merge gaps %0d, inside bursts %0d)",
        Label, reads_total(), reads_after_burst, reads_after_write, reads_in_merge_gap,
        reads_inside_burst);
    $display("%s: bursts %0d of %0d words, writes %0d full and %0d partial, responses held %0d",
             Label, burst_count, burst_words, full_writes, partial_writes, responses_held);
  endtask

  function automatic int unsigned reads_total();
    int unsigned total;
    total = 0;
    for (int s = 0; s < NumSlices; s++) total += reads_by_slice[s];
    return total;
  endfunction

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    edge_count = 0;
    init_writes = 1'b0;
    sweep = 1'b0;
    sweep_position = 0;
    sweep_done = 1'b0;
    set_knobs(0, 0, 0, 0, 100);
    for (int s = 0; s < NumSlices; s++) init_position[s] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";

    wait (rst_ni === 1'b1);
    run_cycles(2);
    fill_reference();

    case (test_name)
      // Every kind of traffic at changing rates
      "mixed": begin
        repeat (10) begin
          set_knobs($urandom_range(5, 60), $urandom_range(5, 60), $urandom_range(20, 80),
                    $urandom_range(30, 100), $urandom_range(30, 100));
          run_cycles($urandom_range(2000, 5000));
        end
        drain();
        check_coverage(1'b1, 1'b1, 1'b1, 1'b1);
      end

      // A new burst as soon as the last one ends, as the engine would meet it
      "burst_heavy": begin
        repeat (4) begin
          set_knobs(100, $urandom_range(5, 20), 50, 100, 100);
          run_cycles(4000);
          set_knobs(100, $urandom_range(5, 20), 50, 100, $urandom_range(20, 80));
          run_cycles(4000);
        end
        drain();
        check_coverage(1'b1, 1'b0, 1'b1, 1'b1);
      end

      // Host writes back to back, mostly partial, reads in the cycles left
      "write_heavy": begin
        repeat (4) begin
          set_knobs($urandom_range(5, 30), 100, $urandom_range(60, 100), 100, $urandom_range(50, 100
                    ));
          run_cycles(5000);
        end
        drain();
        check_coverage(1'b1, 1'b1, 1'b0, 1'b1);
      end

      // Every word of every channel once, in order, among bursts and writes
      "sweep": begin
        set_knobs(40, 30, 50, 0, 100);
        sweep = 1'b1;
        wait (sweep_done);
        drain();
        check_coverage(1'b1, 1'b0, 1'b0, 1'b0);
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    done_o = 1'b1;
  end

endmodule

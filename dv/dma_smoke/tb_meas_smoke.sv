// Smoke testbench of the measurement latch: rounds with and without epochs,
// late drains, loop status moving past the epoch, a busy buffer
module tb_meas_smoke;
  import bz_pkg::*;

  localparam bz_cfg_t Cfg = BZ_CFG_DEFAULT;
  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned Slots = Cfg.chans_per_slice;
  localparam int unsigned Chans = Slices * Slots;
  localparam int unsigned Beats = 2 + 2 * Chans;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    desc_valid = 1'b0;
  bz_blk_desc_t            desc = '0;
  logic                    job_valid = 1'b0;
  bz_slot_job_t            jobs              [Slices];
  logic                    latch_valid       [Slices];
  bz_latch_t               latches           [Slices];
  logic                    round_end = 1'b0;
  logic                    drain = 1'b0;
  bz_loop_status_t         loop_status       [ Chans];
  bz_time_base_t           time_base = '0;
  logic                    time_lost = 1'b0;
  logic                    meas_valid;
  logic            [127:0] meas_beat;
  logic                    meas_first;
  logic                    meas_last;
  logic                    meas_ready;
  bz_apb_req_t             apb_req = '0;
  bz_apb_rsp_t             apb_rsp;

  int unsigned             errors = 0;

  always #1 clk = !clk;

  bz_meas #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .desc_valid_i (desc_valid),
      .desc_i       (desc),
      .job_valid_i  (job_valid),
      .job_i        (jobs),
      .latch_valid_i(latch_valid),
      .latch_i      (latches),
      .round_end_i  (round_end),
      .drain_i      (drain),
      .loop_status_i(loop_status),
      .time_base_i  (time_base),
      .time_lost_i  (time_lost),
      .meas_valid_o (meas_valid),
      .meas_beat_o  (meas_beat),
      .meas_first_o (meas_first),
      .meas_last_o  (meas_last),
      .meas_ready_i (meas_ready),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp)
  );

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %0t %s", $time, what);
  endfunction

  // Channel state that the bench hands out and remembers
  bz_nco_t                            nco              [Chans];
  logic                               active           [Chans];
  logic                       [  3:0] generation       [Chans];
  bz_meas_pkg::bz_meas_loop_t         expected_loop    [Chans];

  // Records seen at the sink
  logic                       [127:0] records          [    8] [Beats];
  int unsigned                        record_total = 0;
  int unsigned                        beat_count = 0;
  bit                                 sink_hold = 1'b0;

`ifndef THROUGH_DMA
  always @(posedge clk) begin
    meas_ready <= !sink_hold && ($urandom_range(3) != 0);
    if (meas_valid && meas_ready) begin
      if (meas_first != (beat_count == 0)) fail("meas_first");
      if (meas_last != (beat_count == Beats - 1)) fail("meas_last");
      if (record_total < 8) records[record_total][beat_count] = meas_beat;
      if (beat_count == Beats - 1) begin
        record_total++;
        beat_count = 0;
      end else begin
        beat_count++;
      end
    end
  end
`else
  // Records go through the DMA into ring 1 of a memory that stalls at random
  localparam logic [63:0] RingBase = 64'h0000_0003_0000_0E00;
  localparam int unsigned RecordBytes = Beats * 16;

  bz_axi_req_t         axi_req;
  bz_axi_rsp_t         axi_rsp;
  bz_apb_req_t         dma_apb_req = '0;
  bz_apb_rsp_t         dma_apb_rsp;
  logic                meas_written;
  logic                record_dropped;
  logic                axi_error;
  logic        [127:0] memory            [logic [63:0]];
  logic        [ 63:0] burst_addr        [$];
  logic        [  7:0] burst_len         [$];
  logic        [127:0] w_data            [$];
  int unsigned         answers = 0;
  int unsigned         beat_in_burst = 0;

  bz_dma #(
      .Cfg(Cfg)
  ) dma (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dump_valid_i    (1'b0),
      .dump_i          ('0),
      .time_base_i     (time_base),
      .meas_valid_i    (meas_valid),
      .meas_beat_i     (meas_beat),
      .meas_first_i    (meas_first),
      .meas_last_i     (meas_last),
      .meas_ready_o    (meas_ready),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .apb_req_i       (dma_apb_req),
      .apb_rsp_o       (dma_apb_rsp),
      .meas_written_o  (meas_written),
      .record_dropped_o(record_dropped),
      .axi_error_o     (axi_error)
  );

  initial axi_rsp = '0;

  always @(posedge clk) begin
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      burst_addr.push_back(axi_req.aw.addr);
      burst_len.push_back(axi_req.aw.len);
    end
    if (axi_req.w_valid && axi_rsp.w_ready) w_data.push_back(axi_req.w.data);
    while (burst_addr.size() > 0 && w_data.size() > 0) begin
      memory[burst_addr[0]+64'(beat_in_burst*16)] = w_data.pop_front();
      if (beat_in_burst == int'(burst_len[0])) begin
        void'(burst_addr.pop_front());
        void'(burst_len.pop_front());
        beat_in_burst = 0;
        answers++;
      end else begin
        beat_in_burst++;
      end
    end
    if (axi_rsp.b_valid && axi_req.b_ready) axi_rsp.b_valid <= 1'b0;
    if ((!axi_rsp.b_valid || axi_req.b_ready) && answers > 0 && $urandom_range(3) != 0) begin
      axi_rsp.b_valid <= 1'b1;
      axi_rsp.b.resp  <= 2'b00;
      answers--;
    end
    axi_rsp.aw_ready <= $urandom_range(3) != 0;
    axi_rsp.w_ready  <= !sink_hold && ($urandom_range(3) != 0);
    if (meas_written) begin
      for (int k = 0; k < Beats; k++) begin
        records[record_total][k] = memory[RingBase+64'(record_total*RecordBytes+k*16)];
      end
      record_total++;
    end
    if (record_dropped || axi_error) fail("record dropped or bus error");
  end

  task automatic dma_write(input logic [31:0] addr, input logic [31:0] data);
    @(negedge clk);
    dma_apb_req.psel = 1'b1;
    dma_apb_req.penable = 1'b0;
    dma_apb_req.pwrite = 1'b1;
    dma_apb_req.paddr = addr;
    dma_apb_req.pwdata = data;
    dma_apb_req.pstrb = 4'hF;
    @(negedge clk);
    dma_apb_req.penable = 1'b1;
    @(negedge clk);
    while (!dma_apb_rsp.pready) @(negedge clk);
    if (dma_apb_rsp.pslverr) fail($sformatf("DMA write 0x%0h refused", addr));
    dma_apb_req.psel = 1'b0;
    dma_apb_req.penable = 1'b0;
  endtask

  initial begin
    @(posedge rst_n);
    dma_write(32'h740, RingBase[31:0]);
    dma_write(32'h744, RingBase[63:32]);
    dma_write(32'h748, 8);
    dma_write(32'h74C, 1);
  end
`endif

  // Rounds: twelve jobs 32 cycles apart, a capture for every slot of an
  // epoch block, the round end after the last slot, and the drain during the
  // next round
  task automatic send_desc(bz_index_t block, int offset, bit sync);
    @(negedge clk);
    desc = '0;
    desc.block = block;
    desc.count = 1;
    desc.epoch = 1'b1;
    desc.epoch_offset = 17'(offset);
    desc.sync = sync;
    desc_valid = 1'b1;
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  task automatic capture(int slot, bz_index_t block, int offset);
    repeat (40) @(negedge clk);
    for (int s = 0; s < Slices; s++) begin
      int c = s * Slots + slot;
      latch_valid[s] = 1'b1;
      latches[s] = '{
          channel: 6'(c),
          generation: generation[c],
          active: active[c],
          block: block,
          offset: 6'(offset),
          nco: nco[c]
      };
    end
    @(negedge clk);
    for (int s = 0; s < Slices; s++) latch_valid[s] = 1'b0;
  endtask

  task automatic run_round(bz_index_t block, bit epoch, int offset, bit coast);
    for (int slot = 0; slot < Slots; slot++) begin
      @(negedge clk);
      job_valid = 1'b1;
      for (int s = 0; s < Slices; s++) begin
        int c = s * Slots + slot;
        jobs[s] = '0;
        jobs[s].channel = 6'(c);
        jobs[s].block = block;
        jobs[s].epoch = epoch;
        jobs[s].epoch_offset = 6'(offset);
        jobs[s].mode = !active[c] ? SLOT_IDLE : (coast ? SLOT_COAST : SLOT_TRACK);
      end
      @(negedge clk);
      job_valid = 1'b0;
      if (epoch) begin
        fork
          automatic int captured_slot = slot;
          capture(captured_slot, block, offset);
        join_none
      end
      repeat (30) @(negedge clk);
    end
    repeat (60) @(negedge clk);
    round_end = 1'b1;
    @(negedge clk);
    round_end = 1'b0;
  endtask

  task automatic pulse_drain();
    @(negedge clk);
    drain = 1'b1;
    @(negedge clk);
    drain = 1'b0;
  endtask

  // Loop status of a channel after a dump at end_index
  task automatic dump_status(int c, bz_index_t end_index, bit [2:0] flags, int cn0,
                             bz_index_t epoch);
    @(negedge clk);
    loop_status[c] = '{
        phase_lock: flags[0],
        freq_lock: flags[1],
        code_lock: flags[2],
        cn0: 16'(cn0),
        end_index: end_index
    };
    if (end_index <= epoch) begin
      expected_loop[c] = '{
          phase_lock: flags[0],
          freq_lock: flags[1],
          code_lock: flags[2],
          cn0: 16'(cn0)
      };
    end
  endtask

  // Status already in place when a record opens
  task automatic expect_current(bz_index_t epoch);
    for (int c = 0; c < Chans; c++) begin
      if (loop_status[c].end_index <= epoch) begin
        expected_loop[c] = '{
            phase_lock: loop_status[c].phase_lock,
            freq_lock: loop_status[c].freq_lock,
            code_lock: loop_status[c].code_lock,
            cn0: loop_status[c].cn0
        };
      end
    end
  endtask

  function automatic bz_index_t reported(bz_index_t index);
    return index + ((index >= time_base.switch_index) ? time_base.offset : time_base.prev_offset);
  endfunction

  // Reference record from the record table
  task automatic check_record(int which, bz_index_t epoch, int record_number, bit sync, bit coasted,
                              bit lost_time);
    logic [127:0] expected[Beats];
    for (int k = 0; k < Beats; k++) expected[k] = '0;
    expected[0][63:0] = reported(epoch);
    expected[0][127:64] = epoch;
    expected[1][31:0] = 32'(record_number);
    expected[1][39:32] = 8'(Chans);
    expected[1][40] = sync;
    expected[1][41] = coasted;
    expected[1][42] = lost_time;
    for (int c = 0; c < Chans; c++) begin
      if (active[c]) begin
        expected[2+2*c][31:0] = nco[c].period;
        expected[2+2*c][45:32] = nco[c].chip;
        expected[2+2*c][87:48] = nco[c].fraction;
        expected[2+2*c][119:88] = nco[c].cycles;
        expected[2+2*c][120] = 1'b1;
        expected[2+2*c][121] = expected_loop[c].phase_lock;
        expected[2+2*c][122] = expected_loop[c].freq_lock;
        expected[2+2*c][123] = expected_loop[c].code_lock;
        expected[2+2*c][127:124] = generation[c];
        expected[3+2*c][31:0] = nco[c].phase;
        expected[3+2*c][63:32] = nco[c].rate;
        expected[3+2*c][103:64] = nco[c].code_rate;
        expected[3+2*c][127:112] = expected_loop[c].cn0;
      end
    end
    if (record_total <= which) begin
      fail($sformatf("record %0d never arrived", which));
      return;
    end
    for (int k = 0; k < Beats; k++) begin
      if (records[which][k] != expected[k]) begin
        fail($sformatf(
             "record %0d beat %0d: 0x%032h, expected 0x%032h",
             which,
             k,
             records[which][k],
             expected[k]
             ));
      end
    end
  endtask

  task automatic randomize_channels();
    for (int c = 0; c < Chans; c++) begin
      logic [$bits(bz_nco_t)-1:0] bits;
      for (int k = 0; k < $bits(bz_nco_t); k += 32) bits[k+:32] = $urandom;
      nco[c] = bits;
      active[c] = $urandom_range(4) != 0;
      generation[c] = 4'($urandom);
    end
    // The channels whose loop status moves stay active
    active[3]  = 1'b1;
    active[7]  = 1'b1;
    active[20] = 1'b1;
  endtask

  // APB read of a register at 0x600
  task automatic reg_expect(input logic [31:0] addr, input logic [31:0] expected,
                            input string what);
    @(negedge clk);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = 1'b0;
    apb_req.paddr = addr;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(negedge clk);
    while (!apb_rsp.pready) @(negedge clk);
    if (apb_rsp.pslverr || apb_rsp.prdata != expected)
      fail(
          $sformatf(
          "%s: 0x%0h (pslverr %0d), expected 0x%0h", what, apb_rsp.prdata, apb_rsp.pslverr, expected
          ));
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  bz_index_t epoch;

  initial begin
    for (int s = 0; s < Slices; s++) begin
      latch_valid[s] = 1'b0;
      latches[s] = '0;
      jobs[s] = '0;
    end
    for (int c = 0; c < Chans; c++) begin
      loop_status[c]   = '0;
      expected_loop[c] = '0;
    end
    time_base.offset = 64'h0000_0200_0000_0000;
    time_base.prev_offset = 64'h0000_0000_0000_1000;
    time_base.switch_index = 64'h0000_0001_0000_0000;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    // A stale sync epoch whose round never comes, then the record's own
    send_desc(64'h0000_0000_03FF_FFF0, 5, 1'b1);
    send_desc(64'h0000_0000_0400_0001, 17, 1'b1);
    randomize_channels();

    // Round 0 without an epoch, round 1 with one, its drain inside round 2
    run_round(64'h0000_0000_0400_0000, 1'b0, 0, 1'b0);
    epoch = {64'h0000_0000_0400_0001, 6'd0} + 17;
    fork
      run_round(64'h0000_0000_0400_0001, 1'b1, 17, 1'b0);
      begin
        pulse_drain();
        dump_status(3, epoch - 200, 3'b111, 1234, epoch);
        dump_status(7, epoch - 300, 3'b011, 555, epoch);
        repeat (100) @(negedge clk);
        dump_status(3, epoch, 3'b001, 999, epoch);
        dump_status(7, epoch + 1, 3'b100, 777, epoch);
        dump_status(20, epoch + 40, 3'b110, 321, epoch);
      end
    join
    fork
      run_round(64'h0000_0000_0400_0002, 1'b0, 0, 1'b0);
      begin
        repeat (50) @(negedge clk);
        dump_status(3, epoch + 64, 3'b000, 1, epoch);
        pulse_drain();
      end
    join
    pulse_drain();
    repeat (300) @(negedge clk);
    check_record(0, epoch, 0, 1'b1, 1'b0, 1'b0);

    // A coasted epoch after the switch index, read out slowly, so the next
    // epoch finds the buffer busy and is lost
    randomize_channels();
    sink_hold = 1'b1;
    epoch = {64'h0000_0000_0400_0003, 6'd0} + 63;
    epoch[63:32] = 32'h1;
    expect_current(epoch);
    send_desc(epoch[63:6], 63, 1'b0);
    run_round(epoch[63:6], 1'b1, 63, 1'b1);
    time_lost = 1'b1;
    pulse_drain();
    repeat (20) @(negedge clk);
    time_lost = 1'b0;
    run_round(epoch[63:6] + 1, 1'b1, 3, 1'b0);
    pulse_drain();
    sink_hold = 1'b0;
    repeat (400) @(negedge clk);
    check_record(1, epoch, 1, 1'b0, 1'b1, 1'b1);

    // The next record carries sequence number 3
    randomize_channels();
    epoch = epoch + 64 * 4 + 1;
    expect_current(epoch);
    run_round(epoch[63:6], 1'b1, int'(epoch[5:0]), 1'b0);
    pulse_drain();
    repeat (400) @(negedge clk);
    check_record(2, epoch, 3, 1'b0, 1'b0, 1'b0);
    if (record_total != 3) fail($sformatf("%0d records", record_total));

    reg_expect(32'h600, 3, "MEAS_RECORDS");
    reg_expect(32'h604, 1, "MEAS_LOST");

`ifdef THROUGH_DMA
    if (errors == 0) $display("PASS tb_meas_smoke through the DMA");
    else $display("FAIL tb_meas_smoke through the DMA: %0d errors", errors);
`else
    if (errors == 0) $display("PASS tb_meas_smoke");
    else $display("FAIL tb_meas_smoke: %0d errors", errors);
`endif
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "time-out");
  end

endmodule

// Smoke testbench of the record DMA: ring set-up, dump and measurement
// records through a memory with random stalls, full rings and an error stop
module tb_dma_smoke;
  import bz_pkg::*;

  localparam int unsigned DumpBytes = 96;
  localparam int unsigned MeasBeats = 98;
  localparam int unsigned MeasBytes = MeasBeats * 16;

  localparam logic [31:0] AddrChanEnLo = 32'h700;
  localparam logic [31:0] AddrChanEnHi = 32'h704;

  function automatic logic [31:0] ring_reg(int ring, int word);
    return 32'h720 + 32'(ring * 32) + 32'(word * 4);
  endfunction

  localparam int BaseLo = 0;
  localparam int BaseHi = 1;
  localparam int Size = 2;
  localparam int Ctrl = 3;
  localparam int WrPtr = 4;
  localparam int RdPtr = 5;
  localparam int Status = 6;
  localparam int Drops = 7;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  dump_valid = 1'b0;
  bz_dump_t              dump = '0;
  bz_time_base_t         time_base = '0;
  logic                  meas_valid = 1'b0;
  logic          [127:0] meas_beat = '0;
  logic                  meas_first = 1'b0;
  logic                  meas_last = 1'b0;
  logic                  meas_ready;
  bz_axi_req_t           axi_req;
  bz_axi_rsp_t           axi_rsp;
  bz_apb_req_t           apb_req = '0;
  bz_apb_rsp_t           apb_rsp;
  logic                  meas_written;
  logic                  record_dropped;
  logic                  axi_error;

  int unsigned           errors = 0;
  int unsigned           written_pulses = 0;
  int unsigned           dropped_pulses = 0;
  int unsigned           error_pulses = 0;

  always #1 clk = !clk;

  bz_dma dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dump_valid_i    (dump_valid),
      .dump_i          (dump),
      .time_base_i     (time_base),
      .meas_valid_i    (meas_valid),
      .meas_beat_i     (meas_beat),
      .meas_first_i    (meas_first),
      .meas_last_i     (meas_last),
      .meas_ready_o    (meas_ready),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .meas_written_o  (meas_written),
      .record_dropped_o(record_dropped),
      .axi_error_o     (axi_error)
  );

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %0t %s", $time, what);
  endfunction

  always @(posedge clk) begin
    if (meas_written) written_pulses++;
    if (record_dropped) dropped_pulses++;
    if (axi_error) error_pulses++;
  end

  // Memory with random stalls. Bursts into [error_lo, error_hi) answer SLVERR.
  logic [127:0] memory[logic [63:0]];
  logic [63:0] burst_addr[$];
  logic [7:0] burst_len[$];
  logic [1:0] answers[$];
  logic [127:0] w_data[$];
  logic w_last[$];
  logic [63:0] error_lo = '1;
  logic [63:0] error_hi = '1;
  int unsigned beat_in_burst = 0;
  int unsigned stall_percent = 30;
  logic [63:0] w_addr;
  logic [1:0] w_resp;

  initial axi_rsp = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_rsp <= '0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        if (axi_req.aw.size != 3'd4 || axi_req.aw.burst != 2'b01 || axi_req.aw.id != '0)
          fail("burst type");
        if ((axi_req.aw.addr & 64'hFFF) + (64'(axi_req.aw.len) + 1) * 16 > 64'h1000)
          fail($sformatf("burst at 0x%0h len %0d crosses 4 KB", axi_req.aw.addr, axi_req.aw.len));
        burst_addr.push_back(axi_req.aw.addr);
        burst_len.push_back(axi_req.aw.len);
      end
      // Write data may come ahead of its address
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (axi_req.w.strb != '1) fail("strobes");
        w_data.push_back(axi_req.w.data);
        w_last.push_back(axi_req.w.last);
      end
      while (burst_addr.size() > 0 && w_data.size() > 0) begin
        w_addr = burst_addr[0] + 64'(beat_in_burst * 16);
        memory[w_addr] = w_data.pop_front();
        if (w_last.pop_front() != (beat_in_burst == int'(burst_len[0]))) fail("w.last");
        if (beat_in_burst == int'(burst_len[0])) begin
          w_resp = (burst_addr[0] >= error_lo && burst_addr[0] < error_hi) ? 2'b10 : 2'b00;
          answers.push_back(w_resp);
          void'(burst_addr.pop_front());
          void'(burst_len.pop_front());
          beat_in_burst = 0;
        end else begin
          beat_in_burst++;
        end
      end
      if (axi_rsp.b_valid && axi_req.b_ready) axi_rsp.b_valid <= 1'b0;
      if ((!axi_rsp.b_valid || axi_req.b_ready) && answers.size() > 0 && $urandom_range(
              99
          ) >= stall_percent) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id <= '0;
        axi_rsp.b.resp <= answers.pop_front();
      end
      axi_rsp.aw_ready <= $urandom_range(99) >= stall_percent;
      axi_rsp.w_ready  <= $urandom_range(99) >= stall_percent;
    end
  end

  // APB
  task automatic apb(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic slverr);
    int unsigned waited = 0;
    @(posedge clk);
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= write;
    apb_req.paddr <= addr;
    apb_req.pwdata <= wdata;
    apb_req.pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    @(posedge clk);
    while (!apb_rsp.pready) begin
      waited++;
      if (waited > 40) $fatal(1, "APB hung");
      @(posedge clk);
    end
    if (waited != 1) fail($sformatf("0x%0h: %0d wait states", addr, waited));
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic reg_write(input logic [31:0] addr, input logic [31:0] data, input logic err = 0);
    logic [31:0] rdata;
    logic slverr;
    apb(1'b1, addr, data, rdata, slverr);
    if (slverr != err) fail($sformatf("write 0x%0h=0x%0h: pslverr %0d", addr, data, slverr));
  endtask

  task automatic reg_read(input logic [31:0] addr, output logic [31:0] data);
    logic slverr;
    apb(1'b0, addr, '0, data, slverr);
    if (slverr) fail($sformatf("read 0x%0h: pslverr", addr));
  endtask

  task automatic reg_expect(input logic [31:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data != expected) fail($sformatf("%s: read 0x%0h, expected 0x%0h", what, data, expected));
  endtask

  task automatic ring_setup(input int ring, input logic [63:0] base, input int slots);
    reg_write(ring_reg(ring, Ctrl), 0);
    reg_write(ring_reg(ring, BaseLo), base[31:0]);
    reg_write(ring_reg(ring, BaseHi), base[63:32]);
    reg_write(ring_reg(ring, Size), 32'(slots));
    reg_write(ring_reg(ring, Ctrl), 1);
  endtask

  // Reference records, straight from the record tables
  function automatic bz_index_t reported(bz_index_t index, bz_time_base_t tb);
    return index + ((index >= tb.switch_index) ? tb.offset : tb.prev_offset);
  endfunction

  function automatic logic [127:0] dump_beat(bz_dump_t d, bz_time_base_t tb, int beat);
    logic [127:0] b = '0;
    case (beat)
      0: begin
        b[5:0] = d.channel;
        b[11:8] = d.generation;
        b[12] = d.data_end;
        b[13] = d.pilot_end;
        b[20:16] = d.data_length;
        b[28:24] = d.pilot_length;
        b[29] = d.data_wiped;
        b[30] = d.pilot_wiped;
        b[31] = d.end_coasted;
        b[39:32] = d.coasted;
        b[47:40] = d.settings_generation;
        b[127:64] = reported(d.end_index, tb);
      end
      1: begin
        b[31:0]   = d.period;
        b[95:64]  = d.sums[8].i;
        b[127:96] = d.sums[8].q;
      end
      default: begin
        b[31:0]   = d.sums[2*(beat-2)].i;
        b[63:32]  = d.sums[2*(beat-2)].q;
        b[95:64]  = d.sums[2*(beat-2)+1].i;
        b[127:96] = d.sums[2*(beat-2)+1].q;
      end
    endcase
    return b;
  endfunction

  function automatic bz_dump_t random_dump(int channel);
    bz_dump_t d;
    logic [$bits(bz_dump_t)-1:0] bits;
    for (int k = 0; k < $bits(bz_dump_t); k += 32) begin
      bits[k+:32] = $urandom;
    end
    d = bits;
    d.channel = 6'(channel);
    return d;
  endfunction

  task automatic send_dump(input bz_dump_t d);
    @(posedge clk);
    dump_valid <= 1'b1;
    dump <= d;
    @(posedge clk);
    dump_valid <= 1'b0;
    repeat (6 + $urandom_range(4)) @(posedge clk);
  endtask

  function automatic logic [127:0] meas_pattern(int record, int beat);
    return {32'(record), 32'(beat), 32'hA5A5_0000 ^ 32'(record * 131 + beat), 32'($urandom)};
  endfunction

  logic [127:0] meas_sent[8][MeasBeats];

  // Driven on the falling edge and taken on the rising edge where ready is high
  task automatic send_meas(input int record);
    logic taken;
    for (int beat = 0; beat < MeasBeats; beat++) begin
      logic [127:0] value = meas_pattern(record, beat);
      meas_sent[record][beat] = value;
      @(negedge clk);
      while ($urandom_range(
          9
      ) == 0) begin
        meas_valid <= 1'b0;
        @(negedge clk);
      end
      meas_valid <= 1'b1;
      meas_beat  <= value;
      meas_first <= beat == 0;
      meas_last  <= beat == MeasBeats - 1;
      // Ready depends on the DMA's own state only
      taken = meas_ready;
      @(posedge clk);
      while (!taken) begin
        @(negedge clk);
        taken = meas_ready;
        @(posedge clk);
      end
    end
    @(negedge clk);
    meas_valid <= 1'b0;
    meas_first <= 1'b0;
    meas_last  <= 1'b0;
  endtask

  task automatic check_dump(logic [63:0] base, int slot, bz_dump_t d, bz_time_base_t tb);
    for (int beat = 0; beat < 6; beat++) begin
      logic [63:0] addr = base + 64'(slot * DumpBytes + beat * 16);
      if (!memory.exists(addr)) begin
        fail($sformatf("dump slot %0d beat %0d at 0x%0h never written", slot, beat, addr));
      end else if (memory[addr] != dump_beat(d, tb, beat)) begin
        fail($sformatf(
             "dump slot %0d beat %0d: 0x%032h, expected 0x%032h",
             slot,
             beat,
             memory[addr],
             dump_beat(
                 d, tb, beat
             )
             ));
      end
    end
  endtask

  task automatic check_meas(logic [63:0] base, int slot, int record);
    for (int beat = 0; beat < MeasBeats; beat++) begin
      logic [63:0] addr = base + 64'(slot * MeasBytes + beat * 16);
      if (!memory.exists(addr) || memory[addr] != meas_sent[record][beat]) begin
        fail($sformatf("measurement slot %0d beat %0d at 0x%0h wrong", slot, beat, addr));
        break;
      end
    end
  endtask

  task automatic settle();
    repeat (400) @(posedge clk);
  endtask

  // Tests
  bz_dump_t dumps[16];
  logic [63:0] dump_base = 64'h0000_0001_2345_0FC0;
  logic [63:0] meas_base = 64'h0000_0002_0000_0C00;

  initial begin
    logic [31:0] value;
    time_base.offset = 64'h0000_0100_0000_0000;
    time_base.prev_offset = 64'h0000_0000_1000_0000;
    time_base.switch_index = 64'h0000_0000_0001_0000;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Registers
    reg_expect(ring_reg(0, Size), 2, "size after reset");
    reg_write(ring_reg(0, Size), 1, 1'b1);
    reg_write(ring_reg(0, Size), 4);
    reg_write(ring_reg(0, RdPtr), 4, 1'b1);
    reg_write(ring_reg(0, WrPtr), 0, 1'b1);
    reg_write(32'h708, 0, 1'b1);
    reg_write(32'h760, 0, 1'b1);
    reg_write(32'h7FC, 0, 1'b1);
    reg_write(AddrChanEnLo, 32'hFFFF_FFFF);
    reg_write(AddrChanEnHi, 32'hFFFF_FFFF);
    reg_expect(AddrChanEnHi, 32'h0000_FFFF, "channel enables high word");
    ring_setup(0, dump_base, 4);
    reg_expect(ring_reg(0, BaseLo), dump_base[31:0], "base low");
    reg_write(ring_reg(0, BaseLo), 0, 1'b1);
    reg_write(ring_reg(0, Size), 8, 1'b1);

    // Dump ring: three fit, the fourth is dropped
    for (int k = 0; k < 4; k++) begin
      dumps[k] = random_dump(k * 13 % 48);
      if (k == 1) dumps[k].end_index = time_base.switch_index - 1;
      if (k == 2) dumps[k].end_index = time_base.switch_index;
      send_dump(dumps[k]);
    end
    settle();
    reg_expect(ring_reg(0, WrPtr), 3, "dump WR_PTR");
    reg_expect(ring_reg(0, Drops), 1, "dump DROPS");
    reg_expect(ring_reg(0, Status), 2, "dump ring full");
    for (int k = 0; k < 3; k++) check_dump(dump_base, k, dumps[k], time_base);

    // Free two slots, the ring wraps
    reg_write(ring_reg(0, RdPtr), 2);
    for (int k = 4; k < 6; k++) begin
      dumps[k] = random_dump(47 - k);
      send_dump(dumps[k]);
    end
    settle();
    reg_expect(ring_reg(0, WrPtr), 1, "dump WR_PTR after the wrap");
    check_dump(dump_base, 3, dumps[4], time_base);
    check_dump(dump_base, 0, dumps[5], time_base);

    // A channel left out makes no record and no drop
    reg_write(AddrChanEnLo, 32'hFFFF_FFFE);
    send_dump(random_dump(0));
    settle();
    reg_expect(ring_reg(0, WrPtr), 1, "WR_PTR after a disabled channel");
    reg_expect(ring_reg(0, Drops), 1, "DROPS after a disabled channel");

    $display("%0t dump ring done", $time);

    // Measurement ring across 4 KB pages, with dumps in between
    reg_write(ring_reg(0, RdPtr), 1);
    ring_setup(1, meas_base, 3);
    fork
      begin
        send_meas(0);
        send_meas(1);
        send_meas(2);
      end
      begin
        for (int k = 6; k < 9; k++) begin
          dumps[k] = random_dump(k);
          repeat ($urandom_range(60)) @(posedge clk);
          send_dump(dumps[k]);
        end
      end
    join
    settle();
    reg_expect(ring_reg(1, WrPtr), 2, "measurement WR_PTR");
    reg_expect(ring_reg(1, Drops), 1, "measurement DROPS");
    check_meas(meas_base, 0, 0);
    check_meas(meas_base, 1, 1);
    reg_expect(ring_reg(0, WrPtr), 0, "dump WR_PTR with measurements");
    check_dump(dump_base, 1, dumps[6], time_base);
    check_dump(dump_base, 2, dumps[7], time_base);
    check_dump(dump_base, 3, dumps[8], time_base);
    if (written_pulses != 2) fail($sformatf("%0d MEAS_WRITTEN pulses", written_pulses));

    $display("%0t measurement ring done", $time);

    // An error response stops the ring until it is enabled again
    reg_write(ring_reg(1, RdPtr), 2);
    error_lo = meas_base + 2 * MeasBytes + 256;
    error_hi = error_lo + 16;
    send_meas(3);
    settle();
    reg_expect(ring_reg(1, Status), 1, "measurement ERROR");
    reg_expect(ring_reg(1, WrPtr), 2, "WR_PTR after an error");
    if (error_pulses != 1) fail($sformatf("%0d AXI_ERROR pulses", error_pulses));
    send_meas(4);
    settle();
    reg_expect(ring_reg(1, Drops), 2, "DROPS of a stopped ring");
    error_lo = '1;
    error_hi = '1;
    reg_write(ring_reg(1, Ctrl), 0);
    reg_expect(ring_reg(1, Status), 0, "ERROR cleared by disabling");
    reg_write(ring_reg(1, Ctrl), 1);
    reg_expect(ring_reg(1, WrPtr), 0, "WR_PTR after enabling");
    send_meas(5);
    settle();
    reg_expect(ring_reg(1, WrPtr), 1, "WR_PTR after the restart");
    check_meas(meas_base, 0, 5);
    if (written_pulses != 3) fail($sformatf("%0d MEAS_WRITTEN pulses", written_pulses));
    if (dropped_pulses != 3) fail($sformatf("%0d RECORD_DROPPED pulses", dropped_pulses));

    // Disabling the ring under a record cuts it short without a drop, and
    // the responses still due after the next enable change nothing
    stall_percent = 80;
    fork
      send_meas(6);
      begin
        repeat (60) @(posedge clk);
        reg_write(ring_reg(1, Ctrl), 0);
        reg_write(ring_reg(1, Ctrl), 1);
      end
    join
    stall_percent = 30;
    settle();
    reg_expect(ring_reg(1, WrPtr), 0, "WR_PTR after a record cut short");
    reg_expect(ring_reg(1, Drops), 2, "DROPS after a record cut short");
    send_meas(7);
    settle();
    reg_expect(ring_reg(1, WrPtr), 1, "WR_PTR after the record that followed");
    check_meas(meas_base, 0, 7);

    // Dumps at the full rate next to measurement records: every slot written
    // holds the next record sent that was not dropped
    begin
      bz_dump_t stream[48];
      int next_sent = 0;
      int written;
      logic [31:0] drops_before;
      logic [31:0] drops_after;
      reg_read(ring_reg(0, Drops), drops_before);
      ring_setup(0, dump_base + 64'h1_0000, 64);
      ring_setup(1, meas_base, 8);
      fork
        for (int k = 0; k < 48; k++) begin
          stream[k] = random_dump(k % 48);
          @(posedge clk);
          dump_valid <= 1'b1;
          dump <= stream[k];
          @(posedge clk);
          dump_valid <= 1'b0;
          repeat (6) @(posedge clk);
        end
        for (int k = 0; k < 3; k++) send_meas(k);
      join
      settle();
      reg_read(ring_reg(0, WrPtr), written);
      reg_read(ring_reg(0, Drops), drops_after);
      // Channel 0 is still left out of DUMP_CHAN_EN
      if (written + int'(drops_after - drops_before) != 47)
        fail($sformatf(
             "%0d dumps written and %0d dropped of 47", written, drops_after - drops_before));
      for (int slot = 0; slot < written; slot++) begin
        logic [63:0] addr;
        addr = dump_base + 64'h1_0000 + 64'(slot * DumpBytes);
        while (next_sent < 48 && memory[addr] != dump_beat(
            stream[next_sent], time_base, 0
        ))
        next_sent++;
        if (next_sent == 48) begin
          fail($sformatf("dump slot %0d holds no record in order", slot));
          break;
        end
        check_dump(dump_base + 64'h1_0000, slot, stream[next_sent], time_base);
        next_sent++;
      end
      reg_expect(ring_reg(1, WrPtr), 3, "measurement WR_PTR next to dumps");
      for (int k = 0; k < 3; k++) check_meas(meas_base, k, k);
      $display("%0t full-rate dumps: %0d written, %0d dropped", $time, written,
               drops_after - drops_before);
    end

    if (errors == 0) $display("PASS tb_dma_smoke");
    else $display("FAIL tb_dma_smoke: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "time-out");
  end

endmodule

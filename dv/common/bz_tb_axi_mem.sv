// AXI4 write subordinate with a sparse byte memory and manager protocol checks

module bz_tb_axi_mem #(
    parameter type axi_req_t = bz_pkg::bz_axi_req_t,
    parameter type axi_rsp_t = bz_pkg::bz_axi_rsp_t,
    parameter int unsigned MaxOutstanding = 4,
    parameter int unsigned MaxBeats = 16,
    parameter int unsigned BeatBytes = 16
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam int unsigned SizeCode = $clog2(BeatBytes);
  localparam longint unsigned PageBytes = 4096;

  typedef bz_tb_axi_pkg::bz_tb_burst_t burst_t;

  typedef struct {
    logic [8*BeatBytes-1:0] data;
    logic [BeatBytes-1:0]   strb;
    logic                   last;
    longint unsigned        cycle;
  } beat_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
  } response_t;

  // Settings, changed by the testbench between runs
  int unsigned          aw_ready_percent = 100;
  int unsigned          w_ready_percent = 100;
  int unsigned          b_delay_min = 0;
  int unsigned          b_delay_max = 0;
  int unsigned          b_hold_percent = 0;
  int unsigned          rng = 32'h1234_5678;

  // Error injection by burst number or by the next burst that starts in a range
  logic        [   1:0] error_by_number                     [int unsigned];
  longint unsigned      error_range_low                     [           $];
  longint unsigned      error_range_high                    [           $];
  logic        [   1:0] error_range_resp                    [           $];

  // Memory and the record of finished bursts for the testbench
  logic        [   7:0] mem                                 [longint unsigned];
  burst_t               done_log                            [           $];

  // Results
  int unsigned          errors;
  int unsigned          aw_count;
  int unsigned          w_count;
  int unsigned          b_count;
  int unsigned          error_responses;
  int unsigned          outstanding;
  int unsigned          outstanding_max;
  int unsigned          w_ahead_max;
  longint unsigned      latency_max;
  longint unsigned      latency_sum;
  longint unsigned      cycle;

  // Bursts in progress
  burst_t               addressed                           [           $];
  beat_t                data_beats                          [           $];
  burst_t               answering                           [           $];
  response_t            responses                           [           $];

  axi_req_t             last_req;
  axi_rsp_t             last_rsp;
  bit                   last_in_reset = 1'b1;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %m cycle %0d: %s", cycle, what);
  endfunction

  // xorshift32, so the pattern depends only on the seed given here
  function automatic int unsigned random_next();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + random_next() % (high - low + 1);
  endfunction

  function automatic bit random_percent(int unsigned percent);
    return (random_next() % 100) < percent;
  endfunction

  // Profiles
  function automatic void set_seed(int unsigned seed);
    rng = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (rng == 0) rng = 1;
  endfunction

  function automatic void set_always_ready();
    aw_ready_percent = 100;
    w_ready_percent  = 100;
    b_delay_min      = 0;
    b_delay_max      = 0;
    b_hold_percent   = 0;
  endfunction

  function automatic void set_random();
    aw_ready_percent = 60;
    w_ready_percent  = 70;
    b_delay_min      = 0;
    b_delay_max      = 12;
    b_hold_percent   = 20;
  endfunction

  function automatic void set_heavy_backpressure();
    aw_ready_percent = 10;
    w_ready_percent  = 15;
    b_delay_min      = 10;
    b_delay_max      = 120;
    b_hold_percent   = 60;
  endfunction

  function automatic void inject_error(int unsigned number, logic [1:0] resp);
    error_by_number[number] = resp;
  endfunction

  function automatic void inject_error_in(longint unsigned low, longint unsigned high,
                                          logic [1:0] resp);
    error_range_low.push_back(low);
    error_range_high.push_back(high);
    error_range_resp.push_back(resp);
  endfunction

  function automatic int unsigned pending_errors();
    return error_range_low.size() + error_by_number.num();
  endfunction

  // Memory access for the testbench
  function automatic logic [8*BeatBytes-1:0] read_beat(longint unsigned addr);
    logic [8*BeatBytes-1:0] data;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      longint unsigned byte_addr = addr + b;
      data[8*b+:8] = mem.exists(byte_addr) ? mem[byte_addr] : 8'hxx;
    end
    return data;
  endfunction

  function automatic bit beat_written(longint unsigned addr);
    for (int unsigned b = 0; b < BeatBytes; b++) if (!mem.exists(addr + b)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  function automatic bit idle();
    return addressed.size() == 0 && data_beats.size() == 0 && answering.size() == 0 &&
        !rsp_o.b_valid;
  endfunction

  function automatic void report();
    $display("axi_mem: %0d bursts, %0d responses (%0d errors injected), outstanding max %0d",
             aw_count, b_count, error_responses, outstanding_max);
    $display("axi_mem: address to response latency max %0d, mean %0d cycles, W ahead max %0d",
             latency_max, b_count ? latency_sum / b_count : 0, w_ahead_max);
  endfunction

  // Address checks at the AW handshake
  function automatic void check_address(axi_req_t req);
    longint unsigned addr = 64'(req.aw.addr);
    longint unsigned bytes = (longint'(req.aw.len) + 1) * BeatBytes;
    if (req.aw.id != 0) fail($sformatf("aw.id %0d, expected 0", req.aw.id));
    if (req.aw.len > MaxBeats - 1)
      fail($sformatf("aw.len %0d above %0d at 0x%0h", req.aw.len, MaxBeats - 1, addr));
    if (req.aw.size != SizeCode)
      fail($sformatf("aw.size %0d, expected %0d", req.aw.size, SizeCode));
    if (req.aw.burst != BurstIncr) fail($sformatf("aw.burst %0d, expected INCR", req.aw.burst));
    if (addr % BeatBytes != 0) fail($sformatf("aw.addr 0x%0h not aligned to a beat", addr));
    if ((addr % PageBytes) + bytes > PageBytes)
      fail($sformatf("burst at 0x%0h of %0d beats crosses a 4 KB boundary", addr, req.aw.len + 1));
  endfunction

  function automatic logic [1:0] pick_response(longint unsigned addr, int unsigned number);
    if (error_by_number.exists(number)) begin
      logic [1:0] resp = error_by_number[number];
      error_by_number.delete(number);
      return resp;
    end
    foreach (error_range_low[k]) begin
      if (addr >= error_range_low[k] && addr < error_range_high[k]) begin
        logic [1:0] resp = error_range_resp[k];
        error_range_low.delete(k);
        error_range_high.delete(k);
        error_range_resp.delete(k);
        return resp;
      end
    end
    return RespOkay;
  endfunction

  // Pair data beats with their addresses, write memory, schedule the response
  function automatic void retire_bursts();
    while (addressed.size() > 0 && data_beats.size() > 0) begin
      burst_t burst = addressed[0];
      int unsigned have = 0;
      bit closed = 1'b0;
      foreach (data_beats[k]) begin
        have++;
        if (data_beats[k].last || have == burst.beats) begin
          closed = 1'b1;
          break;
        end
      end
      if (!closed) return;

      for (int unsigned k = 0; k < have; k++) begin
        beat_t beat = data_beats.pop_front();
        if (k == 0) burst.w_first_cycle = beat.cycle;
        if (k == have - 1) burst.w_last_cycle = beat.cycle;
        if (beat.strb != '1)
          fail($sformatf("burst at 0x%0h beat %0d: strobes 0x%0h, expected all set", burst.addr,
                         k, beat.strb));
        if (beat.last && k != burst.beats - 1)
          fail($sformatf("burst at 0x%0h: w.last on beat %0d of %0d", burst.addr, k,
                         burst.beats));
        if (!beat.last && k == burst.beats - 1)
          fail($sformatf("burst at 0x%0h: no w.last on its final beat %0d", burst.addr, k));
        if (burst.resp == RespOkay) begin
          for (int unsigned b = 0; b < BeatBytes; b++)
            if (beat.strb[b]) mem[burst.addr+k*BeatBytes+b] = beat.data[8*b+:8];
        end
      end
      void'(addressed.pop_front());
      answering.push_back(burst);
      responses.push_back('{resp: burst.resp, due: cycle + random_range(b_delay_min, b_delay_max)});
    end
  endfunction

  initial rsp_o = '0;

  always @(posedge clk_i) cycle <= cycle + 1;

  // Valids must be low in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (req_i.aw_valid) fail("aw_valid high during reset");
      if (req_i.w_valid) fail("w_valid high during reset");
      if (req_i.ar_valid) fail("ar_valid high during reset");
    end
  end

  longint unsigned aw_valid_since;
  longint unsigned burst_number;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_o <= '0;
      addressed.delete();
      data_beats.delete();
      answering.delete();
      responses.delete();
      outstanding = 0;
      last_in_reset = 1'b1;
    end else begin
      automatic axi_rsp_t next = rsp_o;

      // read channel is tied off
      if (req_i.ar_valid) fail($sformatf("ar_valid high, ar.addr=0x%0h", req_i.ar.addr));
      if (req_i.r_ready) fail("r_ready high");

      // payload held while valid and not ready
      if (!last_in_reset) begin
        if (last_req.aw_valid && !last_rsp.aw_ready) begin
          if (!req_i.aw_valid) fail("aw_valid dropped before aw_ready");
          else if (req_i.aw != last_req.aw) fail("aw changed while waiting for aw_ready");
        end
        if (last_req.w_valid && !last_rsp.w_ready) begin
          if (!req_i.w_valid) fail("w_valid dropped before w_ready");
          else if (req_i.w != last_req.w) fail("w changed while waiting for w_ready");
        end
      end
      if (req_i.aw_valid && (last_in_reset || !last_req.aw_valid || last_rsp.aw_ready))
        aw_valid_since = cycle;

      // address handshake
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_t burst;
        check_address(req_i);
        burst.addr = 64'(req_i.aw.addr);
        burst.beats = int'(req_i.aw.len) + 1;
        burst.number = aw_count;
        burst.resp = pick_response(burst.addr, aw_count);
        burst.valid_cycle = aw_valid_since;
        burst.aw_cycle = cycle;
        burst.w_first_cycle = cycle;
        addressed.push_back(burst);
        aw_count++;
        outstanding++;
        if (outstanding > outstanding_max) outstanding_max = outstanding;
        if (outstanding > MaxOutstanding)
          fail($sformatf("%0d bursts outstanding, at most %0d allowed", outstanding,
                         MaxOutstanding));
      end

      // data handshake, which may come before its address
      if (req_i.w_valid && rsp_o.w_ready) begin
        int unsigned beats_waiting;
        automatic int unsigned bursts_waiting = 0;
        data_beats.push_back('{data: req_i.w.data, strb: req_i.w.strb, last: req_i.w.last,
                               cycle: cycle});
        w_count++;

        // data bursts begun with no address yet
        beats_waiting = data_beats.size();
        foreach (addressed[k]) begin
          if (beats_waiting <= addressed[k].beats) begin
            beats_waiting = 0;
            break;
          end
          beats_waiting -= addressed[k].beats;
        end
        for (int unsigned k = data_beats.size() - beats_waiting; k < data_beats.size(); k++)
          if (data_beats[k].last || k == data_beats.size() - 1) bursts_waiting++;
        if (bursts_waiting > w_ahead_max) w_ahead_max = bursts_waiting;
      end
      retire_bursts();

      // write responses, in address order
      if (rsp_o.b_valid && req_i.b_ready) begin
        automatic burst_t burst = answering.pop_front();
        burst.b_cycle = cycle;
        b_count++;
        outstanding--;
        if (burst.resp != RespOkay) error_responses++;
        if (cycle - burst.aw_cycle > latency_max) latency_max = cycle - burst.aw_cycle;
        latency_sum += cycle - burst.aw_cycle;
        done_log.push_back(burst);
        next.b_valid = 1'b0;
      end
      if (!next.b_valid && responses.size() > 0 && responses[0].due <= cycle &&
          !random_percent(b_hold_percent)) begin
        automatic response_t response = responses.pop_front();
        next.b_valid = 1'b1;
        next.b.id    = '0;
        next.b.resp  = response.resp;
      end
      if (!next.b_valid) next.b = '0;

      next.aw_ready = random_percent(aw_ready_percent);
      next.w_ready  = random_percent(w_ready_percent);
      next.ar_ready = 1'b0;
      next.r_valid  = 1'b0;
      next.r        = '0;
      rsp_o <= next;
      last_in_reset = 1'b0;
    end
    last_req <= req_i;
    last_rsp <= rsp_o;
  end
endmodule

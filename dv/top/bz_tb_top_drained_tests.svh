// RING_STATUS.DRAINED of a disabled ring against the bursts the memory saw

localparam int DrainedBit = 2;

// Every read of the measurement ring's RING_STATUS, by the memory's cycle of
// its PREADY
typedef struct {
  longint unsigned ready_cycle;
  logic [31:0]     value;
} status_read_t;

status_read_t status_reads[$];
bit           watch_status = 1'b0;
// Cycles in which the ring's ENABLE took a new value, and the value
longint unsigned enable_cycles[$];
bit              enable_values[$];

always @(posedge core_clk[0]) begin
  if (watch_status && core_rst_n[0] && apb_req[0].psel && apb_req[0].penable &&
      apb_rsp[0].pready && apb_req[0].paddr[19:0] == 20'(ring_reg(RingMeas, RingStatus)) &&
      !apb_req[0].pwrite)
    status_reads.push_back('{ready_cycle: u_mem.cycle, value: apb_rsp[0].prdata});
  if (watch_status && core_rst_n[0] && apb_req[0].psel && apb_req[0].penable &&
      apb_rsp[0].pready && apb_req[0].paddr[19:0] == 20'(ring_reg(RingMeas, RingCtrl)) &&
      apb_req[0].pwrite && !apb_rsp[0].pslverr) begin
    enable_cycles.push_back(u_mem.cycle);
    enable_values.push_back(apb_req[0].pwdata[0]);
  end
end

// DRAINED as the specification gives it for cycle `at`: ENABLE 0 and no
// burst of the ring between the first cycle of its AWVALID and its response
// handshake
function automatic bit drained_at(longint unsigned at, logic [63:0] low, logic [63:0] high);
  bit enabled = 1'b0;
  foreach (enable_cycles[k]) if (enable_cycles[k] <= at) enabled = enable_values[k];
  if (enabled) return 1'b0;
  foreach (u_mem.done_log[k])
    if (u_mem.done_log[k].addr >= low && u_mem.done_log[k].addr < high &&
        u_mem.done_log[k].valid_cycle <= at && u_mem.done_log[k].b_cycle >= at)
      return 1'b0;
  return 1'b1;
endfunction

// Poll RING_STATUS next_change DRAINED reads 1, at most `limit` cycles
task automatic poll_drained(int limit, output int zeros);
  logic [31:0] status;
  longint unsigned started = u_mem.cycle;
  zeros = 0;
  forever begin
    reg_read(0, ring_reg(RingMeas, RingStatus), status);
    if (status[DrainedBit]) break;
    zeros++;
    if (u_mem.cycle - started > longint'(limit)) begin
      fail($sformatf("DRAINED still 0 %0d cycles after the disable", limit));
      break;
    end
  end
endtask

// Wait next_change a burst of the ring is on the bus
task automatic wait_outstanding(logic [63:0] low, logic [63:0] high);
  longint unsigned waited = u_mem.cycle;
  while (!(axi_req[0].aw_valid && axi_req[0].aw.addr >= low && axi_req[0].aw.addr < high) &&
         u_mem.cycle - waited < 200000)
    core_wait(0, 1);
  if (!axi_req[0].aw_valid) fail("no burst of the ring came");
endtask

// A slow memory: the measurement ring is disabled while its bursts wait for
// responses, disabled again after an enable before they finished, and
// disabled with a burst that gets an error response. Every read of
// RING_STATUS is checked against the bursts of the ring.
task automatic test_ring_drained();
  logic [63:0] base = random_base();
  logic [63:0] high;
  logic [31:0] status;
  int          slots = 64;
  int          zeros[3];
  int          first_edge;

  watchdog_limit = 6_000_000;
  reset_all(2'b01);
  use_memory(0, 1);
  high = base + 64'(slots) * MeasRecordBytes;
  watch_status = 1'b1;
  status_reads.delete();
  enable_cycles.delete();
  enable_values.delete();
  expect_reg(0, ring_reg(RingMeas, RingStatus), 32'h1 << DrainedBit, "RING1_STATUS after reset");
  ring_setup(0, RingMeas, base, slots);
  first_edge = sample_edges.size();
  plan_epochs(first_edge, first_edge + 400_000, 300, 400);
  start_samples(90);

  // Disabled with bursts outstanding
  wait_outstanding(base, high);
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h0);
  poll_drained(4096, zeros[0]);

  // Enabled and disabled again before the earlier bursts are done
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h1);
  wait_outstanding(base, high);
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h0);
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h1);
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h0);
  poll_drained(4096, zeros[1]);

  // A burst that gets an error response after the disable sets no ERROR
  reg_write(0, RegIrqStatus, 32'h1 << IrqAxiError);
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h1);
  u_mem.inject_error_in(base, high, 2'b10);
  wait_outstanding(base, high);
  reg_write(0, ring_reg(RingMeas, RingCtrl), 32'h0);
  poll_drained(4096, zeros[2]);
  reg_read(0, ring_reg(RingMeas, RingStatus), status);
  check_eq("RING1_STATUS after the error response of a disabled ring", status,
           32'h1 << DrainedBit);
  reg_read(0, RegIrqStatus, status);
  if (!status[IrqAxiError]) fail("AXI_ERROR not raised by the error after the disable");
  if (u_mem.pending_errors() != 0) fail("bench: the error was not injected");
  stop_samples();
  core_wait(0, 4000);

  // No burst of the ring starts after the cycle of a disable
  foreach (enable_cycles[k]) begin
    longint unsigned next_change = k + 1 < enable_cycles.size() ? enable_cycles[k+1] : u_mem.cycle;
    if (enable_values[k]) continue;
    foreach (u_mem.done_log[n])
      if (u_mem.done_log[n].addr >= base && u_mem.done_log[n].addr < high &&
          u_mem.done_log[n].valid_cycle > enable_cycles[k] && u_mem.done_log[n].valid_cycle <= next_change)
        fail($sformatf("burst at 0x%0h started in cycle %0d, after the disable in cycle %0d",
                       u_mem.done_log[n].addr, u_mem.done_log[n].valid_cycle, enable_cycles[k]));
  end

  // Every read against the bursts the memory answered
  foreach (status_reads[k]) begin
    bit expected = drained_at(status_reads[k].ready_cycle - 1, base, high);
    if (status_reads[k].value[DrainedBit] !== expected)
      fail($sformatf("RING1_STATUS read with PREADY in cycle %0d: DRAINED %0d, expected %0d",
                     status_reads[k].ready_cycle, status_reads[k].value[DrainedBit], expected));
  end
  $display("ring_drained: %0d RING_STATUS reads, %0d/%0d/%0d reads of 0 before each drain, %0d bursts, %0d error responses",
           status_reads.size(), zeros[0], zeros[1], zeros[2], u_mem.done_log.size(),
           u_mem.error_responses);
  foreach (zeros[k]) if (zeros[k] == 0) fail($sformatf("disable %0d found the ring drained at once", k));
  watch_status = 1'b0;
endtask

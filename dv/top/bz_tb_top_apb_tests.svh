// Back-to-back APB transfers across the host's own and the forwarded register areas, included in tb_top

typedef enum int {
  AreaHost,
  AreaShadow,
  AreaLoop,
  AreaAcq,
  AreaMeas,
  AreaDma,
  AreaSync,
  AreaLoopChan
} apb_area_e;

typedef enum int {
  TargetRw,
  TargetRo,
  TargetW1c,
  TargetCmd,
  TargetUnmapped
} target_kind_e;

typedef struct {
  logic [31:0]  addr;
  target_kind_e kind;
  logic [31:0]  mask;
  logic [31:0]  value;
} apb_target_t;

function automatic apb_area_e apb_area(logic [31:0] addr);
  logic [19:0] offset = addr[19:0];
  if (offset >= 20'h00400 && offset < 20'h00500) return AreaLoop;
  if (offset >= 20'h00500 && offset < 20'h00600) return AreaAcq;
  if (offset >= 20'h00600 && offset < 20'h00700) return AreaMeas;
  if (offset >= 20'h00700 && offset < 20'h00800) return AreaDma;
  if (offset >= 20'h00800 && offset < 20'h00900) return AreaSync;
  if (offset >= 20'h09000 && offset < 20'h0A000) return AreaSync;
  if (offset >= 20'h08000 && offset < 20'h09000) return AreaLoopChan;
  if (offset >= 20'h04000 && offset < 20'h06800) return AreaShadow;
  return AreaHost;
endfunction

// Wait states by address, from the interface specification
function automatic void expected_waits(logic [31:0] addr, output int low, output int high);
  case (apb_area(addr))
    AreaHost: begin low = 1; high = 1; end
    AreaShadow: begin low = 1; high = 40; end
    AreaLoopChan: begin low = 2; high = 41; end
    default: begin low = 2; high = 2; end
  endcase
endfunction

localparam logic [31:0] AcqCommand = 'h500;
localparam logic [31:0] AcqStatus = 'h504;
localparam logic [31:0] AcqSearchCtrl = 'h524;
localparam logic [31:0] SyncChanBase = 'h09000;
localparam logic [31:0] SyncChanStride = 'h20;
localparam int BackToBackTransfers = 600;

function automatic int find_target(apb_target_t targets[$], logic [31:0] addr);
  foreach (targets[k]) if (targets[k].addr == addr) return k;
  return -1;
endfunction

task automatic test_apb_back_to_back();
  apb_target_t targets[$];
  int          loop_channels[$] = '{0, $urandom_range(1, NumChannels - 2), NumChannels - 1};
  int          sync_channels[$] = '{0, $urandom_range(1, NumChannels - 2), NumChannels - 1};
  int          shadow_channels[$] = '{$urandom_range(NumChannels - 1), NumChannels - 1};
  logic [31:0] unmapped[$];
  logic [31:0] loop_status_seen;
  bit          loop_status_known = 1'b0;
  int          acq_result = 0;
  int          starts = 0;
  int          done_clears = 0;
  longint      done_settle = -1;
  int          previous = -1;
  longint      back_to_back_before;
  int          index;

  watchdog_limit = 200_000;
  reset_all(2'b01);

  // Front-end and unit registers, without those that start the timer or a sync
  foreach (reg_table[k]) begin
    apb_target_t target;
    if (reg_table[k].offset inside {RegSyncCtrl, RegEpochCtrl}) continue;
    target.addr  = reg_table[k].offset;
    target.mask  = reg_table[k].mask;
    target.value = reg_table[k].reset;
    case (reg_table[k].access)
      AccessRo: target.kind = TargetRo;
      AccessRw: target.kind = TargetRw;
      AccessW1c: target.kind = TargetW1c;
      default: target.kind = TargetCmd;
    endcase
    targets.push_back(target);
  end

  foreach (loop_channels[c])
    foreach (loop_table[k])
      targets.push_back('{loop_addr(loop_channels[c], loop_table[k].offset),
                          loop_table[k].access == AccessRo ? TargetRo : TargetRw,
                          loop_table[k].mask, loop_table[k].reset});

  foreach (sync_channels[c]) begin
    logic [31:0] base = SyncChanBase + SyncChanStride * sync_channels[c];
    targets.push_back('{base + 'h00, TargetRw, 32'h0F0F_7F37, 32'h0});
    targets.push_back('{base + 'h04, TargetRw, 32'h0000_1F7F, 32'h0000_0100});
    targets.push_back('{base + 'h08, TargetRw, 32'h00FF_FF1F, 32'h0008_0114});
    targets.push_back('{base + 'h0C, TargetRo, '1, 32'h0});
    targets.push_back('{base + 'h10, TargetRo, '1, 32'h0});
    for (int word = 'h14; word <= 'h1C; word += 4) unmapped.push_back(base + word);
  end

  foreach (shadow_channels[c])
    foreach (chan_table[k])
      if (chan_table[k].access == AccessRw)
        targets.push_back('{chan_addr(shadow_channels[c], chan_table[k].offset), TargetRw,
                            chan_table[k].mask, chan_table[k].reset});

  // Holes of every forwarded area, and a few of the host's own
  unmapped = {unmapped, 32'h0040C, 32'h004FC, 32'h00574, 32'h0057C, 32'h005D0, 32'h005FC,
              32'h00608, 32'h006FC, 32'h00708, 32'h0071C, 32'h00780, 32'h007FC, 32'h0080C,
              32'h008FC, 32'h09600, 32'h09FFC, 32'h0000C, 32'h003FC, 32'h05800};
  foreach (unmapped[k]) targets.push_back('{unmapped[k], TargetUnmapped, '0, '0});

  // The first transfer starts after an idle cycle, all others back to back
  core_wait(0, 2);
  back_to_back_before = apb_back_to_back;

  for (int step = 0; step < BackToBackTransfers + targets.size(); step++) begin
    bit          sweep = step >= BackToBackTransfers;
    bit          write;
    logic [31:0] data, merged, seen;
    logic [3:0]  strb;
    logic        slverr, expect_error;
    int          low, high;
    longint      now;

    // Pick a target in another area than the last transfer, then sweep every target once.
    // Every tenth transfer is an acquisition START or an IRQ_STATUS clear, which a
    // uniform draw would hardly ever make.
    data  = 32'($urandom);
    strb  = 4'($urandom);
    if (sweep) begin
      index = step - BackToBackTransfers;
      write = 1'b0;
    end else if (step > 0 && step % 20 == 0 && apb_area(targets[previous].addr) != AreaAcq) begin
      index = find_target(targets, AcqCommand);
      write = 1'b1;
      data[0] = 1'b1;
      strb[0] = 1'b1;
    end else if (step % 20 == 10 && apb_area(targets[previous].addr) != AreaHost) begin
      index = find_target(targets, RegIrqStatus);
      write = 1'b1;
      data[IrqAcqDone] = 1'b1;
      strb[2] = 1'b1;
    end else begin
      do index = $urandom_range(targets.size() - 1);
      while (previous >= 0 && apb_area(targets[index].addr) == apb_area(targets[previous].addr));
      write = 1'($urandom);
    end
    previous = index;

    // Keep the rings disabled and every acquisition START a refused job (BIN_COUNT 0)
    if (is_ring_reg(targets[index].addr, RingCtrl)) data[0] = 1'b0;
    if (targets[index].addr == AcqSearchCtrl) data[5:0] = '0;
    if (is_ring_reg(targets[index].addr, RingSize) || is_ring_reg(targets[index].addr, RingRdPtr))
      strb = 4'hF;

    // The first ACQ_DONE may still be on its way to IRQ_STATUS, so no W1C clears it yet
    now = u_apb.cycle;
    if (targets[index].addr == RegIrqStatus && done_settle >= 0 && now < done_settle)
      data[IrqAcqDone] = 1'b0;

    u_apb.start_now = 1'b1;
    if (write) u_apb.write(targets[index].addr, data, strb, slverr);
    else u_apb.read(targets[index].addr, seen, slverr);

    // Wait states
    expected_waits(targets[index].addr, low, high);
    if (u_apb.done_waited < low || u_apb.done_waited > high)
      fail($sformatf("%s 0x%05h: %0d wait states, expected %0d to %0d", write ? "write" : "read",
                     targets[index].addr, u_apb.done_waited, low, high));

    merged = merge_bytes(targets[index].value, data, strb) & targets[index].mask;

    // Expected response and new value
    expect_error = 1'b0;
    case (targets[index].kind)
      TargetUnmapped: expect_error = 1'b1;
      TargetRo: expect_error = write;
      TargetRw: if (write) begin
        logic [31:0] offset = targets[index].addr;
        if (offset == RegEpochPeriod) expect_error = merged < 128;
        if (is_ring_reg(offset, RingSize)) expect_error = data[15:0] < 2;
        if (is_ring_reg(offset, RingRdPtr))
          expect_error = data[15:0] >= targets[find_target(targets, offset - RingRdPtr + RingSize)].value[15:0];
        if (offset >= SyncChanBase && offset < SyncChanBase + NumChannels * SyncChanStride) begin
          if (offset[4:0] == 5'h04) expect_error = !(merged[12:8] inside {[1 : 20]});
          if (offset[4:0] == 5'h08) expect_error = !(merged[4:0] inside {[2 : 20]}) || merged[15:8] == 0;
        end
        if (!expect_error) targets[index].value = merged;
      end
      TargetW1c: if (write) targets[index].value &= ~(data & strobe_mask(strb));
      TargetCmd: begin
        if (write && targets[index].addr == AcqCommand && strb[0] && data[0]) begin
          acq_result = 8;
          starts++;
          done_settle = u_apb.cycle + 8;
          targets[find_target(targets, RegIrqStatus)].value[IrqAcqDone] = 1'b1;
        end
      end
    endcase
    if (targets[index].addr == RegIrqStatus && write && strb[2] && data[IrqAcqDone])
      done_clears++;

    if (slverr !== expect_error)
      fail($sformatf("%s 0x%05h data 0x%08h strb %04b: PSLVERR %0b, expected %0b",
                     write ? "write" : "read", targets[index].addr, data, strb, slverr,
                     expect_error));

    // Read data
    if (!write) begin
      logic [31:0] expected = targets[index].value;
      logic [31:0] compare = '1;
      if (targets[index].kind inside {TargetCmd, TargetUnmapped}) expected = '0;
      if (targets[index].addr == AcqStatus) expected = 32'(acq_result) << 4;
      if (targets[index].addr == RegIrqStatus && done_settle >= 0 && now < done_settle)
        compare[IrqAcqDone] = 1'b0;
      if (apb_area(targets[index].addr) == AreaLoopChan &&
          targets[index].addr[5:0] == LoopStatus[5:0]) begin
        // LOOP_STATUS reads 0 or CN0 = -32768 after reset, and must then keep that value
        if (!loop_status_known) begin
          loop_status_known = 1'b1;
          loop_status_seen  = (seen === 32'h8000_0000) ? seen : 32'h0;
        end
        expected = loop_status_seen;
      end
      if ((seen & compare) !== (expected & compare))
        fail($sformatf("read 0x%05h: 0x%08h, expected 0x%08h", targets[index].addr, seen,
                       expected));
    end
  end

  // Every setup phase, apart from the first, must follow the last PREADY without an idle cycle
  if (apb_back_to_back - back_to_back_before != longint'(BackToBackTransfers + targets.size() - 1))
    fail($sformatf("%0d of %0d transfers went back to back", apb_back_to_back - back_to_back_before,
                   BackToBackTransfers + targets.size() - 1));
  if (starts == 0 || done_clears == 0)
    fail($sformatf("no acquisition START (%0d) or no ACQ_DONE clear (%0d) was drawn", starts,
                   done_clears));
  $display("apb_back_to_back: %0d targets, %0d transfers, %0d STARTs, %0d ACQ_DONE clears",
           targets.size(), BackToBackTransfers + targets.size(), starts, done_clears);
endtask


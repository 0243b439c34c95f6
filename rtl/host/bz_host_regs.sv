// APB4 register file of the front end.
// The address is decoded in the setup phase and registered, the access is
// carried out in the first access cycle and PREADY, PRDATA and PSLVERR come
// from flops in the second, which gives every transfer exactly one wait state.
// A transfer whose setup phase fell while we were still in reset is decoded in
// its first access cycle out of reset instead, so it ends as if its setup phase
// had been that cycle.
// Reading the low word of a 64-bit status pair latches its high word in the
// pair's own holding register.
module bz_host_regs
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    parameter int unsigned NumIrqSources = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output bz_si_cfg_t    si_cfg_o,
    output bz_si_cmd_t    si_cmd_o,
    input  bz_si_status_t si_status_i,
    input  bz_bb_status_t bb_status_i,

    input  logic [NumIrqSources-1:0] irq_status_i,
    input  logic [NumIrqSources-1:0] irq_enable_i,
    output logic [NumIrqSources-1:0] irq_clear_o,
    output logic                     irq_enable_we_o,
    output logic [NumIrqSources-1:0] irq_enable_o
);

  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;
  localparam int unsigned StrbBits = DataBits / 8;

  localparam logic [31:0] IdValue = 32'h425A_4753;
  localparam logic [31:0] VersionValue = 32'h0000_0100;
  localparam logic [31:0] EpochPeriodReset = 32'd75000;
  localparam logic [31:0] EpochPeriodMin = 32'd128;

  localparam logic [31:0] ConfigValue = {
    4'd0,
    8'(Cfg.sample_fifo_depth),
    8'(Cfg.ring_blocks),
    8'(Cfg.chans_per_slice),
    4'(Cfg.num_slices)
  };

  // Register offsets
  localparam logic [AddrBits-1:0] AddrId = 20'h00000;
  localparam logic [AddrBits-1:0] AddrVersion = 20'h00004;
  localparam logic [AddrBits-1:0] AddrConfig = 20'h00008;
  localparam logic [AddrBits-1:0] AddrIrqStatus = 20'h00010;
  localparam logic [AddrBits-1:0] AddrIrqEnable = 20'h00014;
  localparam logic [AddrBits-1:0] AddrStatus = 20'h00020;
  localparam logic [AddrBits-1:0] AddrSiCtrl = 20'h00100;
  localparam logic [AddrBits-1:0] AddrAgcWindow = 20'h00104;
  localparam logic [AddrBits-1:0] AddrEpochCtrl = 20'h00108;
  localparam logic [AddrBits-1:0] AddrEpochPeriod = 20'h0010C;
  localparam logic [AddrBits-1:0] AddrSyncCtrl = 20'h00110;
  localparam logic [AddrBits-1:0] AddrSyncValueLo = 20'h00114;
  localparam logic [AddrBits-1:0] AddrSyncValueHi = 20'h00118;
  localparam logic [AddrBits-1:0] AddrSampleCountLo = 20'h00120;
  localparam logic [AddrBits-1:0] AddrSampleCountHi = 20'h00124;
  localparam logic [AddrBits-1:0] AddrIndexOffsetLo = 20'h00128;
  localparam logic [AddrBits-1:0] AddrIndexOffsetHi = 20'h0012C;
  localparam logic [AddrBits-1:0] AddrSyncIndexLo = 20'h00130;
  localparam logic [AddrBits-1:0] AddrSyncIndexHi = 20'h00134;
  localparam logic [AddrBits-1:0] AddrPrevOffsetLo = 20'h00138;
  localparam logic [AddrBits-1:0] AddrPrevOffsetHi = 20'h0013C;
  localparam logic [AddrBits-1:0] AddrDroppedSamples = 20'h00140;
  localparam logic [AddrBits-1:0] AddrGapEvents = 20'h00144;
  localparam logic [AddrBits-1:0] AddrBlankedSamples = 20'h00148;
  localparam logic [AddrBits-1:0] AddrEpochs = 20'h0014C;
  localparam logic [AddrBits-1:0] AddrHistI = 20'h00180;
  localparam logic [AddrBits-1:0] AddrHistQ = 20'h001C0;
  localparam logic [AddrBits-1:0] AddrBbStatus = 20'h00200;
  localparam logic [AddrBits-1:0] AddrLostBlocks = 20'h00204;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CONFIG,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_STATUS,
    REG_SI_CTRL,
    REG_AGC_WINDOW,
    REG_EPOCH_CTRL,
    REG_EPOCH_PERIOD,
    REG_SYNC_CTRL,
    REG_SYNC_VALUE_LO,
    REG_SYNC_VALUE_HI,
    REG_SAMPLE_COUNT_LO,
    REG_SAMPLE_COUNT_HI,
    REG_INDEX_OFFSET_LO,
    REG_INDEX_OFFSET_HI,
    REG_SYNC_INDEX_LO,
    REG_SYNC_INDEX_HI,
    REG_PREV_OFFSET_LO,
    REG_PREV_OFFSET_HI,
    REG_DROPPED_SAMPLES,
    REG_GAP_EVENTS,
    REG_BLANKED_SAMPLES,
    REG_EPOCHS,
    REG_HIST_I,
    REG_HIST_Q,
    REG_BB_STATUS,
    REG_LOST_BLOCKS
  } reg_e;

  // Holding registers of the 64-bit status pairs
  typedef enum int unsigned {
    PAIR_SAMPLE_COUNT,
    PAIR_INDEX_OFFSET,
    PAIR_SYNC_INDEX,
    PAIR_PREV_OFFSET,
    NUM_PAIRS
  } pair_e;

  typedef logic [3:0] hist_sel_t;

  function automatic reg_e decode(logic [AddrBits-1:2] addr);
    logic [AddrBits-1:0] word_addr;
    word_addr = {addr, 2'b00};
    case (word_addr)
      AddrId:             return REG_ID;
      AddrVersion:        return REG_VERSION;
      AddrConfig:         return REG_CONFIG;
      AddrIrqStatus:      return REG_IRQ_STATUS;
      AddrIrqEnable:      return REG_IRQ_ENABLE;
      AddrStatus:         return REG_STATUS;
      AddrSiCtrl:         return REG_SI_CTRL;
      AddrAgcWindow:      return REG_AGC_WINDOW;
      AddrEpochCtrl:      return REG_EPOCH_CTRL;
      AddrEpochPeriod:    return REG_EPOCH_PERIOD;
      AddrSyncCtrl:       return REG_SYNC_CTRL;
      AddrSyncValueLo:    return REG_SYNC_VALUE_LO;
      AddrSyncValueHi:    return REG_SYNC_VALUE_HI;
      AddrSampleCountLo:  return REG_SAMPLE_COUNT_LO;
      AddrSampleCountHi:  return REG_SAMPLE_COUNT_HI;
      AddrIndexOffsetLo:  return REG_INDEX_OFFSET_LO;
      AddrIndexOffsetHi:  return REG_INDEX_OFFSET_HI;
      AddrSyncIndexLo:    return REG_SYNC_INDEX_LO;
      AddrSyncIndexHi:    return REG_SYNC_INDEX_HI;
      AddrPrevOffsetLo:   return REG_PREV_OFFSET_LO;
      AddrPrevOffsetHi:   return REG_PREV_OFFSET_HI;
      AddrDroppedSamples: return REG_DROPPED_SAMPLES;
      AddrGapEvents:      return REG_GAP_EVENTS;
      AddrBlankedSamples: return REG_BLANKED_SAMPLES;
      AddrEpochs:         return REG_EPOCHS;
      AddrBbStatus:       return REG_BB_STATUS;
      AddrLostBlocks:     return REG_LOST_BLOCKS;
      default: begin
        if (addr[AddrBits-1:6] == AddrHistI[AddrBits-1:6] && addr[5:2] < 4'(HistBins)) begin
          return REG_HIST_I;
        end
        if (addr[AddrBits-1:6] == AddrHistQ[AddrBits-1:6] && addr[5:2] < 4'(HistBins)) begin
          return REG_HIST_Q;
        end
        return REG_NONE;
      end
    endcase
  endfunction

  function automatic logic is_read_only(reg_e sel);
    case (sel)
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_SI_CTRL,
      REG_AGC_WINDOW,
      REG_EPOCH_CTRL,
      REG_EPOCH_PERIOD,
      REG_SYNC_CTRL,
      REG_SYNC_VALUE_LO,
      REG_SYNC_VALUE_HI:
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [DataBits-1:0] merge(
      logic [DataBits-1:0] old_value, logic [DataBits-1:0] new_value, logic [StrbBits-1:0] strobe);
    logic [DataBits-1:0] merged;
    for (int b = 0; b < StrbBits; b++) begin
      merged[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  // Stored registers
  logic                      dc_enable_q;
  logic       [         3:0] dc_shift_q;
  logic                      blank_enable_q;
  logic       [         3:0] blank_threshold_q;
  logic       [         2:0] blank_pre_q;
  logic       [         7:0] blank_hold_q;
  logic       [        23:0] agc_window_q;
  logic                      timer_enable_q;
  logic                      epoch_internal_q;
  logic       [        31:0] epoch_period_q;
  logic       [        63:0] sync_value_q;
  logic       [DataBits-1:0] hold_q            [NUM_PAIRS];
  bz_si_cmd_t                cmd_q;

  // Transfer state
  reg_e                      sel_q;
  hist_sel_t                 hist_sel_q;
  logic                      pready_q;
  logic                      pslverr_q;
  logic       [DataBits-1:0] prdata_q;

  logic                      decoded_q;
  logic                      setup;
  logic                      address_decode;
  logic                      access;
  logic                      write;
  logic                      read;
  logic       [DataBits-1:0] pwdata;
  logic       [StrbBits-1:0] pstrb;
  logic       [DataBits-1:0] write_mask;

  logic       [DataBits-1:0] si_ctrl_value;
  logic       [DataBits-1:0] epoch_ctrl_value;
  logic       [DataBits-1:0] read_value;
  logic       [DataBits-1:0] si_ctrl_new;
  logic       [DataBits-1:0] agc_window_new;
  logic       [DataBits-1:0] epoch_ctrl_new;
  logic       [DataBits-1:0] epoch_period_new;
  logic       [DataBits-1:0] sync_value_lo_new;
  logic       [DataBits-1:0] sync_value_hi_new;
  logic       [DataBits-1:0] irq_enable_new;
  logic                      timer_busy;
  logic                      write_error;
  logic                      error;
  logic                      write_ok;

  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign address_decode = apb_req_i.psel && !decoded_q && !pready_q;
  assign access = apb_req_i.psel && apb_req_i.penable && decoded_q && !pready_q;
  assign write = access && apb_req_i.pwrite;
  assign read = access && !apb_req_i.pwrite;
  assign pwdata = apb_req_i.pwdata;
  assign pstrb = apb_req_i.pstrb;

  for (genvar b = 0; b < StrbBits; b++) begin : g_write_mask
    assign write_mask[b*8+:8] = {8{pstrb[b]}};
  end

  // Address decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
    end else if (address_decode) begin
      decoded_q <= 1'b1;
    end else if (access) begin
      decoded_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= REG_NONE;
      hist_sel_q <= '0;
    end else if (address_decode) begin
      sel_q <= decode(apb_req_i.paddr[AddrBits-1:2]);
      hist_sel_q <= apb_req_i.paddr[5:2];
    end
  end

  // Read values
  assign si_ctrl_value = {
    blank_hold_q,
    5'd0,
    blank_pre_q,
    blank_threshold_q,
    3'd0,
    blank_enable_q,
    dc_shift_q,
    3'd0,
    dc_enable_q
  };

  assign epoch_ctrl_value = {30'd0, epoch_internal_q, timer_enable_q};

  always_comb begin
    read_value = '0;
    case (sel_q)
      REG_ID:              read_value = IdValue;
      REG_VERSION:         read_value = VersionValue;
      REG_CONFIG:          read_value = ConfigValue;
      REG_IRQ_STATUS:      read_value = DataBits'(irq_status_i);
      REG_IRQ_ENABLE:      read_value = DataBits'(irq_enable_i);
      REG_STATUS: begin
        read_value[0] = si_status_i.fifo_open;
        read_value[1] = si_status_i.time_lost;
        read_value[2] = si_status_i.sync_armed;
        read_value[3] = si_status_i.sync_send_pending;
        read_value[4] = si_status_i.timer_running;
      end
      REG_SI_CTRL:         read_value = si_ctrl_value;
      REG_AGC_WINDOW:      read_value = DataBits'(agc_window_q);
      REG_EPOCH_CTRL:      read_value = epoch_ctrl_value;
      REG_EPOCH_PERIOD:    read_value = epoch_period_q;
      REG_SYNC_VALUE_LO:   read_value = sync_value_q[31:0];
      REG_SYNC_VALUE_HI:   read_value = sync_value_q[63:32];
      REG_SAMPLE_COUNT_LO: read_value = si_status_i.sample_count[31:0];
      REG_SAMPLE_COUNT_HI: read_value = hold_q[PAIR_SAMPLE_COUNT];
      REG_INDEX_OFFSET_LO: read_value = si_status_i.time_base.offset[31:0];
      REG_INDEX_OFFSET_HI: read_value = hold_q[PAIR_INDEX_OFFSET];
      REG_SYNC_INDEX_LO:   read_value = si_status_i.time_base.switch_index[31:0];
      REG_SYNC_INDEX_HI:   read_value = hold_q[PAIR_SYNC_INDEX];
      REG_PREV_OFFSET_LO:  read_value = si_status_i.time_base.prev_offset[31:0];
      REG_PREV_OFFSET_HI:  read_value = hold_q[PAIR_PREV_OFFSET];
      REG_DROPPED_SAMPLES: read_value = si_status_i.dropped_samples;
      REG_GAP_EVENTS:      read_value = si_status_i.gap_events;
      REG_BLANKED_SAMPLES: read_value = si_status_i.blanked_samples;
      REG_EPOCHS:          read_value = si_status_i.epoch_count;
      REG_HIST_I:          read_value = si_status_i.hist_i[hist_sel_q];
      REG_HIST_Q:          read_value = si_status_i.hist_q[hist_sel_q];
      REG_BB_STATUS:       read_value = DataBits'(bb_status_i.occupancy);
      REG_LOST_BLOCKS:     read_value = bb_status_i.lost_blocks;
      default:             read_value = '0;
    endcase
  end

  // Written values after byte strobes
  assign si_ctrl_new = merge(si_ctrl_value, pwdata, pstrb);
  assign agc_window_new = merge(DataBits'(agc_window_q), pwdata, pstrb);
  assign epoch_ctrl_new = merge(epoch_ctrl_value, pwdata, pstrb);
  assign epoch_period_new = merge(epoch_period_q, pwdata, pstrb);
  assign sync_value_lo_new = merge(sync_value_q[31:0], pwdata, pstrb);
  assign sync_value_hi_new = merge(sync_value_q[63:32], pwdata, pstrb);
  assign irq_enable_new = merge(DataBits'(irq_enable_i), pwdata, pstrb);

  // Write checks
  assign timer_busy = timer_enable_q || si_status_i.timer_running;

  always_comb begin
    write_error = 1'b0;
    if (is_read_only(sel_q)) begin
      write_error = 1'b1;
    end
    case (sel_q)
      REG_EPOCH_CTRL: write_error = timer_busy && (epoch_ctrl_new[1] != epoch_internal_q);
      REG_EPOCH_PERIOD: write_error = timer_busy || (epoch_period_new < EpochPeriodMin);
      REG_SYNC_VALUE_LO, REG_SYNC_VALUE_HI: write_error = si_status_i.sync_armed;
      default: ;
    endcase
  end

  assign error = (sel_q == REG_NONE) || (apb_req_i.pwrite && write_error);
  assign write_ok = write && !error;

  // Control registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_enable_q <= 1'b0;
      dc_shift_q <= '0;
      blank_enable_q <= 1'b0;
      blank_threshold_q <= '0;
      blank_pre_q <= '0;
      blank_hold_q <= '0;
      agc_window_q <= '0;
      timer_enable_q <= 1'b0;
      epoch_internal_q <= 1'b0;
      epoch_period_q <= EpochPeriodReset;
      sync_value_q <= '0;
    end else if (write_ok) begin
      case (sel_q)
        REG_SI_CTRL: begin
          dc_enable_q <= si_ctrl_new[0];
          dc_shift_q <= si_ctrl_new[7:4];
          blank_enable_q <= si_ctrl_new[8];
          blank_threshold_q <= si_ctrl_new[15:12];
          blank_pre_q <= si_ctrl_new[18:16];
          blank_hold_q <= si_ctrl_new[31:24];
        end
        REG_AGC_WINDOW:    agc_window_q <= agc_window_new[23:0];
        REG_EPOCH_CTRL: begin
          timer_enable_q   <= epoch_ctrl_new[0];
          epoch_internal_q <= epoch_ctrl_new[1];
        end
        REG_EPOCH_PERIOD:  epoch_period_q <= epoch_period_new;
        REG_SYNC_VALUE_LO: sync_value_q[31:0] <= sync_value_lo_new;
        REG_SYNC_VALUE_HI: sync_value_q[63:32] <= sync_value_hi_new;
        default:           ;
      endcase
    end
  end

  // Command pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= '0;
      if (write_ok && (sel_q == REG_SYNC_CTRL) && pstrb[0]) begin
        cmd_q.sync_disarm <= pwdata[1];
        cmd_q.sync_arm <= pwdata[0] && !pwdata[1];
        cmd_q.sync_send <= pwdata[2];
      end
      if (write_ok && (sel_q == REG_AGC_WINDOW)) begin
        cmd_q.agc_restart <= 1'b1;
      end
    end
  end

  // Interrupt register writes
  assign irq_clear_o = (write_ok && (sel_q == REG_IRQ_STATUS))
                     ? NumIrqSources'(pwdata & write_mask) : '0;
  assign irq_enable_we_o = write_ok && (sel_q == REG_IRQ_ENABLE);
  assign irq_enable_o = NumIrqSources'(irq_enable_new);

  // Reserved register bits and the ignored bus fields
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{si_ctrl_new, agc_window_new, epoch_ctrl_new, irq_enable_new,
                    apb_req_i.pprot, apb_req_i.paddr[31:AddrBits], apb_req_i.paddr[1:0]};
  // verilator lint_on UNUSEDSIGNAL

  // High words of the 64-bit pairs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        hold_q[p] <= '0;
      end
    end else if (read) begin
      case (sel_q)
        REG_SAMPLE_COUNT_LO: hold_q[PAIR_SAMPLE_COUNT] <= si_status_i.sample_count[63:32];
        REG_INDEX_OFFSET_LO: hold_q[PAIR_INDEX_OFFSET] <= si_status_i.time_base.offset[63:32];
        REG_SYNC_INDEX_LO:   hold_q[PAIR_SYNC_INDEX] <= si_status_i.time_base.switch_index[63:32];
        REG_PREV_OFFSET_LO:  hold_q[PAIR_PREV_OFFSET] <= si_status_i.time_base.prev_offset[63:32];
        default:             ;
      endcase
    end
  end

  // Response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      prdata_q  <= (read && !error) ? read_value : '0;
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata = prdata_q;
  end

  assign si_cfg_o = '{
          dc_enable: dc_enable_q,
          dc_shift: dc_shift_q,
          blank_enable: blank_enable_q,
          blank_threshold: blank_threshold_q,
          blank_pre: blank_pre_q,
          blank_hold: blank_hold_q,
          agc_window: agc_window_q,
          epoch_internal: epoch_internal_q,
          timer_enable: timer_enable_q,
          timer_period: epoch_period_q,
          sync_value: sync_value_q
      };

  assign si_cmd_o = cmd_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (in_reset)
    setup |=> apb_req_i.psel && apb_req_i.penable)
  else $error("APB setup phase not followed by an access phase");

  a_access_after_decode :
  assert property (@(posedge clk_i) disable iff (in_reset) access |-> $past(address_decode))
  else $error("APB access without its address decoded");

  a_stable_during_access :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_req_i.psel && apb_req_i.penable) |->
      $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ))
  else $error("APB request changed during the access phase");

  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (in_reset) access |=> apb_rsp_o.pready)
  else $error("PREADY missing in the second access cycle");

  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pready |=> !apb_rsp_o.pready);

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_rsp_o.pready && apb_rsp_o.pslverr) |-> (apb_rsp_o.prdata == '0));

  a_period_minimum :
  assert property (@(posedge clk_i) disable iff (in_reset) epoch_period_q >= EpochPeriodMin);

  a_quasi_static :
  assert property (@(posedge clk_i) disable iff (in_reset) $past(
      timer_busy
  ) |-> $stable(
      epoch_period_q
  ) && $stable(
      epoch_internal_q
  ));

  a_sync_value_static :
  assert property (@(posedge clk_i) disable iff (in_reset) $past(
      si_status_i.sync_armed
  ) |-> $stable(
      sync_value_q
  ));
`endif

endmodule

// APB windows of the tracking channels: shadow registers, STATUS and COMMAND,
// secondary patterns and code RAM. The shadows live in a 1R1W RAM whose read
// port the scheduler owns whenever it asks, so host reads, partial writes and
// COMMAND (which needs the stored TARGET_BLOCK) wait for a free read cycle.
// Pattern and code RAM writes go to their units with their byte strobes and
// wait for ready, and PREADY comes from a flop, so a simple access keeps one
// wait state. Handoffs from the acquisition engine are run by bz_host_handoff
// between host accesses, on the same shadow RAM and command path.
module bz_host_chan
  import bz_pkg::*;
  import bz_acq_pkg::bz_acq_handoff_t;
  import bz_acq_pkg::bz_acq_handoff_result_t;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice,
    localparam int unsigned SliceBits = (Cfg.num_slices > 1) ? $clog2(Cfg.num_slices) : 1,
    localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output logic            cmd_valid_o,
    output bz_chan_cmd_t    cmd_o,
    input  bz_chan_status_t chan_status_i[NumChans],
    input  logic            synced_i     [NumChans],
    input  logic            sync_lost_i  [NumChans],

    input  logic                shadow_rd_en_i,
    input  logic [ChanBits-1:0] shadow_rd_channel_i,
    input  logic [         4:0] shadow_rd_word_i,
    output logic [        31:0] shadow_rd_data_o,

    output logic              pattern_write_valid_o,
    output bz_pattern_write_t pattern_write_o,
    input  logic              pattern_write_ready_i,
    input  logic              pattern_busy_i       [NumChans],

    output logic           code_write_valid_o[Cfg.num_slices],
    output bz_code_write_t code_write_o,
    input  logic           code_write_ready_i[Cfg.num_slices],

    input  logic                   handoff_valid_i,
    output logic                   handoff_ready_o,
    input  bz_acq_handoff_t        handoff_i,
    input  logic                   handoff_cancel_i,
    output logic                   handoff_result_valid_o,
    output bz_acq_handoff_result_t handoff_result_o
);

  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;
  localparam int unsigned StrbBits = DataBits / 8;
  localparam int unsigned ShadowWords = 32;
  localparam int unsigned ShadowDepth = NumChans * ShadowWords;
  localparam int unsigned ShadowAddrBits = (ShadowDepth > 1) ? $clog2(ShadowDepth) : 1;
  localparam int unsigned CodeWords = Cfg.code_ram_chips / 32;

  // Window bases
  localparam logic [AddrBits-1:0] ShadowBase = 20'h04000;
  localparam logic [AddrBits-1:0] PatternBase = 20'h06000;
  localparam logic [AddrBits-1:0] CodeBase = 20'h10000;

  // Shadow words that are not plain storage
  localparam logic [4:0] WordTargetBlock = 5'h12;
  localparam logic [4:0] WordCommand = 5'h13;
  localparam logic [4:0] WordStatus = 5'h14;
  localparam logic [4:0] WordLast = 5'h16;

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_SHADOW,
    KIND_COMMAND,
    KIND_STATUS,
    KIND_PATTERN,
    KIND_CODE
  } kind_e;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_READ_DATA,
    ST_CLEAR,
    ST_PATTERN,
    ST_CODE
  } state_e;

  // Writable bits of each shadow word, so that reserved bits read back as 0
  function automatic logic [DataBits-1:0] shadow_mask(logic [4:0] register_word);
    case (register_word)
      5'h00:   return 32'h0003_3FFF;
      5'h01:   return 32'h1FFF_1FFF;
      5'h06:   return 32'h0000_FFFF;
      5'h09:   return 32'h007F_7F7F;
      5'h0C:   return 32'h0000_00FF;
      5'h0E:   return 32'h0000_3FFF;
      5'h10:   return 32'hFFFF_1F1F;
      5'h11:   return 32'h017F_017F;
      default: return 32'hFFFF_FFFF;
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

  function automatic logic [ShadowAddrBits-1:0] shadow_addr(logic [ChanBits-1:0] ram_channel,
                                                            logic [4:0] ram_word);
    return ShadowAddrBits'(int'(ram_channel) * ShadowWords + int'(ram_word));
  endfunction

  logic                              decoded_q;
  logic                              address_decode;
  logic                              access;
  logic         [      AddrBits-1:2] paddr;

  // Setup phase decode
  kind_e                             kind;
  logic         [      ChanBits-1:0] channel;
  logic         [               7:0] word;
  logic         [     SliceBits-1:0] slice;

  kind_e                             kind_q;
  logic         [      ChanBits-1:0] channel_q;
  logic         [               7:0] word_q;
  logic         [     SliceBits-1:0] slice_q;
  logic         [ ChanIndexBits-1:0] chan_index;

  // Access
  state_e                            state_q;
  state_e                            state_d;
  logic         [      DataBits-1:0] data_q;
  logic         [      StrbBits-1:0] strobe_q;
  logic                              write;
  logic                              full_strobe;
  logic                              partial_strobe;
  logic                              channel_active;
  logic                              pattern_held;
  logic                              channel_pending;
  logic                              channel_written;
  logic                              start_pending;
  logic                              opcode_valid;
  logic                              error;
  logic                              refused;
  logic                              done;
  logic         [      DataBits-1:0] done_rdata;
  logic                              issue_command;

  // Channels written since reset, and the zeroing sweep of a first write
  logic         [      NumChans-1:0] written_q;
  logic         [               4:0] clear_word_q;
  logic                              sched_written_q;
  logic         [      DataBits-1:0] stored;

  logic         [      NumChans-1:0] start_flag_q;
  logic         [ ChanIndexBits-1:0] sent_index;
  logic                              sent_q;
  logic                              sent_pending_q;
  logic                              sent_taken;
  logic                              cmd_valid_q;
  bz_chan_cmd_t                      cmd_q;

  logic                              pready_q;
  logic                              pslverr_q;
  logic         [      DataBits-1:0] prdata_q;

  // Handoff
  logic                              window_idle;
  logic                              ho_hold;
  logic                              ho_preparing;
  logic                              ho_unresolved;
  logic                              ho_locked;
  logic                              ho_read;
  logic         [               4:0] ho_read_word;
  logic                              ho_writing;
  logic                              ho_zero_write;
  logic                              ho_we;
  logic         [               4:0] ho_word;
  logic         [      DataBits-1:0] ho_value;
  logic                              ho_issue;
  logic         [      ChanBits-1:0] ho_channel;
  logic         [ ChanIndexBits-1:0] ho_index;
  logic         [    TargetBits-1:0] ho_target_block;

  // Shadow RAM ports
  logic                              host_read;
  logic                              host_we;
  logic         [      DataBits-1:0] host_wdata;
  logic                              ram_re;
  logic         [ShadowAddrBits-1:0] ram_raddr;
  logic         [      DataBits-1:0] ram_rdata;
  logic                              ram_we;
  logic         [ShadowAddrBits-1:0] ram_waddr;
  logic         [      DataBits-1:0] ram_wdata;

  // A setup phase that fell in reset is decoded in the first access cycle out
  // of reset, as the front-end registers do
  assign address_decode = apb_req_i.psel && !decoded_q && !pready_q;
  assign access = apb_req_i.psel && apb_req_i.penable && decoded_q && !pready_q
               && (state_q == ST_IDLE) && !ho_hold;
  assign paddr = apb_req_i.paddr[AddrBits-1:2];

  // Window decode
  always_comb begin
    kind = KIND_NONE;
    channel = '0;
    word = '0;
    if (paddr[AddrBits-1:13] == ShadowBase[AddrBits-1:13]) begin
      channel = paddr[12:7];
      word = 8'(paddr[6:2]);
      if (paddr[6:2] == WordCommand) begin
        kind = KIND_COMMAND;
      end else if (paddr[6:2] == WordStatus) begin
        kind = KIND_STATUS;
      end else if (paddr[6:2] <= WordLast) begin
        kind = KIND_SHADOW;
      end
    end else if (paddr[AddrBits-1:11] == PatternBase[AddrBits-1:11]) begin
      channel = paddr[10:5];
      word = 8'(paddr[4:2]);
      kind = KIND_PATTERN;
    end else if (paddr[AddrBits-1:16] == CodeBase[AddrBits-1:16]) begin
      channel = paddr[15:10];
      word = paddr[9:2];
      if (int'(word) < CodeWords) begin
        kind = KIND_CODE;
      end
    end
    if (int'(channel) >= NumChans) begin
      kind = KIND_NONE;
      channel = '0;
    end
  end

  // Slice of the channel, by comparison since there is no divider
  always_comb begin
    slice = '0;
    for (int s = 1; s < Cfg.num_slices; s++) begin
      if (int'(channel) >= s * Cfg.chans_per_slice) begin
        slice = SliceBits'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
    end else if (address_decode) begin
      decoded_q <= 1'b1;
    end else if (done) begin
      decoded_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= KIND_NONE;
      channel_q <= '0;
      word_q <= '0;
      slice_q <= '0;
    end else if (address_decode) begin
      kind_q <= kind;
      channel_q <= channel;
      word_q <= word;
      slice_q <= slice;
    end
  end

  // Write checks
  assign chan_index = channel_q[ChanIndexBits-1:0];
  assign write = apb_req_i.pwrite;
  assign full_strobe = &apb_req_i.pstrb;
  assign partial_strobe = |apb_req_i.pstrb && !full_strobe;
  assign channel_active = chan_status_i[chan_index].active;
  assign pattern_held = channel_active || pattern_busy_i[chan_index];
  assign channel_pending = chan_status_i[chan_index].pending;
  assign channel_written = written_q[chan_index];
  assign start_pending = channel_pending && start_flag_q[chan_index];
  assign opcode_valid = apb_req_i.pwdata[2:0] inside {CMD_START, CMD_STOP, CMD_SETTINGS, CMD_RATES,
                                                       CMD_SYNC};

  always_comb begin
    error = 1'b0;
    case (kind_q)
      KIND_NONE:    error = 1'b1;
      KIND_SHADOW:  error = write && (channel_pending || ho_locked);
      KIND_STATUS:  error = write;
      KIND_PATTERN: error = write && pattern_held;
      KIND_CODE:    error = write && (channel_active || start_pending);
      default:      ;
    endcase
  end

  // Access sequence
  assign host_read = (state_q == ST_READ) && !shadow_rd_en_i;
  assign stored = channel_written ? ram_rdata : '0;

  always_comb begin
    state_d = state_q;
    done = 1'b0;
    refused = 1'b0;
    done_rdata = '0;
    issue_command = 1'b0;
    host_we = 1'b0;
    host_wdata = '0;

    case (state_q)
      ST_IDLE: begin
        if (access) begin
          if (error) begin
            done = 1'b1;
            refused = 1'b1;
          end else begin
            case (kind_q)
              KIND_SHADOW: begin
                if (!channel_written) begin
                  if (write && |apb_req_i.pstrb) begin
                    state_d = ST_CLEAR;
                  end else begin
                    done = 1'b1;
                  end
                end else if (!write || partial_strobe) begin
                  state_d = ST_READ;
                end else begin
                  host_we = full_strobe;
                  host_wdata = apb_req_i.pwdata & shadow_mask(word_q[4:0]);
                  done = 1'b1;
                end
              end
              // Opcodes 0, 6 and 7 are ignored without an error
              KIND_COMMAND: begin
                if (write && apb_req_i.pstrb[0] && opcode_valid) begin
                  state_d = ST_READ;
                end else begin
                  done = 1'b1;
                end
              end
              KIND_STATUS: begin
                done = 1'b1;
                done_rdata[0] = chan_status_i[chan_index].active;
                done_rdata[1] = chan_status_i[chan_index].pending;
                done_rdata[6:4] = chan_status_i[chan_index].last_result;
                done_rdata[8+:GenBits] = chan_status_i[chan_index].generation;
                done_rdata[12] = synced_i[chan_index];
                done_rdata[13] = sync_lost_i[chan_index];
              end
              KIND_PATTERN: begin
                if (write && |apb_req_i.pstrb) begin
                  state_d = ST_PATTERN;
                end else begin
                  done = 1'b1;
                end
              end
              KIND_CODE: begin
                if (write && |apb_req_i.pstrb) begin
                  state_d = ST_CODE;
                end else begin
                  done = 1'b1;
                end
              end
              default: done = 1'b1;
            endcase
          end
        end
      end

      ST_READ: begin
        if (host_read) begin
          state_d = ST_READ_DATA;
        end
      end

      ST_READ_DATA: begin
        state_d = ST_IDLE;
        done = 1'b1;
        if (kind_q == KIND_COMMAND) begin
          issue_command = 1'b1;
        end else if (write) begin
          host_we = 1'b1;
          host_wdata = merge(stored, apb_req_i.pwdata, apb_req_i.pstrb) & shadow_mask(word_q[4:0]);
        end else begin
          done_rdata = stored & shadow_mask(word_q[4:0]);
        end
      end

      ST_CLEAR: begin
        host_we = 1'b1;
        if (clear_word_q == word_q[4:0]) begin
          host_wdata = merge('0, apb_req_i.pwdata, apb_req_i.pstrb) & shadow_mask(word_q[4:0]);
        end
        if (clear_word_q == WordLast) begin
          state_d = ST_IDLE;
          done = 1'b1;
        end
      end

      // The integration unit reads the pattern from the cycle ACTIVE is set
      // until it has taken the record of the channel's STOP block
      ST_PATTERN: begin
        if (pattern_held) begin
          state_d = ST_IDLE;
          done = 1'b1;
          refused = 1'b1;
        end else if (pattern_write_ready_i) begin
          state_d = ST_IDLE;
          done = 1'b1;
        end
      end

      ST_CODE: begin
        if (code_write_ready_i[slice_q]) begin
          state_d = ST_IDLE;
          done = 1'b1;
        end
      end

      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_word_q <= '0;
    end else if (state_q == ST_CLEAR) begin
      clear_word_q <= clear_word_q + 5'd1;
    end else begin
      clear_word_q <= '0;
    end
  end

  // A core reset cannot clear the RAM, so a channel's shadows read as 0 until
  // its first write, which zeroes the channel's words first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (state_q == ST_CLEAR && done) begin
      written_q[chan_index] <= 1'b1;
    end else if (ho_zero_write && ho_word == WordLast) begin
      written_q[ho_index] <= 1'b1;
    end
  end

  // Write data held for the pattern and code units
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q   <= '0;
      strobe_q <= '0;
    end else if (access) begin
      data_q   <= apb_req_i.pwdata;
      strobe_q <= apb_req_i.pstrb;
    end
  end

  // Shadow RAM, the scheduler's reads first. Host accesses wait while a
  // handoff writes, and the zeroing of a handoff writes only when they do not.
  assign ram_we = host_we || ho_we;
  assign ram_wdata = ho_writing ? ho_value & shadow_mask(ho_word) : ho_zero_write ? '0 : host_wdata;
  assign ram_re = shadow_rd_en_i || host_read || ho_read;
  assign ram_raddr = shadow_rd_en_i ? shadow_addr(
      shadow_rd_channel_i, shadow_rd_word_i
  ) : host_read ? shadow_addr(
      channel_q, (kind_q == KIND_COMMAND) ? WordTargetBlock : word_q[4:0]
  ) : shadow_addr(
      ho_channel, ho_read_word
  );
  assign ram_waddr = ho_we ? shadow_addr(
      ho_channel, ho_word
  ) : shadow_addr(
      channel_q, (state_q == ST_CLEAR) ? clear_word_q : word_q[4:0]
  );

  // The write is registered in the wrapper, one copy per macro, because the
  // APB decode left no time to drive twelve macros at full size
  bz_ram_1r1w #(
      .T            (logic [DataBits-1:0]),
      .Depth        (ShadowDepth),
      .RegisterWrite(1'b1)
  ) u_shadow_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_written_q <= 1'b0;
    end else if (shadow_rd_en_i) begin
      sched_written_q <= written_q[shadow_rd_channel_i[ChanIndexBits-1:0]];
    end
  end

  assign shadow_rd_data_o = sched_written_q ? ram_rdata : '0;

  // Commands
  // The flag marks a pending START, which locks the code RAM. The scheduler
  // takes a command unless one is still pending in the cycle it arrives (one
  // that resolves in that cycle does not count) and reports a refusal as
  // BUSY, so we settle the flag one cycle after the command from the status.
  assign sent_index = cmd_q.channel[ChanIndexBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
      sent_pending_q <= 1'b0;
    end else begin
      sent_q <= cmd_valid_q;
      sent_pending_q <= chan_status_i[sent_index].pending;
    end
  end

  assign sent_taken = sent_q
                    && (!sent_pending_q || chan_status_i[sent_index].last_result != RESULT_BUSY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_flag_q <= '0;
    end else if (sent_taken) begin
      start_flag_q[sent_index] <= (cmd_q.opcode == CMD_START);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      cmd_valid_q <= issue_command || ho_issue;
      if (issue_command) begin
        cmd_q.channel <= channel_q;
        cmd_q.opcode <= bz_cmd_op_e'(apb_req_i.pwdata[2:0]);
        cmd_q.target_block <= stored;
        cmd_q.offset <= apb_req_i.pstrb[1] ? apb_req_i.pwdata[8+:BlockOffsetBits] : '0;
      end else if (ho_issue) begin
        cmd_q.channel <= ho_channel;
        cmd_q.opcode <= CMD_START;
        cmd_q.target_block <= ho_target_block;
        cmd_q.offset <= '0;
      end
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // Handoff
  assign window_idle = (state_q == ST_IDLE) && !decoded_q;
  assign ho_locked = ho_preparing && (channel_q == ho_channel);
  assign ho_we = ho_writing || ho_zero_write;
  assign ho_index = ho_channel[ChanIndexBits-1:0];

  bz_host_handoff #(
      .Cfg(Cfg)
  ) u_handoff (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .handoff_valid_i       (handoff_valid_i),
      .handoff_ready_o       (handoff_ready_o),
      .handoff_i             (handoff_i),
      .handoff_cancel_i      (handoff_cancel_i),
      .handoff_result_valid_o(handoff_result_valid_o),
      .handoff_result_o      (handoff_result_o),
      .chan_status_i         (chan_status_i),
      .written_i             (written_q),
      .window_idle_i         (window_idle),
      .access_start_i        (address_decode),
      .host_we_i             (host_we),
      .host_read_i           (host_read),
      .hold_o                (ho_hold),
      .preparing_o           (ho_preparing),
      .unresolved_o          (ho_unresolved),
      .cmd_valid_i           (cmd_valid_q),
      .cmd_channel_i         (cmd_q.channel),
      .sent_i                (sent_q),
      .sent_taken_i          (sent_taken),
      .sent_pending_i        (sent_pending_q),
      .sent_index_i          (sent_index),
      .issue_o               (ho_issue),
      .channel_o             (ho_channel),
      .target_block_o        (ho_target_block),
      .shadow_rd_en_i        (shadow_rd_en_i),
      .read_o                (ho_read),
      .read_word_o           (ho_read_word),
      .ram_rdata_i           (ram_rdata),
      .writing_o             (ho_writing),
      .zero_write_o          (ho_zero_write),
      .word_o                (ho_word),
      .value_o               (ho_value)
  );

  // Pattern and code RAM writes
  assign pattern_write_valid_o = (state_q == ST_PATTERN) && !pattern_held;
  assign pattern_write_o = '{
          channel: channel_q,
          word: word_q[2:0],
          data: data_q,
          strobe: strobe_q
      };

  for (genvar s = 0; s < Cfg.num_slices; s++) begin : gen_code_valid
    assign code_write_valid_o[s] = (state_q == ST_CODE) && (slice_q == SliceBits'(s));
  end

  assign code_write_o = '{channel: channel_q, word: word_q, data: data_q, strobe: strobe_q};

  // Response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= done;
      pslverr_q <= refused;
      prdata_q  <= (done && !write) ? done_rdata : '0;
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata = prdata_q;
  end

  // Ignored bus fields
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{apb_req_i.pprot, apb_req_i.paddr[31:AddrBits], apb_req_i.paddr[1:0]};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  localparam int unsigned MaxAccessCycles = 40;

  logic       in_reset;
  logic       in_access;
  logic [7:0] access_cycles_q;

  assign in_reset  = !rst_ni;
  assign in_access = apb_req_i.psel && apb_req_i.penable && !pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_cycles_q <= '0;
    end else if (in_access) begin
      access_cycles_q <= access_cycles_q + 8'd1;
    end else begin
      access_cycles_q <= '0;
    end
  end

  a_access_bounded :
  assert property (@(posedge clk_i) disable iff (in_reset) access_cycles_q <= 8'(MaxAccessCycles))
  else $error("window access took more than %0d cycles", MaxAccessCycles);

  a_busy_only_in_access :
  assert property (@(posedge clk_i) disable iff (in_reset) (state_q != ST_IDLE) |-> in_access);

  a_scheduler_first :
  assert property (@(posedge clk_i) disable iff (in_reset) shadow_rd_en_i |-> !host_read);

  a_scheduler_read_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    shadow_rd_en_i |-> int'(shadow_rd_channel_i) < NumChans);

  a_command_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) cmd_valid_o |=> !cmd_valid_o);

  a_command_opcode :
  assert property (@(posedge clk_i) disable iff (in_reset)
    cmd_valid_o |-> cmd_o.opcode inside {CMD_START, CMD_STOP, CMD_SETTINGS, CMD_RATES, CMD_SYNC});

  a_pattern_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (pattern_write_valid_o && !pattern_write_ready_i) |=>
      (pattern_write_valid_o || refused) && (pattern_write_o == $past(
      pattern_write_o
  )));

  a_code_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (state_q == ST_CODE && !code_write_ready_i[slice_q]) |=>
      (state_q == ST_CODE) && (code_write_o == $past(
      code_write_o
  )));

  a_pattern_inactive :
  assert property (@(posedge clk_i) disable iff (in_reset)
    pattern_write_valid_o |-> !channel_active && !pattern_busy_i[chan_index]);

  a_window_write_strobes :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (pattern_write_valid_o || state_q == ST_CODE) |-> (strobe_q != '0));

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_rsp_o.pready && apb_rsp_o.pslverr) |-> (apb_rsp_o.prdata == '0));

  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pready |=> !apb_rsp_o.pready);

  // Handoff sequence
  a_handoff_between_accesses :
  assert property (@(posedge clk_i) disable iff (in_reset)
    handoff_valid_i && handoff_ready_o |-> (state_q == ST_IDLE) && !decoded_q && !in_access);

  a_handoff_writes_alone :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ho_writing |-> (state_q == ST_IDLE) && !host_we && !issue_command);

  a_handoff_writes_idle_channel :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ho_writing |-> !chan_status_i[ho_index].pending
                   && !(shadow_rd_en_i && (shadow_rd_channel_i == ho_channel)));

  a_handoff_start_sent :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ho_issue |=> cmd_valid_o && (cmd_o.opcode == CMD_START) && (cmd_o.channel == ho_channel)
                 && (cmd_o.target_block == ho_target_block) ##1 chan_status_i[ho_index].pending)
  else $error("handoff START to channel %0d not taken by the scheduler", ho_channel);

  a_handoff_zero_free_cycles :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ho_zero_write |-> !host_we && (state_q != ST_CLEAR));

  a_handoff_shadows_locked :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (ho_preparing || ho_unresolved) && host_we |-> (channel_q != ho_channel))
  else $error("host write to channel %0d while its handoff START is pending", ho_channel);

  a_handoff_code_locked :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ho_unresolved && code_write_valid_o[slice_q] |-> (channel_q != ho_channel))
  else $error("code RAM write to channel %0d while its handoff START is pending", ho_channel);
`endif

endmodule

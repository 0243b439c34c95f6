// APB target of the loop processor: staged and active settings, rate and
// status read-back and the global counters.
// The staged words of a channel are one wide entry of a 1R1W RAM, so a host
// write is a read-modify-write, and a START or SETTINGS job copies the whole
// entry into the active RAM in two cycles. The copies own the staged read
// port when they need it and host accesses wait. Neither RAM can be reset,
// so a flag per channel makes a channel's words read as 0 until written.
module bz_loop_regs
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    input  logic     chan_pending_i[NumChans],

    input logic         job_valid_i,
    input bz_slot_job_t job_i      [Cfg.num_slices],

    input  logic                        cfg_rd_en_i,
    input  logic         [ChanBits-1:0] cfg_rd_channel_i,
    output bz_loop_cfg_t                cfg_o,

    input logic                               rate_valid_i,
    input logic        [        ChanBits-1:0] rate_channel_i,
    input logic signed [       PhaseBits-1:0] rate_i,
    input logic        [CodeFractionBits-1:0] code_rate_i,

    input bz_loop_status_t status_i[NumChans],

    input logic update_count_i,
    input logic held_count_i,
    input logic lock_lost_count_i
);

  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;
  localparam int unsigned StrbBits = DataBits / 8;
  localparam int unsigned StagedWords = 12;
  localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1;
  localparam int unsigned SliceBits = (Slices > 1) ? $clog2(Slices) : 1;

  localparam logic [AddrBits-1:0] GlobalBase = 20'h00400;
  localparam logic [AddrBits-1:0] ChannelBase = 20'h08000;

  // Register words
  localparam logic [3:0] WordLoopCtrl = 4'h0;
  localparam logic [3:0] WordAidRatio = 4'h8;
  localparam logic [3:0] WordCn0Thresh = 4'hB;
  localparam logic [3:0] WordLoopStatus = 4'hC;
  localparam logic [3:0] WordLoopRate = 4'hD;
  localparam logic [3:0] WordCodeRateLow = 4'hE;
  localparam logic [5:0] WordUpdates = 6'h00;
  localparam logic [5:0] WordHeld = 6'h01;
  localparam logic [5:0] WordLockLost = 6'h02;

  typedef logic [StagedWords-1:0][DataBits-1:0] staged_t;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_GLOBAL,
    KIND_STAGED,
    KIND_READ_ONLY
  } kind_e;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_READ_DATA
  } state_e;

  // Writable bits, so that reserved bits read back as 0
  function automatic logic [DataBits-1:0] staged_mask(logic [3:0] register_word);
    case (register_word)
      WordLoopCtrl: return 32'h007F_FFFF;
      WordAidRatio: return 32'h0003_FFFF;
      WordCn0Thresh: return 32'h0000_FFFF;
      4'h9, 4'hA: return 32'hFFFF_FFFF;
      default: return 32'h1F01_FFFF;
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

  // Bits 23:17 and 31:29 of a gain word are reserved
  // verilator lint_off UNUSEDSIGNAL
  function automatic bz_loop_gain_t gain_word(logic [DataBits-1:0] value);
    return '{shift: value[28:24], gain: {1'b0, value[16:0]}};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic bz_loop_cfg_t settings(staged_t words);
    bz_loop_cfg_t loop_cfg;
    loop_cfg.enable = words[0][0];
    loop_cfg.pilot = words[0][1];
    loop_cfg.code_disc = bz_code_disc_e'(words[0][3:2]);
    loop_cfg.pll_third = words[0][4];
    loop_cfg.fll_enable = words[0][5];
    loop_cfg.dll_second = words[0][6];
    loop_cfg.carrier_aiding = words[0][7];
    loop_cfg.lock_k = words[0][11:8];
    loop_cfg.cn0_k = words[0][15:12];
    loop_cfg.cn0_m = words[0][17:16];
    loop_cfg.cn0_bit = words[0][22:18];
    loop_cfg.pll_k1 = gain_word(words[1]);
    loop_cfg.pll_k2 = gain_word(words[2]);
    loop_cfg.pll_k3 = gain_word(words[3]);
    loop_cfg.fll_k1 = gain_word(words[4]);
    loop_cfg.fll_k2 = gain_word(words[5]);
    loop_cfg.dll_k1 = gain_word(words[6]);
    loop_cfg.dll_k2 = gain_word(words[7]);
    loop_cfg.aid_ratio = words[8][LoopGainBits-1:0];
    loop_cfg.ext_aiding = words[9];
    loop_cfg.phase_thresh = words[10][15:0];
    loop_cfg.freq_thresh = words[10][31:16];
    loop_cfg.cn0_thresh = words[11][15:0];
    return loop_cfg;
  endfunction

  function automatic logic [DataBits-1:0] saturating_increment(logic [DataBits-1:0] count);
    return (count == '1) ? count : count + 32'd1;
  endfunction

  // Setup phase decode. A setup phase that fell in reset is decoded in the
  // first access cycle out of reset.
  logic                      decoded_q;
  logic                      address_decode;
  logic                      access;
  logic  [     AddrBits-1:2] paddr;
  kind_e                     kind;
  logic  [     ChanBits-1:0] channel;
  logic  [              5:0] word;
  kind_e                     kind_q;
  logic  [ChanIndexBits-1:0] channel_q;
  logic  [              5:0] word_q;
  logic                      pready_q;

  assign address_decode = apb_req_i.psel && !decoded_q && !pready_q;
  assign paddr = apb_req_i.paddr[AddrBits-1:2];

  always_comb begin
    kind = KIND_NONE;
    channel = '0;
    word = paddr[7:2];
    if (paddr[AddrBits-1:8] == GlobalBase[AddrBits-1:8]) begin
      if (word <= WordLockLost) begin
        kind = KIND_GLOBAL;
      end
    end else if (paddr[AddrBits-1:12] == ChannelBase[AddrBits-1:12]) begin
      channel = paddr[11:6];
      word = {2'b00, paddr[5:2]};
      if (int'(channel) < NumChans) begin
        kind = (word[3:0] < WordLoopStatus) ? KIND_STAGED : KIND_READ_ONLY;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
      kind_q <= KIND_NONE;
      channel_q <= '0;
      word_q <= '0;
    end else if (address_decode) begin
      decoded_q <= 1'b1;
      kind_q <= kind;
      channel_q <= channel[ChanIndexBits-1:0];
      word_q <= word;
    end else if (pready_q) begin
      decoded_q <= 1'b0;
    end
  end

  // Access
  state_e                             state_q;
  state_e                             state_d;
  logic                               write;
  logic                               error;
  logic                               done;
  logic        [        DataBits-1:0] done_rdata;
  logic                               host_read;
  logic                               copy_read;
  staged_t                            staged_rdata;
  staged_t                            staged_entry;
  staged_t                            staged_wdata;
  logic                               staged_we;
  logic        [        NumChans-1:0] staged_written_q;
  logic                               pslverr_q;
  logic        [        DataBits-1:0] prdata_q;

  // Rates of the last update, and the holding registers of the code rate
  logic signed [       PhaseBits-1:0] rate_q           [NumChans];
  logic        [CodeFractionBits-1:0] code_rate_q      [NumChans];
  logic        [                 7:0] code_rate_hold_q [NumChans];
  logic        [        DataBits-1:0] updates_q;
  logic        [        DataBits-1:0] held_q;
  logic        [        DataBits-1:0] lock_lost_q;

  assign access = apb_req_i.psel && apb_req_i.penable && decoded_q && !pready_q
               && (state_q == ST_IDLE);
  assign write = apb_req_i.pwrite;
  assign host_read = (state_q == ST_READ) && !copy_read;
  assign staged_entry = staged_written_q[channel_q] ? staged_rdata : '0;

  always_comb begin
    error = 1'b0;
    case (kind_q)
      KIND_NONE:   error = 1'b1;
      KIND_STAGED: error = write && chan_pending_i[channel_q];
      default:     error = write;
    endcase
  end

  always_comb begin
    state_d = state_q;
    done = 1'b0;
    done_rdata = '0;
    staged_we = 1'b0;
    staged_wdata = staged_entry;

    case (state_q)
      ST_IDLE: begin
        if (access) begin
          if (error) begin
            done = 1'b1;
          end else begin
            case (kind_q)
              KIND_STAGED: state_d = ST_READ;
              KIND_GLOBAL: begin
                done = 1'b1;
                case (word_q)
                  WordUpdates: done_rdata = updates_q;
                  WordHeld:    done_rdata = held_q;
                  default:     done_rdata = lock_lost_q;
                endcase
              end
              default: begin
                done = 1'b1;
                case (word_q[3:0])
                  WordLoopStatus: begin
                    done_rdata[0] = status_i[channel_q].phase_lock;
                    done_rdata[1] = status_i[channel_q].freq_lock;
                    done_rdata[2] = status_i[channel_q].code_lock;
                    done_rdata[3] = status_i[channel_q].cn0_valid;
                    done_rdata[31:16] = status_i[channel_q].cn0;
                  end
                  WordLoopRate: done_rdata = rate_q[channel_q];
                  WordCodeRateLow: done_rdata = code_rate_q[channel_q][31:0];
                  default: done_rdata = 32'(code_rate_hold_q[channel_q]);
                endcase
              end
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
        if (write) begin
          staged_we = 1'b1;
          staged_wdata[word_q[3:0]] = merge(staged_entry[word_q[3:0]], apb_req_i.pwdata,
                                            apb_req_i.pstrb) & staged_mask(word_q[3:0]);
        end else begin
          done_rdata = staged_entry[word_q[3:0]];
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
      staged_written_q <= '0;
    end else if (staged_we) begin
      staged_written_q[channel_q] <= 1'b1;
    end
  end

  // Settings copies, one per slice and job
  logic         [       Slices-1:0] copy_pending_q;
  logic         [ChanIndexBits-1:0] copy_channel_q       [Slices];
  logic         [    SliceBits-1:0] copy_slice;
  logic         [ChanIndexBits-1:0] copy_channel;
  logic                             copy_write_q;
  logic         [ChanIndexBits-1:0] copy_write_channel_q;
  logic                             copy_written_q;
  logic         [     NumChans-1:0] active_valid_q;
  logic                             cfg_valid_q;
  bz_loop_cfg_t                     active_rdata;

  assign copy_read = |copy_pending_q;

  always_comb begin
    copy_slice = '0;
    for (int s = Slices - 1; s >= 0; s--) begin
      if (copy_pending_q[s]) begin
        copy_slice = SliceBits'(s);
      end
    end
  end

  assign copy_channel = copy_channel_q[copy_slice];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_pending_q <= '0;
      for (int s = 0; s < Slices; s++) begin
        copy_channel_q[s] <= '0;
      end
    end else begin
      if (copy_read) begin
        copy_pending_q[copy_slice] <= 1'b0;
      end
      if (job_valid_i) begin
        for (int s = 0; s < Slices; s++) begin
          if (job_i[s].start || job_i[s].settings) begin
            copy_pending_q[s] <= 1'b1;
            copy_channel_q[s] <= job_i[s].channel[ChanIndexBits-1:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_write_q <= 1'b0;
      copy_write_channel_q <= '0;
      copy_written_q <= 1'b0;
    end else begin
      copy_write_q <= copy_read;
      copy_write_channel_q <= copy_channel;
      copy_written_q <= staged_written_q[copy_channel];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_valid_q <= '0;
    end else if (copy_write_q) begin
      active_valid_q[copy_write_channel_q] <= 1'b1;
    end
  end

  // Staged and active settings
  bz_ram_1r1w #(
      .T    (staged_t),
      .Depth(NumChans)
  ) u_staged_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (staged_we),
      .waddr_i(channel_q),
      .wdata_i(staged_wdata),
      .re_i   (copy_read || host_read),
      .raddr_i(copy_read ? copy_channel : channel_q),
      .rdata_o(staged_rdata)
  );

  bz_ram_1r1w #(
      .T    (bz_loop_cfg_t),
      .Depth(NumChans)
  ) u_active_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (copy_write_q),
      .waddr_i(copy_write_channel_q),
      .wdata_i(settings(copy_written_q ? staged_rdata : '0)),
      .re_i   (cfg_rd_en_i),
      .raddr_i(cfg_rd_channel_i[ChanIndexBits-1:0]),
      .rdata_o(active_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_valid_q <= 1'b0;
    end else if (cfg_rd_en_i) begin
      cfg_valid_q <= active_valid_q[cfg_rd_channel_i[ChanIndexBits-1:0]];
    end
  end

  assign cfg_o = cfg_valid_q ? active_rdata : '0;

  // Rate read-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChans; c++) begin
        rate_q[c] <= '0;
        code_rate_q[c] <= '0;
        code_rate_hold_q[c] <= '0;
      end
    end else begin
      if (rate_valid_i) begin
        rate_q[rate_channel_i[ChanIndexBits-1:0]] <= rate_i;
        code_rate_q[rate_channel_i[ChanIndexBits-1:0]] <= code_rate_i;
      end
      if (access && !error && kind_q == KIND_READ_ONLY && word_q[3:0] == WordCodeRateLow) begin
        code_rate_hold_q[channel_q] <= code_rate_q[channel_q][CodeFractionBits-1:32];
      end
    end
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      updates_q <= '0;
      held_q <= '0;
      lock_lost_q <= '0;
    end else begin
      if (update_count_i) begin
        updates_q <= saturating_increment(updates_q);
      end
      if (held_count_i) begin
        held_q <= saturating_increment(held_q);
      end
      if (lock_lost_count_i) begin
        lock_lost_q <= saturating_increment(lock_lost_q);
      end
    end
  end

  // Response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= done;
      pslverr_q <= done && error && (state_q == ST_IDLE);
      prdata_q  <= (done && !write && !(error && state_q == ST_IDLE)) ? done_rdata : '0;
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
  else $error("bz_loop_regs: access took more than %0d cycles", MaxAccessCycles);

  a_busy_only_in_access :
  assert property (@(posedge clk_i) disable iff (in_reset) (state_q != ST_IDLE) |-> in_access);

  a_copy_not_lost :
  assert property (@(posedge clk_i) disable iff (in_reset) job_valid_i |-> (copy_pending_q == '0))
  else $error("bz_loop_regs: settings copy still pending at the next job");

  a_copy_read_first :
  assert property (@(posedge clk_i) disable iff (in_reset) copy_read |-> !host_read);

  a_cfg_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    cfg_rd_en_i |-> int'(cfg_rd_channel_i) < NumChans);

  a_rate_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    rate_valid_i |-> int'(rate_channel_i) < NumChans);

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_rsp_o.pready && apb_rsp_o.pslverr) |-> (apb_rsp_o.prdata == '0));

  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pready |=> !apb_rsp_o.pready);
`endif

endmodule

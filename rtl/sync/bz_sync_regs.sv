// APB target of the synchronizer: staged channel settings, channel status and
// the global sync flags. Every register is a flop, so a transfer ends in the
// second cycle of its access phase.
module bz_sync_regs
  import bz_pkg::*;
  import bz_sync_pkg::*;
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

    output bz_sync_settings_t staged_o[NumChans],
    input  bz_sync_status_t   status_i[NumChans],
    input  logic              late_i
);

  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;
  localparam int unsigned StrbBits = DataBits / 8;
  localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1;
  localparam int unsigned BlockChanBits = 7;

  localparam logic [AddrBits-1:0] GlobalBase = 20'h00800;
  localparam logic [AddrBits-1:0] ChannelBase = 20'h09000;

  // Register words
  localparam logic [2:0] WordSyncCtrl = 3'h0;
  localparam logic [2:0] WordSyncAlign = 3'h1;
  localparam logic [2:0] WordBitSync = 3'h2;
  localparam logic [2:0] WordSyncStatus = 3'h3;
  localparam logic [2:0] WordSymbols = 3'h4;
  localparam logic [5:0] WordSyncedLo = 6'h00;
  localparam logic [5:0] WordSyncedHi = 6'h01;
  localparam logic [5:0] WordSyncError = 6'h02;

  typedef enum logic [1:0] {
    KIND_NONE,
    KIND_GLOBAL,
    KIND_STAGED,
    KIND_STATUS
  } kind_e;

  function automatic logic [DataBits-1:0] merge(
      logic [DataBits-1:0] old_value, logic [DataBits-1:0] new_value, logic [StrbBits-1:0] strobe);
    logic [DataBits-1:0] merged;
    for (int b = 0; b < StrbBits; b++) begin
      merged[b*8+:8] = strobe[b] ? new_value[b*8+:8] : old_value[b*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [DataBits-1:0] staged_word(bz_sync_settings_t settings,
                                                      logic [2:0] register_word);
    logic [DataBits-1:0] value;
    value = '0;
    case (register_word)
      WordSyncCtrl: begin
        value[1:0] = settings.mode;
        value[2] = settings.symbols;
        value[5:4] = settings.rotation;
        value[14:8] = settings.tolerance;
        value[19:16] = settings.confirm;
        value[27:24] = settings.loss;
      end
      WordSyncAlign: begin
        value[6:0]  = settings.data_index;
        value[12:8] = settings.symbol_periods;
      end
      default: begin
        value[4:0]   = settings.bit_periods;
        value[15:8]  = settings.bit_count;
        value[23:16] = settings.bit_factor;
      end
    endcase
    return value;
  endfunction

  // Reserved bits of a written word are dropped
  // verilator lint_off UNUSEDSIGNAL
  function automatic bz_sync_settings_t write_word(
      bz_sync_settings_t settings, logic [2:0] register_word, logic [DataBits-1:0] value);
    bz_sync_settings_t updated;
    updated = settings;
    case (register_word)
      WordSyncCtrl: begin
        updated.mode = value[1:0];
        updated.symbols = value[2];
        updated.rotation = value[5:4];
        updated.tolerance = value[14:8];
        updated.confirm = value[19:16];
        updated.loss = value[27:24];
      end
      WordSyncAlign: begin
        updated.data_index = value[6:0];
        updated.symbol_periods = value[12:8];
      end
      default: begin
        updated.bit_periods = value[4:0];
        updated.bit_count   = value[15:8];
        updated.bit_factor  = value[23:16];
      end
    endcase
    return updated;
  endfunction

  function automatic logic write_allowed(logic [2:0] register_word, logic [DataBits-1:0] value);
    case (register_word)
      WordSyncAlign: return (value[12:8] >= 5'd1) && (value[12:8] <= 5'(MaxSymbolPeriods));
      WordBitSync:
      return (value[4:0] >= 5'd2) && (value[4:0] <= 5'(MaxBitPeriods)) && (value[15:8] != '0);
      default: return 1'b1;
    endcase
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Setup phase decode. A setup phase that fell in reset is decoded in the
  // first access cycle out of reset.
  logic                      decoded_q;
  logic                      address_decode;
  logic  [     AddrBits-1:2] paddr;
  kind_e                     kind;
  logic  [BlockChanBits-1:0] block_channel;
  logic  [              5:0] word;
  kind_e                     kind_q;
  logic  [ChanIndexBits-1:0] channel_q;
  logic  [              5:0] word_q;
  logic                      pready_q;

  assign address_decode = apb_req_i.psel && !decoded_q && !pready_q;
  assign paddr = apb_req_i.paddr[AddrBits-1:2];

  always_comb begin
    kind = KIND_NONE;
    block_channel = paddr[11:5];
    word = paddr[7:2];
    if (paddr[AddrBits-1:8] == GlobalBase[AddrBits-1:8]) begin
      if (word <= WordSyncError) begin
        kind = KIND_GLOBAL;
      end
    end else if (paddr[AddrBits-1:12] == ChannelBase[AddrBits-1:12]) begin
      word = {3'b000, paddr[4:2]};
      if (int'(block_channel) < NumChans) begin
        if (word[2:0] <= WordBitSync) begin
          kind = KIND_STAGED;
        end else if (word[2:0] <= WordSymbols) begin
          kind = KIND_STATUS;
        end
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
      channel_q <= ChanIndexBits'(block_channel);
      word_q <= word;
    end else if (pready_q) begin
      decoded_q <= 1'b0;
    end
  end

  // Access
  logic                               access;
  logic                               write;
  logic                               error;
  logic              [  DataBits-1:0] write_value;
  logic              [  DataBits-1:0] read_value;
  logic              [  DataBits-1:0] synced_lo;
  logic              [  DataBits-1:0] synced_hi;
  logic              [2*DataBits-1:0] synced_all;
  logic                               late_q;
  bz_sync_settings_t                  staged_q    [NumChans];
  bz_sync_status_t                    status;

  assign access = apb_req_i.psel && apb_req_i.penable && decoded_q && !pready_q;
  assign write = apb_req_i.pwrite;
  assign status = status_i[channel_q];
  assign write_value = merge(
      staged_word(staged_q[channel_q], word_q[2:0]), apb_req_i.pwdata, apb_req_i.pstrb
  );

  always_comb begin
    synced_all = '0;
    for (int c = 0; c < NumChans; c++) begin
      synced_all[c] = status_i[c].state == SYNC_SYNCED;
    end
  end

  assign synced_lo = synced_all[DataBits-1:0];
  assign synced_hi = synced_all[2*DataBits-1:DataBits];

  always_comb begin
    error = 1'b0;
    case (kind_q)
      KIND_NONE:   error = 1'b1;
      KIND_STAGED: error = write && !write_allowed(word_q[2:0], write_value);
      default:     error = write;
    endcase
  end

  always_comb begin
    read_value = '0;
    case (kind_q)
      KIND_GLOBAL: begin
        case (word_q)
          WordSyncedLo: read_value = synced_lo;
          WordSyncedHi: read_value = synced_hi;
          default:      read_value[0] = late_q;
        endcase
      end
      KIND_STAGED: read_value = staged_word(staged_q[channel_q], word_q[2:0]);
      KIND_STATUS: begin
        if (word_q[2:0] == WordSyncStatus) begin
          read_value[2:0] = status.state;
          read_value[3] = status.lost;
          read_value[4] = status.polarity;
          read_value[12:8] = status.bit_offset;
          read_value[23:16] = status.score;
        end else begin
          read_value = status.symbols;
        end
      end
      default: read_value = '0;
    endcase
  end

  // Staged settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChans; c++) begin
        staged_q[c] <= SettingsReset;
      end
    end else if (access && write && !error && kind_q == KIND_STAGED) begin
      staged_q[channel_q] <= write_word(staged_q[channel_q], word_q[2:0], write_value);
    end
  end

  assign staged_o = staged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else if (late_i) begin
      late_q <= 1'b1;
    end
  end

  // Response
  logic                pslverr_q;
  logic [DataBits-1:0] prdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      prdata_q  <= (access && !write && !error) ? read_value : '0;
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
  logic in_reset;
  assign in_reset = !rst_ni;

  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pready |=> !apb_rsp_o.pready);

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_rsp_o.pready && apb_rsp_o.pslverr) |-> (apb_rsp_o.prdata == '0));

  a_ready_after_access :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_req_i.psel && apb_req_i.penable && decoded_q && !pready_q) |=> apb_rsp_o.pready);
`endif

endmodule

// Shadow loader. A START needs 19 shadow words and four slices can start a
// channel in the same slot, which the one-word-per-cycle shadow port cannot
// serve inside a 32-cycle lead. The host locks a channel's shadows while its
// command is pending, so we copy them as soon as the command is written and
// keep the decoded words per slice until the prefetch reads them.
module bz_cmd_loader
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg           = BZ_CFG_DEFAULT,
    localparam int unsigned Slices        = Cfg.num_slices,
    localparam int unsigned Slots         = Cfg.chans_per_slice,
    localparam int unsigned NumChans      = Slices * Slots,
    localparam int unsigned SlotIndexBits = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned SliceBits     = (Slices > 1) ? $clog2(Slices) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       [NumChans-1:0] request_i,
    input  bz_cmd_op_e                opcode_i      [NumChans],
    output logic                      done_o,
    output logic       [ChanBits-1:0] done_channel_o,

    output logic                shadow_rd_en_o,
    output logic [ChanBits-1:0] shadow_rd_channel_o,
    output logic [         4:0] shadow_rd_word_o,
    input  logic [        31:0] shadow_rd_data_i,

    input  logic                              rd_en_i    [Slices],
    input  logic          [SlotIndexBits-1:0] rd_slot_i  [Slices],
    output bz_chan_ctx_t                      start_ctx_o[Slices],
    output bz_integ_cfg_t                     integ_cfg_o[Slices],
    output bz_sync_set_t                      sync_set_o [Slices]
);

  // Shadow word numbers (register offset / 4)
  localparam int unsigned WordCode = 0;
  localparam int unsigned WordRamBase = 1;
  localparam int unsigned WordDataTaps = 2;
  localparam int unsigned WordDataInit = 3;
  localparam int unsigned WordPilotTaps = 4;
  localparam int unsigned WordPilotInit = 5;
  localparam int unsigned WordStages = 6;
  localparam int unsigned WordDataSubcarrier = 7;
  localparam int unsigned WordPilotSubcarrier = 8;
  localparam int unsigned WordSpacing = 9;
  localparam int unsigned WordCarrierRate = 10;
  localparam int unsigned WordCodeRateLow = 11;
  localparam int unsigned WordCodeRateHigh = 12;
  localparam int unsigned WordCarrierPhase = 13;
  localparam int unsigned WordCodeChip = 14;
  localparam int unsigned WordCodeFraction = 15;
  localparam int unsigned WordIntegration = 16;
  localparam int unsigned WordSync = 17;
  localparam int unsigned WordDataState = 21;
  localparam int unsigned WordPilotState = 22;
  localparam int unsigned NumWords = 23;

  typedef logic [NumWords-1:0] word_mask_t;

  localparam word_mask_t StartWords = word_mask_t'((1 << (WordIntegration + 1)) - 1)
                                    | word_mask_t'(1 << WordDataState)
                                    | word_mask_t'(1 << WordPilotState);
  localparam word_mask_t SettingsWords = word_mask_t'(1 << WordSpacing)
                                       | word_mask_t'(1 << WordIntegration);
  localparam word_mask_t RatesWords = word_mask_t'(1 << WordCarrierRate)
                                    | word_mask_t'(1 << WordCodeRateLow)
                                    | word_mask_t'(1 << WordCodeRateHigh);
  localparam word_mask_t SyncWords = word_mask_t'(1 << WordSync);

  typedef struct packed {
    bz_nco_t                 nco;
    bz_code_cfg_t            code;
    bz_spacing_t             spacing;
    logic [LfsrBits-1:0]     data_state_a;
    logic [LfsrBits-1:0]     data_state_b;
    logic [LfsrBits-1:0]     pilot_state_a;
    logic [LfsrBits-1:0]     pilot_state_b;
    logic [CodeChipBits-1:0] lfsr_chip;
    bz_integ_cfg_t           integ;
    bz_sync_set_t            sync;
  } payload_t;

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_READ,
    LOAD_WRITE
  } load_state_e;

  load_state_e                     state_q;
  logic        [     ChanBits-1:0] channel_q;
  logic        [    SliceBits-1:0] slice_q;
  logic        [SlotIndexBits-1:0] slot_q       [Slices];
  word_mask_t                      words_q;
  logic                            data_due_q;
  logic        [              4:0] data_word_q;
  payload_t                        staging_q;

  logic                            pick_valid;
  logic        [     ChanBits-1:0] pick_channel;
  logic        [    SliceBits-1:0] pick_slice;
  logic        [SlotIndexBits-1:0] pick_slot;
  bz_cmd_op_e                      pick_opcode;
  logic        [              4:0] read_word;
  logic        [ CodeChipBits-1:0] lfsr_chip;

  function automatic word_mask_t words_of(bz_cmd_op_e opcode);
    case (opcode)
      CMD_START:    return StartWords;
      CMD_SETTINGS: return SettingsWords;
      CMD_RATES:    return RatesWords;
      CMD_SYNC:     return SyncWords;
      default:      return '0;
    endcase
  endfunction

  // Lowest channel waiting, with its slice and slot found by counting
  always_comb begin
    pick_valid   = 1'b0;
    pick_channel = '0;
    pick_slice   = '0;
    pick_slot    = '0;
    pick_opcode  = CMD_NONE;
    for (int s = Slices - 1; s >= 0; s--) begin
      for (int k = Slots - 1; k >= 0; k--) begin
        if (request_i[s*Slots+k]) begin
          pick_valid   = 1'b1;
          pick_channel = ChanBits'(s * Slots + k);
          pick_slice   = SliceBits'(s);
          pick_slot    = SlotIndexBits'(k);
          pick_opcode  = opcode_i[s*Slots+k];
        end
      end
    end
  end

  always_comb begin
    read_word = '0;
    for (int w = NumWords - 1; w >= 0; w--) begin
      if (words_q[w]) begin
        read_word = 5'(w);
      end
    end
  end

  // Sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= LOAD_IDLE;
      channel_q <= '0;
      slice_q   <= '0;
      words_q   <= '0;
    end else begin
      case (state_q)
        LOAD_IDLE: begin
          if (pick_valid) begin
            state_q   <= LOAD_READ;
            channel_q <= pick_channel;
            slice_q   <= pick_slice;
            words_q   <= words_of(pick_opcode);
          end
        end
        LOAD_READ: begin
          if (words_q != '0) begin
            words_q[read_word] <= 1'b0;
          end else if (!data_due_q) begin
            state_q <= LOAD_WRITE;
          end
        end
        default: begin
          state_q <= LOAD_IDLE;
        end
      endcase
    end
  end

  // Write slot, one copy per slice
  // The copies carry keep so that synthesis does not merge them back into
  // one net that reaches the address pins of every payload macro.
  for (genvar s = 0; s < Slices; s++) begin : gen_slot
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q[s] <= '0;
      end else if ((state_q == LOAD_IDLE) && pick_valid) begin
        slot_q[s] <= pick_slot;
      end
    end
  end

  assign shadow_rd_en_o      = (state_q == LOAD_READ) && (words_q != '0);
  assign shadow_rd_channel_o = channel_q;
  assign shadow_rd_word_o    = read_word;

  assign done_o              = (state_q == LOAD_WRITE);
  assign done_channel_o      = channel_q;

  // Word decoding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_due_q  <= 1'b0;
      data_word_q <= '0;
    end else begin
      data_due_q  <= shadow_rd_en_o;
      data_word_q <= read_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '0;
    end else if ((state_q == LOAD_IDLE) && pick_valid) begin
      staging_q <= '0;
    end else if (data_due_q) begin
      case (int'(data_word_q))
        WordCode: begin
          staging_q.code.code_length <= shadow_rd_data_i[CodeChipBits-1:0];
          staging_q.code.data_lfsr   <= shadow_rd_data_i[16];
          staging_q.code.pilot_lfsr  <= shadow_rd_data_i[17];
        end
        WordRamBase: begin
          staging_q.code.data_base  <= shadow_rd_data_i[CodeRamAddrBits-1:0];
          staging_q.code.pilot_base <= shadow_rd_data_i[16+:CodeRamAddrBits];
        end
        WordDataTaps: begin
          staging_q.code.data_lfsr_cfg.taps_a <= shadow_rd_data_i[15:0];
          staging_q.code.data_lfsr_cfg.taps_b <= shadow_rd_data_i[31:16];
        end
        WordDataInit: begin
          staging_q.code.data_lfsr_cfg.init_a <= shadow_rd_data_i[15:0];
          staging_q.code.data_lfsr_cfg.init_b <= shadow_rd_data_i[31:16];
        end
        WordPilotTaps: begin
          staging_q.code.pilot_lfsr_cfg.taps_a <= shadow_rd_data_i[15:0];
          staging_q.code.pilot_lfsr_cfg.taps_b <= shadow_rd_data_i[31:16];
        end
        WordPilotInit: begin
          staging_q.code.pilot_lfsr_cfg.init_a <= shadow_rd_data_i[15:0];
          staging_q.code.pilot_lfsr_cfg.init_b <= shadow_rd_data_i[31:16];
        end
        WordStages: begin
          staging_q.code.data_lfsr_cfg.stages_a  <= shadow_rd_data_i[3:0];
          staging_q.code.data_lfsr_cfg.stages_b  <= shadow_rd_data_i[7:4];
          staging_q.code.pilot_lfsr_cfg.stages_a <= shadow_rd_data_i[11:8];
          staging_q.code.pilot_lfsr_cfg.stages_b <= shadow_rd_data_i[15:12];
        end
        WordDataSubcarrier: staging_q.code.data_subcarrier <= shadow_rd_data_i;
        WordPilotSubcarrier: staging_q.code.pilot_subcarrier <= shadow_rd_data_i;
        WordSpacing: begin
          staging_q.spacing.data_el    <= shadow_rd_data_i[SpacingBits-1:0];
          staging_q.spacing.pilot_el   <= shadow_rd_data_i[8+:SpacingBits];
          staging_q.spacing.pilot_wide <= shadow_rd_data_i[16+:SpacingBits];
        end
        WordCarrierRate: staging_q.nco.rate <= shadow_rd_data_i;
        WordCodeRateLow: staging_q.nco.code_rate[31:0] <= shadow_rd_data_i;
        WordCodeRateHigh:
        staging_q.nco.code_rate[CodeFractionBits-1:32] <= shadow_rd_data_i[CodeFractionBits-33:0];
        WordCarrierPhase: staging_q.nco.phase <= shadow_rd_data_i;
        WordCodeChip: staging_q.nco.chip <= shadow_rd_data_i[CodeChipBits-1:0];
        WordCodeFraction: staging_q.nco.fraction <= {shadow_rd_data_i, 8'd0};
        WordIntegration: begin
          staging_q.integ.data_length            <= shadow_rd_data_i[IntegLengthBits-1:0];
          staging_q.integ.pilot_length           <= shadow_rd_data_i[8+:IntegLengthBits];
          staging_q.integ.data_secondary_length  <= shadow_rd_data_i[23:16];
          staging_q.integ.pilot_secondary_length <= shadow_rd_data_i[31:24];
        end
        WordSync: begin
          staging_q.sync.pilot_index    <= shadow_rd_data_i[SecondaryIndexBits-1:0];
          staging_q.sync.pilot_polarity <= shadow_rd_data_i[8];
          staging_q.sync.data_index     <= shadow_rd_data_i[16+:SecondaryIndexBits];
          staging_q.sync.data_polarity  <= shadow_rd_data_i[24];
        end
        WordDataState: begin
          staging_q.data_state_a <= shadow_rd_data_i[15:0];
          staging_q.data_state_b <= shadow_rd_data_i[31:16];
        end
        WordPilotState: begin
          staging_q.pilot_state_a <= shadow_rd_data_i[15:0];
          staging_q.pilot_state_b <= shadow_rd_data_i[31:16];
        end
        default: ;
      endcase
    end
  end

  // The LFSR state words produce chip (CODE_CHIP - 2) mod CODE_LENGTH.
  always_comb begin
    if (staging_q.nco.chip >= CodeChipBits'(2)) begin
      lfsr_chip = staging_q.nco.chip - CodeChipBits'(2);
    end else begin
      lfsr_chip = staging_q.nco.chip + staging_q.code.code_length - CodeChipBits'(2);
    end
  end

  // Decoded commands per slice
  for (genvar s = 0; s < Slices; s++) begin : gen_store
    payload_t write_data;
    payload_t read_data;
    logic     write_enable;

    always_comb begin
      write_data = staging_q;
      write_data.lfsr_chip = lfsr_chip;
    end

    assign write_enable = (state_q == LOAD_WRITE) && (slice_q == SliceBits'(s));

    bz_ram_1r1w #(
        .T    (payload_t),
        .Depth(Slots)
    ) u_payload_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write_enable),
        .waddr_i(slot_q[s]),
        .wdata_i(write_data),
        .re_i   (rd_en_i[s]),
        .raddr_i(rd_slot_i[s]),
        .rdata_o(read_data)
    );

    always_comb begin
      start_ctx_o[s] = '0;
      start_ctx_o[s].nco = read_data.nco;
      start_ctx_o[s].code = read_data.code;
      start_ctx_o[s].spacing = read_data.spacing;
      start_ctx_o[s].data_window.lfsr_a = read_data.data_state_a;
      start_ctx_o[s].data_window.lfsr_b = read_data.data_state_b;
      start_ctx_o[s].data_window.lfsr_chip = read_data.lfsr_chip;
      start_ctx_o[s].pilot_window.lfsr_a = read_data.pilot_state_a;
      start_ctx_o[s].pilot_window.lfsr_b = read_data.pilot_state_b;
      start_ctx_o[s].pilot_window.lfsr_chip = read_data.lfsr_chip;
    end

    assign integ_cfg_o[s] = read_data.integ;
    assign sync_set_o[s]  = read_data.sync;
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_read_only_while_loading :
  assert property (@(posedge clk_i) disable iff (in_reset)
    shadow_rd_en_o |-> (state_q == LOAD_READ))
  else $error("shadow read outside a load");

  a_loaded_channel_waits :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (state_q != LOAD_IDLE) |-> |(request_i & (NumChans'(1) << channel_q)))
  else $error("channel %0d stopped waiting while its shadows were read", channel_q);
`endif

endmodule

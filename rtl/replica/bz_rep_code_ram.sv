// Code RAM of the slice's channels, shared by window reads, host writes and
// acquisition reads. A read burst takes twelve fixed cycles (data words 0 to
// 5, then pilot words 0 to 5) and skips the cycles of a component that is not
// read. Host writes take every cycle that the burst leaves free, and an
// acquisition read takes a cycle that neither of them uses. The macros have
// no write mask, so a write with partial byte strobes reads the word in one
// free cycle and writes the merged word in a later one.
module bz_rep_code_ram
  import bz_pkg::*;
#(
    parameter bz_cfg_t     Cfg   = BZ_CFG_DEFAULT,
    parameter int unsigned Slice = 0,

    localparam int unsigned ChanIndexBits = (Cfg.chans_per_slice > 1) ? $clog2(
        Cfg.chans_per_slice
    ) : 1,
    localparam int unsigned WordBits = $clog2(Cfg.code_ram_chips / 32)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     read_start_i,
    input logic [ChanIndexBits-1:0] read_channel_i,
    input logic [              1:0] read_enable_i,
    // Per component: word of the window's first chip, word of chip 0
    input logic [     WordBits-1:0] read_first_word_i[2],
    input logic [     WordBits-1:0] read_zero_word_i [2],

    output logic        rd_valid_o,
    output logic        rd_component_o,
    output logic [ 2:0] rd_index_o,
    output logic [31:0] rd_data_o,

    input  logic           code_write_valid_i,
    input  bz_code_write_t code_write_i,
    output logic           code_write_ready_o,

    // Channel index within the slice
    input  logic                 code_read_valid_i,
    output logic                 code_read_ready_o,
    input  bz_code_read_t        code_read_i,
    output logic                 code_read_data_valid_o,
    output logic          [31:0] code_read_data_o
);

  localparam int unsigned RamDepth = Cfg.chans_per_slice << WordBits;
  localparam int unsigned RamAddrBits = $clog2(RamDepth);
  localparam int unsigned BurstWords = 12;
  localparam int unsigned SliceFirstChannel = Slice * Cfg.chans_per_slice;

  typedef logic [RamAddrBits-1:0] ram_addr_t;
  typedef logic [WordBits-1:0] word_t;

  typedef enum logic [1:0] {
    MERGE_IDLE,
    MERGE_READ,
    MERGE_WRITE
  } merge_state_e;

  logic                             burst_active_q;
  logic         [              3:0] burst_count_q;
  logic         [ChanIndexBits-1:0] channel_q;
  logic         [              1:0] enable_q;
  word_t                            first_word_q    [2];
  word_t                            zero_word_q     [2];

  logic                             burst_component;
  logic         [              2:0] burst_index;
  logic                             burst_read;
  word_t                            burst_word;
  logic         [              2:0] zero_offset;

  logic         [ChanIndexBits-1:0] write_channel;
  logic                             full_write;
  logic                             write_claim;
  logic                             merge_read;
  logic                             merge_write;
  merge_state_e                     merge_state_q;
  logic         [             31:0] merged_q;
  logic         [             31:0] ram_wdata;
  logic         [ChanIndexBits-1:0] read_channel;
  logic                             read_access;
  logic                             read_pending_q;
  logic                             ram_en;
  logic                             ram_we;
  ram_addr_t                        ram_addr;
  logic         [             31:0] ram_rdata;

  logic                             rd_valid_q;
  logic                             rd_component_q;
  logic         [              2:0] rd_index_q;

  // Burst sequencing
  assign burst_component = (burst_count_q >= 4'd6);
  assign burst_index = burst_component ? 3'(burst_count_q - 4'd6) : burst_count_q[2:0];
  assign burst_read = burst_active_q && enable_q[burst_component];

  assign zero_offset = burst_index - 3'd3;

  always_comb begin
    if (burst_index < 3'd3) begin
      burst_word = first_word_q[burst_component] + word_t'(burst_index);
    end else begin
      burst_word = zero_word_q[burst_component] + word_t'(zero_offset);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_active_q <= 1'b0;
      burst_count_q  <= '0;
    end else if (read_start_i) begin
      burst_active_q <= 1'b1;
      burst_count_q  <= '0;
    end else if (burst_active_q) begin
      burst_count_q <= burst_count_q + 1'b1;
      if (burst_count_q == 4'(BurstWords - 1)) begin
        burst_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start_i) begin
      channel_q    <= read_channel_i;
      enable_q     <= read_enable_i;
      first_word_q <= read_first_word_i;
      zero_word_q  <= read_zero_word_i;
    end
  end

  // Port sharing
  assign write_channel = ChanIndexBits'(code_write_i.channel - ChanBits'(SliceFirstChannel));
  assign full_write = &code_write_i.strobe;
  assign merge_read = code_write_valid_i && !full_write && !burst_read
                    && (merge_state_q == MERGE_IDLE);
  assign merge_write = !burst_read && (merge_state_q == MERGE_WRITE);
  assign code_write_ready_o = full_write ? !burst_read : merge_write;

  // A host write claims every cycle but the one between its merge read and
  // merge write, and an acquisition read may take that cycle as well. Only a
  // partial write reaches MERGE_READ, so we leave the strobes out of the claim
  // to keep them off the path from the host write to code_read_ready_o.
  assign write_claim = code_write_valid_i && (merge_state_q != MERGE_READ);
  assign read_channel = ChanIndexBits'(code_read_i.channel);
  assign code_read_ready_o = !burst_read && !write_claim;
  assign read_access = code_read_valid_i && code_read_ready_o;

  assign ram_en = burst_read || write_claim || read_access;
  assign ram_we = !burst_read && code_write_valid_i && (full_write || merge_write);
  assign ram_wdata = full_write ? code_write_i.data : merged_q;

  always_comb begin
    if (burst_read) begin
      ram_addr = ram_addr_t'({channel_q, burst_word});
    end else if (write_claim) begin
      ram_addr = ram_addr_t'({write_channel, code_write_i.word[WordBits-1:0]});
    end else begin
      ram_addr = ram_addr_t'({read_channel, code_read_i.word[WordBits-1:0]});
    end
  end

  // Read-modify-write of a partial word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_state_q <= MERGE_IDLE;
    end else begin
      case (merge_state_q)
        MERGE_IDLE:  if (merge_read) merge_state_q <= MERGE_READ;
        MERGE_READ:  merge_state_q <= MERGE_WRITE;
        MERGE_WRITE: if (merge_write) merge_state_q <= MERGE_IDLE;
        default:     merge_state_q <= MERGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_state_q == MERGE_READ) begin
      for (int b = 0; b < 4; b++) begin
        merged_q[b*8+:8] <= code_write_i.strobe[b] ? code_write_i.data[b*8+:8] : ram_rdata[b*8+:8];
      end
    end
  end

  bz_ram_sp #(
      .T    (logic [31:0]),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= burst_read;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_component_q <= burst_component;
    rd_index_q     <= burst_index;
  end

  // Acquisition read data, registered at the slice edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      code_read_data_valid_o <= 1'b0;
    end else begin
      read_pending_q <= read_access;
      code_read_data_valid_o <= read_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) begin
      code_read_data_o <= ram_rdata;
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_component_o = rd_component_q;
  assign rd_index_o = rd_index_q;
  assign rd_data_o = ram_rdata;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (in_reset) read_start_i |-> !burst_active_q)
  else $error("bz_rep_code_ram: burst started while one is running");

  a_write_channel_in_slice :
  assert property (@(posedge clk_i) disable iff (in_reset)
    code_write_valid_i |-> (int'(write_channel) < Cfg.chans_per_slice)
      && (int'(code_write_i.channel) == SliceFirstChannel + int'(write_channel)))
  else
    $error("bz_rep_code_ram: write to channel %0d outside slice %0d", code_write_i.channel, Slice);

  a_write_word_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    code_write_valid_i |-> int'(code_write_i.word) < (1 << WordBits))
  else $error("bz_rep_code_ram: write to word %0d", code_write_i.word);

  a_read_channel_in_slice :
  assert property (@(posedge clk_i) disable iff (in_reset)
    read_start_i |-> int'(read_channel_i) < Cfg.chans_per_slice)
  else $error("bz_rep_code_ram: read of channel %0d", read_channel_i);

  a_code_read_in_slice :
  assert property (@(posedge clk_i) disable iff (in_reset)
    code_read_valid_i |-> (int'(code_read_i.channel) < Cfg.chans_per_slice)
      && (int'(code_read_i.word) < (1 << WordBits)))
  else
    $error("bz_rep_code_ram: read of channel %0d word %0d", code_read_i.channel, code_read_i.word);

  a_code_read_stable_until_taken :
  assert property (@(posedge clk_i) disable iff (in_reset)
    code_read_valid_i && !code_read_ready_o |=> code_read_valid_i && $stable(
      code_read_i
  ))
  else $error("bz_rep_code_ram: acquisition read dropped before it was taken");

  a_code_read_alone :
  assert property (@(posedge clk_i) disable iff (in_reset)
    read_access |-> !burst_read && !ram_we && !merge_read)
  else $error("bz_rep_code_ram: acquisition read shares the port");

  a_write_has_strobes :
  assert property (@(posedge clk_i) disable iff (in_reset)
    code_write_valid_i |-> (code_write_i.strobe != '0))
  else $error("bz_rep_code_ram: write without byte strobes");

  a_merge_only_for_writes :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (merge_state_q != MERGE_IDLE) |-> code_write_valid_i && !full_write);

  a_write_stable_until_taken :
  assert property (@(posedge clk_i) disable iff (in_reset)
    code_write_valid_i && !code_write_ready_o |=> code_write_valid_i && $stable(
      code_write_i
  ))
  else $error("bz_rep_code_ram: host write dropped before it was taken");
`endif

endmodule

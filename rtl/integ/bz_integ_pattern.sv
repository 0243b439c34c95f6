// Secondary code patterns of every channel, eight words per channel (data in
// words 0 to 3, pilot in 4 to 7). During a turn we read the four chips a
// record can need in phases 2 to 5, and a host write is taken into a
// one-entry holding register and stored in phases 6, 7, 0 and 1. A write with
// partial byte strobes reads the word in one free cycle and writes the merged
// word in a later one, because the macros have no write mask.
module bz_integ_pattern
  import bz_pkg::*;
  import bz_integ_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = bz_num_chans(Cfg),
    localparam int unsigned Depth    = NumChans * 8,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           [         2:0] phase_i,
    input logic                          lookup_valid_i,
    // checked by an assertion only
    input logic                          lookup_running_i,
    input logic           [ChanBits-1:0] channel_i,
    input bz_chip_index_t                index_i,

    input  logic              write_valid_i,
    input  bz_pattern_write_t write_i,
    output logic              write_ready_o,

    output bz_chip_flags_t bits_o
);

  localparam logic [2:0] PhaseFirstRead = 3'd2;
  localparam logic [2:0] PhaseLastRead = 3'd5;

  typedef logic [AddrBits-1:0] addr_t;

  typedef enum logic [1:0] {
    STORE_IDLE,
    STORE_MERGE,
    STORE_WRITE
  } store_state_e;

  logic                                       read_slot;
  logic                                       read_en;
  logic                                       take;
  logic                                       held_q;
  bz_pattern_write_t                          held_write_q;
  logic                                       held_full;
  store_state_e                               store_state_q;
  logic                                       store_read;
  logic                                       store_write;
  logic              [                  31:0] merged_q;
  logic              [                  31:0] ram_wdata;
  logic                                       ram_en;
  addr_t                                      ram_addr;
  logic              [                  31:0] ram_rdata;
  logic              [                   1:0] read_select;
  logic                                       read_pilot;
  logic              [SecondaryIndexBits-1:0] read_index;
  logic                                       capture_q;
  logic              [                   1:0] capture_select_q;
  logic              [                   4:0] capture_bit_q;
  bz_chip_flags_t                             bits_q;

  assign read_slot = (phase_i >= PhaseFirstRead) && (phase_i <= PhaseLastRead);
  assign read_en = lookup_valid_i && read_slot;

  // Holding register
  // The host port sees only this register, so its ready is a flop and the
  // APB response never waits on the turn phase or the lookup. A record of a
  // channel that is not running can still read a pattern whose write is
  // held, and its chips are never used.
  assign write_ready_o = !held_q;
  assign take = write_valid_i && !held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (take) begin
      held_q <= 1'b1;
    end else if (store_write) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      held_write_q <= write_i;
    end
  end

  // Store in the free phases, full words at once and partial words by a
  // read, a merge and a write
  assign held_full = &held_write_q.strobe;
  assign store_read = held_q && !read_slot && !held_full && (store_state_q == STORE_IDLE);
  assign store_write = held_q && !read_slot
      && (held_full ? (store_state_q == STORE_IDLE) : (store_state_q == STORE_WRITE));
  assign ram_wdata = held_full ? held_write_q.data : merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_state_q <= STORE_IDLE;
    end else begin
      case (store_state_q)
        STORE_IDLE:  if (store_read) store_state_q <= STORE_MERGE;
        STORE_MERGE: store_state_q <= STORE_WRITE;
        STORE_WRITE: if (store_write) store_state_q <= STORE_IDLE;
        default:     store_state_q <= STORE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_state_q == STORE_MERGE) begin
      for (int b = 0; b < 4; b++) begin
        merged_q[b*8+:8] <= held_write_q.strobe[b] ? held_write_q.data[b*8+:8] : ram_rdata[b*8+:8];
      end
    end
  end

  // Read order: data current, pilot current, data next, pilot next
  assign read_select = 2'(phase_i - PhaseFirstRead);
  always_comb begin
    unique case (read_select)
      2'd0: read_index = index_i.data_current;
      2'd1: read_index = index_i.pilot_current;
      2'd2: read_index = index_i.data_next;
      2'd3: read_index = index_i.pilot_next;
    endcase
  end
  assign read_pilot = read_select[0];

  assign ram_en = read_en || store_read || store_write;
  assign ram_addr = read_slot ? addr_t'({channel_i, read_pilot, read_index[6:5]})
                              : addr_t'({held_write_q.channel, held_write_q.word});

  bz_ram_sp #(
      .T    (logic [31:0]),
      .Depth(Depth)
  ) u_pattern_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (store_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Chip pick, one cycle after each read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
      capture_select_q <= '0;
      capture_bit_q <= '0;
      bits_q <= '0;
    end else begin
      capture_q <= read_en;
      capture_select_q <= read_select;
      capture_bit_q <= read_index[4:0];
      if (capture_q) begin
        unique case (capture_select_q)
          2'd0: bits_q.data_current <= ram_rdata[capture_bit_q];
          2'd1: bits_q.pilot_current <= ram_rdata[capture_bit_q];
          2'd2: bits_q.data_next <= ram_rdata[capture_bit_q];
          2'd3: bits_q.pilot_next <= ram_rdata[capture_bit_q];
        endcase
      end
    end
  end

  assign bits_o = bits_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_write_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    take |-> int'(write_i.channel) < NumChans)
  else $error("bz_integ_pattern: write to channel %0d", write_i.channel);

  a_read_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset) read_en |-> int'(channel_i) < NumChans)
  else $error("bz_integ_pattern: read for channel %0d", channel_i);

  bz_pattern_write_t write_last_q;

  always_ff @(posedge clk_i) begin
    write_last_q <= write_i;
  end

  logic write_valid_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_last_q <= 1'b0;
    end else begin
      write_valid_last_q <= write_valid_i && !write_ready_o;
    end
  end

  a_write_has_strobes :
  assert property (@(posedge clk_i) disable iff (in_reset) write_valid_i |-> (write_i.strobe != '0))
  else $error("bz_integ_pattern: write without byte strobes");

  a_write_held_until_taken :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (write_valid_i && write_valid_last_q) |-> (write_i == write_last_q))
  else $error("bz_integ_pattern: pattern write changed before it was taken");

  // A taken write is in the store by the end of the seventh cycle after it
  a_write_stored_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset) take |=> ##[0:6] store_write)
  else $error("bz_integ_pattern: held write not stored within 7 cycles");

  // The window holds a channel's pattern from ACTIVE on, more than 32 cycles
  // before its START record reads it, until its STOP record is written back,
  // so a record of a running channel never meets a held write of its own.
  a_read_after_store :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (read_en && lookup_running_i) |-> !(held_q && (held_write_q.channel == channel_i)))
  else
    $error("bz_integ_pattern: read of running channel %0d before its write is stored", channel_i);

  a_store_outside_reads :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (store_read || store_write) |-> !read_slot);

  a_merge_only_when_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (store_state_q != STORE_IDLE) |-> held_q && !held_full);
`endif

endmodule

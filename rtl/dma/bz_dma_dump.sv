// Dump records: channel filter, packing into six beats with the reported
// index, and the FIFO of eight records in front of ring 0.
// The burst side decides on the oldest undecided record and the write-data
// side reads and frees records in the same order, so the FIFO keeps two read
// pointers. A slot is taken when its record arrives and freed on release.
module bz_dma_dump
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          dump_valid_i,
    input bz_dump_t      dump_i,
    input bz_time_base_t time_base_i,

    input  logic [NumChans-1:0] chan_en_i,
    input  logic                ring_open_i,
    output logic                drop_o,

    output logic rec_valid_o,
    input  logic rec_take_i,

    input  logic               rd_en_i,
    input  logic         [2:0] rd_beat_i,
    output bz_dma_beat_t       rd_data_o,
    input  logic               release_i
);

  localparam int unsigned RecordSlotBits = $clog2(DumpRecords);
  localparam int unsigned CountBits = $clog2(DumpRecords + 1);
  localparam int unsigned Depth = DumpRecords * DumpBeats;
  localparam int unsigned AddrBits = $clog2(Depth);
  localparam logic [2:0] LastStep = 3'(DumpBeats - 1);
  localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1;

  typedef logic [RecordSlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [AddrBits-1:0] addr_t;

  function automatic addr_t beat_addr(slot_t slot, logic [2:0] beat);
    return (addr_t'(slot) << 2) + (addr_t'(slot) << 1) + addr_t'(beat);
  endfunction

  // Arrival
  logic enabled;
  logic full;
  logic accept;

  logic packing_q;
  logic [2:0] step_q;
  slot_t write_slot_q;
  slot_t read_slot_q;
  count_t used_q;
  count_t undecided_q;

  assign enabled = (int'(dump_i.channel) < NumChans) && chan_en_i[dump_i.channel[ChanIndexBits-1:0]];
  assign full = used_q == count_t'(DumpRecords);
  assign accept = dump_valid_i && enabled && ring_open_i && !full;
  assign drop_o = dump_valid_i && enabled && !(ring_open_i && !full);

  // Reported index
  logic      reported_valid;
  bz_index_t reported;
  bz_index_t reported_q;
  // The record leaves out the code-period powers.
  // verilator lint_off UNUSEDSIGNAL
  bz_dump_t  dump_q;
  // verilator lint_on UNUSEDSIGNAL

  bz_reported_index u_reported (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (accept),
      .index_i    (dump_i.end_index),
      .time_base_i(time_base_i),
      .valid_o    (reported_valid),
      .reported_o (reported)
  );

  always_ff @(posedge clk_i) begin
    if (accept) begin
      dump_q <= dump_i;
    end
    if (reported_valid) begin
      reported_q <= reported;
    end
  end

  // Beats 1 to 5 are written while the index is worked out, and beat 0 last
  logic         [2:0] write_beat;
  logic               write_en;
  bz_dma_beat_t       write_data;
  logic               last_step;

  assign write_beat = (step_q == LastStep) ? 3'd0 : step_q + 3'd1;
  assign write_en   = packing_q;
  assign last_step  = packing_q && (step_q == LastStep);

  always_comb begin
    write_data = '0;
    case (write_beat)
      3'd0: begin
        write_data[5:0] = dump_q.channel;
        write_data[11:8] = dump_q.generation;
        write_data[12] = dump_q.data_end;
        write_data[13] = dump_q.pilot_end;
        write_data[20:16] = dump_q.data_length;
        write_data[28:24] = dump_q.pilot_length;
        write_data[29] = dump_q.data_wiped;
        write_data[30] = dump_q.pilot_wiped;
        write_data[31] = dump_q.end_coasted;
        write_data[39:32] = dump_q.coasted;
        write_data[47:40] = dump_q.settings_generation;
        write_data[127:64] = reported_q;
      end
      3'd1: begin
        write_data[31:0]   = dump_q.period;
        write_data[95:64]  = dump_q.sums[TAP_NOISE].i;
        write_data[127:96] = dump_q.sums[TAP_NOISE].q;
      end
      default: begin
        for (int unsigned pair = 0; pair < 4; pair++) begin
          if (write_beat == 3'(2 + pair)) begin
            write_data[31:0]   = dump_q.sums[2*pair].i;
            write_data[63:32]  = dump_q.sums[2*pair].q;
            write_data[95:64]  = dump_q.sums[2*pair+1].i;
            write_data[127:96] = dump_q.sums[2*pair+1].q;
          end
        end
      end
    endcase
  end

  // FIFO state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packing_q <= 1'b0;
      step_q <= '0;
      write_slot_q <= '0;
      read_slot_q <= '0;
      used_q <= '0;
      undecided_q <= '0;
    end else begin
      if (accept) begin
        packing_q <= 1'b1;
        step_q <= '0;
      end else if (last_step) begin
        packing_q <= 1'b0;
      end else if (packing_q) begin
        step_q <= step_q + 3'd1;
      end

      if (last_step) begin
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (release_i) begin
        read_slot_q <= read_slot_q + 1'b1;
      end

      if (accept && !release_i) begin
        used_q <= used_q + 1'b1;
      end else if (release_i && !accept) begin
        used_q <= used_q - 1'b1;
      end

      if (last_step && !rec_take_i) begin
        undecided_q <= undecided_q + 1'b1;
      end else if (rec_take_i && !last_step) begin
        undecided_q <= undecided_q - 1'b1;
      end
    end
  end

  assign rec_valid_o = undecided_q != '0;

  // The record carries the reported index in place of end_index
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{dump_q.end_index};
  // verilator lint_on UNUSEDSIGNAL

  bz_ram_1r1w #(
      .T    (bz_dma_beat_t),
      .Depth(Depth)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_en),
      .waddr_i(beat_addr(write_slot_q, write_beat)),
      .wdata_i(write_data),
      .re_i   (rd_en_i),
      .raddr_i(beat_addr(read_slot_q, rd_beat_i)),
      .rdata_o(rd_data_o)
  );

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_dumps_spaced :
  assert property (@(posedge clk_i) disable iff (in_reset) dump_valid_i |-> !packing_q)
  else $error("dump record while the previous one is still being packed");

  logic index_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_pending_q <= 1'b0;
    end else if (accept) begin
      index_pending_q <= 1'b1;
    end else if (reported_valid) begin
      index_pending_q <= 1'b0;
    end
  end

  a_index_in_time :
  assert property (@(posedge clk_i) disable iff (in_reset)
    last_step |-> !index_pending_q && !reported_valid)
  else $error("beat 0 written before its reported index");

  a_used_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset) used_q <= count_t'(DumpRecords))
  else $error("dump FIFO holds more than eight records");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (in_reset) accept |-> !full)
  else $error("dump record pushed into a full FIFO");

  a_take_needs_record :
  assert property (@(posedge clk_i) disable iff (in_reset) rec_take_i |-> rec_valid_o)
  else $error("record taken from the dump FIFO with none undecided");

  // Records taken by the burst side and not yet released
  count_t taken;

  assign taken = used_q - undecided_q - count_t'(packing_q);

  a_release_needs_record :
  assert property (@(posedge clk_i) disable iff (in_reset) release_i |-> taken != '0)
  else $error("dump record released before it was taken");

  a_read_in_record :
  assert property (@(posedge clk_i) disable iff (in_reset) rd_en_i |-> rd_beat_i <= LastStep)
  else $error("dump beat %0d read", rd_beat_i);
`endif

endmodule

// Symbol records: packing into two beats with the reported index, and the
// FIFO of eight records in front of ring 2.
// Beat 1 is written when the symbol arrives and beat 0 once its reported
// index is ready. As for dump records, the burst side decides on the oldest
// undecided record and the write-data side reads and frees records in the
// same order.
module bz_dma_symbol
  import bz_pkg::*;
  import bz_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic          symbol_valid_i,
    input bz_symbol_t    symbol_i,
    input bz_time_base_t time_base_i,

    input  logic ring_open_i,
    output logic drop_o,

    output logic rec_valid_o,
    input  logic rec_take_i,

    input  logic         rd_en_i,
    input  logic         rd_beat_i,
    output bz_dma_beat_t rd_data_o,
    input  logic         release_i
);

  localparam int unsigned RecordSlotBits = $clog2(SymbolRecords);
  localparam int unsigned CountBits = $clog2(SymbolRecords + 1);
  localparam int unsigned Depth = SymbolRecords * SymbolBeats;

  typedef logic [RecordSlotBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [RecordSlotBits:0] addr_t;

  // Arrival
  logic   full;
  logic   accept;

  slot_t  write_slot_q;
  slot_t  read_slot_q;
  count_t used_q;
  count_t undecided_q;

  assign full   = used_q == count_t'(SymbolRecords);
  assign accept = symbol_valid_i && ring_open_i && !full;
  assign drop_o = symbol_valid_i && !accept;

  // Reported index
  logic      reported_valid;
  bz_index_t reported;
  bz_index_t end_index_q;

  bz_reported_index u_reported (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (accept),
      .index_i    (symbol_i.end_index),
      .time_base_i(time_base_i),
      .valid_o    (reported_valid),
      .reported_o (reported)
  );

  always_ff @(posedge clk_i) begin
    if (accept) begin
      end_index_q <= symbol_i.end_index;
    end
  end

  // Beat 1 on arrival, beat 0 with the index
  logic         write_en;
  addr_t        write_addr;
  bz_dma_beat_t write_data;

  always_comb begin
    write_data = '0;
    if (reported_valid) begin
      write_data[63:0]   = reported;
      write_data[127:64] = end_index_q;
    end else begin
      write_data[31:0]  = symbol_i.i;
      write_data[63:32] = symbol_i.q;
      write_data[69:64] = symbol_i.channel;
      write_data[75:72] = symbol_i.generation;
      write_data[76]    = symbol_i.polarity;
      write_data[77]    = symbol_i.coasted;
      write_data[95:80] = symbol_i.count;
    end
  end

  assign write_en   = accept || reported_valid;
  assign write_addr = {write_slot_q, !reported_valid};

  // FIFO state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      read_slot_q <= '0;
      used_q <= '0;
      undecided_q <= '0;
    end else begin
      if (reported_valid) begin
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

      if (reported_valid && !rec_take_i) begin
        undecided_q <= undecided_q + 1'b1;
      end else if (rec_take_i && !reported_valid) begin
        undecided_q <= undecided_q - 1'b1;
      end
    end
  end

  assign rec_valid_o = undecided_q != '0;

  bz_ram_1r1w #(
      .T    (bz_dma_beat_t),
      .Depth(Depth)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write_en),
      .waddr_i(write_addr),
      .wdata_i(write_data),
      .re_i   (rd_en_i),
      .raddr_i({read_slot_q, rd_beat_i}),
      .rdata_o(rd_data_o)
  );

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  // Beat 1 and beat 0 of one record share the write port
  logic [2:0] index_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_pending_q <= '0;
    end else begin
      index_pending_q <= {index_pending_q[1:0], accept};
    end
  end

  a_symbols_spaced :
  assert property (@(posedge clk_i) disable iff (in_reset)
    symbol_valid_i |-> (index_pending_q == '0) && !reported_valid)
  else $error("symbol record while the previous one is still being packed");

  a_index_after_three :
  assert property (@(posedge clk_i) disable iff (in_reset) reported_valid == index_pending_q[2])
  else $error("symbol reported index out of step with its record");

  a_used_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset) used_q <= count_t'(SymbolRecords))
  else $error("symbol FIFO holds more than eight records");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (in_reset) accept |-> !full)
  else $error("symbol record pushed into a full FIFO");

  a_take_needs_record :
  assert property (@(posedge clk_i) disable iff (in_reset) rec_take_i |-> rec_valid_o)
  else $error("record taken from the symbol FIFO with none undecided");

  // Records taken by the burst side and not yet released
  count_t taken;
  count_t packing;

  assign packing = count_t'(index_pending_q[0]) + count_t'(index_pending_q[1])
                 + count_t'(index_pending_q[2]);
  assign taken = used_q - undecided_q - packing;

  a_release_needs_record :
  assert property (@(posedge clk_i) disable iff (in_reset) release_i |-> taken != '0)
  else $error("symbol record released before it was taken");
`endif

endmodule

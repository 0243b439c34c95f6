// Accumulator RAM sequencing. Each channel owns three words of three taps (I
// and Q, 32 bits each). In a turn we read the words in phases 0 to 2, add the
// wiped terms two cycles later and write them back in phases 3 to 5, so the
// single port never sees a read and a write together. A component whose
// integration ends hands its sum to the dump and restarts from the terms of
// the period that begins at the epoch.
module bz_integ_acc
  import bz_pkg::*;
  import bz_integ_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = bz_num_chans(Cfg),
    localparam int unsigned Depth    = NumChans * AccWords,
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           [2:0] phase_i,
    input logic                 load_i,
    input bz_integ_step_t       step_i,
    input bz_term_iq_t          current_terms_i[NumTaps],
    input bz_term_iq_t          next_terms_i   [NumTaps],

    output logic                 turn_valid_o,
    output bz_integ_step_t       step_o,
    output logic                 word_valid_o,
    output logic           [1:0] word_index_o,
    output bz_acc_word_t         word_o
);

  localparam logic [2:0] PhaseLastRead = 3'd2;
  localparam logic [2:0] PhaseFirstWrite = 3'd3;
  localparam logic [2:0] PhaseLastWrite = 3'd5;
  localparam int unsigned BothBits = TermBits + 1;

  typedef logic [AddrBits-1:0] addr_t;

  typedef struct packed {
    logic signed [BothBits-1:0] i;
    logic signed [BothBits-1:0] q;
  } both_iq_t;

  logic                 valid_q;
  bz_integ_step_t       step_q;
  addr_t                base_q;

  logic                 read_en;
  logic                 write_en;
  logic                 ram_en;
  logic           [1:0] word_offset;
  addr_t                ram_addr;
  bz_acc_word_t         ram_rdata;

  logic           [1:0] read_word;
  bz_term_iq_t          word_current[TapsPerWord];
  bz_term_iq_t          word_next   [TapsPerWord];
  logic                 word_restart[TapsPerWord];
  logic           [1:0] read_word_q;
  bz_acc_word_t         read_data_q;
  bz_term_iq_t          current_q   [TapsPerWord];
  both_iq_t             both_q      [TapsPerWord];
  bz_term_iq_t          next_q      [TapsPerWord];
  logic                 restart_q   [TapsPerWord];

  logic           [1:0] sum_word_q;
  bz_acc_word_t         acc_q;
  bz_acc_word_t         total_q;

  function automatic logic is_pilot(int unsigned tap);
    return (tap >= TAP_PILOT_VERY_EARLY) && (tap <= TAP_PILOT_VERY_LATE);
  endfunction

  // Word 3 does not exist and maps onto the last tap
  function automatic int unsigned word_tap(logic [1:0] word, int unsigned slot);
    int unsigned tap = TapsPerWord * int'(word) + slot;
    return (tap < NumTaps) ? tap : NumTaps - 1;
  endfunction

  function automatic logic signed [AccBits-1:0] widen_term(logic signed [TermBits-1:0] term);
    return AccBits'(term);
  endfunction

  function automatic logic signed [AccBits-1:0] widen_both(logic signed [BothBits-1:0] both);
    return AccBits'(both);
  endfunction

  // Turn registers, loaded at the handoff from the lookup stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (phase_i == PhaseHandoff) begin
      valid_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      step_q <= step_i;
      base_q <= addr_t'({step_i.channel, 1'b0}) + addr_t'(step_i.channel);
    end
  end

  // RAM port
  assign read_en = valid_q && step_q.write && (phase_i <= PhaseLastRead);
  assign write_en = valid_q && step_q.write
                 && (phase_i >= PhaseFirstWrite) && (phase_i <= PhaseLastWrite);
  assign ram_en = read_en || write_en;
  assign word_offset = write_en ? 2'(phase_i - PhaseFirstWrite) : 2'(phase_i);
  assign ram_addr = base_q + addr_t'(word_offset);

  bz_ram_sp #(
      .T    (bz_acc_word_t),
      .Depth(Depth)
  ) u_acc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ram_en),
      .we_i   (write_en),
      .addr_i (ram_addr),
      .wdata_i(acc_q),
      .rdata_o(ram_rdata)
  );

  // Read data and the word's terms, phases 1 to 3
  assign read_word = 2'(phase_i - 3'd1);

  always_comb begin
    for (int unsigned slot = 0; slot < TapsPerWord; slot++) begin
      word_current[slot] = current_terms_i[word_tap(read_word, slot)];
      word_next[slot] = next_terms_i[word_tap(read_word, slot)];
      word_restart[slot] = is_pilot(word_tap(read_word, slot)) ? step_q.pilot_restart :
          step_q.data_restart;
    end
  end

  always_ff @(posedge clk_i) begin
    read_word_q <= read_word;
    read_data_q <= ram_rdata;
    for (int unsigned slot = 0; slot < TapsPerWord; slot++) begin
      current_q[slot] <= word_current[slot];
      next_q[slot] <= word_next[slot];
      both_q[slot].i <= BothBits'(word_current[slot].i) + BothBits'(word_next[slot].i);
      both_q[slot].q <= BothBits'(word_current[slot].q) + BothBits'(word_next[slot].q);
      restart_q[slot] <= word_restart[slot];
    end
  end

  // Sums, phases 2 to 4
  always_ff @(posedge clk_i) begin
    sum_word_q <= read_word_q;
    for (int unsigned slot = 0; slot < TapsPerWord; slot++) begin
      total_q[slot].i <= read_data_q[slot].i + widen_term(current_q[slot].i);
      total_q[slot].q <= read_data_q[slot].q + widen_term(current_q[slot].q);
      if (restart_q[slot]) begin
        acc_q[slot].i <= widen_term(next_q[slot].i);
        acc_q[slot].q <= widen_term(next_q[slot].q);
      end else begin
        acc_q[slot].i <= read_data_q[slot].i + widen_both(both_q[slot].i);
        acc_q[slot].q <= read_data_q[slot].q + widen_both(both_q[slot].q);
      end
    end
  end

  assign turn_valid_o = valid_q;
  assign step_o = step_q;
  assign word_valid_o = valid_q && (phase_i >= PhaseFirstWrite) && (phase_i <= PhaseLastWrite);
  assign word_index_o = sum_word_q;
  assign word_o = total_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  a_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    load_i |-> int'(step_i.channel) < NumChans)
  else $error("bz_integ_acc: step for channel %0d", step_i.channel);

  a_load_at_handoff :
  assert property (@(posedge clk_i) disable iff (in_reset) load_i |-> (phase_i == PhaseHandoff))
  else $error("bz_integ_acc: step loaded in phase %0d", phase_i);

  a_word_order :
  assert property (@(posedge clk_i) disable iff (in_reset)
    word_valid_o |-> (word_index_o == 2'(phase_i - PhaseFirstWrite)))
  else $error("bz_integ_acc: word %0d in phase %0d", word_index_o, phase_i);

  // Each word is written three cycles after its read, to the same address,
  // and the RAM is idle in phases 6 and 7, so a turn never spills into the
  // next one.
  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (in_reset) write_en |-> $past(
      read_en, 3
  ) && (ram_addr == $past(
      ram_addr, 3
  )))
  else $error("bz_integ_acc: write of word %0d without its read", ram_addr);

  a_read_then_write :
  assert property (@(posedge clk_i) disable iff (in_reset)
    read_en |-> ##3 (write_en && ram_addr == $past(
      ram_addr, 3
  )))
  else $error("bz_integ_acc: word read without its write-back");

  a_ram_idle_between_turns :
  assert property (@(posedge clk_i) disable iff (in_reset) (phase_i > PhaseLastWrite) |-> !ram_en)
  else $error("bz_integ_acc: RAM access in phase %0d", phase_i);

  a_channel_words :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ram_en |-> (ram_addr >= base_q) && (ram_addr < base_q + addr_t'(AccWords)))
  else $error("bz_integ_acc: address %0d outside channel %0d", ram_addr, step_q.channel);

  a_dump_needs_write :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (load_i && (step_i.data_end || step_i.pilot_end)) |-> step_i.write)
  else $error("bz_integ_acc: dump without accumulator access");
`endif

endmodule

// Prepare stage of the synchronizer: shifts the dump's sign into the
// history, counts a sign change in the bit counters or adds the data prompt to
// the symbol sums, and works out the index, period and loss tests that the
// decision needs, so that the decision only chooses.
module bz_sync_prepare
  import bz_pkg::*;
  import bz_sync_pkg::*;
(
    input bz_sync_dump_t                      dump_i,
    input bz_sync_settings_t                  settings_i,
    input logic              [LengthBits-1:0] length_i,
    input bz_sync_word_t                      word_i,
    input logic              [PeriodBits-1:0] period_before_i,
    input logic              [PeriodBits-1:0] target_period_i,
    input logic              [TargetBits-1:0] target_block_i,

    output bz_sync_ctx_t ctx_o
);

  bz_sync_counters_t                          counters;
  bz_sync_sum_t                               symbol_sum;
  bz_sync_sum_t                               symbol_sum_next;
  logic              [SecondaryIndexBits-1:0] index;
  logic              [    BitPeriodsBits-1:0] bit_align_index;
  logic              [        LengthBits-1:0] pilot_align_index;
  logic                                       length_usable;
  logic              [          FillBits-1:0] fill_next;
  logic              [          LossBits-1:0] mismatches_next;
  logic              [        PeriodBits-1:0] period_ahead;
  bz_sync_counters_t                          counters_next;
  logic                                       entering;
  logic              [   SymbolTallyBits-1:0] tally_before;
  logic              [          LossBits-1:0] mismatches_before;

  assign index = word_i.next_index;
  assign counters = bz_sync_counters_t'(word_i.work[CountersBits-1:0]);
  // The dump that enters SYNCED is the first of its symbol and of its loss
  // count, so it works on cleared sums and counters
  assign period_ahead = dump_i.period - word_i.target_period;
  assign entering = (dump_i.data_wiped || dump_i.pilot_wiped)
                  && ((word_i.state == SYNC_SEARCH) || (word_i.state == SYNC_CONFIRM)
                      || (word_i.state == SYNC_ALIGN)
                      || (((word_i.state == SYNC_PENDING) || (word_i.state == SYNC_LOSING))
                          && !period_ahead[PeriodBits-1]));
  assign symbol_sum = entering ? '0 : bz_sync_sum_t'(word_i.work[$bits(bz_sync_sum_t)-1:0]);
  assign tally_before = entering ? '0 : word_i.tally;
  assign mismatches_before = entering ? '0 : word_i.mismatches;
  assign length_usable = (length_i != '0) && (int'(length_i) <= HistoryBits);
  assign fill_next = (word_i.fill == '1) ? word_i.fill : word_i.fill + 1'b1;
  assign pilot_align_index = (length_i >= LengthBits'(2)) ? length_i - LengthBits'(2) : '0;
  assign bit_align_index = (word_i.bit_offset >= BitPeriodsBits'(2))
                         ? word_i.bit_offset - BitPeriodsBits'(2)
                         : word_i.bit_offset + settings_i.bit_periods - BitPeriodsBits'(2);
  assign mismatches_next = !dump_i.pilot_negative ? '0
                         : (mismatches_before == '1) ? mismatches_before
                         : mismatches_before + 1'b1;

  always_comb begin
    symbol_sum_next.i = symbol_sum.i + SymbolSumBits'(dump_i.data_i);
    symbol_sum_next.q = symbol_sum.q + SymbolSumBits'(dump_i.data_q);
  end

  always_comb begin
    logic [BitCounterBits-1:0] picked;
    picked = '0;
    counters_next = counters;
    for (int k = 0; k < MaxBitPeriods; k++) begin
      if (int'(index) == k) begin
        picked = counters[k];
      end
    end
    for (int k = 0; k < MaxBitPeriods; k++) begin
      if ((int'(index) == k) && word_i.prev_sign_valid
          && (dump_i.data_negative != word_i.prev_sign) && (picked != '1)) begin
        counters_next[k] = picked + 1'b1;
      end
    end
  end

  always_comb begin
    ctx_o.dump = dump_i;
    ctx_o.settings = settings_i;
    ctx_o.wiped = dump_i.data_wiped || dump_i.pilot_wiped;
    ctx_o.continuous = !dump_i.coasted && (!word_i.prev_valid
                                              || (period_before_i == word_i.prev_period));
    ctx_o.compare_ready = length_usable && (fill_next >= length_i);
    ctx_o.fill = fill_next;
    ctx_o.pilot_last = LengthBits'(index) == length_i - 1'b1;
    ctx_o.pilot_align = LengthBits'(index) == pilot_align_index;
    ctx_o.bit_last = BitPeriodsBits'(index) == settings_i.bit_periods - 1'b1;
    ctx_o.bit_align = BitPeriodsBits'(index) == bit_align_index;
    ctx_o.bit_end = ctx_o.bit_last && (word_i.bits_done == settings_i.bit_count - 1'b1);
    if (settings_i.mode == MODE_BIT) begin
      ctx_o.index_next = ctx_o.bit_last ? '0 : index + 1'b1;
    end else begin
      ctx_o.index_next = ctx_o.pilot_last ? '0 : index + 1'b1;
    end
    ctx_o.reached = !period_ahead[PeriodBits-1];
    ctx_o.entering = entering;
    ctx_o.symbol_add = settings_i.symbols && dump_i.data_end && dump_i.data_wiped;
    ctx_o.tally = tally_before + SymbolTallyBits'(dump_i.data_length);
    ctx_o.symbol_ready = ctx_o.tally >= SymbolTallyBits'(settings_i.symbol_periods);
    ctx_o.loss_check = (settings_i.loss != '0) && dump_i.pilot_end
                       && dump_i.pilot_wiped && !dump_i.coasted;
    ctx_o.mismatches = mismatches_next;
    ctx_o.loss_hit = dump_i.pilot_negative && (mismatches_next == settings_i.loss);
    ctx_o.target_block = target_block_i;
    ctx_o.target_period = target_period_i;

    ctx_o.word = word_i;
    if ((word_i.state == SYNC_SYNCED) || entering) begin
      if (ctx_o.symbol_add) begin
        ctx_o.word.work = WorkBits'(symbol_sum_next);
      end
    end else if (settings_i.mode == MODE_BIT) begin
      ctx_o.word.work = WorkBits'(counters_next);
    end else begin
      ctx_o.word.work = WorkBits'({word_i.work[HistoryBits-2:0], dump_i.pilot_negative});
    end
  end

`ifndef SYNTHESIS
  // A bit search never counts past its own offsets
  always_comb begin
    if ((settings_i.mode == MODE_BIT)
        && (word_i.state == SYNC_SEARCH || word_i.state == SYNC_ALIGN)) begin
      a_offset_in_range : assert (BitPeriodsBits'(index) < settings_i.bit_periods);
    end
  end
`endif

endmodule

// Per-dump decision of the synchronizer: the channel's next state word, and
// the command, symbol and status changes that the dump causes. The work field
// of the word arrives already updated for the channel's mode and state (new
// history, new bit counters or new symbol sums), so this stage only chooses.
module bz_sync_step
  import bz_pkg::*;
  import bz_sync_pkg::*;
(
    input bz_sync_ctx_t ctx_i,

    input logic [ScoreBits-1:0] mismatches_i,
    input logic                 match_i,
    input logic                 match_inverted_i,

    input logic [BitCounterBits-1:0] best_i,
    input logic [BitPeriodsBits-1:0] best_offset_i,
    input logic                      bit_pass_i,

    output bz_sync_word_t                       word_o,
    output logic                                cmd_valid_o,
    output bz_sync_cmd_t                        cmd_o,
    output logic                                symbol_valid_o,
    output bz_sync_raw_symbol_t                 symbol_o,
    output logic                                score_valid_o,
    output logic                [ScoreBits-1:0] score_o,
    output logic                                lost_o
);

  // Each decision reads only some fields
  // verilator lint_off UNUSEDSIGNAL
  bz_sync_word_t     word;
  bz_sync_dump_t     dump;
  bz_sync_settings_t settings;
  // verilator lint_on UNUSEDSIGNAL
  logic              pilot_mode;
  logic              bit_mode;
  logic              matched;
  logic              match_polarity;

  assign word = ctx_i.word;
  assign dump = ctx_i.dump;
  assign settings = ctx_i.settings;
  assign pilot_mode = settings.mode == MODE_PILOT;
  assign bit_mode = settings.mode == MODE_BIT;
  assign matched = ctx_i.compare_ready && (match_i || match_inverted_i);
  assign match_polarity = !match_i;

  function automatic bz_sync_word_t search_again(bz_sync_word_t current);
    bz_sync_word_t cleared;
    cleared = current;
    cleared.state = SYNC_SEARCH;
    cleared.work = '0;
    cleared.fill = '0;
    cleared.bits_done = '0;
    cleared.next_index = '0;
    cleared.prev_sign_valid = 1'b0;
    cleared.confirms = '0;
    return cleared;
  endfunction

  function automatic bz_sync_word_t synced(bz_sync_word_t current);
    bz_sync_word_t entered;
    entered = current;
    entered.state = SYNC_SYNCED;
    entered.work = '0;
    entered.tally = '0;
    entered.symbol_coasted = 1'b0;
    entered.mismatches = '0;
    return entered;
  endfunction

  always_comb begin
    word_o = word;
    word_o.prev_valid = 1'b1;
    word_o.prev_period = dump.period;
    cmd_valid_o = 1'b0;
    symbol_valid_o = 1'b0;
    score_valid_o = 1'b0;
    score_o = '0;
    lost_o = 1'b0;

    cmd_o.channel = dump.channel;
    cmd_o.generation = dump.generation;
    cmd_o.target_block = ctx_i.target_block;
    cmd_o.op = SYNC_OP_SYNC;
    cmd_o.sync_set.pilot_index = '0;
    cmd_o.sync_set.pilot_polarity = pilot_mode && word.polarity;
    cmd_o.sync_set.data_index = pilot_mode ? settings.data_index : '0;
    cmd_o.sync_set.data_polarity = pilot_mode && word.polarity;

    symbol_o.channel = dump.channel;
    symbol_o.generation = dump.generation;
    symbol_o.polarity = word.polarity;
    symbol_o.coasted = (word.symbol_coasted && !ctx_i.entering) || dump.coasted;
    symbol_o.count = word.symbol_count;
    symbol_o.end_index = dump.end_index;
    symbol_o.rotation = settings.rotation;
    symbol_o.total = bz_sync_sum_t'(word.work[$bits(bz_sync_sum_t)-1:0]);

    case (word.state)
      SYNC_SEARCH, SYNC_CONFIRM, SYNC_ALIGN: begin
        // A host SYNC: no match of ours stands behind it
        if (ctx_i.wiped) begin
          word_o = synced(word_o);
          word_o.polarity = 1'b0;
        end else if (!ctx_i.continuous) begin
          word_o = search_again(word_o);
        end else if (pilot_mode) begin
          word_o.fill = ctx_i.fill;
          word_o.next_index = ctx_i.index_next;
          case (word.state)
            SYNC_SEARCH: begin
              score_valid_o = ctx_i.compare_ready;
              score_o = mismatches_i;
              if (matched) begin
                word_o.polarity = match_polarity;
                word_o.confirms = '0;
                word_o.next_index = '0;
                word_o.state = (settings.confirm == '0) ? SYNC_ALIGN : SYNC_CONFIRM;
              end
            end
            SYNC_CONFIRM: begin
              if (ctx_i.pilot_last) begin
                score_valid_o = ctx_i.compare_ready;
                score_o = mismatches_i;
                if (matched && (match_polarity == word.polarity)) begin
                  word_o.confirms = word.confirms + 1'b1;
                  if (word.confirms + 1'b1 == settings.confirm) begin
                    word_o.state = SYNC_ALIGN;
                  end
                end else begin
                  word_o.state = SYNC_SEARCH;
                end
              end
            end
            default: begin
              if (ctx_i.pilot_align) begin
                cmd_valid_o = 1'b1;
                word_o.state = SYNC_PENDING;
                word_o.target_period = ctx_i.target_period;
              end
            end
          endcase
        end else if (bit_mode) begin
          word_o.prev_sign = dump.data_negative;
          word_o.prev_sign_valid = 1'b1;
          word_o.next_index = ctx_i.index_next;
          if (ctx_i.bit_last) begin
            word_o.bits_done = word.bits_done + 1'b1;
          end
          if (word.state == SYNC_ALIGN) begin
            if (ctx_i.bit_align) begin
              cmd_valid_o = 1'b1;
              word_o.state = SYNC_PENDING;
              word_o.target_period = ctx_i.target_period;
            end
          end else if (ctx_i.bit_end) begin
            score_valid_o = 1'b1;
            score_o = best_i;
            word_o.bit_offset = best_offset_i;
            word_o.bits_done = '0;
            word_o.work = '0;
            if (bit_pass_i) begin
              word_o.state = SYNC_ALIGN;
            end
          end
        end
      end

      SYNC_PENDING: begin
        if (ctx_i.reached) begin
          word_o = ctx_i.wiped ? synced(word_o) : search_again(word_o);
        end
      end

      SYNC_LOSING: begin
        if (ctx_i.reached) begin
          word_o = ctx_i.wiped ? synced(word_o) : search_again(word_o);
        end
      end

      default: ;
    endcase

    // Symbols and the loss check, also for the dump that enters SYNCED
    if (word_o.state == SYNC_SYNCED && (word.state == SYNC_SYNCED || ctx_i.entering)) begin
      if (pilot_mode && ctx_i.loss_check) begin
        word_o.mismatches = ctx_i.mismatches;
        if (ctx_i.loss_hit) begin
          cmd_valid_o = 1'b1;
          cmd_o.op = SYNC_OP_UNSYNC;
          cmd_o.sync_set = '0;
          lost_o = 1'b1;
          word_o.state = SYNC_LOSING;
          word_o.target_period = ctx_i.target_period;
        end
      end
      if (ctx_i.symbol_add) begin
        word_o.work = word.work;
        word_o.tally = ctx_i.tally;
        word_o.symbol_coasted = (word.symbol_coasted && !ctx_i.entering) || dump.coasted;
        if (ctx_i.symbol_ready) begin
          symbol_valid_o = 1'b1;
          symbol_o.polarity = word_o.polarity;
          word_o.work = '0;
          word_o.tally = '0;
          word_o.symbol_coasted = 1'b0;
          word_o.symbol_count = word.symbol_count + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Commands leave only from ALIGN and SYNCED, and symbols only from SYNCED,
  // counting the dump that enters SYNCED
  always_comb begin
    if (cmd_valid_o) begin
      a_cmd_from_align_or_synced :
      assert (word.state == SYNC_ALIGN || word.state == SYNC_SYNCED || ctx_i.entering);
    end
    if (symbol_valid_o) begin
      a_symbol_from_synced : assert (word.state == SYNC_SYNCED || ctx_i.entering);
    end
    if (lost_o) begin
      a_lost_with_unsync : assert (cmd_valid_o && cmd_o.op == SYNC_OP_UNSYNC);
    end
  end
`endif

endmodule

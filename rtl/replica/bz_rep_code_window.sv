// Builds the 64-chip code window of one component for the next slot.
// A RAM component is read afresh every slot: three words from the window's
// first chip and three from chip 0 of the code, merged where the window
// crosses the end of the code. An LFSR component keeps the chips it already
// has and steps its register pair two chips per cycle to fill the rest, for
// at most FillCycles cycles, which always leaves the 37 chips a block needs.
module bz_rep_code_window
  import bz_pkg::*;
#(
    parameter int unsigned FillCycles = 20
) (
    input logic clk_i,
    input logic rst_ni,

    // Setup, held from start_i until the window is read
    input logic                               start_i,
    input logic                               lfsr_mode_i,
    input logic                               restart_i,
    input logic            [CodeChipBits-1:0] first_chip_i,
    input logic            [CodeChipBits-1:0] length_i,
    input logic            [CodeChipBits-1:0] length_minus_one_i,
    // Bit of the base address within its RAM word
    input logic            [             4:0] base_offset_i,
    // The window's first chip is first_chip_i
    // verilator lint_off UNUSEDSIGNAL
    input bz_code_window_t                    window_i,
    // verilator lint_on UNUSEDSIGNAL
    input bz_lfsr_cfg_t                       lfsr_cfg_i,

    // Code RAM words, indices 0 to 2 from the first chip, 3 to 5 from chip 0
    input logic        ram_valid_i,
    input logic [ 2:0] ram_index_i,
    input logic [31:0] ram_data_i,

    output logic                    done_o,
    output logic [ WindowChips-1:0] chips_o,
    output logic [    LfsrBits-1:0] lfsr_a_o,
    output logic [    LfsrBits-1:0] lfsr_b_o,
    output logic [CodeChipBits-1:0] lfsr_chip_o
);

  localparam int unsigned PosBits = $clog2(WindowChips) + 1;
  localparam int unsigned SegmentBits = 3 * 32;
  localparam int unsigned RamWords = 6;
  localparam int unsigned FillBits = $clog2(FillCycles + 1);
  localparam logic signed [CodeChipBits+1:0] FullWindow = (CodeChipBits + 2)'(WindowChips);

  typedef logic [WindowChips-1:0] window_t;
  typedef logic [PosBits-1:0] pos_t;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_SETUP,
    BUILD_FILL,
    BUILD_COLLECT,
    BUILD_ALIGN,
    BUILD_MERGE,
    BUILD_DONE
  } build_state_e;

  build_state_e state_q;
  window_t chips_q;
  pos_t fill_pos_q;
  logic [FillBits-1:0] fill_left_q;

  // RAM path
  logic [SegmentBits-1:0] first_segment_q;
  logic [SegmentBits-1:0] zero_segment_q;
  logic [2:0] words_seen_q;
  logic [4:0] first_offset_q;
  logic [CodeChipBits:0] wrap_pos_q;
  window_t first_aligned_q;
  window_t zero_aligned_q;
  logic [4:0] first_offset;
  logic [1:0] zero_index;

  // LFSR path
  logic signed [CodeChipBits+1:0] held_distance_q;
  logic signed [CodeChipBits+1:0] held_chips;
  logic lfsr_load;
  logic [1:0] lfsr_advance;
  logic [1:0] lfsr_chips;

  assign first_offset = base_offset_i + first_chip_i[4:0];
  assign zero_index = 2'(ram_index_i - 3'd3);

  // Chips already in the window from the last slot
  assign held_chips = (held_distance_q < 0) ? held_distance_q + $signed(
      {2'b00, length_i}
  ) : held_distance_q;

  assign lfsr_load = start_i && lfsr_mode_i;

  always_comb begin
    lfsr_advance = '0;
    if (state_q == BUILD_FILL && fill_left_q != '0) begin
      if (fill_pos_q == pos_t'(WindowChips - 1)) begin
        lfsr_advance = 2'd1;
      end else if (fill_pos_q < pos_t'(WindowChips - 1)) begin
        lfsr_advance = 2'd2;
      end
    end
  end

  bz_rep_lfsr u_lfsr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .load_i            (lfsr_load),
      .load_a_i          (window_i.lfsr_a),
      .load_b_i          (window_i.lfsr_b),
      .load_chip_i       (window_i.lfsr_chip),
      .cfg_i             (lfsr_cfg_i),
      .length_minus_one_i(length_minus_one_i),
      .advance_i         (lfsr_advance),
      .chips_o           (lfsr_chips),
      .state_a_o         (lfsr_a_o),
      .state_b_o         (lfsr_b_o),
      .chip_o            (lfsr_chip_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= BUILD_IDLE;
      fill_pos_q   <= '0;
      fill_left_q  <= '0;
      words_seen_q <= '0;
    end else begin
      case (state_q)
        BUILD_IDLE, BUILD_DONE: begin
          if (start_i) begin
            state_q <= BUILD_SETUP;
          end
        end

        BUILD_SETUP: begin
          if (lfsr_mode_i) begin
            state_q <= BUILD_FILL;
            fill_left_q <= FillBits'(FillCycles);
            if (restart_i) begin
              fill_pos_q <= '0;
            end else if (held_chips > FullWindow) begin
              fill_pos_q <= pos_t'(WindowChips);
            end else begin
              fill_pos_q <= pos_t'(held_chips);
            end
          end else begin
            state_q <= BUILD_COLLECT;
            words_seen_q <= '0;
          end
        end

        BUILD_FILL: begin
          fill_pos_q <= fill_pos_q + pos_t'(lfsr_advance);
          if (fill_left_q == '0 || fill_pos_q >= pos_t'(WindowChips)) begin
            state_q <= BUILD_DONE;
          end else begin
            fill_left_q <= fill_left_q - 1'b1;
          end
        end

        BUILD_COLLECT: begin
          if (ram_valid_i) begin
            words_seen_q <= words_seen_q + 1'b1;
            if (words_seen_q == 3'(RamWords - 1)) begin
              state_q <= BUILD_ALIGN;
            end
          end
        end

        BUILD_ALIGN: state_q <= BUILD_MERGE;

        BUILD_MERGE: state_q <= BUILD_DONE;

        default: state_q <= BUILD_IDLE;
      endcase
    end
  end

  // Window and alignment datapath
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      first_offset_q  <= first_offset;
      wrap_pos_q      <= {1'b0, length_i} - {1'b0, first_chip_i};
      held_distance_q <= $signed({2'b00, window_i.lfsr_chip}) - $signed({2'b00, first_chip_i});
      chips_q         <= restart_i ? '0 : window_i.chips;
    end

    if (state_q == BUILD_FILL) begin
      if (lfsr_advance != '0) begin
        chips_q[fill_pos_q[PosBits-2:0]] <= lfsr_chips[0];
      end
      if (lfsr_advance == 2'd2) begin
        chips_q[fill_pos_q[PosBits-2:0]+1'b1] <= lfsr_chips[1];
      end
    end

    if (ram_valid_i) begin
      if (ram_index_i < 3'd3) begin
        first_segment_q[32*ram_index_i[1:0]+:32] <= ram_data_i;
      end else begin
        zero_segment_q[32*zero_index+:32] <= ram_data_i;
      end
    end

    if (state_q == BUILD_ALIGN) begin
      first_aligned_q <= window_t'(first_segment_q >> first_offset_q);
      zero_aligned_q  <= window_t'(zero_segment_q >> base_offset_i);
    end

    // Chips past the end of the code continue from chip 0
    if (state_q == BUILD_MERGE) begin
      if (wrap_pos_q >= (CodeChipBits + 1)'(WindowChips)) begin
        chips_q <= first_aligned_q;
      end else begin
        chips_q <= (first_aligned_q & ~({WindowChips{1'b1}} << wrap_pos_q))
                 | (zero_aligned_q << wrap_pos_q);
      end
    end
  end

  assign done_o  = (state_q == BUILD_DONE);
  assign chips_o = chips_q;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (in_reset)
    start_i |-> (state_q == BUILD_IDLE) || (state_q == BUILD_DONE))
  else $error("bz_rep_code_window: start while building");

  a_ram_only_when_collecting :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ram_valid_i |-> (state_q == BUILD_COLLECT))
  else $error("bz_rep_code_window: code RAM word outside the collect phase");

  a_ram_index :
  assert property (@(posedge clk_i) disable iff (in_reset)
    ram_valid_i |-> ram_index_i < 3'(RamWords))
  else $error("bz_rep_code_window: code RAM word index %0d", ram_index_i);

  a_held_chips_in_window :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (state_q == BUILD_SETUP && lfsr_mode_i && !restart_i)
      |-> (held_chips >= 0) && (held_chips <= FullWindow))
  else $error("bz_rep_code_window: window holds %0d chips", held_chips);

  a_enough_chips :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (state_q == BUILD_FILL) && (fill_left_q == '0) |-> fill_pos_q >= pos_t'(37))
  else $error("bz_rep_code_window: only %0d chips after the fill", fill_pos_q);
`endif

endmodule

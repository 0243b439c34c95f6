// Pulse blanker. Every entry waits in an eight-entry delay line and leaves
// when the eighth entry after it arrives, so a trigger can still flag the
// BLANK_PRE entries that came just before it. A flagged sample leaves with
// I and Q zeroed and its epoch marks kept. Because the line is full whenever
// an entry leaves, we also pass on whether the following entry begins with
// a mark, which settles the sync decision of an epoch start at once.
module bz_si_blank
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       blank_enable_i,
    input logic [3:0] blank_threshold_i,
    input logic [2:0] blank_pre_i,
    input logic [7:0] blank_hold_i,

    input logic           valid_i,
    input bz_fifo_entry_t entry_i,
    input logic           after_reset_i,

    output logic           valid_o,
    output bz_fifo_entry_t entry_o,
    output logic           after_reset_o,
    output logic           next_marked_o,

    output bz_counter_t blanked_o
);

  localparam int unsigned Delay = 8;
  localparam int unsigned MagnitudeBits = SampleBits;

  typedef struct packed {
    logic           valid;
    logic           flag;
    logic           after_reset;
    bz_fifo_entry_t entry;
  } slot_t;

  typedef logic [MagnitudeBits-1:0] magnitude_t;

  logic                         stage_valid_q;
  bz_fifo_entry_t               stage_entry_q;
  logic                         stage_after_reset_q;
  logic                         trigger_q;

  slot_t            [Delay-1:0] line_q;
  logic             [      7:0] hold_q;
  bz_counter_t                  blanked_q;

  // Each view of a payload reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  bz_entry_sample_t             input_sample;
  logic                         trigger;
  logic                         stage_is_sample;
  logic             [      7:0] hold_active;
  slot_t                        leaving;
  bz_entry_sample_t             leaving_sample;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         leaving_blanked;

  function automatic magnitude_t magnitude(logic signed [SampleBits-1:0] x);
    return x[SampleBits-1] ? -magnitude_t'(x) : magnitude_t'(x);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic begins_marked(bz_fifo_entry_t entry);
    bz_entry_sample_t sample;
    bz_entry_gap_t    gap;
    /* verilator lint_on UNUSEDSIGNAL */
    sample = bz_entry_sample_t'(entry.payload);
    gap = bz_entry_gap_t'(entry.payload);
    return (entry.kind == BZ_ENTRY_SAMPLE) ? sample.cont : gap.first_cont;
  endfunction

  // Trigger
  assign input_sample = bz_entry_sample_t'(entry_i.payload);
  assign trigger = blank_enable_i && (entry_i.kind == BZ_ENTRY_SAMPLE) && ((magnitude(
      input_sample.iq.i
  ) >= blank_threshold_i) || (magnitude(
      input_sample.iq.q
  ) >= blank_threshold_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_entry_q <= '0;
      stage_after_reset_q <= 1'b0;
      trigger_q <= 1'b0;
    end else begin
      stage_valid_q <= valid_i;
      if (valid_i) begin
        stage_entry_q <= entry_i;
        stage_after_reset_q <= after_reset_i;
        trigger_q <= trigger;
      end
    end
  end

  // Delay line and hold count
  assign stage_is_sample = stage_entry_q.kind == BZ_ENTRY_SAMPLE;
  assign hold_active = blank_enable_i ? hold_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      hold_q <= '0;
    end else begin
      if (stage_valid_q) begin
        for (int unsigned position = 0; position + 1 < Delay; position++) begin
          line_q[position+1] <= line_q[position];
          if (trigger_q && (position < 32'(blank_pre_i))) begin
            line_q[position+1].flag <= 1'b1;
          end
        end
        line_q[0].valid <= 1'b1;
        line_q[0].flag <= stage_is_sample && (trigger_q || (hold_active != '0));
        line_q[0].after_reset <= stage_after_reset_q;
        line_q[0].entry <= stage_entry_q;
      end

      if (!blank_enable_i) begin
        hold_q <= '0;
      end else if (stage_valid_q) begin
        if (!stage_is_sample) begin
          hold_q <= '0;
        end else if (trigger_q) begin
          hold_q <= blank_hold_i;
        end else if (hold_active != '0) begin
          hold_q <= hold_active - 1'b1;
        end
      end
    end
  end

  // Leaving entry
  assign leaving = line_q[Delay-1];
  assign leaving_sample = bz_entry_sample_t'(leaving.entry.payload);
  assign leaving_blanked = stage_valid_q && leaving.valid && leaving.flag
                        && (leaving.entry.kind == BZ_ENTRY_SAMPLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      entry_o <= '0;
      after_reset_o <= 1'b0;
      next_marked_o <= 1'b0;
    end else begin
      valid_o <= stage_valid_q && leaving.valid;
      if (stage_valid_q && leaving.valid) begin
        entry_o <= leaving.entry;
        if (leaving_blanked) begin
          entry_o.payload <= {
            leaving_sample.pad, leaving_sample.start, leaving_sample.cont, bz_iq_t'('0)
          };
        end
        after_reset_o <= leaving.after_reset;
        // Marks never carry across a sample-domain reset
        next_marked_o <= begins_marked(line_q[Delay-2].entry) && !line_q[Delay-2].after_reset;
      end
    end
  end

  // Blanked samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blanked_q <= '0;
    end else if (leaving_blanked && (blanked_q != '1)) begin
      blanked_q <= blanked_q + 1'b1;
    end
  end

  assign blanked_o = blanked_q;

`ifndef SYNTHESIS
  // The line fills from the input end and stays full once full
  a_line_filled_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_q[Delay-1].valid |-> line_q[Delay-2].valid)
  else $error("blanker delay line has a hole");

  a_hold_cleared_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !blank_enable_i |=> (hold_q == '0));
`endif

endmodule

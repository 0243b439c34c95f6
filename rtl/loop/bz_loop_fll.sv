// Per-channel FLL history, last loop end index, data bit position and the
// coasting decision
//
// A loop dump reads its channel's last_end and history in its first cycle
// and writes the new last_end there too. The coasting test takes the next
// two cycles, and the history is written back in the fourth, when the
// normalized prompt comes in. Dumps are at least eight cycles apart, so a
// dump never sees the write of the one before half done. A START clears the
// history and seeds last_end from the job's block, and a RATES clears the
// history alone. The bit position moves with every loop dump, held or not.
// A START can land between a dump's read and its write-back, so the
// write-back is skipped when the dump's generation is no longer the one of
// the channel's last START.
module bz_loop_fll
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         job_valid_i,
    input bz_slot_job_t job_i      [Cfg.num_slices],

    input logic [GenBits-1:0] start_generation_i[NumChans],

    input logic                       dump_valid_i,
    input logic [       ChanBits-1:0] channel_i,
    input logic [        GenBits-1:0] generation_i,
    input logic [               31:0] end_index_i,
    input logic [                7:0] coasted_i,
    input logic [IntegLengthBits-1:0] length_i,
    input logic                       wiped_i,
    input logic                       pilot_i,
    input logic [                4:0] bit_periods_i,

    // FLL history of the dump's channel, from the cycle after dump_valid_i
    output logic signed [LoopErrBits-1:0] history_i_o,
    output logic signed [LoopErrBits-1:0] history_q_o,

    // three cycles after dump_valid_i
    output logic valid_o,
    output logic hold_o,
    output logic fll_valid_o,
    output logic inside_bit_o,
    output logic bit_start_o,

    // normalized prompt of the dump, in the cycle of valid_o
    input logic signed [LoopErrBits-1:0] prompt_i_i,
    input logic signed [LoopErrBits-1:0] prompt_q_i
);

  typedef struct packed {
    logic                          valid;
    logic [GenBits-1:0]            generation;
    logic [IntegLengthBits-1:0]    length;
    logic                          wiped;
    logic                          pilot;
    logic signed [LoopErrBits-1:0] i;
    logic signed [LoopErrBits-1:0] q;
  } history_t;

  localparam int unsigned CoastShift = 8;
  localparam logic [7:0] CoastedMax = 8'hFF;

  history_t                       history_q       [NumChans];
  logic     [               31:0] last_end_q      [NumChans];
  logic     [  BitPeriodBits-1:0] bit_pos_q       [NumChans];
  logic                           start           [NumChans];
  logic                           rates           [NumChans];
  logic     [               31:0] start_end       [NumChans];

  history_t                       history_read_q;
  logic     [               31:0] last_end_read_q;
  logic     [  BitPeriodBits-1:0] bit_pos_read_q;
  logic     [       ChanBits-1:0] channel_q;
  logic     [        GenBits-1:0] generation_q;
  logic     [               31:0] end_index_q;
  logic     [                7:0] coasted_q;
  logic     [IntegLengthBits-1:0] length_q;
  logic                           wiped_q;
  logic                           pilot_q;
  logic     [  BitPeriodBits-1:0] bit_periods_q;
  logic     [               31:0] span_q;
  logic                           match_q;
  logic                           hold;
  logic                           hold_q;
  logic                           fll_valid_q;
  logic                           synced_data;
  logic     [    BitPeriodBits:0] bit_pos_sum;
  logic     [  BitPeriodBits-1:0] bit_pos_next_q;
  logic                           inside_bit_q;
  logic                           bit_start_q;
  logic     [                2:0] valid_q;
  logic                           current;

  // START jobs, each channel from its own slice
  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_start
    localparam int unsigned Slice = chan / Cfg.chans_per_slice;

    assign start[chan] = job_valid_i && job_i[Slice].start
                      && (job_i[Slice].channel == ChanBits'(chan));
    assign rates[chan] = job_valid_i && job_i[Slice].rates
                      && (job_i[Slice].channel == ChanBits'(chan));
    assign start_end[chan] = {job_i[Slice].block[31-BlockOffsetBits:0], {BlockOffsetBits{1'b0}}};
  end

  // Channel read
  always_ff @(posedge clk_i) begin
    if (dump_valid_i) begin
      for (int unsigned chan = 0; chan < NumChans; chan++) begin
        if (channel_i == ChanBits'(chan)) begin
          history_read_q  <= history_q[chan];
          last_end_read_q <= last_end_q[chan];
          bit_pos_read_q  <= bit_pos_q[chan];
        end
      end
      channel_q <= channel_i;
      generation_q <= generation_i;
      end_index_q <= end_index_i;
      coasted_q <= coasted_i;
      length_q <= length_i;
      wiped_q <= wiped_i;
      pilot_q <= pilot_i;
      bit_periods_q <= bit_periods_i;
    end
  end

  // Span since the last loop dump and the history match
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      span_q <= end_index_q - last_end_read_q;
      match_q <= history_read_q.valid && (history_read_q.generation == generation_q)
              && (history_read_q.length == length_q) && (history_read_q.wiped == wiped_q)
              && (history_read_q.pilot == pilot_q);
    end
  end

  // Position within a data bit
  assign synced_data = !pilot_q && wiped_q;
  assign bit_pos_sum = (BitPeriodBits + 1)'(bit_pos_read_q) + (BitPeriodBits + 1)'(length_q);

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      inside_bit_q <= synced_data && (length_q < bit_periods_q);
      bit_start_q <= bit_pos_read_q == '0;
      bit_pos_next_q <= (synced_data && (bit_pos_sum < (BitPeriodBits + 1)'(bit_periods_q)))
                        ? BitPeriodBits'(bit_pos_sum) : '0;
    end
  end

  // More than a quarter of the span coasted, or a saturated count
  assign hold = ({24'(coasted_q), {CoastShift{1'b0}}} > span_q) || (coasted_q == CoastedMax);

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      hold_q <= hold;
      fll_valid_q <= match_q && !hold;
    end
  end

  // Write-back of a dump whose channel was not restarted meanwhile
  always_comb begin
    current = 1'b0;
    for (int unsigned chan = 0; chan < NumChans; chan++) begin
      if (channel_q == ChanBits'(chan)) begin
        current = valid_q[2] && (generation_q == start_generation_i[chan]);
      end
    end
  end

  // Channel state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned chan = 0; chan < NumChans; chan++) begin
        history_q[chan]  <= '0;
        last_end_q[chan] <= '0;
        bit_pos_q[chan]  <= '0;
      end
    end else begin
      for (int unsigned chan = 0; chan < NumChans; chan++) begin
        if (start[chan]) begin
          history_q[chan].valid <= 1'b0;
          last_end_q[chan] <= start_end[chan];
          bit_pos_q[chan] <= '0;
        end else begin
          if (dump_valid_i && channel_i == ChanBits'(chan)) begin
            last_end_q[chan] <= end_index_i;
          end
          if (current && channel_q == ChanBits'(chan)) begin
            history_q[chan] <= '{
                valid: !hold_q,
                generation: generation_q,
                length: length_q,
                wiped: wiped_q,
                pilot: pilot_q,
                i: prompt_i_i,
                q: prompt_q_i
            };
            bit_pos_q[chan] <= bit_pos_next_q;
          end
          if (rates[chan]) begin
            history_q[chan].valid <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], dump_valid_i};
    end
  end

  assign history_i_o = history_read_q.i;
  assign history_q_o = history_read_q.q;
  assign valid_o = valid_q[2];
  assign hold_o = hold_q;
  assign fll_valid_o = fll_valid_q;
  assign inside_bit_o = inside_bit_q;
  assign bit_start_o = bit_start_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  for (genvar gap = 1; gap < 8; gap++) begin : gen_dump_spacing
    a_dump_spacing :
    assert property (@(posedge clk_i) disable iff (in_reset) dump_valid_i |-> !$past(
        dump_valid_i, gap
    ))
    else $error("bz_loop_fll: two loop dumps within %0d cycles", gap);
  end

  a_bit_position :
  assert property (@(posedge clk_i) disable iff (in_reset)
    valid_q[1] && inside_bit_q |-> bit_pos_next_q < bit_periods_q)
  else
    $error(
        "bz_loop_fll: bit position %0d past a bit of %0d periods", bit_pos_next_q, bit_periods_q
    );

  a_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_i |-> channel_i < ChanBits'(NumChans))
  else $error("bz_loop_fll: dump of channel %0d, beyond the last", channel_i);

  for (genvar chan = 0; chan < NumChans; chan++) begin : gen_start_check
    a_history_of_last_start :
    assert property (@(posedge clk_i) disable iff (in_reset)
      history_q[chan].valid |-> history_q[chan].generation == start_generation_i[chan])
    else
      $error(
          "bz_loop_fll: channel %0d holds a history of generation %0d after a START of %0d",
          chan,
          history_q[chan].generation,
          start_generation_i[chan]
      );

    a_no_rates_in_flight :
    assert property (@(posedge clk_i) disable iff (in_reset)
      rates[chan] |-> !((dump_valid_i && channel_i == ChanBits'(chan))
                     || (valid_q != '0 && channel_q == ChanBits'(chan))))
    else $error("bz_loop_fll: RATES of channel %0d while one of its dumps is in flight", chan);
  end

  for (genvar slice = 0; slice < Cfg.num_slices; slice++) begin : gen_job_check
    a_start_in_own_slice :
    assert property (@(posedge clk_i) disable iff (in_reset)
      job_valid_i && job_i[slice].start
        |-> (int'(job_i[slice].channel) >= slice * int'(Cfg.chans_per_slice))
         && (int'(job_i[slice].channel) < (slice + 1) * int'(Cfg.chans_per_slice)))
    else $error("bz_loop_fll: START of channel %0d on slice %0d", job_i[slice].channel, slice);
  end
`endif

endmodule

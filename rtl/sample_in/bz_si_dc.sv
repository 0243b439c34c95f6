// DC removal for I and Q. Each component keeps a first-order estimate d in
// units of 2^-16 and subtracts it from every sample, with the rounding and
// clamping of the reference formula reproduced bit for bit. We store the
// negated estimate u = -d, so that the update becomes one three-input sum
// and the recurrence closes through a single carry chain every cycle.
module bz_si_dc
  import bz_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       dc_enable_i,
    input logic [3:0] dc_shift_i,

    input logic           valid_i,
    input bz_fifo_entry_t entry_i,
    input logic           after_reset_i,

    output logic           valid_o,
    output bz_fifo_entry_t entry_o,
    output logic           after_reset_o
);

  // u = -d lies in [-7 * 2^16, 2^19], so 22 bits hold it with margin
  localparam int unsigned EstimateBits = 22;
  localparam int unsigned FractionBits = 16;
  localparam int unsigned WholeBits = EstimateBits - FractionBits;
  localparam int signed SampleMin = -(2 ** (SampleBits - 1));
  localparam int signed SampleMax = 2 ** (SampleBits - 1) - 1;

  typedef logic signed [EstimateBits-1:0] estimate_t;
  typedef logic signed [WholeBits-1:0] whole_t;
  typedef logic signed [SampleBits-1:0] sample_t;

  typedef struct packed {
    sample_t   x;
    estimate_t scaled;
  } prepared_t;

  logic                   stage_valid_q;
  bz_fifo_entry_t         stage_entry_q;
  logic                   stage_after_reset_q;
  logic                   stage_enable_q;
  logic             [3:0] stage_shift_q;
  prepared_t              prepared_i_q;
  prepared_t              prepared_q_q;

  estimate_t              estimate_i_q;
  estimate_t              estimate_q_q;

  // Only I and Q are taken from the incoming payload
  /* verilator lint_off UNUSEDSIGNAL */
  bz_entry_sample_t       input_sample;
  /* verilator lint_on UNUSEDSIGNAL */
  bz_entry_sample_t       stage_sample;
  bz_entry_sample_t       output_sample;
  logic                   update;
  estimate_t              next_estimate_i;
  estimate_t              next_estimate_q;
  sample_t                corrected_i;
  sample_t                corrected_q;

  // x * 2^(16 - s), the sample's contribution to the next estimate
  function automatic prepared_t prepare(sample_t x, logic [3:0] shift);
    prepared_t result;
    logic [4:0] amount;
    amount = 5'(FractionBits) - 5'(shift);
    result.x = x;
    result.scaled = estimate_t'(x) <<< amount;
    return result;
  endfunction

  // d' = d + ((x * 2^16 - d) >>> s) rewritten for u = -d. Because s <= 16,
  // the shift splits into x * 2^(16 - s) + (u >>> s) with no rounding term.
  function automatic estimate_t next_estimate(estimate_t u, estimate_t scaled, logic [3:0] shift);
    estimate_t shifted;
    shifted = u >>> shift;
    return u - shifted - scaled;
  endfunction

  // y = clamp((x * 2^16 + u + 2^15) >>> 16), which is x + u_whole + u[15]
  function automatic sample_t correct(estimate_t u, sample_t x);
    logic signed [WholeBits:0] sum;
    whole_t                    whole;
    whole = u[EstimateBits-1:FractionBits];
    sum = (WholeBits + 1)'(x) + (WholeBits + 1)'(whole) +
        (WholeBits + 1)'($signed({1'b0, u[FractionBits-1]}));
    if (sum < (WholeBits + 1)'(SampleMin)) begin
      return sample_t'(SampleMin);
    end
    if (sum > (WholeBits + 1)'(SampleMax)) begin
      return sample_t'(SampleMax);
    end
    return sample_t'(sum);
  endfunction

  assign input_sample = bz_entry_sample_t'(entry_i.payload);
  assign stage_sample = bz_entry_sample_t'(stage_entry_q.payload);

  // Prepare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_entry_q <= '0;
      stage_after_reset_q <= 1'b0;
      stage_enable_q <= 1'b0;
      stage_shift_q <= '0;
      prepared_i_q <= '0;
      prepared_q_q <= '0;
    end else begin
      stage_valid_q  <= valid_i;
      stage_enable_q <= dc_enable_i;
      if (valid_i) begin
        stage_entry_q <= entry_i;
        stage_after_reset_q <= after_reset_i;
        stage_shift_q <= dc_shift_i;
        prepared_i_q <= prepare(input_sample.iq.i, dc_shift_i);
        prepared_q_q <= prepare(input_sample.iq.q, dc_shift_i);
      end
    end
  end

  // Estimate update
  assign update = stage_valid_q && (stage_entry_q.kind == BZ_ENTRY_SAMPLE);
  assign next_estimate_i = next_estimate(estimate_i_q, prepared_i_q.scaled, stage_shift_q);
  assign next_estimate_q = next_estimate(estimate_q_q, prepared_q_q.scaled, stage_shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_i_q <= '0;
      estimate_q_q <= '0;
    end else if (!stage_enable_q) begin
      estimate_i_q <= '0;
      estimate_q_q <= '0;
    end else if (update) begin
      estimate_i_q <= next_estimate_i;
      estimate_q_q <= next_estimate_q;
    end
  end

  // Corrected output
  always_comb begin
    corrected_i = stage_enable_q ? correct(estimate_i_q, prepared_i_q.x) : prepared_i_q.x;
    corrected_q = stage_enable_q ? correct(estimate_q_q, prepared_q_q.x) : prepared_q_q.x;
    output_sample = stage_sample;
    output_sample.iq.i = corrected_i;
    output_sample.iq.q = corrected_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      entry_o <= '0;
      after_reset_o <= 1'b0;
    end else begin
      valid_o <= stage_valid_q;
      if (stage_valid_q) begin
        entry_o.kind <= stage_entry_q.kind;
        entry_o.payload <= (stage_entry_q.kind == BZ_ENTRY_SAMPLE) ? output_sample
                                                                    : stage_entry_q.payload;
        after_reset_o <= stage_after_reset_q;
      end
    end
  end

`ifndef SYNTHESIS
  // The estimate stays between the extreme inputs, -8 and 7 in units of 2^16
  a_estimate_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (estimate_i_q >= -estimate_t'(7 <<< FractionBits))
    && (estimate_i_q <= estimate_t'(8 <<< FractionBits))
    && (estimate_q_q >= -estimate_t'(7 <<< FractionBits))
    && (estimate_q_q <= estimate_t'(8 <<< FractionBits)))
  else $error("DC estimate out of range: u_i %0d u_q %0d", estimate_i_q, estimate_q_q);
`endif

endmodule

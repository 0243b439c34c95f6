// Multi-flop synchronizer

module bz_cdc_sync #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Stages = 2
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] chain_q;

`ifdef BZ_SYNC_JITTER
  // Simulation only: a bit that changed less than JitterWindow ps before the
  // edge can be taken at its old value, as a metastable first flop that
  // settles the wrong way. Only bits in transition are affected, so a Gray
  // bus still shows a value it really had.
  localparam int unsigned JitterWindow = 500;

  logic [Width-1:0] d_settled;
  logic [Width-1:0] late_mask_q;

  assign #(JitterWindow) d_settled = d_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      late_mask_q[bit_index] <= $urandom_range(1) == 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q[0] <= d_i ^ ((d_i ^ d_settled) & late_mask_q);
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        chain_q[stage] <= chain_q[stage-1];
      end
    end
  end
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= '0;
    end else begin
      chain_q[0] <= d_i;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        chain_q[stage] <= chain_q[stage-1];
      end
    end
  end
`endif

  assign q_o = chain_q[Stages-1];

  if (Stages < 2) begin : gen_stages_check
    $error("bz_cdc_sync: Stages must be at least 2");
  end

endmodule

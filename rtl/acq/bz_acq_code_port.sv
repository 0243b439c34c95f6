// Router between the acquisition engine's code read port and the code RAM
// read ports of the correlator slices. A request is taken only when no word
// is in flight. We register it towards the slice that holds the channel,
// with the channel's index within that slice, and hold it there until the
// slice takes it. The returned word is registered and held until the engine
// takes it, and only then is the next request taken.
module bz_acq_code_port
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             req_valid_i,
    output logic             req_ready_o,
    input  bz_acq_code_req_t req_i,

    output logic             rsp_valid_o,
    input  logic             rsp_ready_i,
    output bz_acq_code_rsp_t rsp_o,

    output logic                 read_valid_o     [Cfg.num_slices],
    output bz_code_read_t        read_o,
    input  logic                 read_ready_i     [Cfg.num_slices],
    input  logic                 read_data_valid_i[Cfg.num_slices],
    input  logic          [31:0] read_data_i      [Cfg.num_slices]
);

  localparam int unsigned SliceBits = (Cfg.num_slices > 1) ? $clog2(Cfg.num_slices) : 1;

  typedef logic [SliceBits-1:0] slice_t;
  typedef logic [Cfg.num_slices-1:0] slice_mask_t;

  logic                  busy_q;
  logic                  sent_q;
  slice_t                slice_q;
  logic   [ChanBits-1:0] req_index;
  slice_t                req_slice;
  logic                  take;
  logic                  read_taken;
  logic                  word_back;

  // Slice of the channel
  always_comb begin
    req_slice = '0;
    req_index = req_i.channel;
    for (int unsigned slice = 1; slice < Cfg.num_slices; slice++) begin
      if (int'(req_i.channel) >= slice * Cfg.chans_per_slice) begin
        req_slice = slice_t'(slice);
        req_index = req_i.channel - ChanBits'(slice * Cfg.chans_per_slice);
      end
    end
  end

  assign req_ready_o = !busy_q;
  assign take = req_valid_i && req_ready_o;
  assign read_taken = read_valid_o[slice_q] && read_ready_i[slice_q];
  assign word_back = sent_q && read_data_valid_i[slice_q];

  // Request to the slice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      sent_q  <= 1'b0;
      slice_q <= '0;
      for (int unsigned slice = 0; slice < Cfg.num_slices; slice++) begin
        read_valid_o[slice] <= 1'b0;
      end
    end else begin
      if (take) begin
        busy_q  <= 1'b1;
        slice_q <= req_slice;
      end else if (rsp_valid_o && rsp_ready_i) begin
        busy_q <= 1'b0;
      end

      for (int unsigned slice = 0; slice < Cfg.num_slices; slice++) begin
        if (take) begin
          read_valid_o[slice] <= (req_slice == slice_t'(slice));
        end else if (read_ready_i[slice]) begin
          read_valid_o[slice] <= 1'b0;
        end
      end

      if (read_taken) begin
        sent_q <= 1'b1;
      end else if (word_back) begin
        sent_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      read_o.channel <= req_index;
      read_o.word    <= req_i.word;
    end
  end

  // Word to the engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else if (word_back) begin
      rsp_valid_o <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_back) begin
      rsp_o.data <= read_data_i[slice_q];
    end
  end

`ifndef SYNTHESIS
  logic        in_reset;
  slice_mask_t reads_waiting;
  slice_mask_t words_back;

  assign in_reset = !rst_ni;

  always_comb begin
    for (int unsigned slice = 0; slice < Cfg.num_slices; slice++) begin
      reads_waiting[slice] = read_valid_o[slice];
      words_back[slice] = read_data_valid_i[slice];
    end
  end

  a_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    req_valid_i |-> (int'(req_i.channel) < bz_num_chans(
      Cfg
  )))
  else $error("bz_acq_code_port: read of channel %0d", req_i.channel);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (in_reset)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("bz_acq_code_port: request dropped before it was taken");

  // One word in flight: a read waiting for its slice, a read on its way
  // back, or a word waiting for the engine
  a_one_in_flight :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(
      {reads_waiting, sent_q, rsp_valid_o}
  ) && (busy_q == ((reads_waiting != '0) || sent_q || rsp_valid_o)))
  else $error("bz_acq_code_port: more than one word in flight");

  a_read_to_own_slice :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (reads_waiting != '0) |-> (reads_waiting == slice_mask_t'(1) << slice_q))
  else $error("bz_acq_code_port: read waiting at slice other than %0d", slice_q);

  a_word_expected :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (words_back != '0) |-> sent_q && (words_back == slice_mask_t'(1) << slice_q))
  else $error("bz_acq_code_port: word from a slice without a read");

  a_read_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    read_valid_o[slice_q] && !read_ready_i[slice_q] |=> read_valid_o[slice_q] && $stable(
      read_o
  ))
  else $error("bz_acq_code_port: read to slice %0d dropped before it was taken", slice_q);

  a_response_held :
  assert property (@(posedge clk_i) disable iff (in_reset)
    rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("bz_acq_code_port: word dropped before the engine took it");
`endif

endmodule

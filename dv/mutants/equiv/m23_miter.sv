// The loop registers against their m23 copy, with the same inputs and the
// RAMs cut at their ports. Neither RAM can be reset, so each copy would start
// from its own contents. Instead both copies read the same free data, and the
// miter asserts that they drive the same RAM ports, so two real RAMs that
// start alike would stay alike and return that data.
module m23_miter
  import bz_pkg::*;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned Slices   = Cfg.num_slices,
    localparam int unsigned NumChans = Slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input bz_apb_req_t apb_req_i,
    input logic        chan_pending_i[NumChans],

    input logic         job_valid_i,
    input bz_slot_job_t job_i      [Slices],

    input logic                cfg_rd_en_i,
    input logic [ChanBits-1:0] cfg_rd_channel_i,

    input logic                               rate_valid_i,
    input logic        [        ChanBits-1:0] rate_channel_i,
    input logic signed [       PhaseBits-1:0] rate_i,
    input logic        [CodeFractionBits-1:0] code_rate_i,

    input bz_loop_status_t status_i[NumChans],

    input logic update_count_i,
    input logic held_count_i,
    input logic lock_lost_count_i,

    // read data of the staged and active RAMs, the same for both copies
    input logic         [11:0][31:0] staged_rdata,
    input bz_loop_cfg_t              active_rdata
);

  // Encodings of the loop registers' own kind and state
  localparam logic [1:0] KindStaged = 2'd2;
  localparam logic [1:0] KindReadOnly = 2'd3;
  localparam logic [1:0] StateIdle = 2'd0;
  localparam int unsigned StagedWords = 12;

  bz_apb_rsp_t  original_rsp;
  bz_apb_rsp_t  mutant_rsp;
  bz_loop_cfg_t original_cfg;
  bz_loop_cfg_t mutant_cfg;

  bz_loop_regs #(
      .Cfg(Cfg)
  ) u_original (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (original_rsp),
      .chan_pending_i   (chan_pending_i),
      .job_valid_i      (job_valid_i),
      .job_i            (job_i),
      .cfg_rd_en_i      (cfg_rd_en_i),
      .cfg_rd_channel_i (cfg_rd_channel_i),
      .cfg_o            (original_cfg),
      .rate_valid_i     (rate_valid_i),
      .rate_channel_i   (rate_channel_i),
      .rate_i           (rate_i),
      .code_rate_i      (code_rate_i),
      .status_i         (status_i),
      .update_count_i   (update_count_i),
      .held_count_i     (held_count_i),
      .lock_lost_count_i(lock_lost_count_i)
  );

  bz_loop_regs_mutant #(
      .Cfg(Cfg)
  ) u_mutant (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (mutant_rsp),
      .chan_pending_i   (chan_pending_i),
      .job_valid_i      (job_valid_i),
      .job_i            (job_i),
      .cfg_rd_en_i      (cfg_rd_en_i),
      .cfg_rd_channel_i (cfg_rd_channel_i),
      .cfg_o            (mutant_cfg),
      .rate_valid_i     (rate_valid_i),
      .rate_channel_i   (rate_channel_i),
      .rate_i           (rate_i),
      .code_rate_i      (code_rate_i),
      .status_i         (status_i),
      .update_count_i   (update_count_i),
      .held_count_i     (held_count_i),
      .lock_lost_count_i(lock_lost_count_i)
  );

  // Both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Channel numbers in range, as the loop processor and the scheduler give
  // them (a_cfg_channel_in_range, a_rate_channel_in_range and the track
  // bench's job check, in every run)
  always_comb begin
    assume (!cfg_rd_en_i || int'(cfg_rd_channel_i) < NumChans);
    assume (!rate_valid_i || int'(rate_channel_i) < NumChans);
    for (int s = 0; s < Slices; s++) begin
      assume (!job_valid_i || int'(job_i[s].channel) < NumChans);
    end
  end

  // Ports, and the RAM ports that the shared read data stands for
  logic ports_same;
  logic rams_same;

  always_comb begin
    ports_same = (original_rsp == mutant_rsp) && (original_cfg == mutant_cfg);

    rams_same = (u_original.u_staged_ram.we_i == u_mutant.u_staged_ram.we_i)
             && (u_original.u_staged_ram.re_i == u_mutant.u_staged_ram.re_i)
             && (u_original.u_active_ram.we_i == u_mutant.u_active_ram.we_i)
             && (u_original.u_active_ram.re_i == u_mutant.u_active_ram.re_i);
    if (u_original.u_staged_ram.we_i) begin
      rams_same &= (u_original.u_staged_ram.waddr_i == u_mutant.u_staged_ram.waddr_i)
                && (u_original.u_staged_ram.wdata_i == u_mutant.u_staged_ram.wdata_i);
    end
    if (u_original.u_staged_ram.re_i) begin
      rams_same &= u_original.u_staged_ram.raddr_i == u_mutant.u_staged_ram.raddr_i;
    end
    if (u_original.u_active_ram.we_i) begin
      rams_same &= (u_original.u_active_ram.waddr_i == u_mutant.u_active_ram.waddr_i)
                && (u_original.u_active_ram.wdata_i == u_mutant.u_active_ram.wdata_i);
    end
    if (u_original.u_active_ram.re_i) begin
      rams_same &= u_original.u_active_ram.raddr_i == u_mutant.u_active_ram.raddr_i;
    end
  end

  // Every flop matches its copy, except the decoded channel of a global or
  // unmapped access, which nothing reads. Asserted with the ports as one
  // property, which is then inductive by itself.
  logic state_same;

  always_comb begin
    state_same = (u_original.decoded_q == u_mutant.decoded_q)
              && (u_original.kind_q == u_mutant.kind_q)
              && (u_original.word_q == u_mutant.word_q)
              && (u_original.state_q == u_mutant.state_q)
              && (u_original.pready_q == u_mutant.pready_q)
              && (u_original.pslverr_q == u_mutant.pslverr_q)
              && (u_original.prdata_q == u_mutant.prdata_q)
              && (u_original.staged_written_q == u_mutant.staged_written_q)
              && (u_original.updates_q == u_mutant.updates_q)
              && (u_original.held_q == u_mutant.held_q)
              && (u_original.lock_lost_q == u_mutant.lock_lost_q)
              && (u_original.copy_pending_q == u_mutant.copy_pending_q)
              && (u_original.copy_write_q == u_mutant.copy_write_q)
              && (u_original.copy_write_channel_q == u_mutant.copy_write_channel_q)
              && (u_original.copy_written_q == u_mutant.copy_written_q)
              && (u_original.active_valid_q == u_mutant.active_valid_q)
              && (u_original.cfg_valid_q == u_mutant.cfg_valid_q);
    if (u_original.kind_q inside {KindStaged, KindReadOnly}) begin
      state_same &= u_original.channel_q == u_mutant.channel_q;
    end
    for (int s = 0; s < Slices; s++) begin
      state_same &= u_original.copy_channel_q[s] == u_mutant.copy_channel_q[s];
    end
    for (int c = 0; c < NumChans; c++) begin
      state_same &= (u_original.rate_q[c] == u_mutant.rate_q[c])
                 && (u_original.code_rate_q[c] == u_mutant.code_rate_q[c])
                 && (u_original.code_rate_hold_q[c] == u_mutant.code_rate_hold_q[c]);
    end
  end

  // What holds in either copy: a staged access is under way only after its
  // decode, and every channel or word that a flop holds for a RAM or an array
  // is in range
  logic original_sound;
  logic mutant_sound;

  always_comb begin
    original_sound = (u_original.state_q == StateIdle)
                  || (u_original.decoded_q && !u_original.pready_q
                      && u_original.kind_q == KindStaged);
    original_sound &= !(u_original.kind_q inside {KindStaged, KindReadOnly})
                   || int'(u_original.channel_q) < NumChans;
    original_sound &= (u_original.kind_q != KindStaged)
                   || int'(u_original.word_q) < StagedWords;
    original_sound &= int'(u_original.copy_write_channel_q) < NumChans;
    for (int s = 0; s < Slices; s++) begin
      original_sound &= int'(u_original.copy_channel_q[s]) < NumChans;
    end

    mutant_sound = (u_mutant.state_q == StateIdle)
                || (u_mutant.decoded_q && !u_mutant.pready_q
                    && u_mutant.kind_q == KindStaged);
    mutant_sound &= !(u_mutant.kind_q inside {KindStaged, KindReadOnly})
                 || int'(u_mutant.channel_q) < NumChans;
    mutant_sound &= (u_mutant.kind_q != KindStaged)
                 || int'(u_mutant.word_q) < StagedWords;
    mutant_sound &= int'(u_mutant.copy_write_channel_q) < NumChans;
    for (int s = 0; s < Slices; s++) begin
      mutant_sound &= int'(u_mutant.copy_channel_q[s]) < NumChans;
    end
  end

  always_comb begin
    if (started_q) begin
      assert (ports_same && rams_same && state_same && original_sound && mutant_sound);
    end
  end

endmodule

// RAM cut at its ports: the read data comes from the miter's shared input
module bz_ram_1r1w #(
    parameter  type         T             = logic,
    parameter  int unsigned Depth         = 2,
    parameter  bit          RegisterWrite = 1'b0,
    localparam int unsigned AddrBits      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  T                    wdata_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output T                    rdata_o
);

  if (type(T) == type(bz_pkg::bz_loop_cfg_t)) begin : gen_active
    assign rdata_o = m23_miter.active_rdata;
  end else if ($bits(T) == 384) begin : gen_staged
    assign rdata_o = T'(m23_miter.staged_rdata);
  end else begin : gen_unknown
    $error("bz_ram_1r1w: no shared read data for a RAM of %0d bits", $bits(T));
  end

endmodule

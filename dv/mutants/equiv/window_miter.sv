// The channel window against its mutated copy (m41 or m42), with the same
// inputs and the shadow RAM cut at its ports. Both copies read the same free
// RAM data, and the miter asserts that they drive the same RAM ports. The
// pattern, code and command outputs are compared only while their valid is
// high, since their receivers take them only then.
module window_miter
  import bz_pkg::*;
  import bz_acq_pkg::bz_acq_handoff_t;
  import bz_acq_pkg::bz_acq_handoff_result_t;
#(
    parameter  bz_cfg_t     Cfg      = BZ_CFG_DEFAULT,
    localparam int unsigned Slices   = Cfg.num_slices,
    localparam int unsigned NumChans = Slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input bz_apb_req_t     apb_req_i,
    input bz_chan_status_t chan_status_i[NumChans],
    input logic            synced_i     [NumChans],
    input logic            sync_lost_i  [NumChans],

    input logic                shadow_rd_en_i,
    input logic [ChanBits-1:0] shadow_rd_channel_i,
    input logic [         4:0] shadow_rd_word_i,

    input logic pattern_write_ready_i,
    input logic pattern_busy_i       [NumChans],
    input logic code_write_ready_i   [  Slices],

    input logic            handoff_valid_i,
    input bz_acq_handoff_t handoff_i,
    input logic            handoff_cancel_i,

    // read data of the shadow RAM, the same for both copies
    input logic [31:0] shadow_rdata
);

  // Encodings of the window's, the handoff's and the LFSR jump's own states
  localparam logic [2:0] StatePattern = 3'd4;
  localparam logic [2:0] StateCode = 3'd5;
  localparam logic [2:0] HandoffIdle = 3'd0;
  localparam logic [2:0] HandoffRead = 3'd2;
  localparam logic [2:0] HandoffJump = 3'd3;
  localparam logic [2:0] HandoffReady = 3'd4;
  localparam logic [2:0] HandoffWrite = 3'd5;
  localparam logic [2:0] HandoffWait = 3'd6;
  localparam logic [2:0] JumpIdle = 3'd0;
  localparam logic [2:0] JumpSquare = 3'd2;
  localparam logic [2:0] JumpMultiply = 3'd3;
  localparam logic [2:0] JumpCombine = 3'd4;
  localparam int unsigned HandoffReads = 6;

  bz_apb_rsp_t                          original_rsp;
  logic                                 original_cmd_valid;
  bz_chan_cmd_t                         original_cmd;
  logic                   [       31:0] original_shadow_data;
  logic                                 original_pattern_valid;
  bz_pattern_write_t                    original_pattern;
  logic                                 original_code_valid    [Slices];
  bz_code_write_t                       original_code;
  logic                                 original_handoff_ready;
  logic                                 original_result_valid;
  bz_acq_handoff_result_t               original_result;

  bz_apb_rsp_t                          mutant_rsp;
  logic                                 mutant_cmd_valid;
  bz_chan_cmd_t                         mutant_cmd;
  logic                   [       31:0] mutant_shadow_data;
  logic                                 mutant_pattern_valid;
  bz_pattern_write_t                    mutant_pattern;
  logic                                 mutant_code_valid      [Slices];
  bz_code_write_t                       mutant_code;
  logic                                 mutant_handoff_ready;
  logic                                 mutant_result_valid;
  bz_acq_handoff_result_t               mutant_result;

  bz_host_chan #(
      .Cfg(Cfg)
  ) u_original (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .apb_req_i             (apb_req_i),
      .apb_rsp_o             (original_rsp),
      .cmd_valid_o           (original_cmd_valid),
      .cmd_o                 (original_cmd),
      .chan_status_i         (chan_status_i),
      .synced_i              (synced_i),
      .sync_lost_i           (sync_lost_i),
      .shadow_rd_en_i        (shadow_rd_en_i),
      .shadow_rd_channel_i   (shadow_rd_channel_i),
      .shadow_rd_word_i      (shadow_rd_word_i),
      .shadow_rd_data_o      (original_shadow_data),
      .pattern_write_valid_o (original_pattern_valid),
      .pattern_write_o       (original_pattern),
      .pattern_write_ready_i (pattern_write_ready_i),
      .pattern_busy_i        (pattern_busy_i),
      .code_write_valid_o    (original_code_valid),
      .code_write_o          (original_code),
      .code_write_ready_i    (code_write_ready_i),
      .handoff_valid_i       (handoff_valid_i),
      .handoff_ready_o       (original_handoff_ready),
      .handoff_i             (handoff_i),
      .handoff_cancel_i      (handoff_cancel_i),
      .handoff_result_valid_o(original_result_valid),
      .handoff_result_o      (original_result)
  );

  bz_host_chan_mutant #(
      .Cfg(Cfg)
  ) u_mutant (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .apb_req_i             (apb_req_i),
      .apb_rsp_o             (mutant_rsp),
      .cmd_valid_o           (mutant_cmd_valid),
      .cmd_o                 (mutant_cmd),
      .chan_status_i         (chan_status_i),
      .synced_i              (synced_i),
      .sync_lost_i           (sync_lost_i),
      .shadow_rd_en_i        (shadow_rd_en_i),
      .shadow_rd_channel_i   (shadow_rd_channel_i),
      .shadow_rd_word_i      (shadow_rd_word_i),
      .shadow_rd_data_o      (mutant_shadow_data),
      .pattern_write_valid_o (mutant_pattern_valid),
      .pattern_write_o       (mutant_pattern),
      .pattern_write_ready_i (pattern_write_ready_i),
      .pattern_busy_i        (pattern_busy_i),
      .code_write_valid_o    (mutant_code_valid),
      .code_write_o          (mutant_code),
      .code_write_ready_i    (code_write_ready_i),
      .handoff_valid_i       (handoff_valid_i),
      .handoff_ready_o       (mutant_handoff_ready),
      .handoff_i             (handoff_i),
      .handoff_cancel_i      (handoff_cancel_i),
      .handoff_result_valid_o(mutant_result_valid),
      .handoff_result_o      (mutant_result)
  );

  // Both copies start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Channel numbers in range, as the scheduler and the acquisition engine
  // give them (a_scheduler_read_in_range and a_handoff_channel_in_range, in
  // every run)
  always_comb begin
    assume (!shadow_rd_en_i || int'(shadow_rd_channel_i) < NumChans);
    assume (!handoff_valid_i || int'(handoff_i.channel) < NumChans);
  end

  // Ports, each payload only with its valid
  logic ports_same;
  logic code_valid_any;

  always_comb begin
    code_valid_any = 1'b0;
    ports_same = (original_rsp == mutant_rsp) && (original_cmd_valid == mutant_cmd_valid)
              && (original_shadow_data == mutant_shadow_data)
              && (original_pattern_valid == mutant_pattern_valid)
              && (original_handoff_ready == mutant_handoff_ready)
              && (original_result_valid == mutant_result_valid)
              && (original_result == mutant_result);
    for (int s = 0; s < Slices; s++) begin
      ports_same &= original_code_valid[s] == mutant_code_valid[s];
      code_valid_any |= original_code_valid[s];
    end
    if (original_cmd_valid) begin
      ports_same &= original_cmd == mutant_cmd;
    end
    if (original_pattern_valid) begin
      ports_same &= original_pattern == mutant_pattern;
    end
    if (code_valid_any) begin
      ports_same &= original_code == mutant_code;
    end
  end

  // RAM ports that the shared read data stands for
  logic ram_same;

  always_comb begin
    ram_same = (u_original.ram_we == u_mutant.ram_we) && (u_original.ram_re == u_mutant.ram_re);
    if (u_original.ram_we) begin
      ram_same &= (u_original.ram_waddr == u_mutant.ram_waddr)
               && (u_original.ram_wdata == u_mutant.ram_wdata);
    end
    if (u_original.ram_re) begin
      ram_same &= u_original.ram_raddr == u_mutant.ram_raddr;
    end
  end

  // Every flop matches its copy, with three exceptions. The write data may
  // differ outside a pattern or code write, the command only while no command
  // is out or being settled, and the settled PENDING only while no command is
  // being settled.
  logic window_same;
  logic handoff_same;
  logic jump_same;

  always_comb begin
    window_same = (u_original.decoded_q == u_mutant.decoded_q)
               && (u_original.kind_q == u_mutant.kind_q)
               && (u_original.channel_q == u_mutant.channel_q)
               && (u_original.word_q == u_mutant.word_q)
               && (u_original.slice_q == u_mutant.slice_q)
               && (u_original.state_q == u_mutant.state_q)
               && (u_original.clear_word_q == u_mutant.clear_word_q)
               && (u_original.written_q == u_mutant.written_q)
               && (u_original.strobe_q == u_mutant.strobe_q)
               && (u_original.sched_written_q == u_mutant.sched_written_q)
               && (u_original.sent_q == u_mutant.sent_q)
               && (u_original.start_flag_q == u_mutant.start_flag_q)
               && (u_original.cmd_valid_q == u_mutant.cmd_valid_q)
               && (u_original.pready_q == u_mutant.pready_q)
               && (u_original.pslverr_q == u_mutant.pslverr_q)
               && (u_original.prdata_q == u_mutant.prdata_q);
    if (u_original.state_q inside {StatePattern, StateCode}) begin
      window_same &= u_original.data_q == u_mutant.data_q;
    end
    if (u_original.cmd_valid_q || u_original.sent_q) begin
      window_same &= u_original.cmd_q == u_mutant.cmd_q;
    end
    if (u_original.sent_q) begin
      window_same &= u_original.sent_pending_q == u_mutant.sent_pending_q;
    end

    handoff_same = (u_original.u_handoff.state_q == u_mutant.u_handoff.state_q)
                && (u_original.u_handoff.handoff_q == u_mutant.u_handoff.handoff_q)
                && (u_original.u_handoff.count_q == u_mutant.u_handoff.count_q)
                && (u_original.u_handoff.read_q == u_mutant.u_handoff.read_q)
                && (u_original.u_handoff.read_index_q == u_mutant.u_handoff.read_index_q)
                && (u_original.u_handoff.jump_start_q == u_mutant.u_handoff.jump_start_q)
                && (u_original.u_handoff.issued_q == u_mutant.u_handoff.issued_q)
                && (u_original.u_handoff.result_valid_q == u_mutant.u_handoff.result_valid_q)
                && (u_original.u_handoff.result_q == u_mutant.u_handoff.result_q)
                && (u_original.u_handoff.access_first_q == u_mutant.u_handoff.access_first_q);

    jump_same = (u_original.u_handoff.u_data_jump.state_q
                 == u_mutant.u_handoff.u_data_jump.state_q)
             && (u_original.u_handoff.u_data_jump.bit_q == u_mutant.u_handoff.u_data_jump.bit_q)
             && (u_original.u_handoff.u_data_jump.square_q
                 == u_mutant.u_handoff.u_data_jump.square_q)
             && (u_original.u_handoff.u_data_jump.combine_q
                 == u_mutant.u_handoff.u_data_jump.combine_q)
             && (u_original.u_handoff.u_data_jump.done_o == u_mutant.u_handoff.u_data_jump.done_o)
             && (u_original.u_handoff.u_pilot_jump.state_q
                 == u_mutant.u_handoff.u_pilot_jump.state_q)
             && (u_original.u_handoff.u_pilot_jump.bit_q == u_mutant.u_handoff.u_pilot_jump.bit_q)
             && (u_original.u_handoff.u_pilot_jump.square_q
                 == u_mutant.u_handoff.u_pilot_jump.square_q)
             && (u_original.u_handoff.u_pilot_jump.combine_q
                 == u_mutant.u_handoff.u_pilot_jump.combine_q)
             && (u_original.u_handoff.u_pilot_jump.done_o
                 == u_mutant.u_handoff.u_pilot_jump.done_o);
  end

  // The flops without a reset may differ until they are loaded. The shadow
  // words that a handoff reads for its LFSR states match from the cycle after
  // each is first loaded, the jump's datapath from its setup on, and its
  // states while the handoff takes them. A cancel in the cycle that starts the
  // jump leaves it running after the handoff has gone, so the words are
  // tracked from their first load rather than by the handoff's state.
  logic [HandoffReads-1:0] words_loaded_q = '0;
  logic [HandoffReads-1:0] word_due;
  logic                    read_words_same;
  logic                    data_path_same;
  logic                    pilot_path_same;
  logic                    data_states_same;
  logic                    pilot_states_same;
  logic                    unreset_same;
  logic [             2:0] handoff_state;
  logic [             2:0] data_jump_state;
  logic [             2:0] pilot_jump_state;
  logic                    states_taken;

  assign handoff_state = u_original.u_handoff.state_q;
  assign data_jump_state = u_original.u_handoff.u_data_jump.state_q;
  assign pilot_jump_state = u_original.u_handoff.u_pilot_jump.state_q;
  assign states_taken = handoff_state inside {HandoffJump, HandoffReady, HandoffWrite};

  always_ff @(posedge clk_i) begin
    if (u_original.u_handoff.read_q && int'(u_original.u_handoff.read_index_q) < HandoffReads) begin
      words_loaded_q[u_original.u_handoff.read_index_q] <= 1'b1;
    end
  end

  always_comb begin
    for (int k = 0; k < HandoffReads; k++) begin
      word_due[k] = (handoff_state == HandoffJump) || u_original.u_handoff.jump_start_q
                 || (data_jump_state != JumpIdle) || (pilot_jump_state != JumpIdle)
                 || ((handoff_state == HandoffRead)
                     && ((k + 1 < int'(u_original.u_handoff.count_q))
                         || ((k + 1 == int'(u_original.u_handoff.count_q))
                             && !u_original.u_handoff.read_q)));
    end

    read_words_same = 1'b1;
    if (words_loaded_q[0]) begin
      read_words_same &= u_original.u_handoff.length_q == u_mutant.u_handoff.length_q;
    end
    if (words_loaded_q[1]) begin
      read_words_same &= (u_original.u_handoff.data_cfg_q.taps_a
                          == u_mutant.u_handoff.data_cfg_q.taps_a)
                      && (u_original.u_handoff.data_cfg_q.taps_b
                          == u_mutant.u_handoff.data_cfg_q.taps_b);
    end
    if (words_loaded_q[2]) begin
      read_words_same &= (u_original.u_handoff.data_cfg_q.init_a
                          == u_mutant.u_handoff.data_cfg_q.init_a)
                      && (u_original.u_handoff.data_cfg_q.init_b
                          == u_mutant.u_handoff.data_cfg_q.init_b);
    end
    if (words_loaded_q[3]) begin
      read_words_same &= (u_original.u_handoff.pilot_cfg_q.taps_a
                          == u_mutant.u_handoff.pilot_cfg_q.taps_a)
                      && (u_original.u_handoff.pilot_cfg_q.taps_b
                          == u_mutant.u_handoff.pilot_cfg_q.taps_b);
    end
    if (words_loaded_q[4]) begin
      read_words_same &= (u_original.u_handoff.pilot_cfg_q.init_a
                          == u_mutant.u_handoff.pilot_cfg_q.init_a)
                      && (u_original.u_handoff.pilot_cfg_q.init_b
                          == u_mutant.u_handoff.pilot_cfg_q.init_b);
    end
    if (words_loaded_q[5]) begin
      read_words_same &= (u_original.u_handoff.data_cfg_q.stages_a
                          == u_mutant.u_handoff.data_cfg_q.stages_a)
                      && (u_original.u_handoff.data_cfg_q.stages_b
                          == u_mutant.u_handoff.data_cfg_q.stages_b)
                      && (u_original.u_handoff.pilot_cfg_q.stages_a
                          == u_mutant.u_handoff.pilot_cfg_q.stages_a)
                      && (u_original.u_handoff.pilot_cfg_q.stages_b
                          == u_mutant.u_handoff.pilot_cfg_q.stages_b);
    end

    data_path_same = (u_original.u_handoff.u_data_jump.steps_q
                      == u_mutant.u_handoff.u_data_jump.steps_q)
                  && (u_original.u_handoff.u_data_jump.power_q
                      == u_mutant.u_handoff.u_data_jump.power_q)
                  && (u_original.u_handoff.u_data_jump.product_q
                      == u_mutant.u_handoff.u_data_jump.product_q)
                  && (u_original.u_handoff.u_data_jump.coefficients_q
                      == u_mutant.u_handoff.u_data_jump.coefficients_q);
    pilot_path_same = (u_original.u_handoff.u_pilot_jump.steps_q
                       == u_mutant.u_handoff.u_pilot_jump.steps_q)
                   && (u_original.u_handoff.u_pilot_jump.power_q
                       == u_mutant.u_handoff.u_pilot_jump.power_q)
                   && (u_original.u_handoff.u_pilot_jump.product_q
                       == u_mutant.u_handoff.u_pilot_jump.product_q)
                   && (u_original.u_handoff.u_pilot_jump.coefficients_q
                       == u_mutant.u_handoff.u_pilot_jump.coefficients_q);
    data_states_same = u_original.u_handoff.u_data_jump.lfsr_q
                    == u_mutant.u_handoff.u_data_jump.lfsr_q;
    pilot_states_same = u_original.u_handoff.u_pilot_jump.lfsr_q
                     == u_mutant.u_handoff.u_pilot_jump.lfsr_q;

    unreset_same = read_words_same;
    if (data_jump_state inside {JumpSquare, JumpMultiply, JumpCombine}) begin
      unreset_same &= data_path_same;
    end
    if (pilot_jump_state inside {JumpSquare, JumpMultiply, JumpCombine}) begin
      unreset_same &= pilot_path_same;
    end
    if ((data_jump_state == JumpCombine) || ((data_jump_state == JumpIdle) && states_taken)) begin
      unreset_same &= data_states_same;
    end
    if ((pilot_jump_state == JumpCombine) || ((pilot_jump_state == JumpIdle) && states_taken)) begin
      unreset_same &= pilot_states_same;
    end
  end

  // What holds in the original: every channel that a flop holds for an index
  // is in range, and so is the jump's bit number while it squares or
  // multiplies (it wraps below 0 after the last multiply). A word is loaded
  // by the time it is due, and a read in flight is the one below the count.
  // The two jumps step together, and neither runs once the handoff has its
  // states.
  logic original_sound;

  always_comb begin
    original_sound = ((word_due & ~words_loaded_q) == '0)
                  && (u_original.u_handoff.u_data_jump.state_q
                      == u_original.u_handoff.u_pilot_jump.state_q)
                  && (u_original.u_handoff.u_data_jump.bit_q
                      == u_original.u_handoff.u_pilot_jump.bit_q)
                  && (u_original.u_handoff.u_data_jump.square_q
                      == u_original.u_handoff.u_pilot_jump.square_q)
                  && (u_original.u_handoff.u_data_jump.combine_q
                      == u_original.u_handoff.u_pilot_jump.combine_q)
                  && (u_original.u_handoff.u_data_jump.done_o
                      == u_original.u_handoff.u_pilot_jump.done_o)
                  && ((data_jump_state == JumpIdle)
                      || !(handoff_state inside {HandoffReady, HandoffWrite, HandoffWait}))
                  && (!((handoff_state == HandoffRead) && u_original.u_handoff.read_q)
                      || (int'(u_original.u_handoff.read_index_q) + 1
                          == int'(u_original.u_handoff.count_q)))
                  && (!u_original.u_handoff.access_first_q
                      || ((handoff_state inside {HandoffIdle, HandoffRead})
                          && (u_original.u_handoff.count_q == '0)))
                  && (int'(u_original.channel_q) < NumChans)
                  && (int'(u_original.u_handoff.handoff_q.channel) < NumChans)
                  && (int'(u_original.cmd_q.channel) < NumChans)
                  && (!(data_jump_state inside {JumpSquare, JumpMultiply})
                      || int'(u_original.u_handoff.u_data_jump.bit_q) < CodeChipBits)
                  && (!(pilot_jump_state inside {JumpSquare, JumpMultiply})
                      || int'(u_original.u_handoff.u_pilot_jump.bit_q) < CodeChipBits);
  end

  always_comb begin
    if (started_q) begin
      assert (ports_same && ram_same && window_same && handoff_same && jump_same && unreset_same
              && original_sound);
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

  if ($bits(T) == 32) begin : gen_shadow
    assign rdata_o = window_miter.shadow_rdata;
  end else begin : gen_unknown
    $error("bz_ram_1r1w: no shared read data for a RAM of %0d bits", $bits(T));
  end

endmodule

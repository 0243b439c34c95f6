// Handoff of an acquisition result into a tracking channel, run beside the
// channel window. We take a handoff only between host accesses, then read the
// channel's code and LFSR shadows in free read cycles and form the LFSR states
// for its chip while host accesses go on. Between host accesses again we write
// the handoff's fields into the shadows as a host would and send the START on
// the window's command path, and we answer the engine once PENDING falls.
module bz_host_handoff
  import bz_pkg::*;
  import bz_acq_pkg::bz_acq_handoff_t;
  import bz_acq_pkg::bz_acq_handoff_result_t;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice,
    localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   handoff_valid_i,
    output logic                   handoff_ready_o,
    input  bz_acq_handoff_t        handoff_i,
    input  logic                   handoff_cancel_i,
    output logic                   handoff_result_valid_o,
    output bz_acq_handoff_result_t handoff_result_o,

    input bz_chan_status_t chan_status_i[NumChans],
    input logic [NumChans-1:0] written_i,

    // Window side
    input  logic window_idle_i,
    input  logic access_start_i,
    input  logic host_we_i,
    input  logic host_read_i,
    output logic hold_o,
    output logic preparing_o,
    output logic unresolved_o,

    // Command path
    input  logic                     cmd_valid_i,
    input  logic [     ChanBits-1:0] cmd_channel_i,
    input  logic                     sent_i,
    input  logic                     sent_taken_i,
    input  logic                     sent_pending_i,
    input  logic [ChanIndexBits-1:0] sent_index_i,
    output logic                     issue_o,
    output logic [     ChanBits-1:0] channel_o,
    output logic [   TargetBits-1:0] target_block_o,

    // Shadow RAM
    input  logic        shadow_rd_en_i,
    output logic        read_o,
    output logic [ 4:0] read_word_o,
    input  logic [31:0] ram_rdata_i,
    output logic        writing_o,
    output logic        zero_write_o,
    output logic [ 4:0] word_o,
    output logic [31:0] value_o
);

  localparam int unsigned DataBits = 32;
  localparam int unsigned HandoffWords = 8;
  localparam int unsigned HandoffReads = 6;

  // Shadow words a handoff reads and writes
  localparam logic [4:0] WordCode = 5'h00;
  localparam logic [4:0] WordDataTaps = 5'h02;
  localparam logic [4:0] WordDataInit = 5'h03;
  localparam logic [4:0] WordPilotTaps = 5'h04;
  localparam logic [4:0] WordPilotInit = 5'h05;
  localparam logic [4:0] WordStages = 5'h06;
  localparam logic [4:0] WordCarrierRate = 5'h0A;
  localparam logic [4:0] WordCodeRateLo = 5'h0B;
  localparam logic [4:0] WordCodeRateHi = 5'h0C;
  localparam logic [4:0] WordCodeChip = 5'h0E;
  localparam logic [4:0] WordCodeFraction = 5'h0F;
  localparam logic [4:0] WordTargetBlock = 5'h12;
  localparam logic [4:0] WordDataState = 5'h15;
  localparam logic [4:0] WordPilotState = 5'h16;
  localparam logic [4:0] WordLast = 5'h16;

  typedef enum logic [2:0] {
    HO_IDLE,
    HO_ZERO,
    HO_READ,
    HO_JUMP,
    HO_READY,
    HO_WRITE,
    HO_WAIT
  } state_e;

  // Shadow words of a handoff in the order they are written, TARGET_BLOCK last
  function automatic logic [4:0] handoff_word(logic [2:0] step);
    case (step)
      3'd0:    return WordCarrierRate;
      3'd1:    return WordCodeRateLo;
      3'd2:    return WordCodeRateHi;
      3'd3:    return WordCodeChip;
      3'd4:    return WordCodeFraction;
      3'd5:    return WordDataState;
      3'd6:    return WordPilotState;
      default: return WordTargetBlock;
    endcase
  endfunction

  // Shadow words a handoff reads for its LFSR states, in order
  function automatic logic [4:0] handoff_read_word(logic [2:0] step);
    case (step)
      3'd0:    return WordCode;
      3'd1:    return WordDataTaps;
      3'd2:    return WordDataInit;
      3'd3:    return WordPilotTaps;
      3'd4:    return WordPilotInit;
      default: return WordStages;
    endcase
  endfunction

  state_e                                     state_q;
  bz_acq_handoff_t                            handoff_q;
  logic                   [              4:0] count_q;
  logic                   [ChanIndexBits-1:0] index;
  logic                   [ChanIndexBits-1:0] new_index;
  logic                                       take;
  logic                                       refuse;
  logic                                       zero_start;
  logic                                       zero_write;
  logic                                       writing;
  logic                                       issued_q;
  logic                                       resolved;
  logic                   [              4:0] word;
  logic                   [     DataBits-1:0] value;
  logic                                       issue;
  logic                                       result_valid_q;
  bz_acq_handoff_result_t                     result_q;
  logic                                       free;
  logic                                       preparing;
  logic                                       withdraw;
  logic                                       leave;
  logic                                       refuse_late;
  logic                                       access_first_q;

  // Shadow reads and the LFSR states
  logic                                       read;
  logic                                       read_q;
  logic                   [              2:0] read_index_q;
  logic                   [ CodeChipBits-1:0] length_q;
  bz_lfsr_cfg_t                               data_cfg_q;
  bz_lfsr_cfg_t                               pilot_cfg_q;
  logic                                       jump_start_q;
  logic                                       jump_stop;
  logic                                       data_done;
  logic                                       pilot_done;
  logic                                       jump_done;
  logic                                       data_busy;
  logic                                       pilot_busy;
  logic                   [     LfsrBits-1:0] data_a;
  logic                   [     LfsrBits-1:0] data_b;
  logic                   [     LfsrBits-1:0] pilot_a;
  logic                   [     LfsrBits-1:0] pilot_b;

  // Take and zeroing
  // We take a handoff only while the window is between host accesses and no
  // command for its channel is on its way to the scheduler, so that PENDING
  // already shows it. The same holds again before the shadow writes. The
  // START goes out with the last shadow write, which the loader reads no
  // earlier than the cycle after PENDING rises.
  assign index = handoff_q.channel[ChanIndexBits-1:0];
  assign new_index = handoff_i.channel[ChanIndexBits-1:0];
  assign refuse = (int'(handoff_i.channel) >= NumChans) || chan_status_i[new_index].pending;
  assign handoff_ready_o = (state_q == HO_IDLE) && window_idle_i
                         && !(cmd_valid_i && cmd_channel_i == handoff_i.channel)
                         && (refuse || written_i[new_index]);
  assign take = handoff_valid_i && handoff_ready_o;
  assign zero_start = (state_q == HO_IDLE) && handoff_valid_i && !refuse && !written_i[new_index];
  assign free = window_idle_i && !(cmd_valid_i && cmd_channel_i == handoff_q.channel);

  // The ready leaves out the setup phase of a host access, which comes from
  // PADDR late in the cycle. A host access set up in the cycle of the take
  // still goes first: we neither read nor lock the channel's shadows until
  // it has ended.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_first_q <= 1'b0;
    end else if (take && !refuse && access_start_i) begin
      access_first_q <= 1'b1;
    end else if (window_idle_i || state_q != HO_READ) begin
      access_first_q <= 1'b0;
    end
  end

  // A never-written channel is zeroed before the handoff is taken, in write
  // cycles that the host leaves free. A host write that zeroes the channel
  // itself ends the zeroing.
  assign zero_write = (state_q == HO_ZERO) && !host_we_i && !written_i[index];
  assign writing = state_q == HO_WRITE;

  // While the states are formed, host accesses go on and the channel's
  // shadows are refused to them, so that the states match the START
  assign preparing = state_q inside {HO_READ, HO_JUMP, HO_READY};

  // Host accesses also wait while the START is in flight, until PENDING and
  // the code RAM lock show it, so that a shadow write cannot slip in before
  // the loader copies the shadows
  assign hold_o = writing || ((state_q == HO_WAIT) && (cmd_valid_i || sent_i));
  assign word = (state_q == HO_ZERO) ? count_q : handoff_word(count_q[2:0]);

  // Shadow reads in cycles that the scheduler and the host leave free
  assign read = (state_q == HO_READ) && (int'(count_q) < HandoffReads) && !shadow_rd_en_i
              && !host_read_i && !access_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_index_q <= '0;
      jump_start_q <= 1'b0;
    end else begin
      read_q <= read;
      read_index_q <= count_q[2:0];
      jump_start_q <= (state_q == HO_READ) && read_q
                    && (int'(read_index_q) == HandoffReads - 1) && !handoff_cancel_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      case (read_index_q)
        3'd0: length_q <= ram_rdata_i[CodeChipBits-1:0];
        3'd1: {data_cfg_q.taps_b, data_cfg_q.taps_a} <= ram_rdata_i;
        3'd2: {data_cfg_q.init_b, data_cfg_q.init_a} <= ram_rdata_i;
        3'd3: {pilot_cfg_q.taps_b, pilot_cfg_q.taps_a} <= ram_rdata_i;
        3'd4: {pilot_cfg_q.init_b, pilot_cfg_q.init_a} <= ram_rdata_i;
        default: begin
          {pilot_cfg_q.stages_b, pilot_cfg_q.stages_a} <= ram_rdata_i[15:8];
          {data_cfg_q.stages_b, data_cfg_q.stages_a}   <= ram_rdata_i[7:0];
        end
      endcase
    end
  end

  // LFSR states
  assign jump_stop = preparing && handoff_cancel_i;

  bz_acq_lfsr_jump u_data_jump (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (jump_start_q),
      .stop_i       (jump_stop),
      .cfg_i        (data_cfg_q),
      .code_chip_i  (handoff_q.code_chip),
      .code_length_i(length_q),
      .busy_o       (data_busy),
      .done_o       (data_done),
      .state_a_o    (data_a),
      .state_b_o    (data_b)
  );

  bz_acq_lfsr_jump u_pilot_jump (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (jump_start_q),
      .stop_i       (jump_stop),
      .cfg_i        (pilot_cfg_q),
      .code_chip_i  (handoff_q.code_chip),
      .code_length_i(length_q),
      .busy_o       (pilot_busy),
      .done_o       (pilot_done),
      .state_a_o    (pilot_a),
      .state_b_o    (pilot_b)
  );

  // Value of a shadow word after a handoff
  always_comb begin
    case (word)
      WordCarrierRate:  value = handoff_q.carrier_rate;
      WordCodeRateLo:   value = handoff_q.code_rate[31:0];
      WordCodeRateHi:   value = DataBits'(handoff_q.code_rate[CodeFractionBits-1:32]);
      WordCodeChip:     value = DataBits'(handoff_q.code_chip);
      WordCodeFraction: value = handoff_q.code_fraction;
      WordDataState:    value = {data_b, data_a};
      WordPilotState:   value = {pilot_b, pilot_a};
      default:          value = handoff_q.target_block;
    endcase
  end

  assign issue = writing && (count_q == 5'(HandoffWords - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= issue;
    end
  end

  // Sequence
  // The START resolves when PENDING falls. A host command for the channel
  // taken by the scheduler in the very cycle the START resolves keeps PENDING
  // high, which shows as a command taken while PENDING was set. LAST_RESULT
  // holds the START's outcome in both cases.
  assign resolved = !issued_q && (!chan_status_i[index].pending
                    || (sent_taken_i && sent_pending_i && (sent_index_i == index)));

  // A cancel drops a handoff whose shadows are not written yet, and leaves a
  // sent START to the scheduler once PENDING shows it
  assign jump_done = data_done && pilot_done;
  assign withdraw = preparing && handoff_cancel_i;
  assign leave = (state_q == HO_WAIT) && !resolved && handoff_cancel_i && !issued_q && !cmd_valid_i
               && !sent_i;
  assign refuse_late = ((state_q == HO_JUMP && jump_done) || state_q == HO_READY)
                     && !handoff_cancel_i && free && chan_status_i[index].pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= HO_IDLE;
      handoff_q <= '0;
      count_q   <= '0;
    end else begin
      case (state_q)
        HO_IDLE: begin
          count_q <= '0;
          if (take) begin
            handoff_q <= handoff_i;
            if (!refuse) begin
              state_q <= HO_READ;
            end
          end else if (zero_start) begin
            handoff_q <= handoff_i;
            state_q   <= HO_ZERO;
          end
        end
        HO_ZERO: begin
          if (written_i[index] || (zero_write && count_q == WordLast)) begin
            state_q <= HO_IDLE;
          end else if (zero_write) begin
            count_q <= count_q + 5'd1;
          end
        end
        HO_READ: begin
          if (withdraw) begin
            state_q <= HO_IDLE;
          end else if (jump_start_q) begin
            state_q <= HO_JUMP;
          end
          if (read) begin
            count_q <= count_q + 5'd1;
          end
        end
        HO_JUMP, HO_READY: begin
          count_q <= '0;
          if (withdraw || refuse_late) begin
            state_q <= HO_IDLE;
          end else if (state_q == HO_READY || jump_done) begin
            state_q <= free ? HO_WRITE : HO_READY;
          end
        end
        HO_WRITE: begin
          count_q <= count_q + 5'd1;
          if (issue) begin
            state_q <= HO_WAIT;
          end
        end
        HO_WAIT: begin
          if (resolved || leave) begin
            state_q <= HO_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // Answer
  // The answer follows LAST_RESULT as PENDING falls, and is busy at once for a
  // channel with a command pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q <= '0;
    end else begin
      result_valid_q <= 1'b0;
      result_q <= '0;
      if ((take && refuse) || refuse_late) begin
        result_valid_q <= 1'b1;
        result_q.busy  <= 1'b1;
      end else if (withdraw) begin
        result_valid_q <= 1'b1;
        result_q.withdrawn <= 1'b1;
      end else if (leave) begin
        result_valid_q   <= 1'b1;
        result_q.pending <= 1'b1;
      end else if (state_q == HO_WAIT && resolved) begin
        result_valid_q <= 1'b1;
        case (chan_status_i[index].last_result)
          RESULT_APPLIED:    result_q.applied <= 1'b1;
          RESULT_BUSY:       result_q.busy <= 1'b1;
          RESULT_START_LOST: result_q.lost <= 1'b1;
          default:           result_q.late <= 1'b1;
        endcase
      end
    end
  end

  // Outputs
  assign handoff_result_valid_o = result_valid_q;
  assign handoff_result_o = result_q;
  assign preparing_o = preparing && !access_first_q;
  assign unresolved_o = (state_q == HO_WAIT) && !resolved;
  assign issue_o = issue;
  assign channel_o = handoff_q.channel;
  assign target_block_o = handoff_q.target_block;
  assign read_o = read;
  assign read_word_o = handoff_read_word(count_q[2:0]);
  assign writing_o = writing;
  assign zero_write_o = zero_write;
  assign word_o = word;
  assign value_o = value;

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_handoff_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    handoff_valid_i |-> int'(handoff_i.channel) < NumChans)
  else $error("handoff to channel %0d", handoff_i.channel);

  a_handoff_write_time :
  assert property (@(posedge clk_i) disable iff (in_reset) $rose(
      writing
  ) |-> ##(HandoffWords-1) issue);

  a_handoff_access_first :
  assert property (@(posedge clk_i) disable iff (in_reset)
    access_first_q |-> (state_q inside {HO_IDLE, HO_READ}) && (count_q == '0));

  a_handoff_reads_free :
  assert property (@(posedge clk_i) disable iff (in_reset) read |-> !shadow_rd_en_i && !host_read_i);

  a_handoff_states_ready :
  assert property (@(posedge clk_i) disable iff (in_reset) writing |-> !data_busy && !pilot_busy)
  else $error("handoff shadow writes before the LFSR states are ready");

  a_handoff_zero_then_take :
  assert property (@(posedge clk_i) disable iff (in_reset)
    take && !refuse |-> written_i[new_index]);

  a_handoff_one_answer :
  assert property (@(posedge clk_i) disable iff (in_reset) handoff_result_valid_o |-> $onehot(
      {
        handoff_result_o.applied,
        handoff_result_o.late,
        handoff_result_o.busy,
        handoff_result_o.lost,
        handoff_result_o.withdrawn,
        handoff_result_o.pending
      }
  ));

  a_handoff_cancel_answered :
  assert property (@(posedge clk_i) disable iff (in_reset)
    handoff_result_valid_o && (handoff_result_o.withdrawn || handoff_result_o.pending)
    |-> $past(
      handoff_cancel_i
  ))
  else $error("cancel answer without a cancel");

  a_handoff_answer_once :
  assert property (@(posedge clk_i) disable iff (in_reset)
    handoff_result_valid_o |-> (state_q == HO_IDLE) && !$past(
      handoff_result_valid_o
  ));
`endif

endmodule

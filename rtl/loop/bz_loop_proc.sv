// Loop processor: closes the carrier and code loops of every channel.
// A dump picks up its channel's active settings on the way into the front
// half, which forms the discriminators. Each discriminator record then
// reads the settings again with the channel's loop state, runs through the
// filters and the lock and C/N0 stage side by side, and writes the state
// back with a rate update for the scheduler. A round's drain follows the
// records as a mark through the same pipeline. The filter state and the
// lock state sit in two RAMs, so a host RATES can seed the filters alone.
module bz_loop_proc
  import bz_pkg::*;
#(
    parameter bz_cfg_t Cfg = BZ_CFG_DEFAULT,
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    localparam int unsigned NumChans = Cfg.num_slices * Cfg.chans_per_slice
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // slot jobs from the scheduler (start, stop, settings, rates flags; start rates in job.ctx.nco)
    input  logic            job_valid_i,
    input  bz_slot_job_t    job_i         [Cfg.num_slices],
    // dump records from the integration unit, at most one every 8 cycles
    input  logic            dump_valid_i,
    input  bz_dump_t        dump_i,
    // one pulse when the integration unit has emitted every dump of a round
    input  logic            drain_i,
    // new rates to the scheduler's pending-update table
    output logic            update_valid_o,
    output bz_rate_update_t update_o,
    // drain_i passed on once every update of the round's dumps is out
    output logic            drain_o,
    // APB target for 0x00400-0x004FF and 0x08000-0x08FFF (the host asserts psel only there; paddr is the full address)
    input  apb_req_t        apb_req_i,
    output apb_rsp_t        apb_rsp_o,
    // STATUS.PENDING of every channel (command pending in the scheduler)
    input  logic            chan_pending_i[      NumChans],
    // per-channel loop status for the host and the measurement latch
    output bz_loop_status_t status_o      [      NumChans],
    // one-cycle pulse: some channel's CODE_LOCK fell (IRQ_STATUS bit 11)
    output logic            lock_lost_o
);

  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned ChanIndexBits = (NumChans > 1) ? $clog2(NumChans) : 1;
  localparam int unsigned SliceBits = (Slices > 1) ? $clog2(Slices) : 1;
  localparam int unsigned Latency = 22;
  localparam int unsigned LockBits = 24;
  localparam int unsigned CountBits = 5;
  localparam int unsigned WindowSumBits = 18;
  localparam int unsigned PowerBits = 32;
  localparam int unsigned IndexHalfBits = IndexBits / 2;
  localparam int unsigned ApplyDelay = 128;
  localparam logic signed [Cn0Bits-1:0] Cn0Min = 16'sh8000;
  localparam logic [LockBits-1:0] LockStart = 24'hFF_FFFF;
  localparam bz_loop_status_t StatusReset = '{
      phase_lock: 1'b0,
      freq_lock: 1'b0,
      code_lock: 1'b0,
      cn0_valid: 1'b0,
      cn0: Cn0Min,
      end_index: '0
  };

  // Loop state of one channel: filters, then lock detectors and C/N0
  typedef struct packed {
    logic [63:0]                 freq_int;
    logic [63:0]                 third_int;
    logic [63:0]                 code_int;
    logic signed [PhaseBits-1:0] rate0;
    logic [CodeFractionBits-1:0] code_rate0;
  } filter_state_t;

  typedef struct packed {
    logic [LockBits-1:0]             lock_phase;
    logic [LockBits-1:0]             lock_freq;
    logic [CountBits-1:0]            window_count;
    logic [LoopNormBits-1:0]         window_shift;
    logic signed [WindowSumBits-1:0] window_i;
    logic signed [WindowSumBits-1:0] window_q;
    logic [PowerBits-1:0]            window_power;
    logic [PowerBits-1:0]            window_narrow;
    logic [CountBits-1:0]            window_closed;
    logic [PowerBits-1:0]            narrow_filter;
    logic [PowerBits-1:0]            wide_filter;
  } lock_state_t;

  // What the update needs of a record in flight
  typedef struct packed {
    logic [ChanBits-1:0] channel;
    logic [GenBits-1:0]  generation;
    bz_index_t           end_index;
    logic                hold;
  } meta_t;

  // Dump into the front half, with the channel's active settings
  logic                         dump_valid_q;
  bz_dump_t                     dump_q;
  logic                         drain_q;
  bz_loop_cfg_t                 cfg_rdata;
  logic                         cfg_rd_en;
  logic          [ChanBits-1:0] cfg_rd_channel;
  logic          [ GenBits-1:0] start_generation [NumChans];
  logic                         front_disc_valid;
  bz_loop_disc_t                front_disc;
  logic                         front_drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_valid_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      dump_valid_q <= dump_valid_i;
      drain_q <= drain_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_valid_i) begin
      dump_q <= dump_i;
    end
  end

  bz_loop_front #(
      .Cfg(Cfg)
  ) u_front (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (job_valid_i),
      .job_i             (job_i),
      .dump_valid_i      (dump_valid_q),
      .dump_i            (dump_q),
      .cfg_i             (cfg_rdata),
      .drain_i           (drain_q),
      .disc_valid_o      (front_disc_valid),
      .disc_o            (front_disc),
      .drain_o           (front_drain),
      .start_generation_o(start_generation)
  );

  // Record read. The dump has the settings port first and a record that
  // meets it waits one cycle, which the next dump, eight cycles on, allows.
  logic                         disc_wait_q;
  logic                         disc_read;
  logic                         disc_read_q;
  bz_loop_disc_t                disc_q;
  logic          [ChanBits-1:0] disc_channel;
  logic          [         1:0] drain_wait_q;

  assign disc_read = (front_disc_valid || disc_wait_q) && !dump_valid_i;
  assign disc_channel = front_disc_valid ? front_disc.channel : disc_q.channel;
  assign cfg_rd_en = dump_valid_i || disc_read;
  assign cfg_rd_channel = dump_valid_i ? dump_i.channel : disc_channel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_wait_q  <= 1'b0;
      disc_read_q  <= 1'b0;
      drain_wait_q <= '0;
    end else begin
      disc_wait_q  <= (front_disc_valid || disc_wait_q) && dump_valid_i;
      disc_read_q  <= disc_read;
      drain_wait_q <= {drain_wait_q[0], front_drain};
    end
  end

  always_ff @(posedge clk_i) begin
    if (front_disc_valid) begin
      disc_q <= front_disc;
    end
  end

  // Loop state RAMs
  filter_state_t                     state_rdata;
  lock_state_t                       lock_rdata;
  logic                              state_we;
  logic                              lock_we;
  logic          [ChanIndexBits-1:0] state_waddr;
  filter_state_t                     state_wdata;
  lock_state_t                       lock_wdata;

  bz_ram_1r1w #(
      .T    (filter_state_t),
      .Depth(NumChans)
  ) u_state_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (disc_read),
      .raddr_i(disc_channel[ChanIndexBits-1:0]),
      .rdata_o(state_rdata)
  );

  bz_ram_1r1w #(
      .T    (lock_state_t),
      .Depth(NumChans)
  ) u_lock_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (lock_we),
      .waddr_i(state_waddr),
      .wdata_i(lock_wdata),
      .re_i   (disc_read),
      .raddr_i(disc_channel[ChanIndexBits-1:0]),
      .rdata_o(lock_rdata)
  );

  // Status flops
  bz_loop_status_t                        status_q       [NumChans];

  // Filters, lock detectors and C/N0
  logic                                   filter_valid;
  logic                                   filter_mark;
  logic            [                63:0] freq_int_new;
  logic            [                63:0] third_int_new;
  logic            [                63:0] code_int_new;
  logic signed     [       PhaseBits-1:0] rate0_new;
  logic            [CodeFractionBits-1:0] code_rate0_new;
  logic signed     [       PhaseBits-1:0] rate_new;
  logic            [CodeFractionBits-1:0] code_rate_new;
  logic                                   lock_valid;
  lock_state_t                            lock_state;
  logic signed     [         Cn0Bits-1:0] cn0_new;
  logic                                   cn0_valid_new;
  logic                                   phase_lock_new;
  logic                                   freq_lock_new;
  logic                                   code_lock_new;

  bz_loop_filter #(
      .Latency(Latency)
  ) u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (disc_read_q),
      .mark_i      (drain_wait_q[1]),
      .cfg_i       (cfg_rdata),
      .length_i    (disc_q.length),
      .phase_err_i (disc_q.phase_err),
      .code_err_i  (disc_q.code_err),
      .fll_valid_i (disc_q.fll_valid),
      .freq_err_i  (disc_q.freq_err),
      .freq_int_i  (state_rdata.freq_int),
      .third_int_i (state_rdata.third_int),
      .code_int_i  (state_rdata.code_int),
      .rate0_i     (state_rdata.rate0),
      .code_rate0_i(state_rdata.code_rate0),
      .valid_o     (filter_valid),
      .mark_o      (filter_mark),
      .freq_int_o  (freq_int_new),
      .third_int_o (third_int_new),
      .code_int_o  (code_int_new),
      .rate0_o     (rate0_new),
      .code_rate0_o(code_rate0_new),
      .rate_o      (rate_new),
      .code_rate_o (code_rate_new)
  );

  bz_loop_lock #(
      .Latency(Latency)
  ) u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (disc_read_q),
      .cfg_i          (cfg_rdata),
      .length_i       (disc_q.length),
      .wiped_i        (disc_q.wiped),
      .inside_bit_i   (disc_q.inside_bit),
      .bit_start_i    (disc_q.bit_start),
      .phase_err_i    (disc_q.phase_err),
      .fll_valid_i    (disc_q.fll_valid),
      .freq_err_i     (disc_q.freq_err),
      .prompt_i_i     (disc_q.prompt_i),
      .prompt_q_i     (disc_q.prompt_q),
      .shift_i        (disc_q.shift),
      .lock_phase_i   (lock_rdata.lock_phase),
      .lock_freq_i    (lock_rdata.lock_freq),
      .window_count_i (lock_rdata.window_count),
      .window_shift_i (lock_rdata.window_shift),
      .window_i_i     (lock_rdata.window_i),
      .window_q_i     (lock_rdata.window_q),
      .window_power_i (lock_rdata.window_power),
      .narrow_filter_i(lock_rdata.narrow_filter),
      .wide_filter_i  (lock_rdata.wide_filter),
      .cn0_i          (status_q[disc_q.channel[ChanIndexBits-1:0]].cn0),
      .coasted_i      (disc_q.coasted),
      .power_i        (disc_q.power),
      .window_narrow_i(lock_rdata.window_narrow),
      .window_closed_i(lock_rdata.window_closed),
      .cn0_valid_i    (status_q[disc_q.channel[ChanIndexBits-1:0]].cn0_valid),
      .valid_o        (lock_valid),
      .lock_phase_o   (lock_state.lock_phase),
      .lock_freq_o    (lock_state.lock_freq),
      .window_count_o (lock_state.window_count),
      .window_shift_o (lock_state.window_shift),
      .window_i_o     (lock_state.window_i),
      .window_q_o     (lock_state.window_q),
      .window_power_o (lock_state.window_power),
      .narrow_filter_o(lock_state.narrow_filter),
      .wide_filter_o  (lock_state.wide_filter),
      .cn0_o          (cn0_new),
      .window_narrow_o(lock_state.window_narrow),
      .window_closed_o(lock_state.window_closed),
      .cn0_valid_o    (cn0_valid_new),
      .phase_lock_o   (phase_lock_new),
      .freq_lock_o    (freq_lock_new),
      .code_lock_o    (code_lock_new)
  );

  // Records in flight
  meta_t       meta_in;
  meta_t       meta_out;
  logic        meta_full;
  logic        meta_empty;
  logic  [2:0] meta_count;

  assign meta_in = '{
          channel: disc_q.channel,
          generation: disc_q.generation,
          end_index: disc_q.end_index,
          hold: disc_q.hold
      };

  bz_fifo #(
      .T    (meta_t),
      .Depth(4)
  ) u_meta_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (disc_read_q),
      .data_i (meta_in),
      .full_o (meta_full),
      .pop_i  (filter_valid),
      .data_o (meta_out),
      .empty_o(meta_empty),
      .count_o(meta_count)
  );

  // Write-back. A record whose channel was restarted after it entered the
  // front half is dropped here, so the START's seed stands.
  logic                              write_back;
  logic          [ChanIndexBits-1:0] write_channel;
  logic                              record_current;
  logic                              lock_fell;
  filter_state_t                     state_new;

  assign write_channel = meta_out.channel[ChanIndexBits-1:0];
  assign record_current = filter_valid && (meta_out.generation == start_generation[write_channel]);
  assign write_back = record_current && !meta_out.hold;
  assign lock_fell = write_back && status_q[write_channel].code_lock && !code_lock_new;

  always_comb begin
    state_new.freq_int = freq_int_new;
    state_new.third_int = third_int_new;
    state_new.code_int = code_int_new;
    state_new.rate0 = rate0_new;
    state_new.code_rate0 = code_rate0_new;
  end

  // START and RATES seeds, written when no record writes back. A RATES seeds
  // the filters and leaves the lock detectors and C/N0 alone.
  logic          [          Slices-1:0] seed_pending_q;
  logic          [          Slices-1:0] seed_start_q;
  logic          [   ChanIndexBits-1:0] seed_channel_q  [Slices];
  logic signed   [       PhaseBits-1:0] seed_rate_q     [Slices];
  logic          [CodeFractionBits-1:0] seed_code_rate_q[Slices];
  logic                                 seed_write;
  logic          [       SliceBits-1:0] seed_slice;
  filter_state_t                        seed_state;
  lock_state_t                          seed_lock;

  always_comb begin
    seed_slice = '0;
    for (int s = Slices - 1; s >= 0; s--) begin
      if (seed_pending_q[s]) begin
        seed_slice = SliceBits'(s);
      end
    end
  end

  assign seed_write = !write_back && (seed_pending_q != '0);

  always_comb begin
    seed_state = '0;
    seed_state.freq_int = {seed_rate_q[seed_slice], 32'h0};
    seed_state.rate0 = seed_rate_q[seed_slice];
    seed_state.code_rate0 = seed_code_rate_q[seed_slice];
    seed_lock = '0;
    seed_lock.lock_phase = LockStart;
    seed_lock.lock_freq = LockStart;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_pending_q <= '0;
      seed_start_q   <= '0;
      for (int s = 0; s < Slices; s++) begin
        seed_channel_q[s] <= '0;
        seed_rate_q[s] <= '0;
        seed_code_rate_q[s] <= '0;
      end
    end else begin
      if (seed_write) begin
        seed_pending_q[seed_slice] <= 1'b0;
      end
      if (job_valid_i) begin
        for (int s = 0; s < Slices; s++) begin
          if (job_i[s].start) begin
            seed_pending_q[s] <= 1'b1;
            seed_start_q[s] <= 1'b1;
            seed_channel_q[s] <= job_i[s].channel[ChanIndexBits-1:0];
            seed_rate_q[s] <= job_i[s].ctx.nco.rate;
            seed_code_rate_q[s] <= job_i[s].ctx.nco.code_rate;
          end else if (job_i[s].rates) begin
            seed_pending_q[s] <= 1'b1;
            seed_start_q[s] <= 1'b0;
            seed_channel_q[s] <= job_i[s].channel[ChanIndexBits-1:0];
            seed_rate_q[s] <= job_i[s].new_rate;
            seed_code_rate_q[s] <= job_i[s].new_code_rate;
          end
        end
      end
    end
  end

  assign state_we = write_back || seed_write;
  assign lock_we = write_back || (seed_write && seed_start_q[seed_slice]);
  assign state_waddr = write_back ? write_channel : seed_channel_q[seed_slice];
  assign state_wdata = write_back ? state_new : seed_state;
  assign lock_wdata = write_back ? lock_state : seed_lock;

  // Status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChans; c++) begin
        status_q[c] <= StatusReset;
      end
    end else begin
      if (write_back) begin
        status_q[write_channel].phase_lock <= phase_lock_new;
        status_q[write_channel].freq_lock <= freq_lock_new;
        status_q[write_channel].code_lock <= code_lock_new;
        status_q[write_channel].cn0 <= cn0_new;
        status_q[write_channel].cn0_valid <= cn0_valid_new;
        status_q[write_channel].end_index <= meta_out.end_index;
      end
      // A START or STOP also moves end_index to the first sample of its block.
      // Its job can come before the measurement record of an earlier epoch
      // closes, and the latch must not take the cleared state for that epoch.
      if (job_valid_i) begin
        for (int s = 0; s < Slices; s++) begin
          if (job_i[s].start || job_i[s].stop) begin
            status_q[job_i[s].channel[ChanIndexBits-1:0]].end_index <= {
              job_i[s].block[IndexBits-BlockOffsetBits-1:0], BlockOffsetBits'(0)
            };
            status_q[job_i[s].channel[ChanIndexBits-1:0]].phase_lock <= 1'b0;
            status_q[job_i[s].channel[ChanIndexBits-1:0]].freq_lock <= 1'b0;
            status_q[job_i[s].channel[ChanIndexBits-1:0]].code_lock <= 1'b0;
            status_q[job_i[s].channel[ChanIndexBits-1:0]].cn0 <= Cn0Min;
            status_q[job_i[s].channel[ChanIndexBits-1:0]].cn0_valid <= 1'b0;
          end
        end
      end
    end
  end

  assign status_o = status_q;

  // Update, with the apply index added in two halves
  logic                                   update_low_valid_q;
  logic                                   apply_carry_q;
  logic            [   IndexHalfBits-1:0] apply_low_q;
  logic            [   IndexHalfBits-1:0] end_high_q;
  logic            [        ChanBits-1:0] channel_low_q;
  logic            [         GenBits-1:0] generation_low_q;
  logic signed     [       PhaseBits-1:0] rate_low_q;
  logic            [CodeFractionBits-1:0] code_rate_low_q;
  logic                                   update_valid_q;
  bz_rate_update_t                        update_q;
  logic                                   lock_lost_q;
  logic            [                 2:0] drain_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_low_valid_q <= 1'b0;
      update_valid_q <= 1'b0;
      lock_lost_q <= 1'b0;
      drain_out_q <= '0;
    end else begin
      update_low_valid_q <= write_back;
      update_valid_q <= update_low_valid_q;
      lock_lost_q <= lock_fell;
      drain_out_q <= {drain_out_q[1:0], filter_mark};
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_back) begin
      {apply_carry_q, apply_low_q} <= {1'b0, meta_out.end_index[IndexHalfBits-1:0]}
                                      + (IndexHalfBits + 1)'(ApplyDelay);
      end_high_q <= meta_out.end_index[IndexBits-1:IndexHalfBits];
      channel_low_q <= meta_out.channel;
      generation_low_q <= meta_out.generation;
      rate_low_q <= rate_new;
      code_rate_low_q <= code_rate_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q <= '0;
    end else if (update_low_valid_q) begin
      update_q <= '{
          channel: channel_low_q,
          generation: generation_low_q,
          apply_index: {end_high_q + IndexHalfBits'(apply_carry_q), apply_low_q},
          rate: rate_low_q,
          code_rate: code_rate_low_q
      };
    end
  end

  assign update_valid_o = update_valid_q;
  assign update_o = update_q;
  assign drain_o = drain_out_q[2];
  assign lock_lost_o = lock_lost_q;

  // Host registers
  bz_loop_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .chan_pending_i   (chan_pending_i),
      .job_valid_i      (job_valid_i),
      .job_i            (job_i),
      .cfg_rd_en_i      (cfg_rd_en),
      .cfg_rd_channel_i (cfg_rd_channel),
      .cfg_o            (cfg_rdata),
      .rate_valid_i     (update_low_valid_q),
      .rate_channel_i   (channel_low_q),
      .rate_i           (rate_low_q),
      .code_rate_i      (code_rate_low_q),
      .status_i         (status_q),
      .update_count_i   (update_low_valid_q),
      .held_count_i     (record_current && meta_out.hold),
      .lock_lost_count_i(lock_lost_q)
  );

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_filter_lock_aligned :
  assert property (@(posedge clk_i) disable iff (in_reset) filter_valid == lock_valid)
  else $error("bz_loop_proc: filter and lock results out of step");

  a_meta_not_full :
  assert property (@(posedge clk_i) disable iff (in_reset) disc_read_q |-> !meta_full)
  else $error("bz_loop_proc: too many records in flight");

  a_meta_bounded :
  assert property (@(posedge clk_i) disable iff (in_reset) meta_count <= 3'd3)
  else $error("bz_loop_proc: %0d records in flight", meta_count);

  a_meta_present :
  assert property (@(posedge clk_i) disable iff (in_reset) filter_valid |-> !meta_empty)
  else $error("bz_loop_proc: result without a record");

  a_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    front_disc_valid |-> int'(front_disc.channel) < NumChans)
  else $error("bz_loop_proc: record for channel %0d", front_disc.channel);

  a_dump_channel_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    dump_valid_i |-> int'(dump_i.channel) < NumChans)
  else $error("bz_loop_proc: dump for channel %0d", dump_i.channel);

  a_dump_gap :
  assert property (@(posedge clk_i) disable iff (in_reset) dump_valid_i |=> !dump_valid_i)
  else $error("bz_loop_proc: dumps in consecutive cycles");

  a_record_not_lost :
  assert property (@(posedge clk_i) disable iff (in_reset) front_disc_valid |-> !disc_wait_q)
  else $error("bz_loop_proc: record arrived while another waits");

  a_seed_not_lost :
  assert property (@(posedge clk_i) disable iff (in_reset) job_valid_i |-> (seed_pending_q == '0))
  else $error("bz_loop_proc: start seed still pending at the next job");

  a_update_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) update_valid_o |=> !update_valid_o)
  else $error("bz_loop_proc: updates in consecutive cycles");

  a_lock_lost_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) lock_lost_o |=> !lock_lost_o);

  // Loop dumps of each channel between the front's intake and the write-back
  int unsigned in_flight_q[NumChans];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChans; c++) begin
        in_flight_q[c] <= 0;
      end
    end else begin
      for (int c = 0; c < NumChans; c++) begin
        in_flight_q[c] <= in_flight_q[c]
                        + ((u_front.loop_dump && int'(dump_q.channel) == c) ? 1 : 0)
                        - ((filter_valid && int'(meta_out.channel) == c) ? 1 : 0);
      end
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : gen_rates_checks
    a_rates_alone :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (job_valid_i && job_i[s].rates) |->
        (in_flight_q[job_i[s].channel[ChanIndexBits-1:0]] == 0)
        && !(u_front.loop_dump && (dump_q.channel == job_i[s].channel)))
    else
      $error(
          "bz_loop_proc: RATES of channel %0d while one of its dumps is in flight", job_i[s].channel
      );
  end

  // The measurement latch relies on a channel's status changing only
  // towards a later end_index
  bz_loop_status_t status_past_q[NumChans];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChans; c++) begin
        status_past_q[c] <= StatusReset;
      end
    end else begin
      status_past_q <= status_q;
    end
  end

  for (genvar c = 0; c < NumChans; c++) begin : gen_status_checks
    a_status_end_rises :
    assert property (@(posedge clk_i) disable iff (in_reset)
      (status_q[c] != status_past_q[c]) |-> (status_q[c].end_index > status_past_q[c].end_index))
    else
      $error(
          "bz_loop_proc: status of channel %0d changed at end_index %0d after %0d",
          c,
          status_q[c].end_index,
          status_past_q[c].end_index
      );
  end

  a_code_rate_in_range :
  assert property (@(posedge clk_i) disable iff (in_reset)
    update_valid_o |-> !update_o.code_rate[CodeFractionBits-1])
  else $error("bz_loop_proc: code rate above 2^39 - 1");
`endif

endmodule

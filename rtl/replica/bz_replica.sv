// Replica generator of one correlator slice.
// Each job is prepared in one of three banks while earlier slots still
// stream: we build its two code windows (code RAM or LFSR) and the rate sums
// it needs. When the slot's words arrive, the carrier and code NCOs advance
// two samples per cycle and the taps read the window, so the replica of a
// word leaves ReplicaLatency cycles after its sample_valid_i. The state after
// the 64th sample goes back as the channel's context, windows advanced.
module bz_replica
  import bz_pkg::*;
#(
    parameter bz_cfg_t     Cfg   = BZ_CFG_DEFAULT,
    parameter int unsigned Slice = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         job_valid_i,
    input bz_slot_job_t job_i,

    input logic       sample_valid_i,
    input logic [4:0] sample_word_i,

    output logic                      rep_valid_o,
    output logic        [        4:0] rep_word_o,
    output logic signed [        2:0] rep_cos_o        [2],
    output logic signed [        2:0] rep_sin_o        [2],
    output logic        [NumTaps-1:0] rep_taps_o       [2],
    output logic                      rep_next_period_o[2],

    output logic    capture_valid_o,
    output bz_nco_t capture_nco_o,

    output logic         ctx_valid_o,
    output bz_chan_ctx_t ctx_o,

    input  logic           code_write_valid_i,
    input  bz_code_write_t code_write_i,
    output logic           code_write_ready_o,

    input  logic                 code_read_valid_i,
    output logic                 code_read_ready_o,
    input  bz_code_read_t        code_read_i,
    output logic                 code_read_data_valid_o,
    output logic          [31:0] code_read_data_o
);

  localparam int unsigned ReplicaLatency = 6;

  localparam int unsigned NumBanks = 3;
  localparam int unsigned PrepCycles = 25;
  localparam int unsigned AdvanceBits = 6;
  localparam int unsigned RamChipBits = $clog2(Cfg.code_ram_chips);
  localparam int unsigned ChanIndexBits = (Cfg.chans_per_slice > 1) ? $clog2(
      Cfg.chans_per_slice
  ) : 1;
  localparam int unsigned WordBits = RamChipBits - 5;
  localparam int unsigned SliceFirstChannel = Slice * Cfg.chans_per_slice;
  localparam int unsigned HalfBits = CodeFractionBits / 2;

  localparam logic [31:0] NoiseSeeds[4] = '{32'h1B2C3D4E, 32'h2C3D4E5F, 32'h3D4E5F60, 32'h4E5F6071};
  localparam logic [30:0] NoiseSeed = NoiseSeeds[Slice%4][30:0];

  typedef logic [1:0] bank_index_t;
  typedef logic [CodeChipBits-1:0] chip_t;
  typedef logic [CodeFractionBits-1:0] fraction_t;
  typedef logic signed [PhaseBits:0] phase_step_t;

  typedef struct packed {
    bz_slot_job_t    job;
    phase_step_t     step_old;
    phase_step_t     step_mix;
    phase_step_t     step_new;
    fraction_t       code_step_old;
    fraction_t       code_step_mix;
    fraction_t       code_step_new;
    chip_t           length_minus_one;
    chip_t           length_minus_two;
    logic [30:0]     noise_seed;
    bz_code_window_t data_window;
    bz_code_window_t pilot_window;
  } bank_t;

  function automatic bank_index_t next_bank(bank_index_t index);
    return (index == bank_index_t'(NumBanks - 1)) ? '0 : index + 1'b1;
  endfunction

  bank_t        [NumBanks-1:0] bank_q;
  logic         [NumBanks-1:0] ready_q;

  // Preparation

  bank_index_t                 prep_bank_q;
  bank_index_t                 job_bank_q;
  logic         [         4:0] prep_count_q;
  chip_t                       first_chip_q;
  logic                        mix_low_carry_q;

  // Preparation, rate selection and the later stages each read a different
  // part of the job and bank records.
  // verilator lint_off UNUSEDSIGNAL
  bz_slot_job_t                prep_job;
  bz_code_cfg_t                prep_code;
  // verilator lint_on UNUSEDSIGNAL
  logic                        prep_idle;
  logic                        prep_setup;
  logic                        prep_build;
  logic                        prep_done;
  chip_t                       prep_length;
  logic         [  HalfBits:0] mix_low;
  logic         [        30:0] noise_seed;

  assign prep_job = bank_q[prep_bank_q].job;
  assign prep_code = prep_job.ctx.code;
  assign prep_length = prep_code.code_length;
  assign prep_idle = (prep_job.mode == SLOT_IDLE);
  assign prep_setup = (prep_count_q == 5'd1);
  assign prep_build = (prep_count_q == 5'd2) && !prep_idle;
  assign prep_done = (prep_count_q == 5'(PrepCycles));

  assign mix_low = {1'b0, prep_job.ctx.nco.code_rate[HalfBits-1:0]}
                 + {1'b0, prep_job.new_code_rate[HalfBits-1:0]};
  assign noise_seed = prep_job.block[30:0] ^ NoiseSeed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_bank_q  <= '0;
      job_bank_q   <= '0;
      prep_count_q <= '0;
    end else if (job_valid_i) begin
      prep_bank_q  <= job_bank_q;
      job_bank_q   <= next_bank(job_bank_q);
      prep_count_q <= 5'd1;
    end else if (prep_done) begin
      prep_count_q <= '0;
    end else if (prep_count_q != '0) begin
      prep_count_q <= prep_count_q + 1'b1;
    end
  end

  // The window starts two chips before the block's first chip
  always_ff @(posedge clk_i) begin
    if (prep_setup) begin
      first_chip_q <= (prep_job.ctx.nco.chip >= chip_t'(2))
                    ? prep_job.ctx.nco.chip - chip_t'(2)
                    : prep_job.ctx.nco.chip + prep_length - chip_t'(2);
      mix_low_carry_q <= mix_low[HalfBits];
    end
  end

  // Code windows
  logic                     ram_read_start;
  logic [              1:0] ram_read_enable;
  logic [     WordBits-1:0] ram_first_word      [2];
  logic [     WordBits-1:0] ram_zero_word       [2];
  // The bit offset within the word is taken by the window builders
  // verilator lint_off UNUSEDSIGNAL
  logic [  RamChipBits-1:0] data_first_address;
  logic [  RamChipBits-1:0] pilot_first_address;
  // verilator lint_on UNUSEDSIGNAL
  logic [ChanIndexBits-1:0] prep_channel;

  logic                     rd_valid;
  logic                     rd_component;
  logic [              2:0] rd_index;
  logic [             31:0] rd_data;

  logic                     data_done;
  logic                     pilot_done;
  logic [  WindowChips-1:0] data_chips;
  logic [  WindowChips-1:0] pilot_chips;
  logic [     LfsrBits-1:0] data_lfsr_a;
  logic [     LfsrBits-1:0] data_lfsr_b;
  logic [ CodeChipBits-1:0] data_lfsr_chip;
  logic [     LfsrBits-1:0] pilot_lfsr_a;
  logic [     LfsrBits-1:0] pilot_lfsr_b;
  logic [ CodeChipBits-1:0] pilot_lfsr_chip;

  assign data_first_address = prep_code.data_base[RamChipBits-1:0] + RamChipBits'(first_chip_q);
  assign pilot_first_address = prep_code.pilot_base[RamChipBits-1:0] + RamChipBits'(first_chip_q);
  assign prep_channel = ChanIndexBits'(prep_job.channel - ChanBits'(SliceFirstChannel));

  assign ram_read_enable = {!prep_code.pilot_lfsr, !prep_code.data_lfsr};
  assign ram_read_start = prep_build && (ram_read_enable != '0);
  assign ram_first_word = '{
          data_first_address[RamChipBits-1:5],
          pilot_first_address[RamChipBits-1:5]
      };
  assign ram_zero_word = '{
          prep_code.data_base[RamChipBits-1:5],
          prep_code.pilot_base[RamChipBits-1:5]
      };

  bz_rep_code_ram #(
      .Cfg  (Cfg),
      .Slice(Slice)
  ) u_code_ram (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .read_start_i          (ram_read_start),
      .read_channel_i        (prep_channel),
      .read_enable_i         (ram_read_enable),
      .read_first_word_i     (ram_first_word),
      .read_zero_word_i      (ram_zero_word),
      .rd_valid_o            (rd_valid),
      .rd_component_o        (rd_component),
      .rd_index_o            (rd_index),
      .rd_data_o             (rd_data),
      .code_write_valid_i    (code_write_valid_i),
      .code_write_i          (code_write_i),
      .code_write_ready_o    (code_write_ready_o),
      .code_read_valid_i     (code_read_valid_i),
      .code_read_ready_o     (code_read_ready_o),
      .code_read_i           (code_read_i),
      .code_read_data_valid_o(code_read_data_valid_o),
      .code_read_data_o      (code_read_data_o)
  );

  bz_rep_code_window u_data_window (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (prep_build),
      .lfsr_mode_i       (prep_code.data_lfsr),
      .restart_i         (prep_job.start),
      .first_chip_i      (first_chip_q),
      .length_i          (prep_length),
      .length_minus_one_i(bank_q[prep_bank_q].length_minus_one),
      .base_offset_i     (prep_code.data_base[4:0]),
      .window_i          (prep_job.ctx.data_window),
      .lfsr_cfg_i        (prep_code.data_lfsr_cfg),
      .ram_valid_i       (rd_valid && !rd_component),
      .ram_index_i       (rd_index),
      .ram_data_i        (rd_data),
      .done_o            (data_done),
      .chips_o           (data_chips),
      .lfsr_a_o          (data_lfsr_a),
      .lfsr_b_o          (data_lfsr_b),
      .lfsr_chip_o       (data_lfsr_chip)
  );

  bz_rep_code_window u_pilot_window (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (prep_build),
      .lfsr_mode_i       (prep_code.pilot_lfsr),
      .restart_i         (prep_job.start),
      .first_chip_i      (first_chip_q),
      .length_i          (prep_length),
      .length_minus_one_i(bank_q[prep_bank_q].length_minus_one),
      .base_offset_i     (prep_code.pilot_base[4:0]),
      .window_i          (prep_job.ctx.pilot_window),
      .lfsr_cfg_i        (prep_code.pilot_lfsr_cfg),
      .ram_valid_i       (rd_valid && rd_component),
      .ram_index_i       (rd_index),
      .ram_data_i        (rd_data),
      .done_o            (pilot_done),
      .chips_o           (pilot_chips),
      .lfsr_a_o          (pilot_lfsr_a),
      .lfsr_b_o          (pilot_lfsr_b),
      .lfsr_chip_o       (pilot_lfsr_chip)
  );

  // Bank writes
  always_ff @(posedge clk_i) begin
    if (job_valid_i) begin
      bank_q[job_bank_q].job <= job_i;
    end

    if (prep_setup) begin
      bank_q[prep_bank_q].length_minus_one <= prep_length - 1'b1;
      bank_q[prep_bank_q].length_minus_two <= prep_length - chip_t'(2);
      bank_q[prep_bank_q].noise_seed <= (noise_seed == '0) ? 31'd1 : noise_seed;
      bank_q[prep_bank_q].step_old <= {prep_job.ctx.nco.rate, 1'b0};
      bank_q[prep_bank_q].step_new <= {prep_job.new_rate, 1'b0};
      bank_q[prep_bank_q].step_mix <= phase_step_t'(prep_job.ctx.nco.rate)
                                    + phase_step_t'(prep_job.new_rate);
      bank_q[prep_bank_q].code_step_old <= {prep_job.ctx.nco.code_rate[CodeFractionBits-2:0], 1'b0};
      bank_q[prep_bank_q].code_step_new <= {prep_job.new_code_rate[CodeFractionBits-2:0], 1'b0};
      bank_q[prep_bank_q].code_step_mix[HalfBits-1:0] <= mix_low[HalfBits-1:0];
    end

    if (prep_count_q == 5'd2) begin
      bank_q[prep_bank_q].code_step_mix[CodeFractionBits-1:HalfBits] <=
          prep_job.ctx.nco.code_rate[CodeFractionBits-1:HalfBits]
          + prep_job.new_code_rate[CodeFractionBits-1:HalfBits]
          + HalfBits'(mix_low_carry_q);
    end

    // A RAM component keeps the LFSR fields it came with
    if (prep_done) begin
      bank_q[prep_bank_q].data_window <= '{
          first_chip: first_chip_q,
          chips: data_chips,
          lfsr_a: prep_code.data_lfsr ? data_lfsr_a : prep_job.ctx.data_window.lfsr_a,
          lfsr_b: prep_code.data_lfsr ? data_lfsr_b : prep_job.ctx.data_window.lfsr_b,
          lfsr_chip: prep_code.data_lfsr ? data_lfsr_chip : prep_job.ctx.data_window.lfsr_chip
      };
      bank_q[prep_bank_q].pilot_window <= '{
          first_chip: first_chip_q,
          chips: pilot_chips,
          lfsr_a: prep_code.pilot_lfsr ? pilot_lfsr_a : prep_job.ctx.pilot_window.lfsr_a,
          lfsr_b: prep_code.pilot_lfsr ? pilot_lfsr_b : prep_job.ctx.pilot_window.lfsr_b,
          lfsr_chip: prep_code.pilot_lfsr ? pilot_lfsr_chip : prep_job.ctx.pilot_window.lfsr_chip
      };
    end
  end

  // Rate selection

  bank_index_t run_bank_q;
  bank_index_t stream_bank_q;
  bank_index_t select_bank;
  logic        slot_start;

  assign slot_start  = sample_valid_i && (sample_word_i == '0);
  assign select_bank = slot_start ? run_bank_q : stream_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_bank_q    <= '0;
      stream_bank_q <= '0;
      ready_q       <= '0;
    end else begin
      if (slot_start) begin
        stream_bank_q <= run_bank_q;
        run_bank_q    <= next_bank(run_bank_q);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (prep_done && (prep_bank_q == bank_index_t'(bank))) begin
          ready_q[bank] <= 1'b1;
        end else if (slot_start && (run_bank_q == bank_index_t'(bank))) begin
          ready_q[bank] <= 1'b0;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  bank_t                       select;
  // verilator lint_on UNUSEDSIGNAL
  logic                        select_idle;
  logic                        even_new;
  logic                        odd_new;

  logic                        nco_valid_q;
  logic                        nco_first_q;
  logic        [          4:0] nco_word_q;
  bank_index_t                 nco_bank_q;
  logic                        nco_idle_q;
  logic signed [PhaseBits-1:0] nco_rate_q;
  phase_step_t                 nco_step_q;
  fraction_t                   nco_code_rate_q;
  fraction_t                   nco_code_step_q;

  assign select = bank_q[select_bank];
  assign select_idle = (select.job.mode == SLOT_IDLE);
  assign even_new = select.job.rate_update && ({sample_word_i, 1'b0} >= select.job.rate_offset);
  assign odd_new = select.job.rate_update && ({sample_word_i, 1'b1} >= select.job.rate_offset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_valid_q <= 1'b0;
    end else begin
      nco_valid_q <= sample_valid_i;
    end
  end

  // An idle slot runs at zero rates from a zero state, so nothing moves
  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      nco_first_q <= (sample_word_i == '0);
      nco_word_q  <= sample_word_i;
      nco_bank_q  <= select_bank;
      nco_idle_q  <= select_idle;
      if (select_idle) begin
        nco_rate_q      <= '0;
        nco_step_q      <= '0;
        nco_code_rate_q <= '0;
        nco_code_step_q <= '0;
      end else begin
        nco_rate_q <= even_new ? select.job.new_rate : select.job.ctx.nco.rate;
        nco_code_rate_q <= even_new ? select.job.new_code_rate : select.job.ctx.nco.code_rate;
        if (even_new) begin
          nco_step_q      <= select.step_new;
          nco_code_step_q <= select.code_step_new;
        end else if (odd_new) begin
          nco_step_q      <= select.step_mix;
          nco_code_step_q <= select.code_step_mix;
        end else begin
          nco_step_q      <= select.step_old;
          nco_code_step_q <= select.code_step_old;
        end
      end
    end
  end

  // NCOs

  // verilator lint_off UNUSEDSIGNAL
  bz_nco_t init_nco;
  // verilator lint_on UNUSEDSIGNAL
  chip_t   init_last_chip;

  assign init_nco = nco_idle_q ? '0 : bank_q[nco_bank_q].job.ctx.nco;
  assign init_last_chip = nco_idle_q ? '0 : bank_q[nco_bank_q].length_minus_one;

  logic                 carrier_valid;
  logic [PhaseBits-1:0] phase         [2];
  logic [         31:0] cycles        [2];
  logic [PhaseBits-1:0] phase_next;
  logic [         31:0] cycles_next;

  bz_rep_carrier_nco u_carrier_nco (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (nco_valid_q),
      .first_i      (nco_first_q),
      .phase_i      (init_nco.phase),
      .cycles_i     (init_nco.cycles),
      .rate_i       (nco_rate_q),
      .step_i       (nco_step_q),
      .valid_o      (carrier_valid),
      .phase_o      (phase),
      .cycles_o     (cycles),
      .phase_next_o (phase_next),
      .cycles_next_o(cycles_next)
  );

  logic                        code_valid;
  fraction_t                   fraction      [2];
  chip_t                       chip          [2];
  logic      [ PeriodBits-1:0] period        [2];
  logic      [AdvanceBits-1:0] advance       [2];
  logic                        next_period   [2];
  fraction_t                   fraction_next;
  chip_t                       chip_next;
  logic      [ PeriodBits-1:0] period_next;
  logic      [AdvanceBits-1:0] advance_next;

  bz_rep_code_nco #(
      .AdvanceBits(AdvanceBits)
  ) u_code_nco (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .valid_i           (nco_valid_q),
      .first_i           (nco_first_q),
      .fraction_i        (init_nco.fraction),
      .chip_i            (init_nco.chip),
      .period_i          (init_nco.period),
      .length_minus_one_i(init_last_chip),
      .rate_i            (nco_code_rate_q),
      .step_i            (nco_code_step_q),
      .valid_o           (code_valid),
      .fraction_o        (fraction),
      .chip_o            (chip),
      .period_o          (period),
      .advance_o         (advance),
      .next_period_o     (next_period),
      .fraction_next_o   (fraction_next),
      .chip_next_o       (chip_next),
      .period_next_o     (period_next),
      .advance_next_o    (advance_next)
  );

  // Word tags alongside the NCO pipeline
  localparam int unsigned NcoStages = 3;

  logic              tag_valid_q[NcoStages];
  logic        [4:0] tag_word_q [NcoStages];
  bank_index_t       tag_bank_q [NcoStages];
  logic              tag_idle_q [NcoStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '{default: 1'b0};
    end else begin
      tag_valid_q[0] <= nco_valid_q;
      for (int stage = 1; stage < NcoStages; stage++) begin
        tag_valid_q[stage] <= tag_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_word_q[0] <= nco_word_q;
    tag_bank_q[0] <= nco_bank_q;
    tag_idle_q[0] <= nco_idle_q;
    for (int stage = 1; stage < NcoStages; stage++) begin
      tag_word_q[stage] <= tag_word_q[stage-1];
      tag_bank_q[stage] <= tag_bank_q[stage-1];
      tag_idle_q[stage] <= tag_idle_q[stage-1];
    end
  end

  logic              word_valid;
  logic        [4:0] word;
  bank_index_t       word_bank;
  logic              word_idle;
  // verilator lint_off UNUSEDSIGNAL
  bank_t             word_slot;
  // verilator lint_on UNUSEDSIGNAL

  assign word_valid = tag_valid_q[NcoStages-1];
  assign word = tag_word_q[NcoStages-1];
  assign word_bank = tag_bank_q[NcoStages-1];
  assign word_idle = tag_idle_q[NcoStages-1];
  assign word_slot = bank_q[word_bank];

  // Taps, carrier table and noise

  logic              lookup_valid_q;
  logic        [4:0] lookup_word_q;
  bank_index_t       lookup_bank_q;
  logic        [2:0] lookup_octant_q     [2];
  logic              lookup_next_period_q[2];
  // verilator lint_off UNUSEDSIGNAL
  bank_t             lookup_slot;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= word_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_word_q        <= word;
    lookup_bank_q        <= word_bank;
    lookup_octant_q      <= '{phase[0][PhaseBits-1-:3], phase[1][PhaseBits-1-:3]};
    lookup_next_period_q <= next_period;
  end

  assign lookup_slot = bank_q[lookup_bank_q];

  logic [TAP_NOISE-1:0] code_taps   [2];
  logic [          1:0] noise_chips;

  for (genvar sample = 0; sample < 2; sample ++) begin : gen_sample
    bz_rep_taps #(
        .AdvanceBits(AdvanceBits)
    ) u_taps (
        .clk_i             (clk_i),
        .valid_i           (word_valid && !word_idle),
        .fraction_top_i    (fraction[sample][CodeFractionBits-1-:5]),
        .advance_i         (advance[sample]),
        .spacing_i         (word_slot.job.ctx.spacing),
        .data_chips_i      (lookup_slot.data_window.chips),
        .pilot_chips_i     (lookup_slot.pilot_window.chips),
        .data_subcarrier_i (lookup_slot.job.ctx.code.data_subcarrier),
        .pilot_subcarrier_i(lookup_slot.job.ctx.code.pilot_subcarrier),
        .taps_o            (code_taps[sample])
    );
  end

  bz_rep_noise u_noise (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lookup_valid_q),
      .first_i(lookup_word_q == '0),
      .seed_i (lookup_slot.noise_seed),
      .chips_o(noise_chips)
  );

  function automatic logic signed [2:0] carrier_cos(logic [2:0] octant);
    unique case (octant)
      3'd0, 3'd7: return 3'sd3;
      3'd1, 3'd6: return 3'sd1;
      3'd2, 3'd5: return -3'sd1;
      3'd3, 3'd4: return -3'sd3;
    endcase
  endfunction

  function automatic logic signed [2:0] carrier_sin(logic [2:0] octant);
    unique case (octant)
      3'd0, 3'd3: return 3'sd1;
      3'd1, 3'd2: return 3'sd3;
      3'd4, 3'd7: return -3'sd1;
      3'd5, 3'd6: return -3'sd3;
    endcase
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_valid_o <= 1'b0;
    end else begin
      rep_valid_o <= lookup_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rep_word_o <= lookup_word_q;
    for (int sample = 0; sample < 2; sample ++) begin
      rep_cos_o[sample]         <= carrier_cos(lookup_octant_q[sample]);
      rep_sin_o[sample]         <= carrier_sin(lookup_octant_q[sample]);
      rep_next_period_o[sample] <= lookup_next_period_q[sample];
    end
  end

  assign rep_taps_o[0] = {noise_chips[0], code_taps[0]};
  assign rep_taps_o[1] = {noise_chips[1], code_taps[1]};

  // Capture and write-back

  logic         [BlockOffsetBits-1:0] epoch_offset;
  logic                               epoch_odd;
  logic                               epoch_here;
  logic                               epoch_new_rates;
  logic                               final_new_rates;
  bz_nco_t                            capture_now;
  bz_nco_t                            capture_q;
  logic                               slot_end;
  bz_chan_ctx_t                       ctx_next;

  assign epoch_offset = word_slot.job.epoch_offset;
  assign epoch_odd = epoch_offset[0];
  assign epoch_here = word_valid && word_slot.job.epoch && (word == epoch_offset[5:1]);
  assign epoch_new_rates = word_slot.job.rate_update && (epoch_offset >= word_slot.job.rate_offset);
  assign final_new_rates = word_slot.job.rate_update;
  assign slot_end = word_valid && (word == 5'd31);

  always_comb begin
    if (word_idle) begin
      capture_now = word_slot.job.ctx.nco;
    end else begin
      capture_now = '{
          phase: phase[epoch_odd],
          rate: epoch_new_rates ? word_slot.job.new_rate : word_slot.job.ctx.nco.rate,
          cycles: cycles[epoch_odd],
          chip: chip[epoch_odd],
          fraction: fraction[epoch_odd],
          code_rate:
          epoch_new_rates
          ?
          word_slot.job.new_code_rate
          :
          word_slot.job.ctx.nco.code_rate,
          period: period[epoch_odd]
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (epoch_here) begin
      capture_q <= capture_now;
    end
  end

  function automatic bz_code_window_t advance_window(
      bz_code_window_t window, logic [AdvanceBits-1:0] chips, chip_t first_chip);
    bz_code_window_t advanced;
    advanced = window;
    advanced.first_chip = first_chip;
    advanced.chips = window.chips >> chips;
    return advanced;
  endfunction

  always_comb begin
    chip_t first_chip;

    first_chip = (chip_next >= chip_t'(2)) ? chip_next - chip_t'(2)
                                           : chip_next + word_slot.length_minus_two;
    ctx_next = word_slot.job.ctx;
    if (!word_idle) begin
      ctx_next.nco = '{
          phase: phase_next,
          rate: final_new_rates ? word_slot.job.new_rate : word_slot.job.ctx.nco.rate,
          cycles: cycles_next,
          chip: chip_next,
          fraction: fraction_next,
          code_rate:
          final_new_rates
          ?
          word_slot.job.new_code_rate
          :
          word_slot.job.ctx.nco.code_rate,
          period: period_next
      };
      ctx_next.data_window = advance_window(word_slot.data_window, advance_next, first_chip);
      ctx_next.pilot_window = advance_window(word_slot.pilot_window, advance_next, first_chip);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_o     <= 1'b0;
      capture_valid_o <= 1'b0;
    end else begin
      ctx_valid_o     <= slot_end;
      capture_valid_o <= slot_end && word_slot.job.epoch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_end) begin
      ctx_o         <= ctx_next;
      capture_nco_o <= epoch_here ? capture_now : capture_q;
    end
  end

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  logic [NumBanks-1:0] bank_busy_q;

  // A bank is busy from its job until its slot's write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (job_valid_i && (job_bank_q == bank_index_t'(bank))) begin
          bank_busy_q[bank] <= 1'b1;
        end else if (slot_end && (word_bank == bank_index_t'(bank))) begin
          bank_busy_q[bank] <= 1'b0;
        end
      end
    end
  end

  a_replica_latency :
  assert property (@(posedge clk_i) disable iff (in_reset)
    sample_valid_i |-> ##ReplicaLatency rep_valid_o && (rep_word_o == $past(
      sample_word_i, ReplicaLatency
  )))
  else $error("bz_replica: replica of a word not ReplicaLatency cycles after its sample");

  a_job_into_free_bank :
  assert property (@(posedge clk_i) disable iff (in_reset) job_valid_i |-> !bank_busy_q[job_bank_q])
  else $error("bz_replica: job for slice %0d arrives while three slots are pending", Slice);

  a_job_after_preparation :
  assert property (@(posedge clk_i) disable iff (in_reset)
    job_valid_i |-> (prep_count_q == '0) || prep_done)
  else $error("bz_replica: job arrives while the previous one is being prepared");

  a_slot_prepared :
  assert property (@(posedge clk_i) disable iff (in_reset) slot_start |-> ready_q[run_bank_q])
  else $error("bz_replica: slot starts before its job was prepared");

  a_words_in_order :
  assert property (@(posedge clk_i) disable iff (in_reset)
    sample_valid_i && (sample_word_i != '0) |-> nco_valid_q && (sample_word_i == nco_word_q + 1'b1))
  else $error("bz_replica: word %0d out of order", sample_word_i);

  a_slot_complete :
  assert property (@(posedge clk_i) disable iff (in_reset)
    nco_valid_q && (nco_word_q != 5'd31) |-> sample_valid_i)
  else $error("bz_replica: slot ends after word %0d", nco_word_q);

  a_windows_built :
  assert property (@(posedge clk_i) disable iff (in_reset)
    prep_done && !prep_idle |-> data_done && pilot_done)
  else $error("bz_replica: code windows not ready at the end of preparation");

  a_nco_stages_aligned :
  assert property (@(posedge clk_i) disable iff (in_reset)
    carrier_valid == word_valid && code_valid == word_valid)
  else $error("bz_replica: NCO outputs out of step");

  a_data_window_follows_chip :
  assert property (@(posedge clk_i) disable iff (in_reset)
    prep_build && !prep_job.start && prep_code.data_lfsr
      |-> prep_job.ctx.data_window.first_chip == first_chip_q)
  else $error("bz_replica: data window does not start two chips before the chip");

  a_pilot_window_follows_chip :
  assert property (@(posedge clk_i) disable iff (in_reset)
    prep_build && !prep_job.start && prep_code.pilot_lfsr
      |-> prep_job.ctx.pilot_window.first_chip == first_chip_q)
  else $error("bz_replica: pilot window does not start two chips before the chip");

  a_chip_in_code :
  assert property (@(posedge clk_i) disable iff (in_reset)
    prep_setup && !prep_idle |-> (prep_job.ctx.nco.chip < prep_length)
      && (prep_length >= chip_t'(128)))
  else $error("bz_replica: chip %0d with code length %0d", prep_job.ctx.nco.chip, prep_length);

  // Rate update in a block whose code period rolls over, the dump's epoch
  c_rate_update_with_rollover :
  cover property (@(posedge clk_i) disable iff (in_reset)
    slot_end && !word_idle && final_new_rates && (period_next != word_slot.job.ctx.nco.period));
`endif

endmodule

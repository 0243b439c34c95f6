// Code spectrum cache of two entries. On a miss the replica is written as
// points of +-65536 into the entry's own banks, the engine loads them in its
// first stage and its last stage writes the conjugate spectrum over them,
// which is safe because the engine drains between stages. A RAM-sourced code
// fetches one word of 32 chips at a time and holds the replica while the
// word is on its way.
module bz_acq_code
  import bz_pkg::*;
  import bz_acq_pkg::*;
#(
    parameter bz_cfg_t     Cfg         = BZ_CFG_DEFAULT,
    parameter int unsigned LoadLatency = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // job control
    input  logic                                start_i,
    input  logic                                stop_i,
    input  logic         [      AcqTagBits-1:0] tag_i,
    input  logic         [    CodeChipBits-1:0] code_length_i,
    input  logic                                source_ram_i,
    input  logic         [        ChanBits-1:0] channel_i,
    input  logic         [                12:0] ram_base_i,
    input  bz_lfsr_cfg_t                        lfsr_i,
    input  logic         [                31:0] subcarrier_i,
    input  logic         [CodeFractionBits-1:0] code_rate_i,
    output logic                                ready_o,
    output logic                                hit_o,
    output logic                                entry_o,
    output logic                                port_busy_o,
    output logic         [    CodeChipBits-1:0] entry_length_o,
    output logic         [CodeFractionBits-1:0] entry_rate_o,

    // entry clears while idle
    input  logic [1:0]                 clear_i,
    input  logic                       code_write_i,
    output logic [1:0]                 valid_o,
    output logic [1:0][AcqTagBits-1:0] tags_o,

    // code read port
    output logic             code_req_valid_o,
    input  logic             code_req_ready_i,
    output bz_acq_code_req_t code_req_o,
    input  logic             code_rsp_valid_i,
    output logic             code_rsp_ready_o,
    input  bz_acq_code_rsp_t code_rsp_i,

    // engine
    output logic               fft_valid_o,
    input  logic               fft_ready_i,
    input  logic               fft_done_i,
    input  logic               load_valid_i,
    input  bz_acq_lane_index_t load_index_i,
    output bz_acq_lanes_t      load_data_o,
    input  logic               post_valid_i,
    input  bz_acq_lane_index_t post_index_i,
    input  bz_acq_lanes_t      post_data_i,

    // search reads by bank, data one cycle later
    input  logic                         search_entry_i,
    input  logic          [AcqLanes-1:0] read_valid_i,
    input  bz_acq_index_t [AcqLanes-1:0] read_addr_i,
    output bz_acq_lanes_t                read_data_o
);

  localparam int unsigned Points = Cfg.fft_points;
  localparam int unsigned PointBits = $clog2(Points);
  localparam int unsigned BankDepth = Points / AcqLanes;
  localparam int unsigned BankAddrBits = PointBits - 3;
  localparam int unsigned RateHalfBits = CodeFractionBits / 2;
  localparam bz_acq_point_t ChipPlus = '{re: 18'sd65536, im: 18'sd0};
  localparam bz_acq_point_t ChipMinus = '{re: -18'sd65536, im: 18'sd0};

  typedef logic [BankAddrBits-1:0] bank_addr_t;
  typedef logic [CodeChipBits-1:0] chip_t;

  typedef enum logic [2:0] {
    CODE_IDLE,
    CODE_REPLICA,
    CODE_ISSUE,
    CODE_TRANSFORM,
    CODE_DRAIN
  } state_e;

  state_e state_q;

  // Entries
  logic [1:0] valid_q;
  logic [1:0][AcqTagBits-1:0] tag_q;
  logic last_entry_q, entry_q;
  logic [1:0] tag_match;
  logic lookup_hit, lookup_entry;
  logic fill_done;

  for (genvar entry = 0; entry < 2; entry++) begin : g_match
    assign tag_match[entry] = valid_q[entry] && (tag_q[entry] == tag_i);
  end

  assign lookup_hit = |tag_match;

  always_comb begin
    if (lookup_hit) begin
      lookup_entry = !tag_match[0];
    end else if (!valid_q[0]) begin
      lookup_entry = 1'b0;
    end else if (!valid_q[1]) begin
      lookup_entry = 1'b1;
    end else begin
      lookup_entry = !last_entry_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      tag_q <= '0;
      last_entry_q <= 1'b0;
      entry_q <= 1'b0;
      hit_o <= 1'b0;
    end else begin
      if (start_i) begin
        entry_q <= lookup_entry;
        last_entry_q <= lookup_entry;
        hit_o <= lookup_hit;
        if (!lookup_hit) begin
          valid_q[lookup_entry] <= 1'b0;
          tag_q[lookup_entry]   <= tag_i;
        end
      end else if (fill_done) begin
        valid_q[entry_q] <= 1'b1;
      end
      for (int unsigned entry = 0; entry < 2; entry++) begin
        if (clear_i[entry] || (code_write_i && tag_q[entry] == tag_i)) begin
          valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign entry_o = entry_q;
  assign valid_o = valid_q;
  assign tags_o  = tag_q;

  // Replica
  chip_t chip_q;
  logic [CodeFractionBits-1:0] fraction_q;
  logic [RateHalfBits:0] fraction_low;
  logic [RateHalfBits:0] fraction_high;
  logic low_carry_q;
  logic second_half_q;
  logic chip_carry;
  logic [PointBits-1:0] sample_q;
  logic sample_last;
  logic code_bit;
  logic chip_ready;
  logic step;
  logic chip_wrap;
  logic lfsr_chip;

  // A sample takes two cycles, the low half of the code phase first, so that
  // no carry chain passes 21 bits
  assign fraction_low = {1'b0, fraction_q[RateHalfBits-1:0]} + {1'b0, code_rate_i[RateHalfBits-1:0]};
  assign fraction_high = {1'b0, fraction_q[CodeFractionBits-1:RateHalfBits]}
      + {1'b0, code_rate_i[CodeFractionBits-1:RateHalfBits]} + (RateHalfBits + 1)'(low_carry_q);
  assign chip_carry = fraction_high[RateHalfBits];
  assign chip_wrap = chip_carry && (chip_q + chip_t'(1) == code_length_i);
  assign sample_last = sample_q == PointBits'(Points - 1);
  assign step = state_q == CODE_REPLICA && second_half_q && chip_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CODE_IDLE;
      chip_q <= '0;
      fraction_q <= '0;
      sample_q <= '0;
      low_carry_q <= 1'b0;
      second_half_q <= 1'b0;
    end else if (stop_i) begin
      state_q <= CODE_IDLE;
    end else begin
      case (state_q)
        CODE_IDLE: begin
          chip_q <= '0;
          fraction_q <= '0;
          sample_q <= '0;
          second_half_q <= 1'b0;
          if (start_i) begin
            state_q <= lookup_hit ? CODE_DRAIN : CODE_REPLICA;
          end
        end
        CODE_REPLICA: begin
          if (!second_half_q) begin
            fraction_q[RateHalfBits-1:0] <= fraction_low[RateHalfBits-1:0];
            low_carry_q <= fraction_low[RateHalfBits];
            second_half_q <= 1'b1;
          end
          if (step) begin
            fraction_q[CodeFractionBits-1:RateHalfBits] <= fraction_high[RateHalfBits-1:0];
            chip_q <= chip_wrap ? '0 : chip_q + chip_t'(chip_carry);
            sample_q <= sample_q + 1'b1;
            second_half_q <= 1'b0;
            if (sample_last) begin
              state_q <= CODE_ISSUE;
            end
          end
        end
        CODE_ISSUE: begin
          if (fft_ready_i) begin
            state_q <= CODE_TRANSFORM;
          end
        end
        CODE_TRANSFORM: begin
          if (fft_done_i) begin
            state_q <= CODE_DRAIN;
          end
        end
        default: begin
          state_q <= CODE_IDLE;
        end
      endcase
    end
  end

  assign fill_done = state_q == CODE_TRANSFORM && fft_done_i && !stop_i;
  assign ready_o = state_q == CODE_DRAIN && !stop_i;
  assign fft_valid_o = state_q == CODE_ISSUE;

  // Length and rate of the code that filled each entry. A job that hits by
  // its tag alone can find another code's settings in the registers, so the
  // handoff takes these instead.
  chip_t [1:0] length_q;
  logic [1:0][CodeFractionBits-1:0] rate_q;

  always_ff @(posedge clk_i) begin
    if (start_i && !lookup_hit) begin
      length_q[lookup_entry] <= code_length_i;
      rate_q[lookup_entry]   <= code_rate_i;
    end
  end

  assign entry_length_o = length_q[entry_q];
  assign entry_rate_o   = rate_q[entry_q];

  // LFSR pair, restarted from the initial states at chip 0
  logic [LfsrBits-1:0] unused_state_a;
  logic [LfsrBits-1:0] unused_state_b;
  chip_t unused_chip;
  logic [1:0] lfsr_chips;

  bz_rep_lfsr u_lfsr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .load_i            (start_i),
      .load_a_i          (lfsr_i.init_a),
      .load_b_i          (lfsr_i.init_b),
      .load_chip_i       ('0),
      .cfg_i             (lfsr_i),
      .length_minus_one_i(code_length_i - chip_t'(1)),
      .advance_i         ({1'b0, step && chip_carry}),
      .chips_o           (lfsr_chips),
      .state_a_o         (unused_state_a),
      .state_b_o         (unused_state_b),
      .chip_o            (unused_chip)
  );

  assign lfsr_chip = lfsr_chips[0];

  // Code words, one in flight
  localparam int unsigned RamChipBits = $clog2(Cfg.code_ram_chips);

  logic [RamChipBits-1:0] chip_addr;
  logic word_valid_q;
  logic [RamChipBits-6:0] word_addr_q;
  logic [AcqCodeWordBits-1:0] word_q;
  logic request_q;
  logic word_hit;
  logic fetch;

  // The base and chip wrap at the end of this build's code RAM, as in the
  // tracking core
  assign chip_addr = ram_base_i[RamChipBits-1:0] + RamChipBits'(chip_q);
  assign word_hit = word_valid_q && (word_addr_q == chip_addr[RamChipBits-1:5]);
  assign fetch = state_q == CODE_REPLICA && source_ram_i && !word_hit && !request_q && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      request_q <= 1'b0;
      code_req_valid_o <= 1'b0;
    end else begin
      if (start_i || fetch) begin
        word_valid_q <= 1'b0;
      end else if (code_rsp_valid_i) begin
        word_valid_q <= 1'b1;
      end
      if (code_req_valid_o && code_req_ready_i) begin
        code_req_valid_o <= 1'b0;
      end else if (fetch) begin
        code_req_valid_o <= 1'b1;
      end
      if (fetch) begin
        request_q <= 1'b1;
      end else if (code_rsp_valid_i) begin
        request_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      code_req_o.channel <= channel_i;
      code_req_o.word <= AcqCodeAddrBits'(chip_addr[RamChipBits-1:5]);
      word_addr_q <= chip_addr[RamChipBits-1:5];
    end
    if (code_rsp_valid_i) begin
      word_q <= code_rsp_i.data;
    end
  end

  // A response that arrives after a stop is still taken so that none is left
  // for the next job
  assign code_rsp_ready_o = 1'b1;
  assign port_busy_o = request_q || code_req_valid_o;

  assign chip_ready = !source_ram_i || word_hit;
  assign code_bit = (source_ram_i ? word_q[chip_addr[4:0]] : lfsr_chip)
      ^ subcarrier_i[fraction_q[CodeFractionBits-1-:5]];

  // Entry banks
  logic [2:0] replica_lane;
  bank_addr_t replica_addr;
  logic replica_valid_q;
  logic [2:0] replica_lane_q;
  bank_addr_t replica_addr_q;
  logic replica_bit_q;
  logic load_phase;
  logic post_phase;

  assign replica_lane = bz_acq_lane(bz_acq_index_t'(sample_q), PointBits);
  assign replica_addr = bank_addr_t'(bz_acq_lane_addr(bz_acq_index_t'(sample_q), PointBits));

  // The replica reaches its bank a cycle later, long before the engine reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replica_valid_q <= 1'b0;
    end else begin
      replica_valid_q <= step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      replica_lane_q <= replica_lane;
      replica_addr_q <= replica_addr;
      replica_bit_q  <= code_bit;
    end
  end
  assign load_phase = state_q == CODE_TRANSFORM && load_valid_i;
  assign post_phase = state_q == CODE_TRANSFORM && post_valid_i;

  bz_acq_lanes_t [1:0] entry_rdata;
  logic search_entry_q;

  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    for (genvar bank = 0; bank < AcqLanes; bank++) begin : g_bank
      logic          selected;
      logic          replica_write;
      logic          enable;
      logic          write;
      bank_addr_t    addr;
      bz_acq_point_t wdata;

      assign selected = entry_q == 1'(entry);
      assign replica_write = replica_valid_q && (replica_lane_q == 3'(bank));

      always_comb begin
        enable = 1'b0;
        write  = 1'b0;
        addr   = bank_addr_t'(read_addr_i[bank]);
        wdata  = replica_bit_q ? ChipMinus : ChipPlus;
        if (state_q == CODE_IDLE || state_q == CODE_DRAIN) begin
          enable = read_valid_i[bank] && search_entry_i == 1'(entry);
        end else if (selected) begin
          if (replica_write) begin
            enable = 1'b1;
            write  = 1'b1;
            addr   = replica_addr_q;
          end else if (load_phase) begin
            enable = 1'b1;
            addr   = bank_addr_t'(bz_acq_lane_addr(load_index_i[bank], PointBits));
          end else if (post_phase) begin
            enable = 1'b1;
            write  = 1'b1;
            addr   = bank_addr_t'(bz_acq_lane_addr(post_index_i[bank], PointBits));
            wdata  = '{re: post_data_i[bank].re, im: -post_data_i[bank].im};
          end
        end
      end

      bz_ram_sp #(
          .T    (bz_acq_point_t),
          .Depth(BankDepth)
      ) u_bank (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (enable),
          .we_i   (write),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(entry_rdata[entry][bank])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    search_entry_q <= search_entry_i;
  end

  assign read_data_o = entry_rdata[search_entry_q];

  // Load data, delayed to the engine's load latency
  bz_acq_lanes_t [LoadLatency-2:0] load_pipe_q;

  always_ff @(posedge clk_i) begin
    load_pipe_q[0] <= entry_rdata[entry_q];
    for (int unsigned delay = 1; delay < LoadLatency - 1; delay++) begin
      load_pipe_q[delay] <= load_pipe_q[delay-1];
    end
  end

  assign load_data_o = load_pipe_q[LoadLatency-2];

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{unused_state_a, unused_state_b, unused_chip, lfsr_chips[1]};

  if (RamChipBits < CodeRamAddrBits) begin : g_base_high
    logic unused_base;
    assign unused_base = ^ram_base_i[CodeRamAddrBits-1:RamChipBits];
  end
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_request_handshake :
  assert property (@(posedge clk_i) disable iff (in_reset)
    code_req_valid_o && !code_req_ready_i |=> code_req_valid_o && $stable(
      code_req_o
  ))
  else $error("bz_acq_code: code request dropped before it was taken");

  a_one_request :
  assert property (@(posedge clk_i) disable iff (in_reset) code_rsp_valid_i |-> request_q)
  else $error("bz_acq_code: code word without a request");

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (in_reset) start_i |-> state_q == CODE_IDLE)
  else $error("bz_acq_code: start while busy");

  a_tags_distinct :
  assert property (@(posedge clk_i) disable iff (in_reset) &valid_q |-> tag_q[0] != tag_q[1])
  else $error("bz_acq_code: both entries valid with one tag");

  a_chip_in_code :
  assert property (@(posedge clk_i) disable iff (in_reset) step |-> chip_q < code_length_i)
  else $error("bz_acq_code: chip %0d beyond the code length", chip_q);
`endif

endmodule

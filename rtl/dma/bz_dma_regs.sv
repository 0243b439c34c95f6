// Ring registers at 0x700, one wait state like the front end
module bz_dma_regs
  import bz_pkg::*;
  import bz_dma_pkg::*;
#(
    parameter  bz_cfg_t     Cfg       = BZ_CFG_DEFAULT,
    parameter  type         apb_req_t = bz_apb_req_t,
    parameter  type         apb_rsp_t = bz_apb_rsp_t,
    localparam int unsigned NumChans  = Cfg.num_slices * Cfg.chans_per_slice
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    output logic [NumChans-1:0] dump_chan_en_o,

    output bz_index_t    ring_base_o  [NumRings],
    output bz_ring_ptr_t ring_size_o  [NumRings],
    output logic         ring_enable_o[NumRings],
    output logic         ring_start_o [NumRings],
    output logic         ring_error_o [NumRings],
    output bz_ring_ptr_t ring_rd_ptr_o[NumRings],

    input logic       ring_advance_i[NumRings],
    input logic       ring_fault_i  [NumRings],
    input logic       ring_busy_i   [NumRings],
    input logic [1:0] ring_drops_i  [NumRings]
);

  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;
  localparam int unsigned StrbBits = DataBits / 8;
  localparam int unsigned ChanLoBits = (NumChans < DataBits) ? NumChans : DataBits;
  localparam int unsigned ChanHiBits = (NumChans > DataBits) ? NumChans - DataBits : 1;
  localparam int unsigned BaseLowBits = 4;

  localparam logic [AddrBits-1:0] AddrDumpChanEnLo = 20'h00700;
  localparam logic [AddrBits-1:0] AddrDumpChanEnHi = 20'h00704;
  localparam logic [AddrBits-1:0] AddrRingFirst = 20'h00720;
  localparam int unsigned RingStrideBits = 5;

  localparam bz_ring_ptr_t MinSize = 2;
  localparam logic [DataBits-1:0] CountMax = '1;

  typedef enum logic [3:0] {
    REG_NONE,
    REG_DUMP_CHAN_EN_LO,
    REG_DUMP_CHAN_EN_HI,
    REG_RING_BASE_LO,
    REG_RING_BASE_HI,
    REG_RING_SIZE,
    REG_RING_CTRL,
    REG_RING_WR_PTR,
    REG_RING_RD_PTR,
    REG_RING_STATUS,
    REG_RING_DROPS
  } reg_e;

  typedef struct packed {
    reg_e                sel;
    logic [RingBits-1:0] ring;
  } decoded_t;

  function automatic decoded_t decode(logic [AddrBits-1:2] word);
    logic     [AddrBits-1:0] addr;
    logic     [AddrBits-1:0] ring_offset;
    decoded_t                decoded;
    addr = {word, 2'b00};
    ring_offset = addr - AddrRingFirst;
    decoded = '{sel: REG_NONE, ring: '0};
    if (addr == AddrDumpChanEnLo) begin
      decoded.sel = REG_DUMP_CHAN_EN_LO;
    end else if (addr == AddrDumpChanEnHi) begin
      decoded.sel = REG_DUMP_CHAN_EN_HI;
    end else if ((addr >= AddrRingFirst)
                 && (ring_offset < AddrBits'(NumRings << RingStrideBits))) begin
      decoded.ring = ring_offset[RingStrideBits+:RingBits];
      case (ring_offset[RingStrideBits-1:2])
        3'd0: decoded.sel = REG_RING_BASE_LO;
        3'd1: decoded.sel = REG_RING_BASE_HI;
        3'd2: decoded.sel = REG_RING_SIZE;
        3'd3: decoded.sel = REG_RING_CTRL;
        3'd4: decoded.sel = REG_RING_WR_PTR;
        3'd5: decoded.sel = REG_RING_RD_PTR;
        3'd6: decoded.sel = REG_RING_STATUS;
        default: decoded.sel = REG_RING_DROPS;
      endcase
    end
    return decoded;
  endfunction

  function automatic logic [DataBits-1:0] merge(
      logic [DataBits-1:0] stored, logic [DataBits-1:0] written, logic [StrbBits-1:0] strobe);
    logic [DataBits-1:0] merged;
    for (int b = 0; b < StrbBits; b++) begin
      merged[b*8+:8] = strobe[b] ? written[b*8+:8] : stored[b*8+:8];
    end
    return merged;
  endfunction

  function automatic bz_ring_ptr_t next_slot(bz_ring_ptr_t slot, bz_ring_ptr_t size);
    return (slot == size - 1'b1) ? '0 : slot + 1'b1;
  endfunction

  // Stored registers
  logic         [NumChans-1:0] dump_chan_en_q;
  bz_index_t                   base_q         [NumRings];
  bz_ring_ptr_t                size_q         [NumRings];
  logic                        enable_q       [NumRings];
  logic                        start_q        [NumRings];
  logic                        error_q        [NumRings];
  bz_ring_ptr_t                wr_ptr_q       [NumRings];
  bz_ring_ptr_t                rd_ptr_q       [NumRings];
  logic         [DataBits-1:0] drops_q        [NumRings];

  // Transfer state
  decoded_t                    decoded_q;
  logic                        pwrite_q;
  logic         [DataBits-1:0] pwdata_q;
  logic         [StrbBits-1:0] pstrb_q;
  logic                        decode_done_q;
  logic                        address_decode;
  logic                        access;
  logic                        write;
  logic                        read;
  logic                        write_error;
  logic                        error;
  logic                        write_ok;
  logic         [DataBits-1:0] old_value;
  logic         [DataBits-1:0] new_value;
  logic         [DataBits-1:0] read_value;
  reg_e                        sel;
  int unsigned                 ring;

  logic                        pready_q;
  logic                        pslverr_q;
  logic         [DataBits-1:0] prdata_q;

  // A setup phase that fell in reset is decoded in the first access cycle out
  // of reset, as the front-end registers do
  assign address_decode = apb_req_i.psel && !decode_done_q && !pready_q;
  assign access = apb_req_i.psel && apb_req_i.penable && decode_done_q && !pready_q;
  assign write = access && pwrite_q;
  assign read = access && !pwrite_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_done_q <= 1'b0;
    end else if (address_decode) begin
      decode_done_q <= 1'b1;
    end else if (access) begin
      decode_done_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= '{sel: REG_NONE, ring: '0};
    end else if (address_decode) begin
      decoded_q <= decode(apb_req_i.paddr[AddrBits-1:2]);
    end
  end

  // The write fields are taken with the address, so that the write checks
  // and the register enables start from flops and not from the bus pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pwrite_q <= 1'b0;
      pwdata_q <= '0;
      pstrb_q  <= '0;
    end else if (address_decode) begin
      pwrite_q <= apb_req_i.pwrite;
      pwdata_q <= apb_req_i.pwdata;
      pstrb_q  <= apb_req_i.pstrb;
    end
  end

  assign sel  = decoded_q.sel;
  assign ring = int'(decoded_q.ring);

  // Current values
  always_comb begin
    logic [2*DataBits-1:0] chan_en_wide;
    chan_en_wide = '0;
    chan_en_wide[NumChans-1:0] = dump_chan_en_q;
    read_value = '0;
    case (sel)
      REG_DUMP_CHAN_EN_LO: read_value = chan_en_wide[DataBits-1:0];
      REG_DUMP_CHAN_EN_HI: read_value = chan_en_wide[2*DataBits-1:DataBits];
      REG_RING_BASE_LO:    read_value = {base_q[ring][DataBits-1:BaseLowBits], BaseLowBits'(0)};
      REG_RING_BASE_HI:    read_value = base_q[ring][IndexBits-1:DataBits];
      REG_RING_SIZE:       read_value = DataBits'(size_q[ring]);
      REG_RING_CTRL:       read_value = DataBits'(enable_q[ring]);
      REG_RING_WR_PTR:     read_value = DataBits'(wr_ptr_q[ring]);
      REG_RING_RD_PTR:     read_value = DataBits'(rd_ptr_q[ring]);
      REG_RING_STATUS: begin
        read_value[0] = error_q[ring];
        read_value[1] = next_slot(wr_ptr_q[ring], size_q[ring]) == rd_ptr_q[ring];
        read_value[2] = !enable_q[ring] && !ring_busy_i[ring];
      end
      REG_RING_DROPS:      read_value = drops_q[ring];
      default:             read_value = '0;
    endcase
  end

  assign old_value = read_value;
  assign new_value = merge(old_value, pwdata_q, pstrb_q);

  // Write checks
  always_comb begin
    write_error = 1'b0;
    case (sel)
      REG_DUMP_CHAN_EN_LO, REG_DUMP_CHAN_EN_HI, REG_RING_CTRL: write_error = 1'b0;
      REG_RING_BASE_LO, REG_RING_BASE_HI: write_error = enable_q[ring];
      REG_RING_SIZE: write_error = enable_q[ring] || (bz_ring_ptr_t'(new_value) < MinSize);
      REG_RING_RD_PTR: write_error = bz_ring_ptr_t'(new_value) >= size_q[ring];
      default: write_error = 1'b1;
    endcase
  end

  assign error = (sel == REG_NONE) || (pwrite_q && write_error);
  assign write_ok = write && !error;

  // Channel enables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dump_chan_en_q <= '0;
    end else if (write_ok && (sel == REG_DUMP_CHAN_EN_LO)) begin
      dump_chan_en_q[ChanLoBits-1:0] <= new_value[ChanLoBits-1:0];
    end else if (write_ok && (sel == REG_DUMP_CHAN_EN_HI) && (NumChans > DataBits)) begin
      dump_chan_en_q[NumChans-1-:ChanHiBits] <= new_value[ChanHiBits-1:0];
    end
  end

  // Rings
  for (genvar r = 0; r < NumRings; r++) begin : gen_ring
    logic here;
    logic enabling;
    logic [DataBits:0] drops_sum;

    assign here = write_ok && (ring == r);
    assign enabling = here && (sel == REG_RING_CTRL) && new_value[0] && !enable_q[r];
    assign drops_sum = {1'b0, drops_q[r]} + (DataBits + 1)'(ring_drops_i[r]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        base_q[r]   <= '0;
        size_q[r]   <= MinSize;
        enable_q[r] <= 1'b0;
        start_q[r]  <= 1'b0;
      end else begin
        start_q[r] <= enabling;
        if (here && (sel == REG_RING_BASE_LO)) begin
          base_q[r][DataBits-1:BaseLowBits] <= new_value[DataBits-1:BaseLowBits];
        end
        if (here && (sel == REG_RING_BASE_HI)) begin
          base_q[r][IndexBits-1:DataBits] <= new_value;
        end
        if (here && (sel == REG_RING_SIZE)) begin
          size_q[r] <= bz_ring_ptr_t'(new_value);
        end
        if (here && (sel == REG_RING_CTRL)) begin
          enable_q[r] <= new_value[0];
        end
      end
    end

    // A fault stops only an enabled ring, and disabling clears the stop
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        error_q[r] <= 1'b0;
      end else if (!enable_q[r]) begin
        error_q[r] <= 1'b0;
      end else if (ring_fault_i[r]) begin
        error_q[r] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q[r] <= '0;
        rd_ptr_q[r] <= '0;
      end else if (enabling) begin
        wr_ptr_q[r] <= '0;
        rd_ptr_q[r] <= '0;
      end else begin
        if (ring_advance_i[r]) begin
          wr_ptr_q[r] <= next_slot(wr_ptr_q[r], size_q[r]);
        end
        if (here && (sel == REG_RING_RD_PTR)) begin
          rd_ptr_q[r] <= bz_ring_ptr_t'(new_value);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drops_q[r] <= '0;
      end else begin
        drops_q[r] <= drops_sum[DataBits] ? CountMax : drops_sum[DataBits-1:0];
      end
    end

    assign ring_base_o[r]   = base_q[r];
    assign ring_size_o[r]   = size_q[r];
    assign ring_enable_o[r] = enable_q[r];
    assign ring_start_o[r]  = start_q[r];
    assign ring_error_o[r]  = error_q[r];
    assign ring_rd_ptr_o[r] = rd_ptr_q[r];
  end

  assign dump_chan_en_o = dump_chan_en_q;

  // Response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      prdata_q  <= (read && !error) ? read_value : '0;
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata = prdata_q;
  end

  // Ignored bus fields and reserved bits
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{apb_req_i.pprot, apb_req_i.paddr[31:AddrBits], apb_req_i.paddr[1:0], new_value};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (in_reset) access |=> apb_rsp_o.pready);

  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pready |=> !apb_rsp_o.pready);

  a_error_reads_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (apb_rsp_o.pready && apb_rsp_o.pslverr) |-> (apb_rsp_o.prdata == '0));

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring_checks
    logic         was_enabled_q;
    bz_index_t    last_base_q;
    bz_ring_ptr_t last_size_q;

    always_ff @(posedge clk_i) begin
      was_enabled_q <= enable_q[r];
      last_base_q   <= base_q[r];
      last_size_q   <= size_q[r];
    end

    a_size_minimum :
    assert property (@(posedge clk_i) disable iff (in_reset) size_q[r] >= MinSize)
    else $error("ring %0d size below two", r);

    a_pointers_in_ring :
    assert property (@(posedge clk_i) disable iff (in_reset)
      enable_q[r] |-> (wr_ptr_q[r] < size_q[r]) && (rd_ptr_q[r] < size_q[r]))
    else $error("ring %0d pointer at or above its size", r);

    a_layout_static :
    assert property (@(posedge clk_i) disable iff (in_reset)
      was_enabled_q |-> (base_q[r] == last_base_q) && (size_q[r] == last_size_q))
    else $error("ring %0d base or size changed while enabled", r);
  end
`endif

endmodule

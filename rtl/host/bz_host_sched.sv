// Read-only scheduler registers at 0x300, one wait state like the front end
module bz_host_sched
  import bz_pkg::*;
#(
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t,
    parameter int unsigned QueueBits = 5
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    input logic                        late_update_i,
    input logic                        queue_overflow_i,
    input logic        [QueueBits-1:0] queued_i,
    input bz_index_t                   round_block_i,
    input bz_counter_t                 rounds_i,
    input bz_counter_t                 coast_rounds_i,
    input bz_counter_t                 round_cycles_max_i
);

  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;
  localparam int unsigned QueueFieldBits = 4;

  localparam logic [AddrBits-1:0] AddrSchedStatus = 20'h00300;
  localparam logic [AddrBits-1:0] AddrRoundBlockLo = 20'h00304;
  localparam logic [AddrBits-1:0] AddrRoundBlockHi = 20'h00308;
  localparam logic [AddrBits-1:0] AddrRounds = 20'h0030C;
  localparam logic [AddrBits-1:0] AddrCoastRounds = 20'h00310;
  localparam logic [AddrBits-1:0] AddrRoundCyclesMax = 20'h00314;

  typedef enum logic [2:0] {
    REG_NONE,
    REG_SCHED_STATUS,
    REG_ROUND_BLOCK_LO,
    REG_ROUND_BLOCK_HI,
    REG_ROUNDS,
    REG_COAST_ROUNDS,
    REG_ROUND_CYCLES_MAX
  } reg_e;

  function automatic reg_e decode(logic [AddrBits-1:2] addr);
    case ({
      addr, 2'b00
    })
      AddrSchedStatus:    return REG_SCHED_STATUS;
      AddrRoundBlockLo:   return REG_ROUND_BLOCK_LO;
      AddrRoundBlockHi:   return REG_ROUND_BLOCK_HI;
      AddrRounds:         return REG_ROUNDS;
      AddrCoastRounds:    return REG_COAST_ROUNDS;
      AddrRoundCyclesMax: return REG_ROUND_CYCLES_MAX;
      default:            return REG_NONE;
    endcase
  endfunction

  reg_e                      sel_q;
  logic                      decoded_q;
  logic                      address_decode;
  logic                      access;
  logic                      read;
  logic                      error;
  logic [      DataBits-1:0] read_value;
  logic [QueueFieldBits-1:0] queued;
  logic [      DataBits-1:0] round_block_hi_q;

  logic                      pready_q;
  logic                      pslverr_q;
  logic [      DataBits-1:0] prdata_q;

  // A setup phase that fell in reset is decoded in the first access cycle out
  // of reset, as the front-end registers do
  assign address_decode = apb_req_i.psel && !decoded_q && !pready_q;
  assign access = apb_req_i.psel && apb_req_i.penable && decoded_q && !pready_q;
  assign read = access && !apb_req_i.pwrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
    end else if (address_decode) begin
      decoded_q <= 1'b1;
    end else if (access) begin
      decoded_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= REG_NONE;
    end else if (address_decode) begin
      sel_q <= decode(apb_req_i.paddr[AddrBits-1:2]);
    end
  end

  // The queue can hold more descriptors than the field shows
  if (QueueBits > QueueFieldBits) begin : gen_queue_saturate
    assign queued = (queued_i > QueueBits'({QueueFieldBits{1'b1}}))
                  ? {QueueFieldBits{1'b1}} : queued_i[QueueFieldBits-1:0];
  end else begin : gen_queue_fits
    assign queued = QueueFieldBits'(queued_i);
  end

  always_comb begin
    read_value = '0;
    case (sel_q)
      REG_SCHED_STATUS: begin
        read_value[0] = late_update_i;
        read_value[1] = queue_overflow_i;
        read_value[4+:QueueFieldBits] = queued;
      end
      REG_ROUND_BLOCK_LO:   read_value = round_block_i[31:0];
      REG_ROUND_BLOCK_HI:   read_value = round_block_hi_q;
      REG_ROUNDS:           read_value = rounds_i;
      REG_COAST_ROUNDS:     read_value = coast_rounds_i;
      REG_ROUND_CYCLES_MAX: read_value = round_cycles_max_i;
      default:              read_value = '0;
    endcase
  end

  // Every register is read-only
  assign error = (sel_q == REG_NONE) || apb_req_i.pwrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_block_hi_q <= '0;
    end else if (read && sel_q == REG_ROUND_BLOCK_LO) begin
      round_block_hi_q <= round_block_i[63:32];
    end
  end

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

  // Ignored bus fields
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{apb_req_i.pprot, apb_req_i.paddr[31:AddrBits], apb_req_i.paddr[1:0],
                    apb_req_i.pwdata, apb_req_i.pstrb};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  logic in_reset;

  assign in_reset = !rst_ni;

  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (in_reset) access |=> apb_rsp_o.pready);

  a_pready_one_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pready |=> !apb_rsp_o.pready);

  a_write_fails :
  assert property (@(posedge clk_i) disable iff (in_reset)
    (access && apb_req_i.pwrite) |=> apb_rsp_o.pslverr);
`endif

endmodule

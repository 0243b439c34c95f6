// Measurement latch registers at 0x600, read-only, one wait state
module bz_meas_regs
  import bz_pkg::*;
#(
    parameter type apb_req_t = bz_apb_req_t,
    parameter type apb_rsp_t = bz_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    input bz_counter_t records_i,
    input bz_counter_t lost_i
);

  localparam int unsigned AddrBits = 20;
  localparam int unsigned DataBits = 32;

  localparam logic [AddrBits-1:0] AddrMeasRecords = 20'h00600;
  localparam logic [AddrBits-1:0] AddrMeasLost = 20'h00604;

  typedef enum logic [1:0] {
    REG_NONE,
    REG_MEAS_RECORDS,
    REG_MEAS_LOST
  } reg_e;

  function automatic reg_e decode(logic [AddrBits-1:2] word);
    case ({
      word, 2'b00
    })
      AddrMeasRecords: return REG_MEAS_RECORDS;
      AddrMeasLost:    return REG_MEAS_LOST;
      default:         return REG_NONE;
    endcase
  endfunction

  reg_e                sel_q;
  logic                decode_done_q;
  logic                address_decode;
  logic                access;
  logic                read;
  logic                error;
  logic [DataBits-1:0] read_value;

  logic                pready_q;
  logic                pslverr_q;
  logic [DataBits-1:0] prdata_q;

  // A setup phase that fell in reset is decoded in the first access cycle out
  // of reset, as the front-end registers do
  assign address_decode = apb_req_i.psel && !decode_done_q && !pready_q;
  assign access = apb_req_i.psel && apb_req_i.penable && decode_done_q && !pready_q;
  assign read = access && !apb_req_i.pwrite;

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
      sel_q <= REG_NONE;
    end else if (address_decode) begin
      sel_q <= decode(apb_req_i.paddr[AddrBits-1:2]);
    end
  end

  always_comb begin
    case (sel_q)
      REG_MEAS_RECORDS: read_value = records_i;
      REG_MEAS_LOST:    read_value = lost_i;
      default:          read_value = '0;
    endcase
  end

  // Every register is read-only
  assign error = (sel_q == REG_NONE) || apb_req_i.pwrite;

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

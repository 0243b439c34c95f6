// APB4 manager for unit testbenches

module bz_tb_apb_master #(
    parameter type apb_req_t = bz_pkg::bz_apb_req_t,
    parameter type apb_rsp_t = bz_pkg::bz_apb_rsp_t,
    parameter int unsigned WaitLimit = 40
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);
  int unsigned errors;
  int unsigned accesses;
  int unsigned waited_max;
  int unsigned waited_last;
  longint unsigned cycle;
  longint unsigned done_cycle;

  // Lets the next access put its setup phase in the cycle already under way
  bit start_now;

  always @(posedge clk_i) cycle <= cycle + 1;

  // The access task is inlined at every call, and Verilator tests each
  // nonblocking assignment of each copy on every clock edge. So the task
  // writes req_next, and this one process copies it to req_o with the same
  // nonblocking timing.
  apb_req_t req_next;

  initial begin
    req_o = '0;
    req_next = '0;
  end

  always @(req_next) req_o <= req_next;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %m cycle %0d: %s", cycle, what);
  endfunction

  // PREADY low in reset, response zero when not selected
  always @(posedge clk_i) begin
    if (!rst_ni && rsp_i.pready) fail("pready high during reset");
    if (rst_ni && !req_o.psel && rsp_i != '0) fail("response not zero while not selected");
  end

  task automatic access(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waited = 0;
    if (start_now) start_now = 1'b0;
    else @(posedge clk_i);
    req_next.psel    = 1'b1;
    req_next.penable = 1'b0;
    req_next.pwrite  = write;
    req_next.paddr   = addr;
    req_next.pwdata  = write ? wdata : $urandom;
    req_next.pstrb   = write ? strb : 4'b0000;
    req_next.pprot   = 3'($urandom);

    @(posedge clk_i);
    req_next.penable = 1'b1;

    @(posedge clk_i);
    while (!rsp_i.pready) begin
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("addr=0x%05h write=%0d: no PREADY after %0d cycles", addr, write, waited));
        $fatal(1, "ERROR: APB transfer hung");
      end
      @(posedge clk_i);
    end
    accesses++;
    if (waited > waited_max) waited_max = waited;
    waited_last = waited;
    rdata      = rsp_i.prdata;
    slverr     = rsp_i.pslverr;
    done_cycle = cycle;
    req_next.psel    = 1'b0;
    req_next.penable = 1'b0;
    req_next.pwrite  = 1'b0;
  endtask

  task automatic write(input logic [31:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic slverr);
    logic [31:0] unused;
    access(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic slverr);
    access(1'b0, addr, '0, 4'h0, data, slverr);
  endtask
endmodule

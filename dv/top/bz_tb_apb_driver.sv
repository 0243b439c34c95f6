// APB4 manager for the top-level testbench
module bz_tb_apb_driver (
    input  logic                clk_i,
    input  logic                rst_ni,
    output bz_pkg::bz_apb_req_t req_o,
    input  bz_pkg::bz_apb_rsp_t rsp_i
);
  import bz_pkg::*;

  // A transfer must finish in the second access cycle, except in the channel,
  // pattern and code RAM windows, where PREADY may stay low for up to
  // window_limit cycles. The host registers the request to the loop,
  // acquisition, measurement, DMA and synchronizer blocks, which adds one wait
  // state there. Accesses that overlap a core reset clear strict_timing and
  // may wait up to wait_limit cycles.
  bit                 strict_timing = 1'b1;
  bit                 start_now;
  int unsigned        wait_limit = 64;
  int unsigned        window_limit = 40;
  int unsigned        errors;
  int unsigned        done_waited;

  // Worst window access seen
  int unsigned        window_accesses;
  int unsigned        window_waited_max;
  logic        [31:0] window_waited_max_addr;
  bit                 window_waited_max_write;
  int unsigned        window_read_waited_max;
  longint             cycle;
  longint             done_cycle;
  bit                 done_write;
  logic        [31:0] done_addr;
  logic        [31:0] done_wdata;
  logic        [ 3:0] done_strb;

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic bit in_window(logic [31:0] addr);
    logic [19:0] offset = addr[19:0];
    return (offset >= 20'h04000 && offset < 20'h06800) || (offset >= 20'h08000 && offset < 20'h09000)
        || (offset >= 20'h10000 && offset < 20'h20000);
  endfunction

  function automatic int unsigned forward_waits(logic [31:0] addr);
    logic [19:0] offset = addr[19:0];
    return int'((offset >= 20'h00400 && offset < 20'h00900)
             || (offset >= 20'h08000 && offset < 20'h0A000));
  endfunction

  // The access task is inlined at every call, and Verilator tests each
  // nonblocking assignment of each copy on every clock edge. So the task
  // writes req_next, and this one process copies it to req_o with the same
  // nonblocking timing.
  bz_pkg::bz_apb_req_t req_next;

  initial begin
    req_o = '0;
    req_next = '0;
  end

  always @(req_next) req_o <= req_next;

  function automatic void fail(string what);
    errors++;
    $display("ERROR: %m %s", what);
  endfunction

  task automatic access (input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waited;

    // start_now puts the setup phase in the cycle that is already under way
    if (start_now) start_now = 1'b0;
    else @(posedge clk_i);
    req_next.psel    = 1'b1;
    req_next.penable = 1'b0;
    req_next.pwrite  = write;
    req_next.paddr   = addr;
    req_next.pwdata  = write ? wdata : 32'($urandom);
    req_next.pstrb   = write ? strb : 4'b0000;
    req_next.pprot   = 3'($urandom);

    @(posedge clk_i);
    req_next.penable = 1'b1;

    // count wait states
    @(posedge clk_i);
    waited = 0;
    while (!rsp_i.pready) begin
      waited++;
      if (waited > wait_limit) begin
        fail($sformatf("addr=0x%05h write=%0d: no PREADY after %0d cycles", addr, write, waited));
        $fatal(1, "APB transfer hung");
      end
      @(posedge clk_i);
    end
    if (in_window(addr)) begin
      window_accesses++;
      if (!write && waited > window_read_waited_max) window_read_waited_max = waited;
      if (waited > window_waited_max) begin
        window_waited_max = waited;
        window_waited_max_addr = addr;
        window_waited_max_write = write;
      end
      if (waited > window_limit + forward_waits(addr))
        fail($sformatf(
             "addr=0x%05h write=%0d: PREADY low for %0d cycles, at most %0d allowed",
             addr,
             write,
             waited,
             window_limit + forward_waits(addr)
             ));
    end else if (strict_timing && waited != 1 + forward_waits(addr)) begin
      fail($sformatf("addr=0x%05h write=%0d: %0d wait states, expected %0d", addr, write, waited,
                     1 + forward_waits(addr)));
    end

    rdata      = rsp_i.prdata;
    slverr     = rsp_i.pslverr;
    done_cycle = cycle;
    done_waited = waited;
    done_write = write;
    done_addr  = addr;
    done_wdata = wdata;
    done_strb  = strb;
    req_next.psel    = 1'b0;
    req_next.penable = 1'b0;
    req_next.pwrite  = 1'b0;
  endtask

  task automatic write(input logic [31:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, output logic slverr);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic slverr);
    access (1'b0, addr, '0, 4'h0, data, slverr);
  endtask
endmodule

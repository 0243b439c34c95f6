// APB4 manager for the tracking testbench
module bz_tb_track_apb (
    input  logic                clk_i,
    input  logic                rst_ni,
    output bz_pkg::bz_apb_req_t req_o,
    input  bz_pkg::bz_apb_rsp_t rsp_i
);
  import bz_pkg::*;

  // Register accesses end after exactly one wait state, two in the loop,
  // acquisition, measurement, DMA and synchronizer blocks, whose request the
  // host registers. The channel, pattern and code RAM windows may hold PREADY
  // low for up to window_limit cycles, and the loop's channel blocks one more.
  int unsigned window_limit = 40;
  int unsigned hang_limit = 200;
  bit          strict_timing = 1'b1;
  int unsigned errors = 0;
  int unsigned max_window_waits = 0;

  // The task below is inlined at every call, and Verilator tests each
  // nonblocking assignment of each copy on every clock edge, which took
  // about 40 % of a track run. So the task writes req_next, and this one
  // process copies it to req_o with the same nonblocking timing.
  bz_apb_req_t req_next;

  initial begin
    req_o = '0;
    req_next = '0;
  end

  always @(req_next) req_o <= req_next;

  function automatic bit in_window(logic [31:0] addr);
    logic [19:0] offset;
    offset = addr[19:0];
    return (offset >= 20'h04000 && offset < 20'h05800) ||
           (offset >= 20'h06000 && offset < 20'h06600) ||
           (offset >= 20'h10000 && offset < 20'h1C000) ||
           (offset >= 20'h08000 && offset < 20'h09000);
  endfunction

  function automatic int unsigned forward_waits(logic [31:0] addr);
    logic [19:0] offset;
    offset = addr[19:0];
    return int'((offset >= 20'h00400 && offset < 20'h00900) ||
                (offset >= 20'h08000 && offset < 20'h0A000));
  endfunction

  task automatic access(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waited;

    @(posedge clk_i);
    req_next.psel    = 1'b1;
    req_next.penable = 1'b0;
    req_next.pwrite  = write;
    req_next.paddr   = addr;
    req_next.pwdata  = write ? wdata : 32'($urandom);
    req_next.pstrb   = write ? strb : 4'b0000;
    req_next.pprot   = 3'($urandom);

    @(posedge clk_i);
    req_next.penable = 1'b1;

    @(posedge clk_i);
    waited = 0;
    while (!rsp_i.pready) begin
      waited++;
      if (waited > hang_limit) $fatal(1, "APB transfer to 0x%05h hung", addr);
      @(posedge clk_i);
    end

    if (strict_timing) begin
      if (in_window(addr)) begin
        if (waited > window_limit + forward_waits(addr)) begin
          errors++;
          $display("ERROR: APB addr=0x%05h write=%0d: %0d wait states, at most %0d allowed",
                   addr, write, waited, window_limit + forward_waits(addr));
        end
        if (waited > max_window_waits) max_window_waits = waited;
      end else if (waited != 1 + forward_waits(addr)) begin
        errors++;
        $display("ERROR: APB addr=0x%05h write=%0d: %0d wait states, expected %0d", addr, write,
                 waited, 1 + forward_waits(addr));
      end
    end

    rdata = rsp_i.prdata;
    slverr = rsp_i.pslverr;
    req_next.psel    = 1'b0;
    req_next.penable = 1'b0;
    req_next.pwrite  = 1'b0;
  endtask

  task automatic write(input logic [31:0] addr, input logic [31:0] data, output logic slverr);
    logic [31:0] unused;
    access(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task automatic read(input logic [31:0] addr, output logic [31:0] data, output logic slverr);
    access(1'b0, addr, '0, 4'h0, data, slverr);
  endtask
endmodule

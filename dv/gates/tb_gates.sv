// Gate-level testbench of the small configuration's synthesized netlist.
// Every input starts unknown, then both resets are applied. From the first
// cycles of reset on, every control output must be known at every core edge,
// and from the first edge after the reset is applied every memory macro's
// enables must be known (the macro models report each edge, built with
// BZ_GATES).
// A register test through the APB port follows, with expected values from the
// register tables, while the sample stream runs into the FIFO.
`timescale 1ns / 1ps

module tb_gates;

  localparam real CoreHalf = 5.0;
  localparam real SampleHalf = 40.0;
  localparam int unsigned WaitLimit = 64;
  localparam int unsigned OpenLimit = 4000;

  // Bus fields, packed as in bz_pkg
  localparam int unsigned ApbReqBits = 74;
  localparam int unsigned ApbRspBits = 34;
  localparam int unsigned AxiReqBits = 336;
  localparam int unsigned AxiRspBits = 146;

  localparam int unsigned PaddrLsb = 42;
  localparam int unsigned PprotLsb = 39;
  localparam int unsigned PselBit = 38;
  localparam int unsigned PenableBit = 37;
  localparam int unsigned PwriteBit = 36;
  localparam int unsigned PwdataLsb = 4;
  localparam int unsigned PstrbLsb = 0;

  localparam int unsigned PreadyBit = 33;
  localparam int unsigned PrdataLsb = 1;
  localparam int unsigned PslverrBit = 0;

  localparam int unsigned AwValidBit = 242;
  localparam int unsigned WValidBit = 96;
  localparam int unsigned BReadyBit = 95;
  localparam int unsigned ArValidBit = 1;
  localparam int unsigned RReadyBit = 0;

  localparam int unsigned AwReadyBit = 145;
  localparam int unsigned WReadyBit = 144;
  localparam int unsigned ArReadyBit = 136;

  // Registers
  localparam logic [31:0] AddrId = 32'h000;
  localparam logic [31:0] AddrVersion = 32'h004;
  localparam logic [31:0] AddrConfig = 32'h008;
  localparam logic [31:0] AddrIrqEnable = 32'h014;
  localparam logic [31:0] AddrStatus = 32'h020;
  localparam logic [31:0] AddrRingSize0 = 32'h728;
  localparam logic [31:0] AddrRingRdPtr0 = 32'h734;
  localparam logic [31:0] AddrRingBaseLo1 = 32'h740;
  localparam logic [31:0] AddrDmaUnmapped = 32'h7F0;

  // One slice of two channels, four ring blocks, FIFO depth four
  localparam logic [31:0] ExpectedConfig = {4'd0, 8'd4, 8'd4, 8'd2, 4'd1};

  logic                  clk;
  logic                  rst_n;
  logic                  sample_clk;
  logic                  sample_rst_n;
  logic                  sample_valid;
  logic [           3:0] sample_i;
  logic [           3:0] sample_q;
  logic                  epoch_in;
  logic                  epoch_out;
  logic [ApbReqBits-1:0] apb_req;
  logic [ApbRspBits-1:0] apb_rsp;
  logic [AxiReqBits-1:0] axi_req;
  logic [AxiRspBits-1:0] axi_rsp;
  logic                  irq_meas;
  logic                  irq;

  int unsigned           errors = 0;
  int unsigned           checks = 0;
  logic                  watch = 1'b0;

  // Memory macros
  logic                  macro_watch = 1'b0;
  int unsigned           macro_edges = 0;
  string                 macro_names[$];

  bz_gnss_small dut (
      .sample_clk_i  (sample_clk),
      .sample_rst_ni (sample_rst_n),
      .sample_valid_i(sample_valid),
      .sample_i_i    (sample_i),
      .sample_q_i    (sample_q),
      .epoch_i       (epoch_in),
      .epoch_o       (epoch_out),
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .irq_meas_o    (irq_meas),
      .irq_o         (irq)
  );

  // Clocks
  initial begin
    clk = 1'b0;
    forever #(CoreHalf) clk = !clk;
  end

  initial begin
    sample_clk = 1'b0;
    forever #(SampleHalf) sample_clk = !sample_clk;
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // Each macro model calls this at every clock edge while macro_watch is set
  task automatic macro_edge(input string name, input logic unknown);
    bit seen = 1'b0;
    macro_edges++;
    foreach (macro_names[i]) if (macro_names[i] == name) seen = 1'b1;
    if (!seen) macro_names.push_back(name);
    if (unknown) fail($sformatf("macro enable unknown: %s", name));
  endtask

  // Control outputs, checked at every falling core edge once watched
  logic [9:0] controls;

  assign controls = {
    irq,
    irq_meas,
    epoch_out,
    apb_rsp[PreadyBit],
    apb_rsp[PslverrBit],
    axi_req[AwValidBit],
    axi_req[WValidBit],
    axi_req[BReadyBit],
    axi_req[ArValidBit],
    axi_req[RReadyBit]
  };

  always @(negedge clk) begin
    if (watch) begin
      checks++;
      if ($isunknown(controls)) fail($sformatf("control output unknown: %b", controls));
      if (axi_req[AwValidBit] === 1'b1 || axi_req[ArValidBit] === 1'b1)
        fail("AXI request while every ring is disabled");
    end
  end

  // Sample stream, driven away from the sample edge
  always @(negedge sample_clk) begin
    if (sample_rst_n === 1'b1) begin
      sample_valid <= 1'b1;
      sample_i     <= 4'($urandom);
      sample_q     <= 4'($urandom);
    end
  end

  // APB transfer, driven and sampled on the falling edge
  task automatic access(input logic write, input logic [31:0] addr, input logic [31:0] wdata,
                        output logic [31:0] rdata, output logic slverr);
    int unsigned waited;
    apb_req                              = '0;
    apb_req[PselBit]                     = 1'b1;
    apb_req[PwriteBit]                   = write;
    apb_req[PaddrLsb+:32]                = addr;
    apb_req[PwdataLsb+:32]               = write ? wdata : 32'($urandom);
    apb_req[PstrbLsb+:4]                 = write ? 4'hF : 4'h0;
    apb_req[PprotLsb+:3]                 = 3'($urandom);
    @(negedge clk);
    apb_req[PenableBit] = 1'b1;
    waited              = 0;
    @(negedge clk);
    while (apb_rsp[PreadyBit] !== 1'b1) begin
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("addr 0x%03h: no PREADY", addr));
        break;
      end
      @(negedge clk);
    end
    rdata   = apb_rsp[PrdataLsb+:32];
    slverr  = apb_rsp[PslverrBit];
    apb_req = '0;
    @(negedge clk);
  endtask

  task automatic expect_read(input logic [31:0] addr, input logic [31:0] expected,
                             input logic expected_error);
    logic [31:0] rdata;
    logic        slverr;
    access(1'b0, addr, '0, rdata, slverr);
    if (rdata !== expected || slverr !== expected_error)
      fail($sformatf("read 0x%03h: 0x%08h error %b, expected 0x%08h error %b", addr, rdata,
                     slverr, expected, expected_error));
  endtask

  task automatic expect_write(input logic [31:0] addr, input logic [31:0] wdata,
                              input logic expected_error);
    logic [31:0] rdata;
    logic        slverr;
    access(1'b1, addr, wdata, rdata, slverr);
    if (slverr !== expected_error)
      fail($sformatf("write 0x%03h = 0x%08h: error %b, expected %b", addr, wdata, slverr,
                     expected_error));
  endtask

  initial begin
    logic [31:0] status;
    logic        slverr;
    int unsigned waited;

    // Unknown inputs first
    rst_n        = 1'bx;
    sample_rst_n = 1'bx;
    sample_valid = 1'bx;
    sample_i     = 'x;
    sample_q     = 'x;
    epoch_in     = 1'bx;
    apb_req      = 'x;
    axi_rsp      = 'x;
    repeat (4) @(negedge clk);

    // Both resets, with the bus idle and the AXI side always ready
    rst_n                 = 1'b0;
    sample_rst_n          = 1'b0;
    sample_valid          = 1'b0;
    sample_i              = '0;
    sample_q              = '0;
    epoch_in              = 1'b0;
    apb_req               = '0;
    axi_rsp               = '0;
    axi_rsp[AwReadyBit]   = 1'b1;
    axi_rsp[WReadyBit]    = 1'b1;
    axi_rsp[ArReadyBit]   = 1'b1;
    macro_watch           = 1'b1;
    repeat (2) @(negedge clk);
    watch = 1'b1;
    repeat (30) @(negedge clk);
    rst_n = 1'b1;
    @(negedge sample_clk);
    sample_rst_n = 1'b1;
    repeat (8) @(negedge clk);

    // Identification
    expect_read(AddrId, 32'h425A4753, 1'b0);
    expect_read(AddrVersion, 32'h00000100, 1'b0);
    expect_read(AddrConfig, ExpectedConfig, 1'b0);

    // Read-write registers
    expect_write(AddrIrqEnable, 32'h0001A5A5, 1'b0);
    expect_read(AddrIrqEnable, 32'h0001A5A5, 1'b0);
    expect_write(AddrRingBaseLo1, 32'h12345678, 1'b0);
    expect_read(AddrRingBaseLo1, 32'h12345670, 1'b0);

    // Write checks of the ring registers
    expect_read(AddrRingSize0, 32'd2, 1'b0);
    expect_write(AddrRingSize0, 32'd1, 1'b1);
    expect_read(AddrRingSize0, 32'd2, 1'b0);
    expect_write(AddrRingRdPtr0, 32'd2, 1'b1);
    expect_write(AddrRingRdPtr0, 32'd1, 1'b0);
    expect_read(AddrRingRdPtr0, 32'd1, 1'b0);
    expect_read(AddrDmaUnmapped, 32'd0, 1'b1);

    // The sample FIFO opens once both domains are out of reset
    waited = 0;
    status = '0;
    while (status[0] !== 1'b1 && waited < OpenLimit) begin
      access(1'b0, AddrStatus, '0, status, slverr);
      waited++;
    end
    if (status[0] !== 1'b1) fail("FIFO_OPEN not set");

    if (checks == 0) fail("control outputs never checked");
    if (macro_names.size() == 0) fail("no macro enable checked");
    foreach (macro_names[i]) $display("macro enables checked: %s", macro_names[i]);
    if (errors == 0)
      $display("PASS  gates (%0d control checks, %0d macro edges on %0d macro ports)", checks,
               macro_edges, macro_names.size());
    else $display("FAIL  gates (%0d errors)", errors);
    $finish;
  end

endmodule

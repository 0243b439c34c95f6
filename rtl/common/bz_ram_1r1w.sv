// RAM with one read and one write port: flops up to 4096 bits, ASAP7
// fakeregfile macros above
//
// Read data appears one cycle after re_i, and a read and a write of one
// address in the same cycle return the old word. Large arrays are tiled from
// fakeregfile_128x64 when at least 128 words deep and from fakeregfile_64x64
// otherwise, with both macro clocks on clk_i and the write mask all ones.
//
// With RegisterWrite set, the write is registered inside the wrapper, one
// copy per macro, and lands a cycle late. A read of that word in the cycle
// after the write takes the registered data instead of the array, so the
// caller sees the same timing as without the option. The enable copies are
// reset, the address and data copies are not, so a reset drops a write made
// in the cycle before it.

module bz_ram_1r1w #(
    parameter  type         T             = logic,
    parameter  int unsigned Depth         = 2,
    parameter  bit          RegisterWrite = 1'b0,
    localparam int unsigned AddrBits      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  T                    wdata_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output T                    rdata_o
);

  localparam int unsigned DataBits = $bits(T);
  localparam int unsigned FlopLimitBits = 4096;

  if (Depth * DataBits <= FlopLimitBits) begin : gen_flops

    T storage_q[Depth];
    T rdata_q;
    logic write;
    logic [AddrBits-1:0] write_addr;
    T write_data;
    logic forward;

    if (RegisterWrite) begin : gen_write_q
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write <= 1'b0;
        end else begin
          write <= we_i;
        end
      end

      always_ff @(posedge clk_i) begin
        write_addr <= waddr_i;
        write_data <= wdata_i;
      end

      assign forward = write && (write_addr == raddr_i);
    end else begin : gen_write
      // verilator lint_off UNUSEDSIGNAL
      logic unused_reset;
      assign unused_reset = rst_ni;
      // verilator lint_on UNUSEDSIGNAL

      assign write = we_i;
      assign write_addr = waddr_i;
      assign write_data = wdata_i;
      assign forward = 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        storage_q[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= forward ? write_data : storage_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    localparam bit UseDeep = Depth >= 128;
    localparam int unsigned MacroBits = 64;
    localparam int unsigned MacroAddrBits = UseDeep ? 7 : 6;
    localparam int unsigned MacroDepth = 2 ** MacroAddrBits;
    localparam int unsigned Columns = (DataBits + MacroBits - 1) / MacroBits;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedBits = Columns * MacroBits;

    logic [DataBits-1:0] wdata_bits;
    logic [Rows-1:0][PaddedBits-1:0] row_rdata;
    logic [MacroAddrBits-1:0] write_word;
    logic [MacroAddrBits-1:0] read_word;
    logic [RowBits-1:0] write_row;
    logic [RowBits-1:0] read_row;
    logic [RowBits-1:0] read_row_q;

    assign wdata_bits = wdata_i;

    // Address split
    if (Rows > 1) begin : gen_row_addr
      logic [MacroAddrBits+RowBits-1:0] waddr_wide;
      logic [MacroAddrBits+RowBits-1:0] raddr_wide;
      always_comb begin
        waddr_wide = '0;
        raddr_wide = '0;
        waddr_wide[$bits(waddr_i)-1:0] = waddr_i;
        raddr_wide[$bits(raddr_i)-1:0] = raddr_i;
      end
      assign write_word = waddr_wide[MacroAddrBits-1:0];
      assign read_word  = raddr_wide[MacroAddrBits-1:0];
      assign write_row  = waddr_wide[MacroAddrBits+:RowBits];
      assign read_row   = raddr_wide[MacroAddrBits+:RowBits];
    end else begin : gen_single_row
      always_comb begin
        write_word = '0;
        read_word = '0;
        write_word[$bits(waddr_i)-1:0] = waddr_i;
        read_word[$bits(raddr_i)-1:0] = raddr_i;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    // Forward of the registered write
    logic forward_q;
    T forward_data_q;

    if (RegisterWrite) begin : gen_forward
      logic write_q;
      logic [AddrBits-1:0] write_addr_q;
      T write_data_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          write_q   <= 1'b0;
          forward_q <= 1'b0;
        end else begin
          write_q <= we_i;
          if (re_i) begin
            forward_q <= write_q && (write_addr_q == raddr_i);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        write_addr_q <= waddr_i;
        write_data_q <= wdata_i;
        if (re_i) begin
          forward_data_q <= write_data_q;
        end
      end
    end else begin : gen_no_forward
      // verilator lint_off UNUSEDSIGNAL
      logic unused_reset;
      assign unused_reset = rst_ni;
      // verilator lint_on UNUSEDSIGNAL

      assign forward_q = 1'b0;
      assign forward_data_q = '0;
    end

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_write;
      logic row_read;
      assign row_write = we_i && (write_row == RowBits'(row));
      assign row_read  = re_i && (read_row == RowBits'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        localparam int unsigned LiveBits =
            (DataBits - column * MacroBits < MacroBits) ? DataBits - column * MacroBits : MacroBits;

        logic macro_write;
        logic [MacroAddrBits-1:0] macro_waddr;
        logic [MacroBits-1:0] macro_wdata;

        // The copies must survive synthesis, which would merge equal flops.
        // Padding bits are left out of the data copy.
        if (RegisterWrite) begin : gen_write_pins_q
          logic [LiveBits-1:0] live_wdata;

          (* keep *)
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              macro_write <= 1'b0;
            end else begin
              macro_write <= row_write;
            end
          end

          (* keep *)
          always_ff @(posedge clk_i) begin
            macro_waddr <= write_word;
            live_wdata  <= wdata_bits[column*MacroBits+:LiveBits];
          end

          always_comb begin
            macro_wdata = '0;
            macro_wdata[LiveBits-1:0] = live_wdata;
          end
        end else begin : gen_write_pins
          assign macro_write = row_write;
          assign macro_waddr = write_word;
          always_comb begin
            macro_wdata = '0;
            macro_wdata[LiveBits-1:0] = wdata_bits[column*MacroBits+:LiveBits];
          end
        end

        if (UseDeep) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(row_rdata[row][column*MacroBits+:MacroBits]),
              .raddr_in (read_word),
              .ren_in   (row_read),
              .rclk     (clk_i),
              .waddr_in (macro_waddr),
              .wen_in   (macro_write),
              .wdata_in (macro_wdata),
              .wmask_in ({MacroBits{1'b1}}),
              .wclk     (clk_i)
          );
        end else begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(row_rdata[row][column*MacroBits+:MacroBits]),
              .raddr_in (read_word),
              .ren_in   (row_read),
              .rclk     (clk_i),
              .waddr_in (macro_waddr),
              .wen_in   (macro_write),
              .wdata_in (macro_wdata),
              .wmask_in ({MacroBits{1'b1}}),
              .wclk     (clk_i)
          );
        end
      end
    end

    assign rdata_o = forward_q ? forward_data_q : T'(row_rdata[read_row_q][DataBits-1:0]);

  end

`ifndef SYNTHESIS
  // Flops upstream have no reset edge before the first clock edge when their
  // reset synchronizer powers up asserted, so we skip that edge.
  // verilator lint_off PROCASSINIT
  logic checks_on_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) checks_on_q <= 1'b1;

  a_write_address_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on_q) we_i |-> int'(waddr_i) < Depth)
  else $error("bz_ram_1r1w: write address out of range");

  a_read_address_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on_q) re_i |-> int'(raddr_i) < Depth)
  else $error("bz_ram_1r1w: read address out of range");
`endif

endmodule

// RAM with one read and one write port: flops up to 4096 bits, ASAP7
// fakeregfile macros above
//
// Read data appears one cycle after re_i, and a read and a write of one
// address in the same cycle return the old word. Large arrays are tiled from
// fakeregfile_128x64 when at least 128 words deep and from fakeregfile_64x64
// otherwise, with both macro clocks on clk_i and the write mask all ones.

module bz_ram_1r1w #(
    parameter  type         T        = logic,
    parameter  int unsigned Depth    = 2,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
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

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= storage_q[raddr_i];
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

    logic [PaddedBits-1:0] wdata_padded;
    logic [Rows-1:0][PaddedBits-1:0] row_rdata;
    logic [MacroAddrBits-1:0] write_word;
    logic [MacroAddrBits-1:0] read_word;
    logic [RowBits-1:0] write_row;
    logic [RowBits-1:0] read_row;
    logic [RowBits-1:0] read_row_q;

    assign wdata_padded = PaddedBits'(wdata_i);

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

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_write;
      logic row_read;
      assign row_write = we_i && (write_row == RowBits'(row));
      assign row_read  = re_i && (read_row == RowBits'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        if (UseDeep) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rdata_out(row_rdata[row][column*MacroBits+:MacroBits]),
              .raddr_in (read_word),
              .ren_in   (row_read),
              .rclk     (clk_i),
              .waddr_in (write_word),
              .wen_in   (row_write),
              .wdata_in (wdata_padded[column*MacroBits+:MacroBits]),
              .wmask_in ({MacroBits{1'b1}}),
              .wclk     (clk_i)
          );
        end else begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(row_rdata[row][column*MacroBits+:MacroBits]),
              .raddr_in (read_word),
              .ren_in   (row_read),
              .rclk     (clk_i),
              .waddr_in (write_word),
              .wen_in   (row_write),
              .wdata_in (wdata_padded[column*MacroBits+:MacroBits]),
              .wmask_in ({MacroBits{1'b1}}),
              .wclk     (clk_i)
          );
        end
      end
    end

    assign rdata_o = T'(row_rdata[read_row_q][DataBits-1:0]);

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

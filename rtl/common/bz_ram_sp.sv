// Single-port RAM: flops up to 4096 bits, ASAP7 fakeram macros above
//
// Read data appears one cycle after an enabled access and a write returns the
// old word, as the macros do. Large arrays are tiled from fakeram7_2048x39
// when they are at least 2048 words deep and from fakeram7_256x32 otherwise,
// padding the last column and row. The row select is registered with the
// access so that the read mux matches the macro latency.
//
// With RegisterInputs set, the wrapper holds the final register of the
// access itself, one copy per macro, so the caller gives the access a cycle
// ahead and read data appears two cycles after en_i. The enable and write
// copies are reset, the address and data copies are not.

module bz_ram_sp #(
    parameter  type         T              = logic,
    parameter  int unsigned Depth          = 2,
    parameter  bit          RegisterInputs = 1'b0,
    localparam int unsigned AddrBits       = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                en_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  T                    wdata_i,
    output T                    rdata_o
);

  localparam int unsigned DataBits = $bits(T);
  localparam int unsigned FlopLimitBits = 4096;

  if (Depth * DataBits <= FlopLimitBits) begin : gen_flops

    T storage_q[Depth];
    T rdata_q;
    logic access;
    logic write;
    logic [AddrBits-1:0] access_addr;
    T access_wdata;

    if (RegisterInputs) begin : gen_input_q
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          access <= 1'b0;
          write  <= 1'b0;
        end else begin
          access <= en_i;
          write  <= we_i;
        end
      end

      always_ff @(posedge clk_i) begin
        access_addr  <= addr_i;
        access_wdata <= wdata_i;
      end
    end else begin : gen_input
      // verilator lint_off UNUSEDSIGNAL
      logic unused_reset;
      assign unused_reset = rst_ni;
      // verilator lint_on UNUSEDSIGNAL

      assign access = en_i;
      assign write = we_i;
      assign access_addr = addr_i;
      assign access_wdata = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (access) begin
        if (write) begin
          storage_q[access_addr] <= access_wdata;
        end
        rdata_q <= storage_q[access_addr];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    localparam bit UseDeep = Depth >= 2048;
    localparam int unsigned MacroBits = UseDeep ? 39 : 32;
    localparam int unsigned MacroAddrBits = UseDeep ? 11 : 8;
    localparam int unsigned MacroDepth = 2 ** MacroAddrBits;
    localparam int unsigned Columns = (DataBits + MacroBits - 1) / MacroBits;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedBits = Columns * MacroBits;

    logic [PaddedBits-1:0] wdata_padded;
    logic [Rows-1:0][PaddedBits-1:0] row_rdata;
    logic [MacroAddrBits-1:0] word_addr;
    logic [RowBits-1:0] row_addr;
    logic [RowBits-1:0] row_addr_q;

    assign wdata_padded = PaddedBits'(wdata_i);

    // Address split
    if (Rows > 1) begin : gen_row_addr
      logic [MacroAddrBits+RowBits-1:0] addr_wide;
      always_comb begin
        addr_wide = '0;
        addr_wide[$bits(addr_i)-1:0] = addr_i;
      end
      assign word_addr = addr_wide[MacroAddrBits-1:0];
      assign row_addr  = addr_wide[MacroAddrBits+:RowBits];
    end else begin : gen_single_row
      always_comb begin
        word_addr = '0;
        word_addr[$bits(addr_i)-1:0] = addr_i;
      end
      assign row_addr = '0;
    end

    // Row of the access for the read mux
    logic access;
    logic [RowBits-1:0] access_row;

    if (RegisterInputs) begin : gen_access_q
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          access <= 1'b0;
          access_row <= '0;
        end else begin
          access <= en_i;
          access_row <= row_addr;
        end
      end
    end else begin : gen_access
      assign access = en_i;
      assign access_row = row_addr;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_addr_q <= '0;
      end else if (access) begin
        row_addr_q <= access_row;
      end
    end

    // Macro array
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic row_enable;
      assign row_enable = en_i && (row_addr == RowBits'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic macro_enable;
        logic macro_write;
        logic [MacroAddrBits-1:0] macro_addr;
        logic [MacroBits-1:0] macro_wdata;

        // The copies must survive synthesis, which would merge equal flops
        if (RegisterInputs) begin : gen_pins_q
          (* keep *)
          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              macro_enable <= 1'b0;
              macro_write  <= 1'b0;
            end else begin
              macro_enable <= row_enable;
              macro_write  <= we_i;
            end
          end

          (* keep *)
          always_ff @(posedge clk_i) begin
            macro_addr  <= word_addr;
            macro_wdata <= wdata_padded[column*MacroBits+:MacroBits];
          end
        end else begin : gen_pins
          assign macro_enable = row_enable;
          assign macro_write  = we_i;
          assign macro_addr   = word_addr;
          assign macro_wdata  = wdata_padded[column*MacroBits+:MacroBits];
        end

        if (UseDeep) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .rd_out (row_rdata[row][column*MacroBits+:MacroBits]),
              .addr_in(macro_addr),
              .we_in  (macro_write),
              .wd_in  (macro_wdata),
              .clk    (clk_i),
              .ce_in  (macro_enable)
          );
        end else begin : gen_256x32
          fakeram7_256x32 u_macro (
              .rd_out (row_rdata[row][column*MacroBits+:MacroBits]),
              .addr_in(macro_addr),
              .we_in  (macro_write),
              .wd_in  (macro_wdata),
              .clk    (clk_i),
              .ce_in  (macro_enable)
          );
        end
      end
    end

    assign rdata_o = T'(row_rdata[row_addr_q][DataBits-1:0]);

  end

`ifndef SYNTHESIS
  // Flops upstream have no reset edge before the first clock edge when their
  // reset synchronizer powers up asserted, so we skip that edge.
  // verilator lint_off PROCASSINIT
  logic checks_on_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) checks_on_q <= 1'b1;

  a_address_in_range :
  assert property (@(posedge clk_i) disable iff (!checks_on_q) en_i |-> int'(addr_i) < Depth)
  else $error("bz_ram_sp: address out of range");
`endif

endmodule

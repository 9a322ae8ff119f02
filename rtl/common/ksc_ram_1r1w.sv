// RAM wrapper with one write port and one registered read port. Read data
// appears the cycle after re_i and holds until the next read. A read and a
// write of the same address in one cycle return the old contents. Arrays up
// to FlopLimitBits are flops; larger ones are tiled from the ASAP7
// fakeregfile_64x64 macro when KSC_ASAP7_MACROS is defined for synthesis, and
// are a plain array otherwise.
`include "ksc_assert.svh"

module ksc_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  localparam int unsigned FlopLimitBits = 4096;

`ifdef KSC_ASAP7_MACROS
  localparam bit UseMacros = (DEPTH * WIDTH > FlopLimitBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : gen_array

    logic [WIDTH-1:0] words_q [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        words_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= words_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    // Every tile is a 64x64 macro. The 128x64 macro's LEF puts M4 pins level
    // with its power straps and 0.024 um from their ends, where the router
    // leaves DRC violations, so it is not used.
    localparam int unsigned TileDepth = 64;
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned WideAddrWidth = RowWidth + TileAddrWidth;
    localparam int unsigned WideWidth = Columns * TileWidth;

    logic [WideAddrWidth-1:0] waddr_wide;
    logic [WideAddrWidth-1:0] raddr_wide;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [WideWidth-1:0] wdata_wide;
    logic [WideWidth-1:0] rdata_row[Rows];

    // Address split
    assign waddr_wide = WideAddrWidth'(waddr_i);
    assign raddr_wide = WideAddrWidth'(raddr_i);
    assign write_row  = waddr_wide[WideAddrWidth-1-:RowWidth];
    assign read_row   = raddr_wide[WideAddrWidth-1-:RowWidth];
    assign wdata_wide = WideWidth'(wdata_i);

    // Tiles
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_row == RowWidth'(row));
      assign read_enable  = re_i && (read_row == RowWidth'(row));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [TileWidth-1:0] tile_rdata;

        fakeregfile_64x64 u_macro (
            .raddr_in (raddr_wide[TileAddrWidth-1:0]),
            .ren_in   (read_enable),
            .rclk     (clk_i),
            .rdata_out(tile_rdata),
            .waddr_in (waddr_wide[TileAddrWidth-1:0]),
            .wen_in   (write_enable),
            .wclk     (clk_i),
            .wdata_in (wdata_wide[column*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );

        assign rdata_row[row][column*TileWidth+:TileWidth] = tile_rdata;
      end
    end

    // Output row select follows the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = rdata_row[read_row_q][WIDTH-1:0];

  end

  // Assertions
  localparam logic [AddrWidth:0] DepthLimit = (AddrWidth + 1)'(DEPTH);

  `KSC_ASSERT_KNOWN(EnablesKnown, {we_i, re_i})
  `KSC_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i))
  `KSC_ASSERT(ReadAddrKnown, re_i |-> !$isunknown(raddr_i))
  `KSC_ASSERT(WriteAddrInRange, we_i |-> {1'b0, waddr_i} < DepthLimit)
  `KSC_ASSERT(ReadAddrInRange, re_i |-> {1'b0, raddr_i} < DepthLimit)

endmodule

// ============================================================================
// bkd_ram_sp.v : single-port RAM wrapper, macros or flops
// ============================================================================

module bkd_ram_sp (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter integer WIDTH = 512;
  parameter integer DEPTH = 128;

  `include "bkd_defs.vh"

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam integer AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer FLOP_MAX_BITS = 4096;
  localparam integer USE_MACRO = (WIDTH * DEPTH > FLOP_MAX_BITS) ? 1 : 0;

  // Macro tiles are 256 bits wide and 256 or 64 rows deep. A remainder of more
  // than 64 rows takes another tall tile, which is smaller than two short ones.
  localparam integer MACRO_BITS = 256;
  localparam integer TALL_ROWS = 256;
  localparam integer TALL_AW = 8;
  localparam integer SHORT_ROWS = 64;
  localparam integer SHORT_AW = 6;
  localparam integer COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam integer PAD_WIDTH = COLUMNS * MACRO_BITS;
  localparam integer TAIL_ROWS = DEPTH % TALL_ROWS;
  localparam integer TALL_TILES = DEPTH / TALL_ROWS + ((TAIL_ROWS > SHORT_ROWS) ? 1 : 0);
  localparam integer SHORT_TILES = ((TAIL_ROWS > 0) && (TAIL_ROWS <= SHORT_ROWS)) ? 1 : 0;
  localparam integer TILES = TALL_TILES + SHORT_TILES;
  localparam integer TILE_W = (TILES > 1) ? $clog2(TILES) : 1;
  localparam integer PAD_AW = (AW > TALL_AW) ? AW : TALL_AW;

  input wire clk;
  input wire ce;
  input wire we;
  input wire [AW-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  generate
    if (USE_MACRO == 0) begin : g_flops

      // ======================================================================
      // Flop array
      // ======================================================================
      reg [WIDTH-1:0] ram_array [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata;

      always @(posedge clk) begin
        if (ce && we) begin
          ram_array[addr] <= wdata;
        end else if (ce) begin
          ram_rdata <= ram_array[addr];
        end
      end

      assign rdata = ram_rdata;

    end else begin : g_macros

      // ======================================================================
      // Macro tiles
      // ======================================================================
      wire [         PAD_AW-1:0] ram_addr_pad;
      wire [      PAD_WIDTH-1:0] ram_wdata_pad;
      wire [         TILE_W-1:0] ram_tile;
      reg  [         TILE_W-1:0] ram_tile_rd;
      wire [TILES*PAD_WIDTH-1:0] ram_tile_rdata;

      assign ram_addr_pad = {{(PAD_AW - AW) {1'b0}}, addr};

      // Short tiles see only the low address bits
      wire ram_unused_addr;
      assign ram_unused_addr = ^ram_addr_pad;
      assign ram_wdata_pad   = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};

      // Tile select
      if (TILES > 1) begin : g_select
        wire [PAD_AW-TALL_AW-1:0] ram_upper;
        assign ram_upper = ram_addr_pad[PAD_AW-1:TALL_AW];
        assign ram_tile  = ram_upper[TILE_W-1:0];
      end else begin : g_single
        assign ram_tile = {TILE_W{1'b0}};
      end

      // Read tile, for the output select in the next cycle
      always @(posedge clk) begin
        if (ce && !we) begin
          ram_tile_rd <= ram_tile;
        end
      end

      genvar tile;
      genvar column;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        wire ram_ce;
        assign ram_ce = ce && (ram_tile == tile);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (tile < TALL_TILES) begin : g_tall
            fakeram7_256x256 u_macro (
                .rd_out (ram_tile_rdata[tile*PAD_WIDTH+column*MACRO_BITS+:MACRO_BITS]),
                .addr_in(ram_addr_pad[TALL_AW-1:0]),
                .we_in  (we),
                .wd_in  (ram_wdata_pad[column*MACRO_BITS+:MACRO_BITS]),
                .clk    (clk),
                .ce_in  (ram_ce)
            );
          end else begin : g_short
            fakeram7_64x256 u_macro (
                .rd_out (ram_tile_rdata[tile*PAD_WIDTH+column*MACRO_BITS+:MACRO_BITS]),
                .addr_in(ram_addr_pad[SHORT_AW-1:0]),
                .we_in  (we),
                .wd_in  (ram_wdata_pad[column*MACRO_BITS+:MACRO_BITS]),
                .clk    (clk),
                .ce_in  (ram_ce)
            );
          end
        end
      end

      // Output select
      reg     [PAD_WIDTH-1:0] ram_rdata_pad;
      integer                 index;
      always @(*) begin
        ram_rdata_pad = ram_tile_rdata[PAD_WIDTH-1:0];
        for (index = 1; index < TILES; index = index + 1) begin
          if (ram_tile_rd == index[TILE_W-1:0]) begin
            ram_rdata_pad = ram_tile_rdata[index*PAD_WIDTH+:PAD_WIDTH];
          end
        end
      end

      assign rdata = ram_rdata_pad[WIDTH-1:0];

    end
  endgenerate

endmodule

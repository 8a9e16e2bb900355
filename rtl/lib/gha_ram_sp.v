// Single-port RAM wrapper, no write mask
`include "gha_defs.vh"

// Arrays of up to 4,096 bits stay in flops. Larger ones are tiled from
// 256-row ASAP7 fakeram macros, 128 or 256 bits wide, whichever wastes fewer
// columns (fewer macros on a tie). A read returns its row on rdata one cycle
// later, and rdata holds until the next read.
module gha_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 959
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam TILE_DEPTH = 256;
  localparam TILE_ADDR_W = 8;
  localparam NARROW_COLS = (WIDTH + 127) / 128;
  localparam WIDE_COLS = (WIDTH + 255) / 256;
  localparam TILE_W = (NARROW_COLS * 128 < WIDE_COLS * 256) ? 128 : 256;
  localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros
      wire [COLS*TILE_W-1:0] wdata_padded;
      wire [COLS*TILE_W-1:0] tile_rdata   [0:ROWS-1];
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [  ROW_SEL_W-1:0] row_sel;

      if (COLS * TILE_W > WIDTH) begin : g_pad
        assign wdata_padded = {{(COLS * TILE_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_exact
        assign wdata_padded = wdata;
      end

      if (ROWS > 1) begin : g_deep
        assign tile_addr = addr[TILE_ADDR_W-1:0];
        assign row_sel   = addr[ADDR_W-1:TILE_ADDR_W];
      end else if (ADDR_W < TILE_ADDR_W) begin : g_shallow
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_sel   = 1'b0;
      end else begin : g_single
        assign tile_addr = addr;
        assign row_sel   = 1'b0;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_ce = ce && (row_sel == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_W == 128) begin : g_narrow
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[col*TILE_W+:TILE_W]),
                .rd_out (tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end else begin : g_wide
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (wdata_padded[col*TILE_W+:TILE_W]),
                .rd_out (tile_rdata[row][col*TILE_W+:TILE_W])
            );
          end
        end
      end

      if (ROWS > 1) begin : g_row_mux
        wire    [ ROWS-1:0] row_hot;
        reg     [ ROWS-1:0] row_hot_reg;
        reg     [WIDTH-1:0] row_data;
        integer             index;

        for (row = 0; row < ROWS; row = row + 1) begin : g_decode
          assign row_hot[row] = (row_sel == row);
        end

        // Keep the row of the last read one-hot, so that the output select
        // needs no decode behind the register.
        always @(posedge clk) begin
          if (ce && !we) begin
            row_hot_reg <= row_hot;
          end
        end

        always @(*) begin
          row_data = {WIDTH{1'b0}};
          for (index = 0; index < ROWS; index = index + 1) begin
            row_data = row_data | (tile_rdata[index][WIDTH-1:0] & {WIDTH{row_hot_reg[index]}});
          end
        end

        assign rdata = row_data;
      end else begin : g_one_row
        assign rdata = tile_rdata[0][WIDTH-1:0];
      end
    end
  endgenerate

endmodule

// Two-port RAM wrapper, one read and one write port, no write mask
`include "gha_defs.vh"

// Arrays of up to 4,096 bits stay in flops. Larger ones are tiled from ASAP7
// fakeregfile macros, using the shallowest of 32x46, 64x64 and 128x64 that
// holds DEPTH, with 128-row tiles stacked for deeper arrays. A read returns its
// row on rd_data one cycle after rd_en and holds it until the next read. A read
// and a write of the same row in one cycle return the old row.
module gha_ram_1r1w #(
    parameter DEPTH = 128,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam TILE_W = (TILE_DEPTH == 32) ? 46 : 64;
  localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros
      wire [COLS*TILE_W-1:0] wr_data_padded;
      wire [COLS*TILE_W-1:0] tile_rd_data   [0:ROWS-1];
      wire [TILE_ADDR_W-1:0] tile_wr_addr;
      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [  ROW_SEL_W-1:0] wr_row;
      wire [  ROW_SEL_W-1:0] rd_row;

      if (COLS * TILE_W > WIDTH) begin : g_pad
        assign wr_data_padded = {{(COLS * TILE_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_exact
        assign wr_data_padded = wr_data;
      end

      if (ROWS > 1) begin : g_deep
        assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
        assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
        assign wr_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
        assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
      end else if (ADDR_W < TILE_ADDR_W) begin : g_shallow
        assign tile_wr_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign tile_rd_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end else begin : g_single
        assign tile_wr_addr = wr_addr;
        assign tile_rd_addr = rd_addr;
        assign wr_row = 1'b0;
        assign rd_row = 1'b0;
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire tile_wr_en = wr_en && (wr_row == row);
        wire tile_rd_en = rd_en && (rd_row == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[col*TILE_W+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[row][col*TILE_W+:TILE_W])
            );
          end else if (TILE_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[col*TILE_W+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[row][col*TILE_W+:TILE_W])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (tile_wr_en),
                .waddr_in (tile_wr_addr),
                .wdata_in (wr_data_padded[col*TILE_W+:TILE_W]),
                .wmask_in ({TILE_W{1'b1}}),
                .rclk     (clk),
                .ren_in   (tile_rd_en),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[row][col*TILE_W+:TILE_W])
            );
          end
        end
      end

      if (ROWS > 1) begin : g_row_mux
        reg [ROW_SEL_W-1:0] rd_row_reg;

        // tile row of the last read
        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_reg <= rd_row;
          end
        end

        assign rd_data = tile_rd_data[rd_row_reg][WIDTH-1:0];
      end else begin : g_one_row
        assign rd_data = tile_rd_data[0][WIDTH-1:0];
      end
    end
  endgenerate

endmodule

// 1R1W RAM mapped to ASAP7 register-file tiles

module ard_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 128,
    parameter ADDR_W = 7
) (
    input                     clk,
    input                     wr_en,
    input      [ ADDR_W-1:0]  wr_addr,
    input      [WIDTH/8-1:0]  wr_be,
    input      [  WIDTH-1:0]  wr_data,
    input                     rd_en,
    input      [ ADDR_W-1:0]  rd_addr,
    output     [  WIDTH-1:0]  rd_data
);

  localparam NBYTE = WIDTH / 8;
  localparam TILE_DEPTH = 128;
  localparam TILE_WIDTH = 64;
  localparam TILE_ADDR_W = 7;
  localparam USE_TILES = (DEPTH * WIDTH > 4096) && (DEPTH % TILE_DEPTH == 0) && (WIDTH % TILE_WIDTH == 0);

  genvar row_idx;
  genvar col_idx;
  genvar bit_idx;

  generate
    if (USE_TILES) begin : g_tiles
      localparam ROWS = DEPTH / TILE_DEPTH;
      localparam COLS = WIDTH / TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? ADDR_W - TILE_ADDR_W : 1;

      wire [WIDTH-1:0] ram_bit_mask;
      wire [WIDTH*ROWS-1:0] ram_rd_tile;

      // Expand byte enables to bit mask
      for (bit_idx = 0; bit_idx < WIDTH; bit_idx = bit_idx + 1) begin : g_mask
        assign ram_bit_mask[bit_idx] = wr_be[bit_idx/8];
      end

      for (row_idx = 0; row_idx < ROWS; row_idx = row_idx + 1) begin : g_row
        wire ram_row_wr;
        wire ram_row_rd;

        if (ROWS > 1) begin : g_sel
          assign ram_row_wr = wr_en && (wr_addr[ADDR_W-1:TILE_ADDR_W] == row_idx);
          assign ram_row_rd = rd_en && (rd_addr[ADDR_W-1:TILE_ADDR_W] == row_idx);
        end else begin : g_one
          assign ram_row_wr = wr_en;
          assign ram_row_rd = rd_en;
        end

        for (col_idx = 0; col_idx < COLS; col_idx = col_idx + 1) begin : g_col
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ram_row_rd),
              .wen_in   (ram_row_wr),
              .raddr_in (rd_addr[TILE_ADDR_W-1:0]),
              .waddr_in (wr_addr[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data[col_idx*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (ram_bit_mask[col_idx*TILE_WIDTH+:TILE_WIDTH]),
              .rdata_out(ram_rd_tile[row_idx*WIDTH+col_idx*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // Select the tile row read last cycle
      if (ROWS > 1) begin : g_rdsel
        reg [ROW_W-1:0] ram_rd_row_q;

        always @(posedge clk) begin
          if (rd_en) begin
            ram_rd_row_q <= rd_addr[ADDR_W-1:TILE_ADDR_W];
          end
        end
        assign rd_data = ram_rd_tile[ram_rd_row_q*WIDTH+:WIDTH];
      end else begin : g_rdone
        assign rd_data = ram_rd_tile[WIDTH-1:0];
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rd_q;
      integer byte_idx;

      // Write enabled bytes
      always @(posedge clk) begin
        if (wr_en) begin
          for (byte_idx = 0; byte_idx < NBYTE; byte_idx = byte_idx + 1) begin
            if (wr_be[byte_idx]) begin
              mem_q[wr_addr][byte_idx*8+:8] <= wr_data[byte_idx*8+:8];
            end
          end
        end
      end

      // Read one cycle after the address
      always @(posedge clk) begin
        if (rd_en) begin
          ram_rd_q <= mem_q[rd_addr];
        end
      end
      assign rd_data = ram_rd_q;
    end
  endgenerate

endmodule

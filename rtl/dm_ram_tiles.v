module dm_ram_tiles #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 1024,
    parameter ADDR_WIDTH = 10
) (
    input                   clk,
    input                   en,
    input                   we,
    input  [ADDR_WIDTH-1:0] addr,
    input  [     WIDTH-1:0] wdata,
    output [     WIDTH-1:0] rdata
);

  // the shape with the least placed area wins, each macro counted with its
  // LEF outline and the 2 um placement halo on every side (um2, rounded), so
  // many small macros win only where they save area
  localparam FOOTPRINT_2048X39 = 4151;
  localparam FOOTPRINT_256X32 = 569;
  localparam FOOTPRINT_128X64 = 530;
  localparam FOOTPRINT_64X28 = 186;

  localparam COST_2048X39 = ((DEPTH + 2047) / 2048) * ((WIDTH + 38) / 39) * FOOTPRINT_2048X39;
  localparam COST_256X32 = ((DEPTH + 255) / 256) * ((WIDTH + 31) / 32) * FOOTPRINT_256X32;
  localparam COST_128X64 = ((DEPTH + 127) / 128) * ((WIDTH + 63) / 64) * FOOTPRINT_128X64;
  localparam COST_64X28 = ((DEPTH + 63) / 64) * ((WIDTH + 27) / 28) * FOOTPRINT_64X28;

  localparam [1:0] SHAPE_2048X39 = 2'd0;
  localparam [1:0] SHAPE_256X32 = 2'd1;
  localparam [1:0] SHAPE_128X64 = 2'd2;
  localparam [1:0] SHAPE_64X28 = 2'd3;

  localparam [1:0] SHAPE =
      (COST_2048X39 <= COST_256X32 && COST_2048X39 <= COST_128X64 &&
       COST_2048X39 <= COST_64X28) ? SHAPE_2048X39 :
      (COST_256X32 <= COST_128X64 && COST_256X32 <= COST_64X28) ? SHAPE_256X32 :
      (COST_128X64 <= COST_64X28) ? SHAPE_128X64 : SHAPE_64X28;

  localparam TILE_DEPTH = (SHAPE == SHAPE_2048X39) ? 2048 :
                          (SHAPE == SHAPE_256X32) ? 256 :
                          (SHAPE == SHAPE_128X64) ? 128 : 64;
  localparam TILE_WIDTH = (SHAPE == SHAPE_2048X39) ? 39 :
                          (SHAPE == SHAPE_256X32) ? 32 :
                          (SHAPE == SHAPE_128X64) ? 64 : 28;
  localparam TILE_ADDR_WIDTH = $clog2(TILE_DEPTH);
  localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam PADDED_WIDTH = COLUMNS * TILE_WIDTH;
  localparam ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ROW_SLOTS = 1 << ROW_WIDTH;

  wire [TILE_ADDR_WIDTH-1:0] tile_addr;
  wire [      ROW_WIDTH-1:0] row;
  wire [   PADDED_WIDTH-1:0] padded_wdata;
  wire [   PADDED_WIDTH-1:0] row_rdata    [0:ROW_SLOTS-1];
  reg  [      ROW_WIDTH-1:0] read_row_reg;

  generate
    if (ADDR_WIDTH > TILE_ADDR_WIDTH) begin : g_split
      assign tile_addr = addr[TILE_ADDR_WIDTH-1:0];
      assign row = addr[ADDR_WIDTH-1:TILE_ADDR_WIDTH];
    end else begin : g_single
      assign tile_addr = {{(TILE_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      assign row = {ROW_WIDTH{1'b0}};
    end
    if (PADDED_WIDTH > WIDTH) begin : g_pad
      assign padded_wdata = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wdata};
    end else begin : g_nopad
      assign padded_wdata = wdata;
    end
  endgenerate

  always @(posedge clk) begin
    if (en && !we) begin
      read_row_reg <= row;
    end
  end

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire select = en && (row == r);
      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        if (SHAPE == SHAPE_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == SHAPE_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (select),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
  endgenerate

  // rows past the last macro read as zero, so every row index selects a
  // defined word
  generate
    for (r = ROWS; r < ROW_SLOTS; r = r + 1) begin : g_empty_row
      assign row_rdata[r] = {PADDED_WIDTH{1'b0}};
    end
  endgenerate

  assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

endmodule

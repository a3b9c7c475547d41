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

  // macro choice: shallow arrays on 256x32, the rest on 2048x39
  localparam SHALLOW = (DEPTH <= 256);
  localparam TILE_DEPTH = SHALLOW ? 256 : 2048;
  localparam TILE_WIDTH = SHALLOW ? 32 : 39;
  localparam TILE_ADDR_WIDTH = SHALLOW ? 8 : 11;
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
        if (SHALLOW) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk   (clk),
              .ce_in (select),
              .we_in (we),
              .addr_in(tile_addr),
              .wd_in (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk   (clk),
              .ce_in (select),
              .we_in (we),
              .addr_in(tile_addr),
              .wd_in (padded_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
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

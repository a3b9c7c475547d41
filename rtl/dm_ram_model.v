module dm_ram_model #(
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

  // largest power of two that divides the depth, at most the address range
  function integer low_width;
    input integer depth;
    input integer limit;
    integer bits;
    begin
      bits = 0;
      while ((bits < limit) && (((depth >> bits) & 1) == 0)) begin
        bits = bits + 1;
      end
      low_width = bits;
    end
  endfunction

  // A depth that is not a power of two is held as rows of 2^LOW_W words, and
  // row numbers past the last row read as zero. Every index then stays inside
  // its array, so no address can read past the end.
  localparam LOW_W = low_width(DEPTH, ADDR_WIDTH);
  localparam ROW_W = ADDR_WIDTH - LOW_W;
  localparam ROWS = DEPTH >> LOW_W;
  localparam ROW_INDEX_W = (ROW_W > 0) ? ROW_W : 1;
  localparam ROW_SLOTS = 1 << ROW_INDEX_W;
  localparam ROW_DEPTH = 1 << LOW_W;

  wire [ROW_INDEX_W-1:0] row;
  wire [      WIDTH-1:0] row_rdata [0:ROW_SLOTS-1];
  reg  [      WIDTH-1:0] rdata_reg;

  genvar r;
  generate
    if (ROW_W > 0) begin : g_rows
      assign row = addr[ADDR_WIDTH-1:LOW_W];
    end else begin : g_one_row
      assign row = 1'b0;
    end

    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire select = (row == r);

      if (LOW_W > 0) begin : g_words
        wire [LOW_W-1:0] word = addr[LOW_W-1:0];
        reg [WIDTH-1:0] mem_reg[0:ROW_DEPTH-1];

        always @(posedge clk) begin
          if (en && we && select) begin
            mem_reg[word] <= wdata;
          end
        end

        assign row_rdata[r] = mem_reg[word];
      end else begin : g_word
        reg [WIDTH-1:0] mem_reg;

        always @(posedge clk) begin
          if (en && we && select) begin
            mem_reg <= wdata;
          end
        end

        assign row_rdata[r] = mem_reg;
      end
    end

    for (r = ROWS; r < ROW_SLOTS; r = r + 1) begin : g_empty_row
      assign row_rdata[r] = {WIDTH{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (en && !we) begin
      rdata_reg <= row_rdata[row];
    end
  end

  assign rdata = rdata_reg;

endmodule

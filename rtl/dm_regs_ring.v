module dm_regs_ring (
    input clk,
    input rst_n,

    input             reg_wr_valid,
    input      [14:0] reg_wr_addr,
    input      [31:0] reg_wr_data,
    output            reg_wr_hit,
    input             reg_rd_valid,
    input      [14:0] reg_rd_addr,
    output reg [31:0] reg_rd_data,
    output reg        reg_rd_hit,

    output [111:0] ring_base,
    output [ 19:0] ring_size,
    output [  3:0] ring_enable,
    output [  3:0] ring_restart,
    output [127:0] ring_cons,
    output [ 63:0] coal_count,
    output [127:0] coal_time,
    input  [127:0] ring_prod,
    input  [127:0] ring_alloc,
    input  [127:0] ring_drops,
    input  [  3:0] ring_halted,
    input  [  3:0] ring_stopped,
    input  [127:0] ring_fail,
    input  [  7:0] ring_resp
);

  `include "dm_defs.vh"

  localparam RINGS = `DM_RINGS;

  // 0x10600 to 0x106ff in words, 16 words per ring
  localparam [8:0] BLOCK_TAG = 9'b100000110;
  localparam [3:0] OFF_BASE_LO = 4'd0;
  localparam [3:0] OFF_BASE_HI = 4'd1;
  localparam [3:0] OFF_SIZE = 4'd2;
  localparam [3:0] OFF_CTRL = 4'd3;
  localparam [3:0] OFF_CONS = 4'd4;
  localparam [3:0] OFF_PROD = 4'd5;
  localparam [3:0] OFF_ALLOC = 4'd6;
  localparam [3:0] OFF_DROPS = 4'd7;
  localparam [3:0] OFF_STATUS = 4'd8;
  localparam [3:0] OFF_FAIL = 4'd9;
  localparam [3:0] OFF_COAL_COUNT = 4'd10;
  localparam [3:0] OFF_COAL_TIME = 4'd11;
  localparam [3:0] OFF_LAST = 4'd11;

  localparam BASE_W = 28;
  localparam BASE_LO_W = 20;
  localparam BASE_HI_W = 8;
  localparam SIZE_W = 5;
  localparam COUNT_W = 16;
  localparam CTRL_ENABLE = 0;
  localparam CTRL_RESTART = 1;

  wire       wr_block = reg_wr_addr[14:6] == BLOCK_TAG;
  wire [1:0] wr_ring = reg_wr_addr[5:4];
  wire [3:0] wr_offset = reg_wr_addr[3:0];
  wire       wr_mapped = wr_block && wr_offset <= OFF_LAST;
  wire       rd_block = reg_rd_addr[14:6] == BLOCK_TAG;
  wire [1:0] rd_ring = reg_rd_addr[5:4];
  wire [3:0] rd_offset = reg_rd_addr[3:0];
  wire       rd_mapped = rd_block && rd_offset <= OFF_LAST;

  assign reg_wr_hit = wr_mapped;

  reg [BASE_W-1:0] base_reg[0:RINGS-1];
  reg [SIZE_W-1:0] size_reg[0:RINGS-1];
  reg enable_reg[0:RINGS-1];
  reg restart_reg[0:RINGS-1];
  reg [31:0] cons_reg[0:RINGS-1];
  reg [COUNT_W-1:0] coal_count_reg[0:RINGS-1];
  reg [31:0] coal_time_reg[0:RINGS-1];
  reg [31:0] ring_rd_data[0:RINGS-1];

  genvar ring;
  generate
    for (ring = 0; ring < RINGS; ring = ring + 1) begin : g_ring
      wire [1:0] number = ring;
      wire write = reg_wr_valid && wr_mapped && wr_ring == number;

      always @(posedge clk) begin
        if (!rst_n) begin
          base_reg[ring] <= {BASE_W{1'b0}};
          size_reg[ring] <= {SIZE_W{1'b0}};
          enable_reg[ring] <= 1'b0;
          restart_reg[ring] <= 1'b0;
          cons_reg[ring] <= 32'd0;
          coal_count_reg[ring] <= {COUNT_W{1'b0}};
          coal_time_reg[ring] <= 32'd0;
        end else begin
          restart_reg[ring] <= write && wr_offset == OFF_CTRL && reg_wr_data[CTRL_RESTART];
          if (write) begin
            case (wr_offset)
              OFF_BASE_LO: base_reg[ring][BASE_LO_W-1:0] <= reg_wr_data[31:12];
              OFF_BASE_HI: base_reg[ring][BASE_W-1:BASE_LO_W] <= reg_wr_data[BASE_HI_W-1:0];
              OFF_SIZE: size_reg[ring] <= reg_wr_data[SIZE_W-1:0];
              OFF_CTRL: enable_reg[ring] <= reg_wr_data[CTRL_ENABLE];
              OFF_CONS: cons_reg[ring] <= reg_wr_data;
              OFF_COAL_COUNT: coal_count_reg[ring] <= reg_wr_data[COUNT_W-1:0];
              OFF_COAL_TIME: coal_time_reg[ring] <= reg_wr_data;
              default: ;
            endcase
          end
        end
      end

      always @* begin
        ring_rd_data[ring] = 32'd0;
        case (rd_offset)
          OFF_BASE_LO: ring_rd_data[ring][31:12] = base_reg[ring][BASE_LO_W-1:0];
          OFF_BASE_HI: ring_rd_data[ring][BASE_HI_W-1:0] = base_reg[ring][BASE_W-1:BASE_LO_W];
          OFF_SIZE: ring_rd_data[ring][SIZE_W-1:0] = size_reg[ring];
          OFF_CTRL: ring_rd_data[ring][CTRL_ENABLE] = enable_reg[ring];
          OFF_CONS: ring_rd_data[ring] = cons_reg[ring];
          OFF_PROD: ring_rd_data[ring] = ring_prod[32*ring+:32];
          OFF_ALLOC: ring_rd_data[ring] = ring_alloc[32*ring+:32];
          OFF_DROPS: ring_rd_data[ring] = ring_drops[32*ring+:32];
          OFF_STATUS:
          ring_rd_data[ring][3:0] = {ring_resp[2*ring+:2], ring_stopped[ring], ring_halted[ring]};
          OFF_FAIL: ring_rd_data[ring] = ring_fail[32*ring+:32];
          OFF_COAL_COUNT: ring_rd_data[ring][COUNT_W-1:0] = coal_count_reg[ring];
          OFF_COAL_TIME: ring_rd_data[ring] = coal_time_reg[ring];
          default: ;
        endcase
      end

      assign ring_base[BASE_W*ring+:BASE_W] = base_reg[ring];
      assign ring_size[SIZE_W*ring+:SIZE_W] = size_reg[ring];
      assign ring_enable[ring] = enable_reg[ring];
      assign ring_restart[ring] = restart_reg[ring];
      assign ring_cons[32*ring+:32] = cons_reg[ring];
      assign coal_count[COUNT_W*ring+:COUNT_W] = coal_count_reg[ring];
      assign coal_time[32*ring+:32] = coal_time_reg[ring];
    end
  endgenerate

  always @(posedge clk) begin
    if (reg_rd_valid) begin
      reg_rd_hit  <= rd_mapped;
      reg_rd_data <= rd_mapped ? ring_rd_data[rd_ring] : 32'd0;
    end
  end

endmodule

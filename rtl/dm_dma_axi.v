module dm_dma_axi #(
    parameter [3:0] AXI_CACHE = 4'b0011,
    parameter [2:0] AXI_PROT  = 3'b010
) (
    input         clk,
    input         rst_n,
    input         read_issue,
    input         unit_issue,
    output        w_room,
    output        aw_room,
    input         aw_push,
    input  [39:0] aw_push_addr,
    input  [ 1:0] aw_push_ring,
    input         aw_push_gen,
    input         aw_push_last,
    input         w_push,
    input  [63:0] w_push_data,
    input         w_push_last,
    output        resp_valid,
    output [ 1:0] resp_ring,
    output        resp_gen,
    output        resp_last,
    output [ 1:0] resp_code,
    output        m_axi_awvalid,
    input         m_axi_awready,
    output [ 3:0] m_axi_awid,
    output [39:0] m_axi_awaddr,
    output [ 7:0] m_axi_awlen,
    output [ 2:0] m_axi_awsize,
    output [ 1:0] m_axi_awburst,
    output [ 3:0] m_axi_awcache,
    output [ 2:0] m_axi_awprot,
    output        m_axi_wvalid,
    input         m_axi_wready,
    output [63:0] m_axi_wdata,
    output [ 7:0] m_axi_wstrb,
    output        m_axi_wlast,
    input         m_axi_bvalid,
    output        m_axi_bready,
    input  [ 3:0] m_axi_bid,
    input  [ 1:0] m_axi_bresp
);

  localparam AW_DEPTH = 4;
  localparam W_DEPTH = 8;
  localparam B_DEPTH = 8;
  localparam AW_WIDTH = 44;
  localparam W_WIDTH = 65;
  localparam TAG_WIDTH = 4;
  localparam [3:0] W_SPACE_FULL = W_DEPTH;
  localparam [2:0] AW_SPACE_FULL = AW_DEPTH;
  localparam [3:0] B_FULL = B_DEPTH;
  localparam [1:0] BURST_INCR = 2'b01;

  reg  [          3:0] w_space_reg;
  reg  [          2:0] aw_space_reg;

  wire                 aw_valid;
  wire [ AW_WIDTH-1:0] aw_head;
  wire                 aw_fire;
  wire                 w_valid;
  wire [  W_WIDTH-1:0] w_head;
  wire                 w_fire;
  wire                 b_valid;
  wire [TAG_WIDTH-1:0] b_head;
  wire [          3:0] b_count;
  wire                 b_fire;
  wire [          2:0] unused_aw_count;
  wire [          3:0] unused_w_count;
  wire                 unused_bid;

  // credits for beats and addresses already promised by the reader
  always @(posedge clk) begin
    if (!rst_n) begin
      w_space_reg  <= W_SPACE_FULL;
      aw_space_reg <= AW_SPACE_FULL;
    end else begin
      w_space_reg  <= w_space_reg - (read_issue ? 4'd2 : 4'd0) + {3'd0, w_fire};
      aw_space_reg <= aw_space_reg - {2'd0, unit_issue} + {2'd0, aw_fire};
    end
  end

  assign w_room  = w_space_reg >= 4'd2;
  assign aw_room = aw_space_reg != 3'd0;

  // address channel
  dm_dma_fifo #(
      .WIDTH  (AW_WIDTH),
      .DEPTH  (AW_DEPTH),
      .COUNT_W(3)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_push),
      .push_data ({aw_push_addr, aw_push_ring, aw_push_gen, aw_push_last}),
      .pop       (aw_fire),
      .head_valid(aw_valid),
      .head_data (aw_head),
      .count     (unused_aw_count)
  );

  // at most eight bursts between address handshake and response
  assign m_axi_awvalid = rst_n && aw_valid && b_count != B_FULL;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign m_axi_awid = 4'd0;
  assign m_axi_awaddr = aw_head[AW_WIDTH-1:4];
  assign m_axi_awlen = 8'd7;
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot = AXI_PROT;

  // data channel
  dm_dma_fifo #(
      .WIDTH  (W_WIDTH),
      .DEPTH  (W_DEPTH),
      .COUNT_W(4)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (w_push),
      .push_data ({w_push_last, w_push_data}),
      .pop       (w_fire),
      .head_valid(w_valid),
      .head_data (w_head),
      .count     (unused_w_count)
  );

  assign m_axi_wvalid = rst_n && w_valid;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign m_axi_wdata = w_head[63:0];
  assign m_axi_wlast = w_head[64];
  assign m_axi_wstrb = 8'hff;

  // response tags in burst order
  dm_dma_fifo #(
      .WIDTH  (TAG_WIDTH),
      .DEPTH  (B_DEPTH),
      .COUNT_W(4)
  ) u_b_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_fire),
      .push_data (aw_head[3:0]),
      .pop       (b_fire),
      .head_valid(b_valid),
      .head_data (b_head),
      .count     (b_count)
  );

  assign m_axi_bready = rst_n;
  assign b_fire = m_axi_bvalid && m_axi_bready && b_valid;
  assign resp_valid = b_fire;
  assign resp_ring = b_head[3:2];
  assign resp_gen = b_head[1];
  assign resp_last = b_head[0];
  assign resp_code = m_axi_bresp;
  assign unused_bid = ^m_axi_bid;

endmodule

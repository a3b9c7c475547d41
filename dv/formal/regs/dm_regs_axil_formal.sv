module dm_regs_axil_formal (
    input        clk,
    input        rst_n,
    input        s_axil_awvalid,
    input [16:0] s_axil_awaddr,
    input        s_axil_wvalid,
    input [31:0] s_axil_wdata,
    input [ 3:0] s_axil_wstrb,
    input        s_axil_bready,
    input        s_axil_arvalid,
    input [16:0] s_axil_araddr,
    input        s_axil_rready,
    input        cm_ready,
    input [31:0] cm_rdata,
    input        reg_wr_hit,
    input        reg_wr_error,
    input        reg_wr_wait,
    input [31:0] reg_rd_data,
    input        reg_rd_hit
);

  localparam int CODE_WORDS = 13824;
  localparam int CODE_LATENCY = 3;
  localparam int READ_CYCLES = 3;
  localparam int WRITE_CYCLES = 2;

  wire        s_axil_awready;
  wire        s_axil_wready;
  wire        s_axil_bvalid;
  wire [ 1:0] s_axil_bresp;
  wire        s_axil_arready;
  wire        s_axil_rvalid;
  wire [31:0] s_axil_rdata;
  wire [ 1:0] s_axil_rresp;
  wire        cm_valid;
  wire        cm_write;
  wire [13:0] cm_addr;
  wire [31:0] cm_wdata;
  wire        reg_wr_valid;
  wire [14:0] reg_wr_addr;
  wire [31:0] reg_wr_data;
  wire [63:0] reg_wr_index;
  wire        reg_rd_valid;
  wire [14:0] reg_rd_addr;
  logic       cm_rvalid;

  dm_regs_axil dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .sample_index  (64'd0),
      .cm_valid      (cm_valid),
      .cm_ready      (cm_ready),
      .cm_write      (cm_write),
      .cm_addr       (cm_addr),
      .cm_wdata      (cm_wdata),
      .cm_rvalid     (cm_rvalid),
      .cm_rdata      (cm_rdata),
      .reg_wr_valid  (reg_wr_valid),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_index  (reg_wr_index),
      .reg_wr_hit    (reg_wr_hit),
      .reg_wr_error  (reg_wr_error),
      .reg_wr_wait   (reg_wr_wait),
      .reg_rd_valid  (reg_rd_valid),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_hit    (reg_rd_hit)
  );

  // reset in the first cycle
  logic past_valid = 1'b0;
  logic past_rst_n = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst_n <= rst_n;
  end

  assume_reset_first :
  assume property (@(posedge clk) past_valid || !rst_n);

  wire checking = past_valid && past_rst_n && rst_n;
  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire b_fire = s_axil_bvalid && s_axil_bready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;
  wire r_fire = s_axil_rvalid && s_axil_rready;

  // the host holds each request until it is taken
  logic        past_aw_wait;
  logic        past_w_wait;
  logic        past_ar_wait;
  logic [16:0] past_awaddr;
  logic [31:0] past_wdata;
  logic [ 3:0] past_wstrb;
  logic [16:0] past_araddr;
  always_ff @(posedge clk) begin
    past_aw_wait <= rst_n && s_axil_awvalid && !s_axil_awready;
    past_w_wait  <= rst_n && s_axil_wvalid && !s_axil_wready;
    past_ar_wait <= rst_n && s_axil_arvalid && !s_axil_arready;
    past_awaddr  <= s_axil_awaddr;
    past_wdata   <= s_axil_wdata;
    past_wstrb   <= s_axil_wstrb;
    past_araddr  <= s_axil_araddr;
  end

  assume_aw_hold :
  assume property (@(posedge clk) !(checking && past_aw_wait) ||
                   (s_axil_awvalid && s_axil_awaddr == past_awaddr));

  assume_w_hold :
  assume property (@(posedge clk) !(checking && past_w_wait) ||
                   (s_axil_wvalid && s_axil_wdata == past_wdata && s_axil_wstrb == past_wstrb));

  assume_ar_hold :
  assume property (@(posedge clk) !(checking && past_ar_wait) ||
                   (s_axil_arvalid && s_axil_araddr == past_araddr));

  // the code memory answers a read three cycles after its grant
  logic [CODE_LATENCY-1:0] cm_reads;
  always_ff @(posedge clk) begin
    if (!rst_n) cm_reads <= '0;
    else cm_reads <= {cm_reads[CODE_LATENCY-2:0], cm_valid && cm_ready && !cm_write};
  end
  assign cm_rvalid = cm_reads[CODE_LATENCY-1];

  // request and response counts
  logic [2:0] aw_count;
  logic [2:0] w_count;
  logic [2:0] b_count;
  logic [2:0] ar_count;
  logic [2:0] r_count;
  logic       aw_held;
  logic       w_held;
  logic [16:0] aw_addr_held;
  logic [3:0] w_strobe_held;
  logic reg_wr_strobe_ok;
  wire write_paired = (aw_held || aw_fire) && (w_held || w_fire);
  wire [16:0] paired_addr = aw_fire ? s_axil_awaddr : aw_addr_held;
  wire [3:0] paired_strobe = w_fire ? s_axil_wstrb : w_strobe_held;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
      aw_held  <= 1'b0;
      w_held   <= 1'b0;
    end else begin
      aw_count <= aw_count + 3'(aw_fire);
      w_count  <= w_count + 3'(w_fire);
      b_count  <= b_count + 3'(b_fire);
      ar_count <= ar_count + 3'(ar_fire);
      r_count  <= r_count + 3'(r_fire);
      aw_held  <= (aw_held || aw_fire) && !write_paired;
      w_held   <= (w_held || w_fire) && !write_paired;
    end
    if (aw_fire) aw_addr_held <= s_axil_awaddr;
  end

  always_ff @(posedge clk) begin
    if (w_fire) w_strobe_held <= s_axil_wstrb;
    if (write_paired) reg_wr_strobe_ok <= paired_strobe == 4'hf;
  end

  // reset and the first cycle after it
  assert_reset_quiet :
  assert property (@(posedge clk) rst_n ||
                   (!s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                    !s_axil_rvalid && !cm_valid));

  assert_first_cycle :
  assert property (@(posedge clk) !(past_valid && !past_rst_n && rst_n) ||
                   (!s_axil_awready && !s_axil_wready && !s_axil_arready));

  // responses held until taken, with a legal code
  logic       past_b_wait;
  logic       past_r_wait;
  logic [1:0] past_bresp;
  logic [1:0] past_rresp;
  logic [31:0] past_rdata;
  always_ff @(posedge clk) begin
    past_b_wait <= s_axil_bvalid && !s_axil_bready;
    past_r_wait <= s_axil_rvalid && !s_axil_rready;
    past_bresp  <= s_axil_bresp;
    past_rresp  <= s_axil_rresp;
    past_rdata  <= s_axil_rdata;
  end

  assert_b_hold :
  assert property (@(posedge clk) !(checking && past_b_wait) ||
                   (s_axil_bvalid && s_axil_bresp == past_bresp));

  assert_r_hold :
  assert property (@(posedge clk) !(checking && past_r_wait) ||
                   (s_axil_rvalid && s_axil_rresp == past_rresp && s_axil_rdata == past_rdata));

  assert_resp_legal :
  assert property (@(posedge clk) !checking ||
                   ((!s_axil_bvalid || !s_axil_bresp[0]) && (!s_axil_rvalid || !s_axil_rresp[0])));

  // one response per request, one request of each kind at a time
  assert_b_request :
  assert property (@(posedge clk) !checking || !s_axil_bvalid ||
                   (b_count != aw_count && b_count != w_count));

  assert_r_request :
  assert property (@(posedge clk) !checking || !s_axil_rvalid || r_count != ar_count);

  assert_write_count :
  assert property (@(posedge clk) !checking ||
                   (3'(aw_count - b_count) <= 3'd1 && 3'(w_count - b_count) <= 3'd1));

  assert_read_count :
  assert property (@(posedge clk) !checking || 3'(ar_count - r_count) <= 3'd1);

  // register space answers at a fixed latency; a write held in its execute
  // stage by reg_wr_wait is answered from its release
  logic [READ_CYCLES-1:0] register_reads;
  logic                   write_execute;
  logic                   write_released;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      register_reads <= '0;
      write_execute  <= 1'b0;
      write_released <= 1'b0;
    end else begin
      register_reads <= {register_reads[READ_CYCLES-2:0], ar_fire && s_axil_araddr[16]};
      write_execute  <= (write_paired && paired_addr[16]) || (write_execute && reg_wr_wait);
      write_released <= write_execute && !reg_wr_wait;
    end
  end

  assert_register_read :
  assert property (@(posedge clk) !checking || !register_reads[READ_CYCLES-1] || s_axil_rvalid);

  assert_register_write :
  assert property (@(posedge clk) !checking || !write_released || s_axil_bvalid);

  assert_write_execute :
  assert property (@(posedge clk) !checking || reg_wr_valid == (write_execute && !reg_wr_wait &&
                   reg_wr_strobe_ok));

  // code memory port: request held until granted, address in range
  logic        past_cm_wait;
  logic        past_cm_write;
  logic [13:0] past_cm_addr;
  logic [31:0] past_cm_wdata;
  always_ff @(posedge clk) begin
    past_cm_wait  <= cm_valid && !cm_ready;
    past_cm_write <= cm_write;
    past_cm_addr  <= cm_addr;
    past_cm_wdata <= cm_wdata;
  end

  assert_cm_hold :
  assert property (@(posedge clk) !(checking && past_cm_wait) ||
                   (cm_valid && cm_write == past_cm_write && cm_addr == past_cm_addr &&
                    (!cm_write || cm_wdata == past_cm_wdata)));

  assert_cm_range :
  assert property (@(posedge clk) !checking || !cm_valid || cm_addr < CODE_WORDS);

endmodule

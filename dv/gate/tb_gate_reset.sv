module tb_gate_reset;

  localparam int CLOCK_PERIOD = 2222;
  localparam int AXIL_ADDR_W = 17;
  localparam int AXI_ADDR_W = 40;
  localparam int RESET_CYCLES = 8;
  localparam int IDLE_CYCLES = 64;

  logic clk;
  logic rst_n;

  logic [3:0] fe_i;
  logic [3:0] fe_q;
  logic [5:0] fe_agc_gain;

  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;

  logic [3:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;

  logic time_mark;
  logic pps;
  logic irq;

  // netlist, no parameters
  dm_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fe_i          (fe_i),
      .fe_q          (fe_q),
      .fe_agc_gain   (fe_agc_gain),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .time_mark     (time_mark),
      .pps           (pps),
      .irq           (irq)
  );

  // the outputs that the interface specification holds low in reset
  wire [9:0] held_low = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    pps,
    irq
  };

  int errors = 0;

  task automatic check_outputs(string phase, bit in_reset);
    if ($isunknown(held_low)) begin
      $error("%s: control output unknown: %b", phase, held_low);
      errors++;
    end else if (in_reset && held_low != 0) begin
      $error("%s: control output high in reset: %b", phase, held_low);
      errors++;
    end
    if ($isunknown(fe_agc_gain)) begin
      $error("%s: fe_agc_gain unknown: %b", phase, fe_agc_gain);
      errors++;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // every register starts unknown; only the inputs are driven
  initial begin
    rst_n = 1'b0;
    fe_i = 4'd0;
    fe_q = 4'd0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    m_axi_bvalid = 1'b0;
    time_mark = 1'b0;

    #1 $display("control outputs at power-up: %b", held_low);

    // in reset, from the third cycle on
    repeat (3) @(posedge clk);
    for (int cycle = 3; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("reset cycle %0d", cycle), 1'b1);
      @(posedge clk);
    end

    // after reset, with idle inputs
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("cycle %0d after reset", cycle), 1'b0);
    end

    if (errors == 0) begin
      $display("control outputs known from reset: %b", held_low);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

`ifndef TB_ENGINES
`define TB_ENGINES 4
`endif
`ifndef TB_FFT_POINTS
`define TB_FFT_POINTS 16384
`endif
`ifndef TB_DWELLS
`define TB_DWELLS 4
`endif

module tb_top;
  import dm_tb_pkg::*;

  localparam int CLOCK_PERIOD = 2222;
  localparam int ENGINES = `TB_ENGINES;
  localparam int FFT_POINTS = `TB_FFT_POINTS;
  localparam int DWELLS = `TB_DWELLS;
  localparam int AXIL_ADDR_W = 17;
  localparam int AXI_ADDR_W = 40;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // the bound checkers power up in the same random state as the core, so they
  // stay off until the reset pin has reached the core through its two flops
  initial begin
    $assertoff(0, dut);
    repeat (3) @(posedge clk);
    $asserton(0, dut);
  end

  // front end
  logic [3:0] fe_i;
  logic [3:0] fe_q;
  logic [5:0] fe_agc_gain;

  // register slave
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

  // record master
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

  // a gate netlist has its parameters built in
`ifdef TB_NETLIST
  dm_top dut (
`else
  dm_top #(
      .ENGINES   (ENGINES),
      .FFT_POINTS(FFT_POINTS),
      .DWELLS    (DWELLS)
  ) dut (
`endif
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

  fe_driver front_end (
      .clk        (clk),
      .rst_n      (rst_n),
      .fe_i       (fe_i),
      .fe_q       (fe_q),
      .fe_agc_gain(fe_agc_gain)
  );

  axil_host #(
      .ADDR_WIDTH(AXIL_ADDR_W)
  ) host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .bresp  (s_axil_bresp),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .irq    (irq)
  );

  axi_mem #(
      .ADDR_WIDTH(AXI_ADDR_W)
  ) memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready)
  );

  time_mark_source #(
      .CLOCK_PERIOD(CLOCK_PERIOD)
  ) marks (
      .clk      (clk),
      .time_mark(time_mark)
  );

  // outputs held low in reset; the check starts once the reset has passed the
  // reset synchronizer and the output registers
  localparam int RESET_ASSERT_CYCLES = 3;
  int reset_low_cycles;
  always @(posedge clk) reset_low_cycles <= rst_n ? 0 : reset_low_cycles + 1;

  property p_reset_quiet;
    @(posedge clk) !rst_n && reset_low_cycles >= RESET_ASSERT_CYCLES |-> !s_axil_awready && !s_axil_wready &&
        !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready &&
        !pps && !irq;
  endproperty
  a_reset_quiet :
  assert property (p_reset_quiet)
  else fail("an output that must be low in reset is high while rst_n is low");

  property p_outputs_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown({fe_agc_gain, pps, irq, m_axi_awvalid, m_axi_wvalid});
  endproperty
  a_outputs_known :
  assert property (p_outputs_known)
  else fail("a control output is unknown out of reset");

  // watchdog
  longint unsigned max_cycles;
  always @(posedge clk) begin
    if (cycle > max_cycles) fail($sformatf("watchdog: no verdict after %0d cycles", max_cycles));
  end

  // the reference model sees the input register of every edge
  bit model_running;
  always @(posedge clk) begin
    if (model_running) model_fe_edge(longint'(cycle + 1), int'({fe_i, fe_q}), 0);
  end

  // the core sees the release through two flops, so edge 0 of the alignment
  // is the third edge after the pin rises
  longint release_edge;

  task automatic reset_for(input int cycles);
    @(negedge clk);
    /* verilator lint_off ZERODLY */
    #(urandom_range_int(1, CLOCK_PERIOD - 2));
    /* verilator lint_on ZERODLY */
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    release_edge = longint'(cycle + 3);
    model_fe_release(release_edge);
  endtask

  // core reset ends two or three cycles after the pin
  task automatic wait_core_out_of_reset();
    repeat (3) @(posedge clk);
  endtask

  // the gain word against the model's AGC in every cycle while a test asks for it
  bit gain_check;
  longint gain_checked;
  int gain_lowest;
  always @(negedge clk) begin
    if (gain_check && rst_n) begin
      if (int'(fe_agc_gain) != model_fe_gain(longint'(cycle))) begin
        fail($sformatf("fe_agc_gain %0d in cycle %0d, model %0d", fe_agc_gain, cycle, model_fe_gain(longint'(cycle))));
      end
      if (int'(fe_agc_gain) < gain_lowest) gain_lowest <= int'(fe_agc_gain);
      gain_checked <= gain_checked + 1;
    end
  end

  string test_name;
  int seed;
  string cases_dir;

  `include "scoreboard.svh"
  `include "tests.svh"

  initial begin
    test_name = plusarg_string("test", "reset_values");
    gain_lowest = 63;
    seed = plusarg_int("seed", 1);
    void'($urandom(seed));
    max_cycles = longint'(plusarg_int("max_cycles", 3000000));
    cases_dir = plusarg_string("cases", "dv/tests/cases");

    void'(fe_init(longint'(seed)));
    if (fe_load_codes({cases_dir, "/standin_codes.hex"}) < 0) fail("stand-in codes not loaded");
    if (fe_load_secondary({cases_dir, "/standin_secondary.hex"}) < 0) fail("secondary codes not loaded");

    $display("tb_top: test %s seed %0d", test_name, seed);
    run_test(test_name);
    if (failures == 0) pass();
    $finish;
  end

endmodule

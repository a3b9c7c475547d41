module dm_codemem_formal #(
    parameter int ENGINES = 4
) (
    input                  clk,
    input                  rst_n,
    input [   ENGINES-1:0] s_eng_valid,
    input [14*ENGINES-1:0] s_eng_addr,
    input                  s_acq_valid,
    input [          13:0] s_acq_addr,
    input                  cm_valid,
    input                  cm_write,
    input [          13:0] cm_addr,
    input [          31:0] cm_wdata
);

  localparam int LATENCY = 3;
  localparam int BURST_REQUESTS = 16;
  localparam int BURST_BOUND = 70;

  wire [   ENGINES-1:0] s_eng_ready;
  wire [   ENGINES-1:0] s_eng_rvalid;
  wire [32*ENGINES-1:0] s_eng_rdata;
  wire                  s_acq_ready;
  wire                  s_acq_rvalid;
  wire [          31:0] s_acq_rdata;
  wire                  cm_ready;
  wire                  cm_rvalid;
  wire [          31:0] cm_rdata;

  dm_codemem #(
      .ENGINES(ENGINES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_eng_valid (s_eng_valid),
      .s_eng_ready (s_eng_ready),
      .s_eng_addr  (s_eng_addr),
      .s_eng_rvalid(s_eng_rvalid),
      .s_eng_rdata (s_eng_rdata),
      .s_acq_valid (s_acq_valid),
      .s_acq_ready (s_acq_ready),
      .s_acq_addr  (s_acq_addr),
      .s_acq_rvalid(s_acq_rvalid),
      .s_acq_rdata (s_acq_rdata),
      .cm_valid    (cm_valid),
      .cm_ready    (cm_ready),
      .cm_write    (cm_write),
      .cm_addr     (cm_addr),
      .cm_wdata    (cm_wdata),
      .cm_rvalid   (cm_rvalid),
      .cm_rdata    (cm_rdata)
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

  // clients hold a request until it is granted; the grants do not depend on
  // the addresses, so only the valids are held
  logic [ENGINES-1:0] past_eng_wait;
  logic past_acq_wait;
  logic past_cm_wait;
  logic past_cm_write;
  always_ff @(posedge clk) begin
    past_eng_wait <= s_eng_valid & ~s_eng_ready & {ENGINES{rst_n}};
    past_acq_wait <= rst_n && s_acq_valid && !s_acq_ready;
    past_cm_wait  <= rst_n && cm_valid && !cm_ready;
    past_cm_write <= cm_write;
  end

  assume_acq_hold :
  assume property (@(posedge clk) !(checking && past_acq_wait) || s_acq_valid);

  assume_cm_hold :
  assume property (@(posedge clk) !(checking && past_cm_wait) || (cm_valid && cm_write == past_cm_write));

  wire acq_take = s_acq_valid && s_acq_ready;
  wire cm_read = cm_valid && cm_ready && !cm_write;

  // one grant per cycle, and the memory never idles while a request waits
  assert_one_grant :
  assert property (@(posedge clk) ((s_eng_ready & (s_eng_ready - 1'b1)) == '0) &&
                   !((|s_eng_ready) && (s_acq_ready || cm_ready)) && !(s_acq_ready && cm_ready));

  assert_no_grant_in_reset :
  assert property (@(posedge clk) rst_n || (s_eng_ready == '0 && !s_acq_ready && !cm_ready));

  assert_work_conserving :
  assert property (@(posedge clk) !checking || !(|s_eng_valid || s_acq_valid || cm_valid) ||
                   (|(s_eng_valid & s_eng_ready) || acq_take || cm_valid && cm_ready));

  // responses three cycles after the grant, on the port that asked
  logic [LATENCY-1:0] acq_reads;
  logic [LATENCY-1:0] cm_reads;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acq_reads <= '0;
      cm_reads  <= '0;
    end else begin
      acq_reads <= {acq_reads[LATENCY-2:0], acq_take};
      cm_reads  <= {cm_reads[LATENCY-2:0], cm_read};
    end
  end

  assert_acq_latency :
  assert property (@(posedge clk) !checking || s_acq_rvalid == acq_reads[LATENCY-1]);

  assert_cm_latency :
  assert property (@(posedge clk) !checking || cm_rvalid == cm_reads[LATENCY-1]);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    wire take = s_eng_valid[e] && s_eng_ready[e];
    logic [LATENCY-1:0] reads;
    logic [2:0] wait_cycles;
    logic [7:0] run_age;
    logic [4:0] run_accepts;

    assume_hold :
    assume property (@(posedge clk) !(checking && past_eng_wait[e]) || s_eng_valid[e]);

    always_ff @(posedge clk) begin
      if (!rst_n) reads <= '0;
      else reads <= {reads[LATENCY-2:0], take};
      if (!rst_n || !s_eng_valid[e] || take) wait_cycles <= '0;
      else wait_cycles <= wait_cycles + 1'b1;
      // age and accepts within a run of back-to-back requests, up to a burst
      if (!rst_n || !s_eng_valid[e]) begin
        run_age     <= '0;
        run_accepts <= '0;
      end else if (run_accepts != 5'(BURST_REQUESTS)) begin
        run_age     <= run_age + 1'b1;
        run_accepts <= run_accepts + 5'(take);
      end
    end

    assert_latency :
    assert property (@(posedge clk) !checking || s_eng_rvalid[e] == reads[LATENCY-1]);

    assert_wait :
    assert property (@(posedge clk) !checking || wait_cycles < 3'(ENGINES));

    assert_pace :
    assert property (@(posedge clk) !checking || !take || run_accepts == 5'(BURST_REQUESTS) ||
                     run_age < 8'(ENGINES) * (8'(run_accepts) + 8'd1));

    // the last of a burst of sixteen requests per engine is served within the bound
    assert_burst :
    assert property (@(posedge clk) !checking || !take || run_accepts != 5'(BURST_REQUESTS - 1) ||
                     int'(run_age) + LATENCY < BURST_BOUND);
  end

endmodule

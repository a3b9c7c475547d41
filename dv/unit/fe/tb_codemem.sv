`ifndef TB_ENGINES
`define TB_ENGINES 4
`endif

module tb_codemem;

  parameter ENGINES = `TB_ENGINES;
  localparam CLIENTS = ENGINES + 2;
  localparam ACQ = ENGINES;
  localparam FIRMWARE = ENGINES + 1;
  localparam WORDS = 13824;
  localparam LATENCY = 3;
  localparam BURST_BOUND = 70;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [ENGINES-1:0] s_eng_valid;
  logic [ENGINES-1:0] s_eng_ready;
  logic [14*ENGINES-1:0] s_eng_addr;
  logic [ENGINES-1:0] s_eng_rvalid;
  logic [32*ENGINES-1:0] s_eng_rdata;
  logic s_acq_valid;
  logic s_acq_ready;
  logic [13:0] s_acq_addr;
  logic s_acq_rvalid;
  logic [31:0] s_acq_rdata;
  logic cm_valid;
  logic cm_ready;
  logic cm_write;
  logic [13:0] cm_addr;
  logic [31:0] cm_wdata;
  logic cm_rvalid;
  logic [31:0] cm_rdata;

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

  always #1 clk = ~clk;

  // reference memory, written in the cycle of the firmware handshake
  logic [31:0] memory[0:WORDS-1];
  bit known[0:WORDS-1];

  typedef struct {
    longint cycle;
    logic [31:0] data;
    bit check_data;
  } response_t;

  response_t expected[CLIENTS][$];
  longint cycle = 0;
  bit in_reset = 0;
  always @(posedge clk) in_reset <= !rst_n;
  int errors = 0;
  int responses = 0;
  int grants[CLIENTS];
  bit last_was_firmware = 0;
  int last_engine = ENGINES - 1;
  int alternations = 0;

  // request drivers
  bit pending[CLIENTS];
  logic [13:0] address[CLIENTS];
  bit write_flag;
  logic [31:0] write_data;
  int rate[CLIENTS];
  bit burst_mode = 0;
  int burst_left[ENGINES];
  bit taken[CLIENTS];
  int preload = WORDS;
  int waited[ENGINES];
  int checked_data = 0;
  longint burst_start = -1;
  longint burst_last = 0;
  int burst_responses = 0;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      s_eng_valid[e] = pending[e];
      s_eng_addr[14*e+:14] = address[e];
    end
    s_acq_valid = pending[ACQ];
    s_acq_addr = address[ACQ];
    cm_valid = pending[FIRMWARE];
    cm_addr = address[FIRMWARE];
    cm_write = write_flag;
    cm_wdata = write_data;
  end

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("tb_codemem: FAIL cycle %0d %s", cycle, text);
  endtask

  function automatic logic [13:0] pick_address();
    int r = $urandom_range(0, 99);
    if (r < 3) return 14'($urandom_range(WORDS, 16383));
    if (r < 20) return 14'($urandom_range(0, 15));
    return 14'($urandom_range(0, WORDS - 1));
  endfunction

  // handshakes and responses, seen at the rising edge
  always @(posedge clk) begin
    logic [CLIENTS-1:0] valid;
    logic [CLIENTS-1:0] ready;
    logic [CLIENTS-1:0] rvalid;
    logic [31:0] rdata[CLIENTS];
    cycle++;
    valid  = {cm_valid, s_acq_valid, s_eng_valid};
    ready  = {cm_ready, s_acq_ready, s_eng_ready};
    rvalid = {cm_rvalid, s_acq_rvalid, s_eng_rvalid};
    for (int e = 0; e < ENGINES; e++) rdata[e] = s_eng_rdata[32*e+:32];
    rdata[ACQ] = s_acq_rdata;
    rdata[FIRMWARE] = cm_rdata;

    if (!rst_n) begin
      // the synchronous reset clears the response pipeline at its first edge
      if (ready != 0) fail("ready during reset");
      if (rvalid != 0 && in_reset) fail("response during reset");
      for (int c = 0; c < CLIENTS; c++) expected[c].delete();
      last_was_firmware = 0;
      last_engine = ENGINES - 1;
      for (int e = 0; e < ENGINES; e++) waited[e] = 0;
    end else begin
      if ($countones(valid & ready) > 1) fail("two grants in one cycle");
      if (s_eng_valid != 0) begin
        int want;
        want = -1;
        for (int k = 1; k <= ENGINES && want < 0; k++) begin
          if (s_eng_valid[(last_engine+k)%ENGINES]) want = (last_engine + k) % ENGINES;
        end
        if (s_eng_ready != ENGINES'(1) << want)
          fail($sformatf("engine grant %b, round-robin wants engine %0d", s_eng_ready, want));
        last_engine = want;
      end
      for (int e = 0; e < ENGINES; e++) begin
        waited[e] = (valid[e] && !ready[e]) ? waited[e] + 1 : 0;
        if (waited[e] > ENGINES - 1) fail($sformatf("engine %0d waited %0d cycles", e, waited[e]));
      end
      if ((ready & ~valid) != 0) fail("ready without valid");
      if (s_eng_valid != 0 && (ready[FIRMWARE] || ready[ACQ])) fail("engine request passed over");
      if (s_eng_valid == 0 && (valid[ACQ] || valid[FIRMWARE]) && (ready & valid) == 0)
        fail("idle cycle with a request waiting");
      if (s_eng_valid == 0 && valid[ACQ] && valid[FIRMWARE]) begin
        alternations++;
        if (ready[FIRMWARE] == last_was_firmware)
          fail("acquisition and firmware did not alternate");
      end
      if (s_eng_valid == 0 && ready[ACQ] && valid[ACQ]) last_was_firmware = 0;
      if (s_eng_valid == 0 && ready[FIRMWARE] && valid[FIRMWARE]) last_was_firmware = 1;

      for (int c = 0; c < CLIENTS; c++) begin
        if (rvalid[c]) begin
          responses++;
          if (expected[c].size() == 0) begin
            fail($sformatf("client %0d response without request", c));
          end else begin
            response_t r;
            r = expected[c].pop_front();
            if (r.cycle != cycle)
              fail($sformatf("client %0d response at %0d, due %0d", c, cycle, r.cycle));
            if (r.check_data) checked_data++;
            if (r.check_data && rdata[c] !== r.data)
              fail($sformatf("client %0d data %h wanted %h", c, rdata[c], r.data));
          end
        end
      end

      if (burst_mode && burst_start < 0 && s_eng_valid == {ENGINES{1'b1}}) burst_start = cycle;
      if (burst_mode && burst_start >= 0) begin
        burst_responses += $countones(s_eng_rvalid);
        if (s_eng_rvalid != 0) burst_last = cycle - burst_start + 1;
      end

      for (int c = 0; c < CLIENTS; c++) begin
        if (valid[c] && ready[c]) begin
          taken[c] = 1;
          grants[c]++;
          if (c == FIRMWARE && write_flag) begin
            if (address[c] < WORDS) begin
              memory[address[c]] = write_data;
              known[address[c]]  = 1;
            end
          end else begin
            response_t r;
            r.cycle = cycle + LATENCY;
            r.check_data = (address[c] >= WORDS) || known[address[c]];
            r.data = (address[c] >= WORDS) ? 32'd0 : memory[address[c]];
            expected[c].push_back(r);
          end
        end
      end
    end
  end

  // new requests after the edge; a request stays until it is taken
  always @(negedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (taken[c]) pending[c] = 0;
      taken[c] = 0;
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (!pending[c]) begin
        if (burst_mode && c < ENGINES) begin
          if (burst_left[c] > 0) begin
            burst_left[c]--;
            pending[c] = 1;
            address[c] = 14'($urandom_range(0, WORDS - 1));
          end
        end else if (c == FIRMWARE && preload < WORDS) begin
          pending[c] = 1;
          address[c] = 14'(preload);
          write_flag = 1;
          write_data = $urandom;
          preload++;
        end else if (!burst_mode && int'($urandom_range(0, 99)) < rate[c]) begin
          pending[c] = 1;
          address[c] = pick_address();
          if (c == FIRMWARE) begin
            write_flag = ($urandom_range(0, 2) != 0);
            write_data = $urandom;
          end
        end
      end
    end
  end

  task automatic set_rates(int engine_rate, int acq_rate, int firmware_rate);
    for (int e = 0; e < ENGINES; e++) rate[e] = engine_rate;
    rate[ACQ] = acq_rate;
    rate[FIRMWARE] = firmware_rate;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int w = 0; w < WORDS; w++) known[w] = 0;
    set_rates(0, 0, 0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n   = 1;

    // load every word through the firmware port
    preload = 0;
    while (preload < WORDS) @(posedge clk);

    // mixed traffic at several loads
    set_rates(10, 40, 40);
    repeat (4000) @(posedge clk);
    set_rates(30, 80, 80);
    repeat (4000) @(posedge clk);
    set_rates(3, 100, 100);
    repeat (4000) @(posedge clk);

    // reset in mid-traffic, then an access in the first cycle after it
    set_rates(30, 60, 60);
    repeat (500) @(posedge clk);
    @(negedge clk);
    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    repeat (2000) @(posedge clk);

    // 16 fetches at once from every engine, 64 in the full build
    set_rates(0, 0, 0);
    repeat (20) @(posedge clk);
    burst_mode = 1;
    for (int e = 0; e < ENGINES; e++) burst_left[e] = 16;
    repeat (200) @(posedge clk);
    burst_mode = 0;
    $display("tb_codemem: %0d fetches served, the last in cycle %0d of the burst", burst_responses,
             burst_last);
    if (burst_responses != 16 * ENGINES || burst_last > BURST_BOUND) fail("burst bound missed");
    repeat (20) @(posedge clk);

    for (int c = 0; c < CLIENTS; c++) begin
      if (grants[c] < 100) fail($sformatf("client %0d granted only %0d times", c, grants[c]));
      if (expected[c].size() != 0) fail($sformatf("client %0d responses outstanding", c));
    end
    if (alternations < 100) fail("too few contended cycles");
    if (checked_data < 8000) fail($sformatf("only %0d responses compared", checked_data));
    $display("tb_codemem: %0d responses (%0d compared), %0d contended cycles, %0d errors",
             responses, checked_data, alternations, errors);
    if (errors == 0) $display("TEST PASSED");
    if (errors != 0) $error("tb_codemem failed");
    $finish;
  end

endmodule

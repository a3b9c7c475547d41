`ifndef TB_SOURCES
`define TB_SOURCES 2
`endif

module tb_rec_mux;

  localparam int SOURCES = `TB_SOURCES;
  localparam int MAX_BEATS = 16;
  localparam int WATCHDOG = 20000;

  // settings
  string mode;
  int    traffic_cycles;
  int    ready_pct;
  int    gap_pct;
  int    start_pct;

  logic clk = 1'b0;
  logic rst_n;
  logic [SOURCES-1:0] s_valid;
  wire [SOURCES-1:0] s_ready;
  logic [64*SOURCES-1:0] s_data;
  logic [SOURCES-1:0] s_last;
  wire m_valid;
  logic m_ready;
  wire [63:0] m_data;
  wire m_last;

  always #1 clk = ~clk;

  dm_rec_mux #(
      .SOURCES(SOURCES)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .s_last (s_last),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .m_last (m_last)
  );

  longint cycle;
  int failures;
  bit finished;

  task automatic fail(input string reason);
    failures++;
    if (!finished) begin
      finished = 1;
      $display("TEST FAILED: cycle %0d: %s", cycle, reason);
      $fatal(1, "%s", reason);
    end
  endtask

  function automatic bit chance(input int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  // sources
  logic [63:0] to_send    [SOURCES] [$];
  int          left       [SOURCES];
  int          made       [SOURCES];
  bit          traffic_on;

  task automatic make_record(input int source);
    int beats = $urandom_range(MAX_BEATS, 1);
    for (int b = 0; b < beats; b++)
      to_send[source].push_back({4'(source), 12'(made[source]), 8'(b), 8'(beats), $urandom()});
    left[source] = beats;
    made[source]++;
  endtask

  // model: the order of acceptance, whole records, round-robin between them
  logic   [63:0] expected         [      $];
  bit            model_open;
  int            model_owner;
  int            model_last_grant;
  int            accepted_beats   [SOURCES];
  int            records_in       [SOURCES];
  longint        records_out;
  longint        beats_out;
  longint        first_out;
  longint        last_out;
  longint        idle_out;

  task automatic model_accept(input logic [SOURCES-1:0] fire);
    int source;
    int count = 0;
    for (int i = 0; i < SOURCES; i++) if (fire[i]) count++;
    if (count == 0) return;
    if (count > 1) fail("two sources accepted in one cycle");
    for (int i = 0; i < SOURCES; i++) if (fire[i]) source = i;

    if (model_open) begin
      if (source != model_owner)
        fail($sformatf("source %0d accepted inside a record of source %0d", source, model_owner));
    end else begin
      // every source between the last grant and this one must have been idle
      for (int step = 1; step < SOURCES; step++) begin
        int other = (model_last_grant + step) % SOURCES;
        if (other == source) break;
        if (s_valid[other])
          fail($sformatf(
               "source %0d granted while source %0d waited, last grant %0d",
               source,
               other,
               model_last_grant
               ));
      end
      model_owner = source;
      model_last_grant = source;
      records_in[source]++;
    end
    model_open = !s_last[source];

    if (to_send[source].size() == 0) begin
      fail($sformatf("source %0d accepted with nothing sent", source));
      return;
    end
    if (s_data[64*source+:64] !== to_send[source][0])
      fail($sformatf(
           "source %0d beat %h, driven %h", source, s_data[64*source+:64], to_send[source][0]));
    expected.push_back(to_send[source].pop_front());
    accepted_beats[source]++;
  endtask

  task automatic model_output(input bit fire);
    logic [63:0] want;
    if (!fire) return;
    if (first_out < 0) first_out = cycle;
    if (expected.size() == 0) begin
      fail($sformatf("output beat %h with nothing accepted", m_data));
      return;
    end
    want = expected.pop_front();
    if (m_data !== want) fail($sformatf("output beat %h, model %h", m_data, want));
    if (m_last !== (want[47:40] + 8'd1 == want[39:32]))
      fail($sformatf("output last %0b on beat %h", m_last, m_data));
    beats_out++;
    last_out = cycle;
    if (m_last) records_out++;
  endtask

  task automatic drive_sources(input logic [SOURCES-1:0] fire);
    for (int s = 0; s < SOURCES; s++) begin
      if (fire[s]) left[s]--;
      if (left[s] == 0 && traffic_on && chance(start_pct)) make_record(s);
      if (fire[s] || !s_valid[s]) begin
        if (left[s] > 0 && !chance(gap_pct)) begin
          s_valid[s] <= 1'b1;
          s_data[64*s+:64] <= to_send[s][0];
          s_last[s] <= left[s] == 1;
        end else begin
          s_valid[s] <= 1'b0;
          s_data[64*s+:64] <= {$urandom(), $urandom()};
          s_last[s] <= 1'($urandom());
        end
      end
    end
  endtask

  always @(posedge clk) begin
    logic [SOURCES-1:0] fire;
    bit out_fire;

    cycle++;
    fire = s_valid & s_ready;
    out_fire = m_valid && m_ready;
    if (!rst_n) begin
      if (m_valid || s_ready != '0) fail("valid or ready in reset");
    end else begin
      model_accept(fire);
      model_output(out_fire);
      drive_sources(fire);
      m_ready <= chance(ready_pct);
    end
  end

  function automatic bit sources_idle();
    for (int s = 0; s < SOURCES; s++) if (left[s] != 0) return 0;
    return 1;
  endfunction

  initial begin
    mode = "random";
    void'($value$plusargs("mode=%s", mode));
    traffic_cycles = 30000;
    void'($value$plusargs("cycles=%d", traffic_cycles));
    cycle = 0;
    failures = 0;
    finished = 0;
    first_out = -1;
    model_open = 0;
    model_last_grant = 0;
    rst_n = 1'b0;
    s_valid = '0;
    s_last = '0;
    s_data = '0;
    m_ready = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      left[s] = 0;
      made[s] = 0;
    end

    case (mode)
      // random gaps and backpressure
      "random": begin
        ready_pct = 60;
        gap_pct   = 20;
        start_pct = 30;
      end
      // every source always waiting and the output never stalls
      "full": begin
        ready_pct = 100;
        gap_pct   = 0;
        start_pct = 100;
      end
      // every source always waiting behind a stalling output
      "all": begin
        ready_pct = 60;
        gap_pct   = 0;
        start_pct = 100;
      end
      default: fail({"unknown mode ", mode});
    endcase

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic_on = 1;
    while (cycle < traffic_cycles) @(posedge clk);

    // drain
    traffic_on = 0;
    gap_pct = 0;
    ready_pct = 100;
    while (!(sources_idle() && expected.size() == 0 && !m_valid)) begin
      @(posedge clk);
      if (cycle > traffic_cycles + WATCHDOG) fail("watchdog: the sources did not drain");
    end

    for (int s = 0; s < SOURCES; s++) begin
      if (to_send[s].size() != 0) fail($sformatf("source %0d: beats left unsent", s));
      if (records_in[s] != made[s])
        fail($sformatf("source %0d: %0d records made, %0d accepted", s, made[s], records_in[s]));
      if (records_in[s] == 0) fail($sformatf("source %0d: no record", s));
      $display("source %0d: %0d records, %0d beats", s, made[s], accepted_beats[s]);
    end
    if (records_out != made.sum()) fail("records on the output differ from the records made");
    idle_out = last_out - first_out + 1 - beats_out;
    $display("output: %0d records, %0d beats in %0d cycles, %0d cycles without a beat",
             records_out, beats_out, last_out - first_out + 1, idle_out);
    if (mode == "full" && idle_out != 0) fail("bubble on the output with every source waiting");

    // with every source waiting at every record start, the grants go strictly in turn
    if (mode == "full" || mode == "all") begin
      int fewest;
      int most;
      fewest = made[0];
      most = made[0];
      foreach (made[s]) begin
        if (made[s] < fewest) fewest = made[s];
        if (made[s] > most) most = made[s];
      end
      if (most - fewest > 1) fail($sformatf("records per source range from %0d to %0d", fewest, most));
    end
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

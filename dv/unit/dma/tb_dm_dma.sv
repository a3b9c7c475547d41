module tb_dm_dma;

  localparam int PORTS = 6;
  localparam int RINGS = 4;
  localparam int BURST_BEATS = 8;
  localparam int HISTORY = 6;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [1:0]  ring;
    logic [31:0] index;
    logic [31:0] seq;
    logic        drop;
    logic        gen;
  } alloc_t;

  typedef struct packed {
    logic [1:0]  ring;
    logic        gen;
    logic        last;
    logic [31:0] index;
  } tag_t;

  typedef struct packed {
    longint     due;
    logic [1:0] resp;
  } response_t;

  // settings
  string mode;
  int    traffic_cycles;
  int    error_pct;
  int    aw_ready_pct;
  int    w_ready_pct;
  int    b_latency_max;
  int    consume_pct;
  int    start_pm       [PORTS];
  bit    first_access;
  int    burst_period;
  int    beat_gap_pct;
  int    resets_planned;
  bit    random_enable;
  bit    random_coal;
  longint stall_until;

  // clock, reset and stimulus
  logic clk = 1'b0;
  logic rst_n;
  logic sample_valid;
  logic [PORTS-1:0] src_valid;
  logic [63:0] src_data[PORTS];
  logic [PORTS-1:0] src_last;
  wire [PORTS-1:0] src_ready;
  logic [111:0] ring_base;
  logic [19:0] ring_size;
  logic [3:0] ring_enable;
  logic [3:0] ring_restart;
  logic [127:0] ring_cons;
  logic [63:0] coal_count;
  logic [127:0] coal_time;
  logic [3:0] coal_clear;
  wire [127:0] ring_prod;
  wire [127:0] ring_alloc;
  wire [127:0] ring_drops;
  wire [3:0] ring_halted;
  wire [3:0] ring_stopped;
  wire [127:0] ring_fail;
  wire [7:0] ring_resp;
  wire [3:0] irq_coal_set;
  wire [3:0] irq_halt_set;
  wire m_axi_awvalid;
  logic m_axi_awready;
  wire [3:0] m_axi_awid;
  wire [39:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_wvalid;
  logic m_axi_wready;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid;
  wire m_axi_bready;
  logic [1:0] m_axi_bresp;

  always #1 clk = ~clk;

  dm_dma dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sample_valid    (sample_valid),
      .s_meas_valid    (src_valid[0]),
      .s_meas_ready    (src_ready[0]),
      .s_meas_data     (src_data[0]),
      .s_meas_last     (src_last[0]),
      .s_dump_valid    (src_valid[1]),
      .s_dump_ready    (src_ready[1]),
      .s_dump_data     (src_data[1]),
      .s_dump_last     (src_last[1]),
      .s_acq_valid     (src_valid[2]),
      .s_acq_ready     (src_ready[2]),
      .s_acq_data      (src_data[2]),
      .s_acq_last      (src_last[2]),
      .s_trk_evt_valid (src_valid[3]),
      .s_trk_evt_ready (src_ready[3]),
      .s_trk_evt_data  (src_data[3]),
      .s_trk_evt_last  (src_last[3]),
      .s_time_evt_valid(src_valid[4]),
      .s_time_evt_ready(src_ready[4]),
      .s_time_evt_data (src_data[4]),
      .s_time_evt_last (src_last[4]),
      .s_chan_evt_valid(src_valid[5]),
      .s_chan_evt_ready(src_ready[5]),
      .s_chan_evt_data (src_data[5]),
      .s_chan_evt_last (src_last[5]),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_enable     (ring_enable),
      .ring_restart    (ring_restart),
      .ring_cons       (ring_cons),
      .coal_count      (coal_count),
      .coal_time       (coal_time),
      .coal_clear      (coal_clear),
      .ring_prod       (ring_prod),
      .ring_alloc      (ring_alloc),
      .ring_drops      (ring_drops),
      .ring_halted     (ring_halted),
      .ring_stopped    (ring_stopped),
      .ring_fail       (ring_fail),
      .ring_resp       (ring_resp),
      .irq_coal_set    (irq_coal_set),
      .irq_halt_set    (irq_halt_set),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (4'd0),
      .m_axi_bresp     (m_axi_bresp)
  );

  // allocation instants are taken from the allocator; the model checks that each one is legal
  wire [3:0] alloc_tap = dut.ring_alloc_pulse;

  // ------------------------------------------------------------------
  // bookkeeping shared by the model, the memory and the firmware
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

  function automatic int record_beats(input int port);
    return port == 1 ? 16 : 8;
  endfunction

  function automatic int port_ring(input int port);
    return port >= 3 ? 3 : port;
  endfunction

  function automatic int slot_bytes(input int ring);
    return ring == 1 ? 128 : 64;
  endfunction

  // configuration chosen by the test
  logic [27:0] cfg_base   [RINGS];
  int          cfg_k      [RINGS];
  bit          cfg_enable [RINGS];
  int          cfg_thresh [RINGS];
  int          cfg_timeout[RINGS];

  function automatic longint ring_slots(input int ring);
    return 64'd1 << (cfg_k[ring] > 16 ? 16 : cfg_k[ring]);
  endfunction

  // ------------------------------------------------------------------
  // sources
  logic [63:0] sent[PORTS][$];
  int          sent_records  [PORTS];
  int          resolved      [PORTS];
  longint      written       [PORTS];
  int          src_beat      [PORTS];
  bit          src_active    [PORTS];
  int          src_burst_left[PORTS];
  bit          traffic_on;
  int          first_now     [RINGS];

  task automatic make_record(input int port);
    int beats = record_beats(port);
    int number = sent_records[port];
    logic [63:0] word;
    for (int w = 0; w < beats; w++) begin
      word = {$urandom(), $urandom()};
      if (w == 0) begin
        word[3:0]   = (port == 5) ? 4'd5 : (port >= 3) ? 4'd4 : 4'(port + 1);
        word[7:4]   = 4'd0;
        word[8]     = 1'b0;
        word[31:16] = number[15:0];
        word[63:32] = 32'd0;
      end else if (w == 1) begin
        word[63:60] = 4'(port);
        word[59:32] = 28'(number);
      end
      sent[port].push_back(word);
    end
    sent_records[port]++;
  endtask

  // ------------------------------------------------------------------
  // ring model
  logic [31:0] m_alloc     [RINGS];
  logic [31:0] m_prod      [RINGS];
  logic [31:0] m_seq       [RINGS];
  bit          m_pending   [RINGS];
  bit          m_halted    [RINGS];
  bit          m_gen       [RINGS];
  logic [31:0] m_fail      [RINGS];
  logic [ 1:0] m_resp      [RINGS];
  int          m_inflight  [RINGS];
  longint      m_lost      [RINGS];
  longint      m_inferred  [RINGS];
  longint      m_dut_events[RINGS];
  longint      m_published [RINGS];
  int          coal_cnt    [RINGS];
  longint      coal_timer  [RINGS];
  bit          coal_fired  [RINGS];
  longint      coal_sets   [RINGS];
  longint      halts       [RINGS];
  longint      restarts_seen[RINGS];
  longint      drop_flags  [RINGS];

  alloc_t allocated[$];
  tag_t   tags[$];
  alloc_t bus_record;
  int     bus_units_left;
  int     bus_unit;
  int     bus_record_port;
  int     bus_record_number;
  longint drops_base[RINGS];
  logic [63:0] pub_words[longint][$];

  // histories, entry k holds the value of cycle t-1-k at step t
  logic [31:0] hist_alloc  [HISTORY][RINGS];
  logic [31:0] hist_cons   [HISTORY][RINGS];
  bit          hist_enable [HISTORY][RINGS];
  bit          hist_halted [HISTORY][RINGS];
  int          hist_first  [HISTORY][RINGS];
  int          hist_lost   [HISTORY][RINGS];
  logic [31:0] prev_drops  [RINGS];
  logic [ 3:0] prev_alloc_tap;
  bit          prev_b_fire;
  logic [ 1:0] prev_b_resp;
  logic [ 3:0] prev_restart;
  logic [ 3:0] prev_clear;
  bit          prev_strobe;
  int          lost_now    [RINGS];

  task automatic model_reset();
    for (int r = 0; r < RINGS; r++) begin
      m_alloc[r] = 0;
      m_prod[r] = 0;
      m_seq[r] = 0;
      m_pending[r] = 0;
      m_halted[r] = 0;
      m_gen[r] = 0;
      m_fail[r] = 0;
      m_resp[r] = 0;
      m_inflight[r] = 0;
      coal_cnt[r] = 0;
      coal_timer[r] = 0;
      coal_fired[r] = 0;
      prev_drops[r] = 0;
      lost_now[r] = 0;
      for (int k = 0; k < HISTORY; k++) begin
        hist_alloc[k][r] = 0;
        hist_cons[k][r] = 0;
        hist_enable[k][r] = 0;
        hist_halted[k][r] = 0;
        hist_first[k][r] = 0;
        hist_lost[k][r] = 0;
      end
    end
    allocated.delete();
    tags.delete();
    bus_units_left = 0;
    prev_alloc_tap = 0;
    prev_b_fire = 0;
    prev_restart = 0;
    prev_clear = 0;
    prev_strobe = 0;
  endtask

  function automatic bit room_rule(input logic [31:0] alloc_index, input logic [31:0] cons,
                                   input int ring);
    return longint'(alloc_index - cons) < ring_slots(ring);
  endfunction

  // one step of the model at the clock edge that ends cycle t
  task automatic model_step();
    logic [31:0] dut_drops;
    int delta;
    int events;
    bit blocked;
    bit fail_now[RINGS];
    bit publish[RINGS];
    bit set_next;
    tag_t tag;
    alloc_t rec;
    int r;

    for (int i = 0; i < RINGS; i++) begin
      fail_now[i] = 0;
      publish[i] = 0;
      lost_now[i] = 0;
    end

    // drop events of cycle t-2, seen in the counter now
    for (int i = 0; i < RINGS; i++) begin
      dut_drops = ring_drops[32*i+:32];
      delta = int'(dut_drops - prev_drops[i]);
      prev_drops[i] = dut_drops;
      events = delta - hist_lost[0][i];
      blocked = !hist_enable[1][i] || hist_halted[1][i] ||
          !room_rule(hist_alloc[3][i], hist_cons[3][i], i);
      if (events < 0) fail($sformatf("ring %0d: a record lost after an error was not counted", i));
      if (events > hist_first[1][i] + int'(blocked))
        fail($sformatf("ring %0d: %0d drops counted with no full queue or blocked ring", i, events));
      if (events > 0) m_pending[i] = 1;
      m_dut_events[i] += events;
    end

    // allocation in cycle t-1
    for (int i = 0; i < RINGS; i++) begin
      if (prev_alloc_tap[i]) begin
        if (!hist_enable[0][i]) fail($sformatf("ring %0d: allocation while disabled", i));
        if (m_halted[i]) fail($sformatf("ring %0d: allocation while halted", i));
        if (!room_rule(hist_alloc[2][i], hist_cons[2][i], i))
          fail($sformatf("ring %0d: allocation past the consumer index", i));
        rec.ring = 2'(i);
        rec.index = m_alloc[i];
        rec.seq = m_seq[i];
        rec.drop = m_pending[i];
        rec.gen = m_gen[i];
        allocated.push_back(rec);
        m_alloc[i]++;
        m_seq[i]++;
        m_pending[i] = 0;
        m_inflight[i]++;
      end
    end

    // response in cycle t-1
    if (prev_b_fire) begin
      if (tags.size() == 0) begin
        fail("write response with no completed burst");
      end else begin
        tag = tags.pop_front();
        r = tag.ring;
        if (tag.gen == m_gen[r] && prev_b_resp[1]) begin
          if (tag.index != m_prod[r])
            fail($sformatf("ring %0d: failing record %0d is not at the producer index %0d", r,
                           tag.index, m_prod[r]));
          fail_now[r] = 1;
          m_halted[r] = 1;
          m_fail[r] = m_prod[r];
          m_resp[r] = prev_b_resp;
          m_alloc[r] = m_prod[r];
          m_gen[r] = !m_gen[r];
          m_pending[r] = 1;
          halts[r]++;
          if (tag.last) lost_now[r]++;
        end else if (tag.gen == m_gen[r]) begin
          if (tag.last) begin
            m_prod[r]++;
            publish[r] = 1;
            m_published[r]++;
          end
        end else if (tag.last) begin
          lost_now[r]++;
        end
        if (tag.last) m_inflight[r]--;
      end
    end

    // restart in cycle t-1
    for (int i = 0; i < RINGS; i++) begin
      if (prev_restart[i] && !fail_now[i] && m_halted[i]) begin
        m_halted[i] = 0;
        restarts_seen[i]++;
      end
    end

    // coalescing in cycle t-1
    for (int i = 0; i < RINGS; i++) begin
      set_next = !prev_clear[i] && !coal_fired[i] &&
          ((cfg_thresh[i] != 0 && coal_cnt[i] >= cfg_thresh[i]) ||
           (cfg_timeout[i] != 0 && coal_cnt[i] != 0 && coal_timer[i] >= cfg_timeout[i]));
      if (irq_coal_set[i] !== set_next)
        fail($sformatf("ring %0d: coalescing pulse %0b, model %0b", i, irq_coal_set[i], set_next));
      if (set_next) coal_sets[i]++;
      if (prev_clear[i] || coal_cnt[i] == 0) coal_timer[i] = 0;
      else if (prev_strobe) coal_timer[i]++;
      if (prev_clear[i]) coal_cnt[i] = int'(publish[i]);
      else if (publish[i] && coal_cnt[i] != 65535) coal_cnt[i]++;
      coal_fired[i] = !prev_clear[i] && (coal_fired[i] || set_next);
    end

    // status outputs in cycle t
    for (int i = 0; i < RINGS; i++) begin
      if (ring_alloc[32*i+:32] !== m_alloc[i])
        fail($sformatf("ring %0d: allocation index %0d, model %0d", i, ring_alloc[32*i+:32],
                       m_alloc[i]));
      if (ring_prod[32*i+:32] !== m_prod[i])
        fail($sformatf("ring %0d: producer index %0d, model %0d", i, ring_prod[32*i+:32],
                       m_prod[i]));
      if (ring_halted[i] !== m_halted[i]) fail($sformatf("ring %0d: halted flag", i));
      if (ring_fail[32*i+:32] !== m_fail[i]) fail($sformatf("ring %0d: failing index", i));
      if (ring_resp[2*i+:2] !== m_resp[i]) fail($sformatf("ring %0d: response code", i));
      if (irq_halt_set[i] !== fail_now[i]) fail($sformatf("ring %0d: halt interrupt", i));
      if (ring_stopped[i] !== (!ring_enable[i] && m_inflight[i] == 0))
        fail($sformatf("ring %0d: stopped flag %0b, inflight %0d", i, ring_stopped[i],
                       m_inflight[i]));
      if (m_dut_events[i] < m_inferred[i])
        fail($sformatf("ring %0d: %0d records missing, %0d counted", i, m_inferred[i],
                       m_dut_events[i]));
    end
  endtask

  // the rest of the history is pushed after the step
  task automatic history_push(input logic [3:0] restart_now, input logic [3:0] clear_now,
                              input bit strobe_now, input bit b_fire_now,
                              input logic [1:0] b_resp_now);
    for (int k = HISTORY - 1; k > 0; k--) begin
      for (int i = 0; i < RINGS; i++) begin
        hist_alloc[k][i] = hist_alloc[k-1][i];
        hist_cons[k][i] = hist_cons[k-1][i];
        hist_enable[k][i] = hist_enable[k-1][i];
        hist_halted[k][i] = hist_halted[k-1][i];
        hist_first[k][i] = hist_first[k-1][i];
        hist_lost[k][i] = hist_lost[k-1][i];
      end
    end
    for (int i = 0; i < RINGS; i++) begin
      hist_alloc[0][i] = m_alloc[i];
      hist_cons[0][i] = ring_cons[32*i+:32];
      hist_enable[0][i] = ring_enable[i];
      hist_halted[0][i] = m_halted[i];
      hist_first[0][i] = first_now[i];
      hist_lost[0][i] = lost_now[i];
      m_lost[i] += lost_now[i];
    end
    prev_alloc_tap = alloc_tap;
    prev_b_fire = b_fire_now;
    prev_b_resp = b_resp_now;
    prev_restart = restart_now;
    prev_clear = clear_now;
    prev_strobe = strobe_now;
  endtask

  // a burst seen complete on the bus, in allocation order
  task automatic bus_burst(input logic [39:0] address, input logic [63:0] beats[BURST_BEATS]);
    int r;
    int port;
    int number;
    int length;
    logic [39:0] expected;
    logic [63:0] want;
    tag_t tag;
    longint key;

    if (bus_units_left == 0) begin
      if (allocated.size() == 0) begin
        fail($sformatf("burst to %h with no allocated record", address));
        return;
      end
      bus_record = allocated.pop_front();
      bus_units_left = bus_record.ring == 1 ? 2 : 1;
      bus_unit = 0;
    end
    r = bus_record.ring;
    expected = {cfg_base[r], 12'd0} +
        40'((bus_record.index & 32'(ring_slots(r) - 1)) * slot_bytes(r) + 64 * bus_unit);
    if (address !== expected)
      fail($sformatf("ring %0d record %0d unit %0d: address %h, model %h", r, bus_record.index,
                     bus_unit, address, expected));

    // identify the source record from word 1 of the first unit
    if (bus_unit == 0) begin
      port = int'(beats[1][63:60]);
      number = int'(beats[1][59:32]);
      if (port >= PORTS || port_ring(port) != r) begin
        fail($sformatf("ring %0d: record from port %0d", r, port));
        return;
      end
      if (number < resolved[port] || number >= sent_records[port]) begin
        fail($sformatf("port %0d: record %0d out of order, next %0d", port, number,
                       resolved[port]));
        return;
      end
      m_inferred[r] += number - resolved[port];
      resolved[port] = number + 1;
      bus_record_port = port;
      bus_record_number = number;
      written[port]++;
      if (beats[0][8] !== bus_record.drop)
        fail($sformatf("ring %0d record %0d: DROP %0b, model %0b", r, bus_record.index,
                       beats[0][8], bus_record.drop));
      if (bus_record.drop) drop_flags[r]++;
      if (beats[0][63:32] !== bus_record.seq)
        fail($sformatf("ring %0d record %0d: sequence %0d, model %0d", r, bus_record.index,
                       beats[0][63:32], bus_record.seq));
      key = (longint'(r) << 32) | longint'(bus_record.index);
      pub_words[key] = {};
    end
    port = bus_record_port;
    number = bus_record_number;
    length = record_beats(port);
    key = (longint'(r) << 32) | longint'(bus_record.index);
    for (int w = 0; w < BURST_BEATS; w++) begin
      want = sent[port][number*length+8*bus_unit+w];
      if (bus_unit == 0 && w == 0) begin
        want[8] = bus_record.drop;
        want[63:32] = bus_record.seq;
      end
      if (beats[w] !== want)
        fail($sformatf("ring %0d record %0d word %0d: %h, source %h", r, bus_record.index,
                       8 * bus_unit + w, beats[w], want));
      pub_words[key].push_back(beats[w]);
    end

    tag.ring = 2'(r);
    tag.gen = bus_record.gen;
    tag.index = bus_record.index;
    bus_units_left--;
    bus_unit++;
    tag.last = bus_units_left == 0;
    tags.push_back(tag);
  endtask

  // ------------------------------------------------------------------
  // memory
  logic [63:0] memory[longint];
  logic [39:0] aw_queue[$];
  logic [63:0] w_queue[$];
  int          w_bursts;
  response_t   b_queue[$];
  longint      last_due;
  longint      bursts_done;
  longint      errors_sent;
  longint      w_beats;
  longint      first_w_cycle;
  longint      last_w_cycle;

  task automatic memory_reset();
    aw_queue.delete();
    w_queue.delete();
    w_bursts = 0;
    b_queue.delete();
    last_due = 0;
  endtask

  task automatic memory_step(input bit aw_fire, input bit w_fire, input bit b_fire);
    logic [63:0] beats[BURST_BEATS];
    logic [39:0] address;
    response_t response;

    if (aw_fire) aw_queue.push_back(m_axi_awaddr);
    if (w_fire) begin
      w_queue.push_back(m_axi_wdata);
      w_beats++;
      if (first_w_cycle < 0) first_w_cycle = cycle;
      last_w_cycle = cycle;
      if (m_axi_wlast) w_bursts++;
    end
    while (aw_queue.size() > 0 && w_bursts > 0) begin
      address = aw_queue.pop_front();
      for (int w = 0; w < BURST_BEATS; w++) beats[w] = w_queue.pop_front();
      w_bursts--;
      bus_burst(address, beats);
      response.resp = RESP_OKAY;
      if (chance(error_pct)) response.resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
      if (response.resp == RESP_OKAY)
        for (int w = 0; w < BURST_BEATS; w++) memory[(longint'(address)>>3)+w] = beats[w];
      else errors_sent++;
      response.due = cycle + 1 + $urandom_range(b_latency_max, 0);
      if (response.due <= last_due) response.due = last_due + 1;
      last_due = response.due;
      b_queue.push_back(response);
      bursts_done++;
    end

    if (b_fire || !m_axi_bvalid) begin
      if (b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        response = b_queue.pop_front();
        m_axi_bvalid <= 1'b1;
        m_axi_bresp  <= response.resp;
      end else begin
        m_axi_bvalid <= 1'b0;
      end
    end
    m_axi_awready <= cycle >= stall_until && chance(aw_ready_pct);
    m_axi_wready  <= cycle >= stall_until && chance(w_ready_pct);
  endtask

  // ------------------------------------------------------------------
  // firmware
  logic [31:0] fw_cons     [RINGS];
  int          fw_restart_wait[RINGS];
  int          fw_clear_wait  [RINGS];
  int          fw_enable_wait [RINGS];
  bit          fw_hold        [RINGS];
  longint      consumed       [RINGS];

  task automatic firmware_step(output logic [3:0] restart_now, output logic [3:0] clear_now);
    logic [31:0] prod;
    int take;
    longint key;
    restart_now = 0;
    clear_now = 0;
    for (int r = 0; r < RINGS; r++) begin
      // consume published records and check them in memory
      prod = ring_prod[32*r+:32];
      if (prod != fw_cons[r] && !fw_hold[r] && chance(consume_pct)) begin
        take = 1 + $urandom_range(int'(prod - fw_cons[r]) - 1, 0);
        for (int n = 0; n < take; n++) begin
          key = (longint'(r) << 32) | longint'(fw_cons[r]);
          if (!pub_words.exists(key)) begin
            fail($sformatf("ring %0d: published record %0d never written", r, fw_cons[r]));
          end else begin
            for (int w = 0; w < pub_words[key].size(); w++) begin
              logic [39:0] address;
              address = {cfg_base[r], 12'd0} +
                  40'((fw_cons[r] & 32'(ring_slots(r) - 1)) * slot_bytes(r) + 8 * w);
              if (!memory.exists(longint'(address) >> 3) ||
                  memory[longint'(address)>>3] !== pub_words[key][w])
                fail($sformatf("ring %0d record %0d word %0d wrong in memory", r, fw_cons[r], w));
            end
            pub_words.delete(key);
          end
          fw_cons[r]++;
          consumed[r]++;
        end
      end
      if (random_enable && chance(1)) fw_hold[r] = !fw_hold[r];

      // restart a halted ring, sometimes at once
      if (ring_halted[r]) begin
        if (fw_restart_wait[r] < 0) fw_restart_wait[r] = chance(30) ? 0 : $urandom_range(300, 1);
        else if (fw_restart_wait[r] == 0) begin
          restart_now[r] = 1;
          fw_restart_wait[r] = -1;
        end else fw_restart_wait[r]--;
      end else begin
        fw_restart_wait[r] = -1;
        if (chance(1) && random_enable) restart_now[r] = 1;
      end

      // clear the interrupt after a while, or at random
      if (irq_coal_set[r]) fw_clear_wait[r] = $urandom_range(60, 0);
      if (fw_clear_wait[r] == 0) begin
        clear_now[r] = 1;
        fw_clear_wait[r] = -1;
      end else if (fw_clear_wait[r] > 0) fw_clear_wait[r]--;
      if (random_coal && chance(1)) clear_now[r] = 1;

      // enable changes
      if (random_enable) begin
        if (fw_enable_wait[r] == 0) begin
          cfg_enable[r] = !cfg_enable[r];
          fw_enable_wait[r] = cfg_enable[r] ? $urandom_range(6000, 500) : $urandom_range(800, 20);
        end else fw_enable_wait[r]--;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // source drivers
  task automatic source_first(input logic [PORTS-1:0] fire);
    for (int i = 0; i < RINGS; i++) first_now[i] = 0;
    for (int p = 1; p < PORTS; p++)
      if (fire[p] && src_beat[p] == 0) first_now[port_ring(p)]++;
  endtask

  // present beat 0 of a new record at once, as in the first cycle after reset
  task automatic source_start(input int p);
    make_record(p);
    src_active[p] = 1;
    src_beat[p] = 0;
    src_valid[p] <= 1'b1;
    src_data[p] <= sent[p][(sent_records[p]-1)*record_beats(p)];
    src_last[p] <= 1'b0;
  endtask

  task automatic source_step(input logic [PORTS-1:0] fire);
    int r;
    for (int p = 0; p < PORTS; p++) begin
      if (burst_period > 0 && cycle % burst_period == 0 && traffic_on && (p == 0 || p == 1))
        src_burst_left[p] = 32;
      if (fire[p]) begin
        src_beat[p]++;
        if (src_beat[p] == record_beats(p)) begin
          src_beat[p] = 0;
          src_active[p] = 0;
        end
      end
      if (!src_active[p] && traffic_on) begin
        if (src_burst_left[p] > 0 || int'($urandom_range(999, 0)) < start_pm[p]) begin
          if (src_burst_left[p] > 0) src_burst_left[p]--;
          make_record(p);
          src_active[p] = 1;
          src_beat[p] = 0;
        end
      end
      if (src_active[p] && (fire[p] || !src_valid[p])) begin
        if (chance(beat_gap_pct)) begin
          src_valid[p] <= 1'b0;
        end else begin
          r = (sent_records[p] - 1) * record_beats(p) + src_beat[p];
          src_valid[p] <= 1'b1;
          src_data[p]  <= sent[p][r];
          src_last[p]  <= src_beat[p] == record_beats(p) - 1;
        end
      end else if (!src_active[p]) begin
        src_valid[p] <= 1'b0;
      end
    end
  endtask

  // ------------------------------------------------------------------
  // the clocked testbench
  int  reset_hold;
  longint resets_done;
  longint next_reset;

  always @(posedge clk) begin
    logic [3:0] restart_now;
    logic [3:0] clear_now;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    logic [1:0] b_resp;
    logic [PORTS-1:0] fire;
    bit strobe_now;

    cycle++;
    aw_fire = m_axi_awvalid && m_axi_awready;
    w_fire = m_axi_wvalid && m_axi_wready;
    b_fire = m_axi_bvalid && m_axi_bready;
    b_resp = m_axi_bresp;
    fire = src_valid & src_ready;
    strobe_now = sample_valid;

    if (!rst_n) begin
      if (m_axi_awvalid || m_axi_wvalid || m_axi_bready || src_ready != 0)
        fail("valid or ready driven in reset");
      model_reset();
      memory_reset();
      for (int p = 0; p < PORTS; p++) begin
        src_active[p] = 0;
        src_beat[p] = 0;
        resolved[p] = sent_records[p];
        src_valid[p] <= 1'b0;
      end
      for (int r = 0; r < RINGS; r++) begin
        fw_cons[r] = 0;
        first_now[r] = 0;
      end
      for (int r = 0; r < RINGS; r++) begin
        drops_base[r] = m_lost[r] + m_inferred[r];
        m_dut_events[r] = m_inferred[r];
      end
      pub_words.delete();
      m_axi_bvalid <= 1'b0;
      ring_cons <= '0;
      ring_restart <= '0;
      coal_clear <= '0;
      if (reset_hold > 0) begin
        reset_hold--;
      end else begin
        rst_n <= 1'b1;
        if (first_access && traffic_on) begin
          source_start(0);
          source_start(1);
        end
      end
    end else begin
      for (int p = 1; p < PORTS; p++)
        if (!src_ready[p]) fail($sformatf("port %0d ready low after reset", p));
      if (m_axi_awvalid && (m_axi_awcache !== 4'b0011 || m_axi_awprot !== 3'b010))
        fail("cache or protection attributes");
      source_first(fire);
      memory_step(aw_fire, w_fire, b_fire);
      model_step();
      firmware_step(restart_now, clear_now);
      history_push(ring_restart, coal_clear, strobe_now, b_fire, b_resp);
      source_step(fire);
      ring_restart <= restart_now;
      coal_clear <= clear_now;
      for (int r = 0; r < RINGS; r++) ring_cons[32*r+:32] <= fw_cons[r];

      // reset in mid-traffic
      if (resets_done < resets_planned && cycle >= next_reset) begin
        resets_done++;
        next_reset = cycle + $urandom_range(traffic_cycles / (resets_planned + 1), 2000);
        reset_hold = $urandom_range(3, 0);
        rst_n <= 1'b0;
      end
    end

    sample_valid <= (cycle % 8) == 7;
    for (int r = 0; r < RINGS; r++) begin
      ring_enable[r] <= cfg_enable[r];
      ring_base[28*r+:28] <= cfg_base[r];
      ring_size[5*r+:5] <= 5'(cfg_k[r]);
      coal_count[16*r+:16] <= 16'(cfg_thresh[r]);
      coal_time[32*r+:32] <= 32'(cfg_timeout[r]);
    end
  end

  // ------------------------------------------------------------------
  // test sequence
  longint idle_cycles;
  longint last_activity;

  always @(posedge clk) begin
    if (m_axi_awvalid || m_axi_wvalid || m_axi_bvalid || src_valid != 0) last_activity = cycle;
  end

  function automatic bit sources_idle();
    for (int p = 0; p < PORTS; p++) if (src_active[p]) return 0;
    return 1;
  endfunction

  function automatic bit rings_settled();
    for (int r = 0; r < RINGS; r++) begin
      if (ring_alloc[32*r+:32] != ring_prod[32*r+:32]) return 0;
      if (ring_halted[r]) return 0;
    end
    return tags.size() == 0 && allocated.size() == 0 && b_queue.size() == 0;
  endfunction

  initial begin
    int seed_cycles;
    mode = "random";
    void'($value$plusargs("mode=%s", mode));
    traffic_cycles = 40000;
    void'($value$plusargs("cycles=%d", traffic_cycles));

    cycle = 0;
    failures = 0;
    finished = 0;
    rst_n = 1'b0;
    reset_hold = 3;
    sample_valid = 1'b0;
    src_valid = '0;
    src_last = '0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bresp = 2'b00;
    ring_restart = '0;
    coal_clear = '0;
    ring_cons = '0;
    first_w_cycle = -1;
    resets_planned = 0;
    next_reset = 0;
    random_enable = 0;
    random_coal = 0;
    beat_gap_pct = 10;
    for (int r = 0; r < RINGS; r++) begin
      cfg_base[r] = {8'(r + 1), 20'($urandom()) & 20'hfff00};
      cfg_k[r] = 10;
      cfg_enable[r] = 1;
      cfg_thresh[r] = 0;
      cfg_timeout[r] = 0;
      fw_restart_wait[r] = -1;
      fw_clear_wait[r] = -1;
      fw_enable_wait[r] = $urandom_range(4000, 500);
      fw_hold[r] = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      start_pm[p] = 0;
      src_burst_left[p] = 0;
    end
    first_access = 1;
    burst_period = 0;
    stall_until = 0;
    model_reset();
    traffic_on = 1;

    case (mode)
      // normal operation, no drops allowed
      "smooth": begin
        error_pct = 0;
        aw_ready_pct = 70;
        w_ready_pct = 80;
        b_latency_max = 150;
        consume_pct = 20;
        start_pm = '{5, 5, 1, 5, 2, 5};
        burst_period = 12000;
        for (int r = 0; r < RINGS; r++) begin
          cfg_thresh[r] = 4;
          cfg_timeout[r] = 30;
        end
      end
      // one beat per cycle from a memory that never pushes back
      "throughput": begin
        error_pct = 0;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_latency_max = 2;
        consume_pct = 100;
        beat_gap_pct = 0;
        first_access = 0;
        src_burst_left[1] = 32;
        traffic_cycles = 2000;
      end
      // every queue filled to its size while the memory accepts nothing
      "stall": begin
        error_pct = 0;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_latency_max = 20;
        consume_pct = 50;
        beat_gap_pct = 0;
        first_access = 0;
        stall_until = 3000;
        src_burst_left = '{32, 32, 4, 64, 8, 64};
        traffic_cycles = 4000;
      end
      // the acquisition and time-event queues sent past their size while the memory accepts
      // nothing, so records are discarded at the queue
      "overflow": begin
        error_pct = 0;
        aw_ready_pct = 100;
        w_ready_pct = 100;
        b_latency_max = 20;
        consume_pct = 50;
        beat_gap_pct = 0;
        first_access = 0;
        stall_until = 3000;
        src_burst_left = '{0, 0, 12, 0, 20, 0};
        traffic_cycles = 4000;
      end
      // full rings, errors, restarts, disables and coalescing
      "random", "reset": begin
        error_pct = 3;
        aw_ready_pct = 60;
        w_ready_pct = 70;
        b_latency_max = 60;
        consume_pct = 5;
        start_pm = '{30, 20, 10, 30, 30, 30};
        random_enable = 1;
        random_coal = 1;
        for (int r = 0; r < RINGS; r++) begin
          cfg_k[r] = $urandom_range(4, 1);
          cfg_thresh[r] = $urandom_range(6, 0);
          cfg_timeout[r] = $urandom_range(40, 0);
        end
        if (mode == "reset") begin
          resets_planned = 3;
          next_reset = $urandom_range(traffic_cycles / 4, 1000);
        end
      end
      default: fail({"unknown mode ", mode});
    endcase

    // traffic
    seed_cycles = traffic_cycles;
    while (cycle < seed_cycles) @(posedge clk);

    // drain: no errors, every ring on, firmware keeps up
    traffic_on = 0;
    random_enable = 0;
    error_pct = 0;
    consume_pct = 50;
    for (int r = 0; r < RINGS; r++) begin
      cfg_enable[r] = 1;
      fw_hold[r] = 0;
    end
    while (!(cycle - last_activity > 500 && rings_settled() && sources_idle())) begin
      @(posedge clk);
      if (cycle > seed_cycles + 200000) fail("watchdog: the rings did not drain");
    end
    repeat (10) @(posedge clk);

    // every record is either published or counted
    for (int p = 0; p < PORTS; p++) begin
      m_inferred[port_ring(p)] += sent_records[p] - resolved[p];
      resolved[p] = sent_records[p];
    end
    for (int r = 0; r < RINGS; r++) begin
      if (m_dut_events[r] != m_inferred[r])
        fail($sformatf("ring %0d: %0d records missing, %0d counted as dropped", r, m_inferred[r],
                       m_dut_events[r]));
      if (longint'(ring_drops[32*r+:32]) != m_lost[r] + m_inferred[r] - drops_base[r])
        fail($sformatf("ring %0d: drop counter %0d, model %0d", r, ring_drops[32*r+:32],
                       m_lost[r] + m_inferred[r] - drops_base[r]));
      $display("ring %0d: k=%0d published %0d consumed %0d dropped %0d (lost after error %0d) halts %0d coalescing pulses %0d",
               r, cfg_k[r], m_published[r], consumed[r], m_lost[r] + m_inferred[r], m_lost[r],
               halts[r], coal_sets[r]);
    end
    $display("bursts %0d, error responses %0d, resets %0d", bursts_done, errors_sent, resets_done);
    for (int p = 0; p < PORTS; p++)
      $display("port %0d: %0d records sent, %0d written", p, sent_records[p], written[p]);

    if (mode == "smooth" || mode == "stall") begin
      for (int r = 0; r < RINGS; r++)
        if (m_lost[r] + m_inferred[r] != 0) fail($sformatf("ring %0d dropped records", r));
    end
    if (mode == "overflow") begin
      for (int r = 2; r < RINGS; r++) begin
        if (m_inferred[r] == 0) fail($sformatf("ring %0d: no record discarded at its queue", r));
        if (m_lost[r] != 0) fail($sformatf("ring %0d: records lost to errors", r));
        if (drop_flags[r] == 0) fail($sformatf("ring %0d: no record carried DROP", r));
      end
      if (m_inferred[0] + m_inferred[1] != 0) fail("a record dropped on rings 0 or 1");
    end
    if (mode == "throughput") begin
      real rate;
      rate = real'(w_beats) / real'(last_w_cycle - first_w_cycle + 1);
      $display("throughput: %0d beats in %0d cycles, %0.3f beats per cycle", w_beats,
               last_w_cycle - first_w_cycle + 1, rate);
      if (w_beats != 512) fail("throughput run did not write 32 dump records");
      if (rate < 0.95) fail("below one beat per cycle");
    end
    if (mode == "random" || mode == "reset" || mode == "smooth") begin
      for (int p = 0; p < PORTS; p++)
        if (written[p] == 0) fail($sformatf("port %0d: no record written", p));
    end
    if (mode == "random" || mode == "reset") begin
      longint total_halts;
      total_halts = 0;
      for (int r = 0; r < RINGS; r++) total_halts += halts[r];
      if (total_halts == 0) fail("no error response reached a ring");
    end
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

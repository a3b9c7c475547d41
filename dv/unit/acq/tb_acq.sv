module tb_acq #(
    parameter int FFT_POINTS = 16384,
    parameter int DWELLS     = 4
);

  import "DPI-C" function void acq_memory_fill(input int seed);
  import "DPI-C" function int acq_memory_word(input int address);
  import "DPI-C" function void acq_signal_setup(
    input int seed,
    input int on,
    input int gps,
    input int slot_data,
    input int slot_pilot,
    input real cn0_dbhz,
    input real doppler_hz,
    input real code_phase,
    input real carrier_phase,
    input longint origin,
    input int secondary,
    input int data_mode
  );
  import "DPI-C" function void acq_signal_sample(
    input longint index,
    output int sample_i,
    output int sample_q
  );
  import "DPI-C" function real acq_signal_delay(input longint start);
  import "DPI-C" function int acq_spectrum_build(input int slot, input int bpsk, input int points);
  import "DPI-C" function int acq_spectrum_re(input int position);
  import "DPI-C" function int acq_spectrum_im(input int position);
  import "DPI-C" function int acq_spectrum_turned_re(input int position);
  import "DPI-C" function int acq_spectrum_turned_im(input int position);
  import "DPI-C" function int acq_map_run(
    input string script,
    input longint start,
    input int points,
    input int dwells,
    input int slot_a,
    input int slot_b,
    input int two_codes,
    input int bpsk,
    input int flip,
    input int centre,
    input int span,
    input int probe_delay0,
    input int probe_m0,
    input int probe_delay1,
    input int probe_m1,
    output real peak,
    output int peak_delay,
    output int peak_m,
    output real second,
    output int second_delay,
    output int second_m,
    output real mean,
    output real probe0,
    output real probe1,
    output real direct0,
    output real direct1
  );

  localparam int INPUTS = FFT_POINTS == 16384 ? 225000 : 56250;
  localparam int STAGGER = 337500;
  localparam int LOG2_POINTS = $clog2(FFT_POINTS);
  localparam real STEP_HZ = 2.048e6 / FFT_POINTS;
  localparam int CODE_LATENCY = 3;
  localparam longint CYCLE_BUDGET = 7200000;
  localparam int DATA_RANDOM = 0;
  localparam int DATA_ALTERNATE = 1;
  localparam int DATA_CONSTANT = 2;
  localparam int DATA_EPOCH = 3;
  localparam int SECONDARY_ALTERNATE = 32'h0155_5555;

  // profile tolerance: y per component within 2.5 LSB of the float value
  // (2 LSB rms for each transform, product and table rounding below 1 LSB)
  // and the twiddle magnitude 32767/32768 over three transforms
  localparam real ERROR_LSB = 2.5;
  localparam real GAIN_ERROR = 0.002;

  logic clk;
  logic rst_n;

  logic sample_valid;
  logic [5:0] sample_i;
  logic [5:0] sample_q;
  logic [63:0] sample_index;
  logic [63:0] acq_cmd_index;

  logic capture_start;
  logic [63:0] capture_index;
  logic [2:0] capture_dwells;
  logic search_start;
  logic [7:0] search_slot_a;
  logic [7:0] search_slot_b;
  logic search_two_codes;
  logic search_bpsk;
  logic search_flip;
  logic [31:0] search_centre;
  logic [5:0] acq_half_span;
  logic [2:0] acq_dwells;

  logic twiddle_ready;
  logic capture_busy;
  logic search_busy;
  logic capture_done;
  logic search_done;
  logic cmd_refused;
  logic capture_late;
  logic cmd_hold;
  logic m_code_valid;
  logic m_code_ready;
  logic [13:0] m_code_addr;
  logic m_code_rvalid;
  logic [31:0] m_code_rdata;
  logic m_rec_valid;
  logic m_rec_ready;
  logic [63:0] m_rec_data;
  logic m_rec_last;

  dm_acq #(
      .FFT_POINTS(FFT_POINTS),
      .DWELLS    (DWELLS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .sample_valid    (sample_valid),
      .sample_i        (sample_i),
      .sample_q        (sample_q),
      .sample_index    (sample_index),
      .acq_cmd_index   (acq_cmd_index),
      .capture_start   (capture_start),
      .capture_index   (capture_index),
      .capture_dwells  (capture_dwells),
      .search_start    (search_start),
      .search_slot_a   (search_slot_a),
      .search_slot_b   (search_slot_b),
      .search_two_codes(search_two_codes),
      .search_bpsk     (search_bpsk),
      .search_flip     (search_flip),
      .search_centre   (search_centre),
      .acq_half_span   (acq_half_span),
      .acq_dwells      (acq_dwells),
      .twiddle_ready   (twiddle_ready),
      .capture_busy    (capture_busy),
      .search_busy     (search_busy),
      .capture_done    (capture_done),
      .search_done     (search_done),
      .cmd_refused     (cmd_refused),
      .capture_late    (capture_late),
      .cmd_hold        (cmd_hold),
      .m_code_valid    (m_code_valid),
      .m_code_ready    (m_code_ready),
      .m_code_addr     (m_code_addr),
      .m_code_rvalid   (m_code_rvalid),
      .m_code_rdata    (m_code_rdata),
      .m_rec_valid     (m_rec_valid),
      .m_rec_ready     (m_rec_ready),
      .m_rec_data      (m_rec_data),
      .m_rec_last      (m_rec_last)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // cycle count: "cycle" read in a clocked process is the number of that edge,
  // and the values seen there are those of the cycle that the edge ends
  longint cycle;
  longint watchdog;

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end

  int errors;
  string first_error;
  string figures_missed;
  longint accepted_start;
  longint write_lag;

  function automatic void fail(input string message);
    $display("[%0d] mismatch: %s", cycle, message);
    if (errors == 0) first_error = message;
    errors++;
  endfunction

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $error("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // sample bus
  int slot;
  longint next_index;
  // verilator lint_off UNUSEDSIGNAL
  // the model returns six-bit components in whole words
  int value_i;
  int value_q;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    slot <= (slot + 1) % 8;
    sample_valid <= slot == 7;
    if (slot == 7) begin
      acq_signal_sample(next_index, value_i, value_q);
      sample_index <= next_index;
      sample_i <= 6'(value_i);
      sample_q <= 6'(value_q);
      next_index <= next_index + 1;
    end
  end

  // index on the bus in the cycle after the current edge
  function automatic longint bus_index();
    return slot == 7 ? next_index : longint'(sample_index);
  endfunction

  // code memory at its three-cycle latency
  logic [31:0] memory[16384];
  logic code_stalls;
  logic [1:0] code_accepted;
  logic [13:0] code_address[2];
  longint code_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_accepted <= '0;
      m_code_rvalid <= 1'b0;
    end else begin
      code_accepted[0] <= m_code_valid && m_code_ready;
      code_address[0] <= m_code_addr;
      code_accepted[1] <= code_accepted[0];
      code_address[1] <= code_address[0];
      m_code_rvalid <= code_accepted[1];
      m_code_rdata <= code_accepted[1] ? memory[code_address[1]] : $urandom;
    end
    if (m_code_valid && !m_code_ready) code_wait <= code_wait + 1;
    m_code_ready <= rst_n && (!code_stalls || $urandom_range(0, 2) != 0);
  end

  // record port
  typedef struct {
    logic [63:0] word[8];
    longint valid_cycle;
  } record_t;

  record_t records[$];
  record_t incoming;
  logic record_stalls;
  logic record_hold;

  initial begin
    int beat;
    logic started;
    beat = 0;
    started = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        beat = 0;
        started = 1'b0;
      end else begin
        if (m_rec_valid && beat == 0 && !started) begin
          incoming.valid_cycle = cycle;
          started = 1'b1;
        end
        if (m_rec_valid && m_rec_ready) begin
          incoming.word[beat] = m_rec_data;
          if (m_rec_last != (beat == 7)) fail($sformatf("record last on beat %0d", beat));
          beat = m_rec_last ? 0 : beat + 1;
          if (m_rec_last) begin
            records.push_back(incoming);
            started = 1'b0;
          end
        end
      end
      m_rec_ready <= !record_hold && (!record_stalls || $urandom_range(0, 1) != 0);
    end
  end

  // status pulses and levels
  longint refused_seen[$];
  longint late_seen[$];
  longint refused_expected[$];
  longint late_expected[$];
  int capture_done_count;
  int search_done_count;
  longint capture_done_index;
  logic capture_busy_before;
  logic search_busy_before;

  logic verbose;

  initial begin
    forever begin
      @(posedge clk);
      if (verbose && (cmd_refused || capture_late || capture_done || search_done || search_start ||
                      capture_start || (m_rec_valid && m_rec_ready))) begin
        $display("[%0d] index %0d rst_n %b start %b%b refused %b late %b done %b%b busy %b%b record %b %016h",
                 cycle, sample_index, rst_n, capture_start, search_start, cmd_refused, capture_late,
                 capture_done, search_done, capture_busy, search_busy, m_rec_valid, m_rec_data);
      end
      if (rst_n) begin
        if (cmd_refused) refused_seen.push_back(cycle);
        if (capture_late) late_seen.push_back(cycle);
        if (capture_late && !cmd_refused) fail("capture_late without cmd_refused");
        if (capture_done) begin
          capture_done_count++;
          capture_done_index = longint'(sample_index);
          if (capture_busy || !capture_busy_before) fail("capture_done not at the end of capture_busy");
        end
        if (search_done) begin
          search_done_count++;
          if (search_busy || !search_busy_before) fail("search_done not at the end of search_busy");
        end
        if (capture_busy_before && !capture_busy && !capture_done) fail("capture_busy fell without capture_done");
        if (search_busy_before && !search_busy && !search_done) fail("search_busy fell without search_done");
      end
      capture_busy_before = rst_n && capture_busy;
      search_busy_before  = rst_n && search_busy;
    end
  end

  // cmd_hold against its rule, while every command is refused: high in cycle
  // k when the commands pulsed up to cycle k - 1, less the refused records
  // begun up to cycle k, plus two, plus two more when cmd_hold was low in
  // cycle k - 1, exceed the four queue entries
  logic hold_model;
  logic hold_seen;
  logic hold_before;
  logic record_before;
  int hold_pulses;
  int hold_begun;

  always @(posedge clk) begin
    if (!hold_model) begin
      hold_pulses = 0;
      hold_begun = 0;
      hold_before = 1'b0;
    end else begin
      if (m_rec_valid && !record_before && m_rec_data[9]) hold_begun++;
      if (cmd_hold != (hold_pulses - hold_begun + 2 + (hold_before ? 0 : 2) > 4)) begin
        fail($sformatf("cmd_hold %b after %0d commands and %0d refused records begun", cmd_hold,
                       hold_pulses, hold_begun));
      end
      if (cmd_hold) hold_seen = 1'b1;
      hold_pulses += int'(capture_start) + int'(search_start);
      hold_before = cmd_hold;
    end
    record_before = rst_n && m_rec_valid;
  end

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_cycle(input longint target);
    while (cycle < target) @(posedge clk);
  endtask

  function automatic logic same(input longint seen[$], input longint expected[$]);
    if (seen.size() != expected.size()) return 1'b0;
    foreach (seen[position]) if (seen[position] != expected[position]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_pulses(input string what);
    refused_expected.sort();
    late_expected.sort();
    if (!same(refused_seen, refused_expected)) begin
      fail($sformatf("%s: cmd_refused in cycles %p, expected %p", what, refused_seen, refused_expected));
    end
    if (!same(late_seen, late_expected)) begin
      fail($sformatf("%s: capture_late in cycles %p, expected %p", what, late_seen, late_expected));
    end
    refused_seen = {};
    refused_expected = {};
    late_seen = {};
    late_expected = {};
  endtask

  // random operands outside the command cycles show that they are sampled
  // only with the pulse
  task automatic scramble_operands();
    acq_cmd_index    <= {$urandom, $urandom};
    capture_index    <= {$urandom, $urandom};
    capture_dwells   <= 3'($urandom);
    search_slot_a    <= 8'($urandom);
    search_slot_b    <= 8'($urandom);
    search_two_codes <= 1'($urandom);
    search_bpsk      <= 1'($urandom);
    search_flip      <= 1'($urandom);
    search_centre    <= $urandom;
  endtask

  task automatic reset_dut(input int cycles, output longint release_cycle);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    accepted_start = 0;
    refused_seen = {};
    late_seen = {};
    refused_expected = {};
    late_expected = {};
  endtask

  task automatic wait_twiddle(input longint release_cycle);
    longint limit = release_cycle + 20 * FFT_POINTS / 8 + 16;
    while (!twiddle_ready && cycle <= limit) @(posedge clk);
    if (!twiddle_ready) fail("twiddle_ready not raised after the fill");
    else if (cycle - release_cycle < 20 * FFT_POINTS / 8) begin
      fail($sformatf("twiddle_ready after %0d cycles, the fill takes %0d", cycle - release_cycle,
                     20 * FFT_POINTS / 8));
    end
  endtask

  // commands; the pulse cycle is the cycle in which the pulse is high
  typedef struct {
    longint pulse;
    longint start;
    longint write_index;
    int dwells;
  } capture_t;

  typedef struct {
    longint pulse;
    int slot_a;
    int slot_b;
    int two_codes;
    int bpsk;
    int flip;
    int centre;
    int span;
    int dwells_setting;
    longint wait_before;
  } search_t;

  longint snapshot_start;
  int snapshot_dwells;

  // code spectra: every code frame's transform output against the
  // fixed-point model of dv/unit/acq/acq_spectrum.c, the code frames of a
  // search being those of slot A and then slot B
  search_t driven_searches[$];
  search_t running_search;
  logic spectrum_busy_before;
  logic spectrum_active;
  int spectrum_code;
  int spectrum_position;
  int spectrum_errors;
  int spectrum_frames;
  int spectrum_frame_errors;
  int spectrum_slot;
  int expected_re;
  int expected_im;
  int turned_errors;
  int turned_frame_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      spectrum_active = 1'b0;
      spectrum_code = 0;
    end else begin
      if (search_busy && !spectrum_busy_before) begin
        while (driven_searches.size() > 0 && driven_searches[0].pulse + 3 < cycle) begin
          void'(driven_searches.pop_front());
        end
        if (driven_searches.size() == 0 || driven_searches[0].pulse + 3 != cycle) begin
          fail("search_busy rose without a search pulse three cycles before");
        end else begin
          running_search = driven_searches.pop_front();
        end
        spectrum_code = 0;
      end
      if (dut.fft_out_sync && dut.frame_kind == 2'd1) begin
        spectrum_slot = spectrum_code == 0 ? running_search.slot_a : running_search.slot_b;
        if (acq_spectrum_build(spectrum_slot, running_search.bpsk, FFT_POINTS) != 0) begin
          fail($sformatf("no model spectrum for slot %0d", spectrum_slot));
        end
        spectrum_active = 1'b1;
        spectrum_position = 0;
        spectrum_frame_errors = 0;
        turned_frame_errors = 0;
      end
      if (spectrum_active) begin
        expected_re = acq_spectrum_re(spectrum_position);
        expected_im = acq_spectrum_im(spectrum_position);
        if (int'(signed'(dut.fft_out_re)) != expected_re ||
            int'(signed'(dut.fft_out_im)) != expected_im) begin
          if (spectrum_frame_errors < 4) begin
            fail($sformatf("code spectrum of slot %0d at output %0d: (%0d, %0d), model (%0d, %0d)",
                           spectrum_slot, spectrum_position, signed'(dut.fft_out_re),
                           signed'(dut.fft_out_im), expected_re, expected_im));
          end
          spectrum_frame_errors++;
        end
        expected_re = acq_spectrum_turned_re(spectrum_position);
        expected_im = acq_spectrum_turned_im(spectrum_position);
        if (int'(signed'(dut.fft_turned_re)) != expected_re ||
            int'(signed'(dut.fft_turned_im)) != expected_im) begin
          if (turned_frame_errors < 4) begin
            fail($sformatf("lane 1 code spectrum of slot %0d at output %0d: (%0d, %0d), model (%0d, %0d)",
                           spectrum_slot, spectrum_position, signed'(dut.fft_turned_re),
                           signed'(dut.fft_turned_im), expected_re, expected_im));
          end
          turned_frame_errors++;
        end
        spectrum_position++;
        if (spectrum_position == FFT_POINTS) begin
          spectrum_active = 1'b0;
          spectrum_frames++;
          spectrum_errors += spectrum_frame_errors;
          turned_errors += turned_frame_errors;
          $display("code spectrum of slot %0d (%s): %0d and %0d of %0d outputs of lanes 0 and 1 differ from the model",
                   spectrum_slot, running_search.bpsk != 0 ? "BPSK" : "BOC(1,1)",
                   spectrum_frame_errors, turned_frame_errors, FFT_POINTS);
          spectrum_code++;
        end
      end
    end
    spectrum_busy_before = rst_n && search_busy;
  end

  // a pulse follows only a cycle without cmd_hold, as the register file keeps
  // the ACQ_CMD write waiting
  task automatic wait_hold();
    while (cmd_hold) @(posedge clk);
  endtask

  task automatic drive_capture(input longint start, input int dwells, output capture_t command);
    wait_hold();
    capture_start  <= 1'b1;
    capture_index  <= start;
    capture_dwells <= 3'(dwells);
    acq_cmd_index  <= bus_index() - write_lag;
    command.pulse  = cycle + 1;
    command.start  = start;
    command.write_index = bus_index() - write_lag;
    command.dwells = dwells;
  endtask

  task automatic drive_search(input search_t request, output search_t command);
    wait_hold();
    command = request;
    search_start     <= 1'b1;
    search_slot_a    <= 8'(request.slot_a);
    search_slot_b    <= 8'(request.slot_b);
    search_two_codes <= 1'(request.two_codes);
    search_bpsk      <= 1'(request.bpsk);
    search_flip      <= 1'(request.flip);
    search_centre    <= request.centre;
    acq_half_span    <= 6'(request.span);
    acq_dwells       <= 3'(request.dwells_setting);
    command.pulse = cycle + 1;
    command.wait_before = code_wait;
    driven_searches.push_back(command);
  endtask

  task automatic end_commands();
    @(posedge clk);
    capture_start <= 1'b0;
    search_start  <= 1'b0;
    scramble_operands();
    acq_half_span <= 6'($urandom);
    acq_dwells    <= 3'($urandom);
  endtask

  task automatic capture(input longint start, input int dwells, output capture_t command);
    @(posedge clk);
    drive_capture(start, dwells, command);
    end_commands();
  endtask

  // a pulse in slot 6 or 7 of a sample is kept to acq_refuse and acq_layout,
  // where the capture timing itself is checked
  task automatic capture_early_slot(input longint start, input int dwells, output capture_t command);
    do @(posedge clk); while ((slot + 1) % 8 >= 6);
    drive_capture(start, dwells, command);
    end_commands();
  endtask

  task automatic capture_in_slot(input int bus_slot, input longint lead, input int dwells,
                                 output capture_t command);
    do @(posedge clk); while ((slot + 1) % 8 != bus_slot);
    drive_capture(bus_index() + lead, dwells, command);
    end_commands();
  endtask

  task automatic search(input search_t request, output search_t command);
    @(posedge clk);
    drive_search(request, command);
    end_commands();
  endtask

  task automatic expect_refused(input longint pulse, input logic late);
    refused_expected.push_back(pulse + 3);
    if (late) late_expected.push_back(pulse + 3);
  endtask

  task automatic expect_busy_rise(input longint pulse, input logic is_capture);
    fork
      begin
        wait_cycle(pulse + 2);
        if (is_capture ? capture_busy : search_busy) begin
          fail($sformatf("%s busy before the decision of the command in cycle %0d",
                         is_capture ? "capture" : "search", pulse));
        end
        @(posedge clk);
        if (!(is_capture ? capture_busy : search_busy)) begin
          fail($sformatf("%s busy not raised after the decision of the command in cycle %0d",
                         is_capture ? "capture" : "search", pulse));
        end
      end
    join_none
  endtask

  task automatic capture_accepted(input capture_t command);
    expect_busy_rise(command.pulse, 1'b1);
    accepted_start = command.start;
  endtask

  task automatic wait_capture(input capture_t command);
    longint dwells = longint'(command.dwells);
    longint last = command.start + longint'(STAGGER) * (dwells - 1) + longint'(INPUTS) - 1;
    int count = capture_done_count;
    while (capture_done_count == count) @(posedge clk);
    if (capture_done_index < last || capture_done_index > last + 16) begin
      fail($sformatf("capture_done with sample %0d on the bus, last input sample %0d",
                     capture_done_index, last));
    end
    snapshot_start  = command.start;
    snapshot_dwells = command.dwells;
  endtask

  task automatic wait_record(output record_t record);
    longint limit = cycle + 8000000;
    while (records.size() == 0 && cycle < limit) @(posedge clk);
    if (records.size() == 0) begin
      $error("TEST FAILED: no record within 8,000,000 cycles");
      $finish;
    end
    record = records.pop_front();
  endtask

  // search arithmetic
  function automatic int code_length(input int code_slot);
    return code_slot < 100 ? 4092 : 1023;
  endfunction

  function automatic int profile_length(input int code_slot);
    return code_length(code_slot) == 1023 && FFT_POINTS == 16384 ? 4096 : FFT_POINTS;
  endfunction

  function automatic int dwells_used(input int setting);
    int used = setting < 1 ? 1 : setting;
    return used > snapshot_dwells ? snapshot_dwells : used;
  endfunction

  function automatic longint search_cycles(input search_t command);
    longint codes = command.two_codes != 0 ? 2 : 1;
    longint used = longint'(dwells_used(command.dwells_setting));
    longint gap = used < 3 ? 3 - used : 0;
    longint span = longint'(command.span);
    longint slots = codes + used + gap + (2 * span + 1) * codes * used;
    longint points = longint'(FFT_POINTS);
    longint pairs = longint'(LOG2_POINTS) / 2;
    longint latency = points + 12 * pairs - 8;
    longint words = profile_length(command.slot_a) == 4096 && FFT_POINTS == 16384 ? 4096 : points / 2;
    longint code_words = codes * (code_length(command.slot_a) == 4092 ? 128 : 32);
    return slots * points + latency + 2 * words + code_words + longint'(CODE_LATENCY) + 55;
  endfunction

  function automatic logic [63:0] word5(input int centre, input int span, input int used);
    return (64'd6 << 48) | (64'(used & 7) << 40) | (64'(span & 255) << 32) | {32'd0, centre};
  endfunction

  task automatic expect_word(input string what, input int index, input logic [63:0] seen,
                             input logic [63:0] expected);
    if (seen !== expected) begin
      fail($sformatf("%s word %0d: expected %016h, seen %016h", what, index, expected, seen));
    end
  endtask

  task automatic check_refused_search(input string what, input record_t record, input search_t command,
                                      input int used);
    logic [63:0] header = {32'd0, 8'(command.slot_b), 8'(command.slot_a), 1'b0, 1'(command.flip), 1'b0,
                           1'(command.bpsk), 1'(command.two_codes), 1'b0, 1'b1, 5'd0, 4'd3};
    expect_word(what, 0, record.word[0], header);
    expect_word(what, 1, record.word[1], 64'(accepted_start));
    for (int w = 2; w <= 4; w++) expect_word(what, w, record.word[w], 64'd0);
    expect_word(what, 5, record.word[5], word5(command.centre, command.span, used));
    for (int w = 6; w <= 7; w++) expect_word(what, w, record.word[w], 64'd0);
  endtask

  task automatic check_refused_capture(input string what, input record_t record, input capture_t command,
                                       input logic late);
    logic [63:0] header = {32'd0, 16'd0, 2'd0, 1'b1, 1'b0, 1'b0, late, 1'b1, 5'd0, 4'd3};
    expect_word(what, 0, record.word[0], header);
    expect_word(what, 1, record.word[1], 64'(command.start));
    for (int w = 2; w <= 4; w++) expect_word(what, w, record.word[w], 64'd0);
    expect_word(what, 5, record.word[5], word5(0, 0, command.dwells));
    for (int w = 6; w <= 7; w++) expect_word(what, w, record.word[w], 64'd0);
  endtask

  // fields of an accepted search record, apart from the map values
  task automatic check_search_record(input string what, input record_t record, input search_t command,
                                     input longint start, input logic exact_cycles);
    logic [63:0] header = {32'd0, 8'(command.slot_b), 8'(command.slot_a), 1'b0, 1'(command.flip), 1'b0,
                           1'(command.bpsk), 1'(command.two_codes), 1'b0, 1'b0, 5'd0, 4'd3};
    logic [63:0] header_b0 = header & ~64'hff00_0000;
    longint measured = record.valid_cycle - command.pulse;
    longint expected = search_cycles(command) + (code_wait - command.wait_before);
    int length = profile_length(command.slot_a);
    int peak_delay = int'(record.word[3][15:0]);
    int second_delay = int'(record.word[3][47:32]);
    int distance;

    // slot B of a one-code search may be reported as commanded or as zero
    if (record.word[0] !== header && (command.two_codes != 0 || record.word[0] !== header_b0)) begin
      expect_word(what, 0, record.word[0], header);
    end
    expect_word(what, 1, record.word[1], 64'(start));
    expect_word(what, 5, record.word[5], word5(command.centre, command.span,
                                                dwells_used(command.dwells_setting)));
    for (int w = 6; w <= 7; w++) expect_word(what, w, record.word[w], 64'd0);
    if (longint'(record.word[4][63:32]) != measured) begin
      fail($sformatf("%s: record cycle count %0d, measured %0d", what, record.word[4][63:32], measured));
    end
    if (exact_cycles && measured != expected) begin
      fail($sformatf("%s: search took %0d cycles, the specification gives %0d", what, measured, expected));
    end
    if (peak_delay >= length || second_delay >= length) begin
      fail($sformatf("%s: delays %0d and %0d outside the profile of %0d", what, peak_delay,
                     second_delay, length));
    end
    distance = (second_delay - peak_delay + length) % length;
    if (length - distance < distance) distance = length - distance;
    if (distance <= 4) begin
      fail($sformatf("%s: second peak at %0d within one chip of the peak at %0d", what, second_delay,
                     peak_delay));
    end
    if (record.word[2][63:32] > record.word[2][31:0]) begin
      fail($sformatf("%s: second peak %0d above the peak %0d", what, record.word[2][63:32],
                     record.word[2][31:0]));
    end
  endtask

  function automatic real tolerance(input real value, input int frames);
    return GAIN_ERROR * value + 6.0 * ERROR_LSB * $sqrt(value / 2.0) + 2.0 * frames;
  endfunction

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // rtl profile against the floating-point map of dv/scripts/acq_map.py
  task automatic compare_map(input string what, input record_t record, input search_t command,
                             input longint start);
    string script = "dv/scripts/acq_map.py";
    int used = dwells_used(command.dwells_setting);
    int frames = used * (command.two_codes != 0 ? 2 : 1);
    real peak = real'(record.word[2][31:0]);
    real second = real'(record.word[2][63:32]);
    real mean = real'(record.word[4][31:0]);
    int peak_delay = int'(record.word[3][15:0]);
    int peak_m = int'(signed'(record.word[3][31:16]));
    int second_delay = int'(record.word[3][47:32]);
    int second_m = int'(signed'(record.word[3][63:48]));
    real model_peak, model_second, model_mean, at_peak, at_second, direct_peak, direct_second;
    int model_peak_delay, model_peak_m, model_second_delay, model_second_m;
    real ratio, model_ratio, ratio_tolerance;
    int status;

    void'($value$plusargs("acq_map=%s", script));
    status = acq_map_run(script, start, FFT_POINTS, used, command.slot_a, command.slot_b,
                         command.two_codes, command.bpsk, command.flip, command.centre, command.span,
                         peak_delay, peak_m, second_delay, second_m, model_peak, model_peak_delay,
                         model_peak_m, model_second, model_second_delay, model_second_m, model_mean,
                         at_peak, at_second, direct_peak, direct_second);
    if (status != 0) begin
      fail($sformatf("%s: the floating-point map could not be computed", what));
      return;
    end
    $display("%s: rtl peak %0.0f at (%0d, %0d), second %0.0f at (%0d, %0d), mean %0.0f", what, peak,
             peak_delay, peak_m, second, second_delay, second_m, mean);
    $display("%s: map peak %0.1f at (%0d, %0d), second %0.1f at (%0d, %0d), mean %0.1f", what,
             model_peak, model_peak_delay, model_peak_m, model_second, model_second_delay,
             model_second_m, model_mean);

    $display("%s: direct correlation %0.1f at the peak and %0.1f at the second peak%s", what, direct_peak,
             direct_second, command.flip != 0 ? ", with the sign-change hypothesis" : "");
    if (magnitude(peak - at_peak) > tolerance(at_peak, frames)) begin
      fail($sformatf("%s: peak %0.0f, map %0.1f at that cell", what, peak, at_peak));
    end
    if (direct_peak < 0.0 || direct_second < 0.0) begin
      $display("%s: the map's transforms clip, so the record is compared with the map alone", what);
    end
    if (direct_peak >= 0.0 && magnitude(peak - direct_peak) > tolerance(direct_peak, frames)) begin
      fail($sformatf("%s: peak %0.0f, direct correlation %0.1f at that cell", what, peak, direct_peak));
    end
    if (direct_second >= 0.0 && magnitude(second - direct_second) > tolerance(direct_second, frames)) begin
      fail($sformatf("%s: second peak %0.0f, direct correlation %0.1f at that cell", what, second,
                     direct_second));
    end
    if (at_peak < model_peak - tolerance(model_peak, frames) - tolerance(at_peak, frames)) begin
      fail($sformatf("%s: peak at (%0d, %0d), map peak at (%0d, %0d)", what, peak_delay, peak_m,
                     model_peak_delay, model_peak_m));
    end
    if (magnitude(second - at_second) > tolerance(at_second, frames)) begin
      fail($sformatf("%s: second peak %0.0f, map %0.1f at that cell", what, second, at_second));
    end
    if (magnitude(mean - model_mean) > tolerance(model_mean, frames)) begin
      fail($sformatf("%s: mean %0.0f, map %0.1f", what, mean, model_mean));
    end
    ratio = peak / (second > 0.0 ? second : 1.0);
    model_ratio = model_peak / model_second;
    ratio_tolerance = (1.0 + tolerance(model_peak, frames) / model_peak) /
        (1.0 - tolerance(model_second, frames) / model_second) - 1.0;
    $display("%s: peak to second peak %0.3f, map %0.3f, tolerance %0.1f%%", what, ratio, model_ratio,
             100.0 * ratio_tolerance);
    if (magnitude(ratio / model_ratio - 1.0) > ratio_tolerance) begin
      fail($sformatf("%s: peak to second peak %0.3f, map %0.3f", what, ratio, model_ratio));
    end
  endtask

  // the peak against the signal's own delay and Doppler
  function automatic logic near_truth(input record_t record, input search_t command, input real delay,
                                      input real doppler_hz);
    int length = profile_length(command.slot_a);
    real peak_delay = real'(record.word[3][15:0]);
    real peak_m = real'(int'(signed'(record.word[3][31:16])));
    real centre_hz = real'(command.centre) * 4.096e6 / 4294967296.0;
    real error = peak_delay - delay;
    while (error > length / 2.0) error -= length;
    while (error < -length / 2.0) error += length;
    return magnitude(error) <= 1.0 && magnitude(centre_hz + peak_m * STEP_HZ - doppler_hz) <= 125.0;
  endfunction

  function automatic int hz_to_centre(input real hz);
    return int'(hz / 4.096e6 * 4294967296.0);
  endfunction

  // signal with the code's first chip at the given delay after the start
  function automatic real phase_for_delay(input real delay, input real doppler_hz, input int length);
    real chips = delay / 4.096e6 * 1.023e6 * (1.0 + doppler_hz / 1575.42e6);
    return length - chips;
  endfunction

  int seed;
  int draw;

  function automatic real uniform();
    draw++;
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // one directed snapshot searched and compared with the map and the truth
  task automatic directed(input string what, input logic gps, input int slot_data, input int slot_pilot,
                          input real cn0, input real doppler_hz, input real delay, input int dwells,
                          input int secondary, input int data_mode);
    capture_t command;
    int length = gps ? 1023 : 4092;
    longint start = bus_index() + 200 + longint'(pick(0, 1000));
    acq_signal_setup(seed + draw, 1, int'(gps), slot_data, slot_pilot, cn0, doppler_hz,
                     phase_for_delay(delay, doppler_hz, length), uniform(), start, secondary, data_mode);
    draw++;
    capture_early_slot(start, dwells, command);
    capture_accepted(command);
    wait_capture(command);
    $display("%s: snapshot of %0d dwells from sample %0d, delay %0.2f, Doppler %0.1f Hz", what,
             dwells, start, acq_signal_delay(start), doppler_hz);
  endtask

  task automatic searched(input string what, input search_t request, input real delay,
                          input real doppler_hz, input logic map, input logic truth);
    search_t command;
    record_t record;
    search(request, command);
    expect_busy_rise(command.pulse, 1'b0);
    wait_record(record);
    check_search_record(what, record, command, snapshot_start, 1'b1);
    if (map) compare_map(what, record, command, snapshot_start);
    if (truth && !near_truth(record, command, delay, doppler_hz)) begin
      fail($sformatf("%s: peak (%0d, %0d) away from delay %0.2f and %0.1f Hz", what,
                     record.word[3][15:0], int'(signed'(record.word[3][31:16])), delay, doppler_hz));
    end
    settle(4);
    check_pulses(what);
  endtask

  function automatic search_t request(input int slot_a, input int slot_b, input int two_codes,
                                      input int bpsk, input real centre_hz, input int span,
                                      input int dwells_setting);
    search_t result;
    result.pulse = 0;
    result.slot_a = slot_a;
    result.slot_b = slot_b;
    result.two_codes = two_codes;
    result.bpsk = bpsk;
    result.flip = 0;
    result.centre = hz_to_centre(centre_hz);
    result.span = span;
    result.dwells_setting = dwells_setting;
    result.wait_before = 0;
    return result;
  endfunction

  task automatic start_up();
    longint release_cycle;
    reset_dut(8, release_cycle);
    wait_twiddle(release_cycle);
  endtask

  // tests
  task automatic test_cycles();
    search_t issued;
    record_t record;
    int prn = pick(0, 49);
    real delay = uniform() * FFT_POINTS;
    longint measured;

    start_up();
    directed("acq_cycles", 1'b0, 2 * prn, 2 * prn + 1, 45.0, 6000.0, delay, 4, int'($urandom), DATA_RANDOM);
    search(request(2 * prn + 1, 0, 0, 0, 0.0, 48, 4), issued);
    expect_busy_rise(issued.pulse, 1'b0);
    wait_record(record);
    measured = record.valid_cycle - issued.pulse;
    $display("acq_cycles: one code, +/-6 kHz, four dwells: %0d cycles from the search command to the record",
             measured);
    if (measured > CYCLE_BUDGET) fail($sformatf("search took %0d cycles, over %0d", measured, CYCLE_BUDGET));
    check_search_record("acq_cycles", record, issued, snapshot_start, 1'b1);
    if (!near_truth(record, issued, delay, 6000.0)) begin
      fail($sformatf("peak (%0d, %0d) away from delay %0.2f and m = 48", record.word[3][15:0],
                     int'(signed'(record.word[3][31:16])), delay));
    end
    compare_map("acq_cycles", record, issued, snapshot_start);
    check_pulses("acq_cycles");
  endtask

  task automatic test_map();
    int prn = pick(0, 48);
    int data = 2 * prn;
    int pilot = 2 * prn + 1;
    int gps_slot = pick(100, 131);
    real delay;
    real doppler;

    start_up();

    // no sign changes here, so that the peak is where the truth check looks
    // for it; the mid-dwell case below has them

    // peak at the start of the code wrap, code reads stalled, records held back
    code_stalls = 1'b1;
    record_stalls = 1'b1;
    delay = 0.3;
    doppler = 875.0;
    directed("wrap low", 1'b0, data, pilot, 45.0, doppler, delay, 2, 0, DATA_CONSTANT);
    searched("wrap low", request(pilot, 0, 0, 0, doppler, 2, 2), delay, doppler, 1'b1, 1'b1);
    code_stalls = 1'b0;
    record_stalls = 1'b0;

    // peak at the end of the code wrap, both codes of the PRN
    delay = FFT_POINTS - 0.7;
    doppler = -1625.0;
    directed("wrap high", 1'b0, data, pilot, 45.0, doppler, delay, 2, 0, DATA_CONSTANT);
    searched("wrap high", request(data, pilot, 1, 0, doppler, 1, 2), delay, doppler, 1'b1, 1'b1);

    // peak on each edge of the span, in pass 0 (even span) and pass 1 (odd span)
    delay = uniform() * FFT_POINTS;
    doppler = -2250.0;
    directed("span edges", 1'b0, data, pilot, 45.0, doppler, delay, 2, 0, DATA_CONSTANT);
    searched("edge m = +2", request(pilot, 0, 0, 0, doppler - 2 * STEP_HZ, 2, 2), delay, doppler, 1'b1,
             1'b1);
    searched("edge m = -2", request(pilot, 0, 0, 0, doppler + 2 * STEP_HZ, 2, 0), delay, doppler, 1'b1,
             1'b1);
    searched("edge m = +3", request(pilot, 0, 0, 0, doppler - 3 * STEP_HZ, 3, 7), delay, doppler, 1'b1,
             1'b1);
    searched("edge m = -3", request(data, pilot, 1, 0, doppler + 3 * STEP_HZ, 3, 1), delay, doppler, 1'b1,
             1'b1);

    // 1,023-chip code with the folded profile
    delay = uniform() * 4096.0;
    doppler = 1250.0;
    directed("gps fold", 1'b1, gps_slot, gps_slot, 45.0, doppler, delay, 2, 0, DATA_CONSTANT);
    searched("gps fold", request(gps_slot, 0, 0, 1, doppler - STEP_HZ, 2, 2), delay, doppler, 1'b1, 1'b1);

    // epoch at mid-dwell of the even dwells under alternating secondary chips
    // and data, so that the even dwells cancel and only the odd ones remain
    delay = FFT_POINTS / 2.0;
    doppler = 375.0;
    directed("mid-dwell epoch", 1'b0, data, pilot, 45.0, doppler, delay, 4, 32'h00aa_aaaa, DATA_ALTERNATE);
    searched("mid-dwell epoch, pilot", request(pilot, 0, 0, 0, doppler, 2, 4), delay, doppler, 1'b1, 1'b1);
    searched("mid-dwell epoch, two codes", request(data, pilot, 1, 0, doppler, 1, 4), delay, doppler, 1'b1,
             1'b1);
  endtask

  task automatic test_accuracy(input int flip);
    capture_t command;
    search_t issued;
    record_t record;
    int hits = 0;
    int runs = 100;
    real cn0 = 38.0;
    longint start;

    void'($value$plusargs("runs=%d", runs));
    void'($value$plusargs("cn0=%f", cn0));
    start_up();
    for (int run = 0; run < runs; run++) begin
      int prn = pick(0, 49);
      real delay = uniform() * FFT_POINTS;
      real doppler = (uniform() * 2.0 - 1.0) * 500.0;
      search_t wanted;
      start = bus_index() + 100 + longint'(pick(0, 3000));
      acq_signal_setup(seed + draw, 1, 0, 2 * prn, 2 * prn + 1, cn0, doppler,
                       phase_for_delay(delay, doppler, 4092), uniform(), start, int'($urandom),
                       DATA_RANDOM);
      draw++;
      capture_early_slot(start, 4, command);
      capture_accepted(command);
      wait_capture(command);
      wanted = request(2 * prn, 2 * prn + 1, 1, 0, 0.0, 4, 4);
      wanted.flip = flip;
      search(wanted, issued);
      wait_record(record);
      check_search_record("acq_accuracy", record, issued, start, 1'b1);
      if (near_truth(record, issued, delay, doppler)) hits++;
      else begin
        $display("acq_accuracy: run %0d missed: delay %0.2f Doppler %0.1f Hz, peak (%0d, %0d) ratio %0.2f",
                 run, delay, doppler, record.word[3][15:0], int'(signed'(record.word[3][31:16])),
                 real'(record.word[2][31:0]) / real'(record.word[2][63:32]));
      end
      if ((run + 1) % 10 == 0) $display("acq_accuracy: %0d of %0d correct", hits, run + 1);
    end
    check_pulses("acq_accuracy");
    $display("acq_accuracy: %0d of %0d snapshots within one sample and 125 Hz at %0.1f dB-Hz", hits, runs,
             cn0);
    $display("FIGURE accuracy (snapshots within one sample and 125 Hz): measured %0d of %0d, target %0d: %s", hits,
             runs, (95 * runs + 99) / 100, hits * 100 < 95 * runs ? "FAIL" : "PASS");
    if (hits * 100 < 95 * runs) figures_missed = "accuracy";
  endtask

  task automatic test_layout();
    capture_t command;
    capture_t refused;
    record_t record;
    int gps_slot = pick(100, 131);
    real delay = uniform() * FFT_POINTS;
    real doppler = -1500.0;

    start_up();
    capture(bus_index() + 500, 2, refused);
    expect_refused(refused.pulse, 1'b0);
    wait_record(record);
    check_refused_capture("two dwells in the layout build", record, refused, 1'b0);
    for (int bus_slot = 0; bus_slot < 8; bus_slot++) begin
      capture_in_slot(bus_slot, 100 + longint'(pick(0, 1000)), 1, command);
      capture_accepted(command);
      wait_capture(command);
    end
    settle(4);
    check_pulses("capture commanded in each slot");
    directed("layout", 1'b1, gps_slot, gps_slot, 48.0, doppler, delay, 1, 0, DATA_CONSTANT);
    searched("layout", request(gps_slot, 0, 0, 1, doppler + 3 * STEP_HZ, 3, 1), delay, doppler, 1'b1, 1'b1);
    searched("layout, 4,092-chip code", request(pick(0, 99), 0, 0, 0, 0.0, 1, 1), delay, doppler, 1'b1,
             1'b0);
  endtask

  // sign-change searches: every code epoch flips the data, and on the E1
  // pilot the secondary code as well
  function automatic search_t flip_request(input int slot_a, input int slot_b, input int two_codes,
                                           input int bpsk, input real centre_hz, input int span,
                                           input int dwells_setting);
    search_t result = request(slot_a, slot_b, two_codes, bpsk, centre_hz, span, dwells_setting);
    result.flip = 1;
    return result;
  endfunction

  task automatic flip_snapshot(input string what, input logic gps, input int slot_data,
                               input int slot_pilot, input real cn0, input real doppler_hz, input real delay,
                               input int dwells);
    directed(what, gps, slot_data, slot_pilot, cn0, doppler_hz, delay, dwells, SECONDARY_ALTERNATE,
             DATA_EPOCH);
  endtask

  // a refused search keeps FLIP in its record; with a capture running there
  // is no snapshot, so the record gives 0 dwells only when that is checked
  task automatic refused_flip_search(input string what, input search_t wanted, input logic check_dwells);
    capture_t running;
    search_t refused;
    record_t record;
    logic [63:0] settings;
    capture_early_slot(bus_index() + 200, 1, running);
    capture_accepted(running);
    search(wanted, refused);
    expect_refused(refused.pulse, 1'b0);
    wait_record(record);
    settings = word5(refused.centre, refused.span, 0);
    if (!check_dwells) begin
      settings[42:40] = record.word[5][42:40];
      check_refused_search(what, record, refused, int'(record.word[5][42:40]));
    end else begin
      check_refused_search(what, record, refused, 0);
    end
    if (record.word[0][14] !== 1'b1) fail($sformatf("%s: FLIP clear in the refused record", what));
    if (record.word[5] !== settings) fail($sformatf("%s: settings word %016h", what, record.word[5]));
    wait_capture(running);
    settle(4);
    check_pulses(what);
  endtask

  // a refused search during a capture that follows a complete snapshot
  task automatic test_refused_dwells();
    int gps_slot = pick(100, 131);
    capture_t command;
    start_up();
    capture_early_slot(bus_index() + 200, 1, command);
    capture_accepted(command);
    wait_capture(command);
    searched("search of the first snapshot", flip_request(gps_slot, 0, 0, 1, 0.0, 0, 1), 0.0, 0.0, 1'b0,
             1'b0);
    refused_flip_search("search refused during a second capture", flip_request(gps_slot, 0, 0, 1, 0.0, 1, 1),
                        1'b1);
  endtask

  // the layout build holds one period of a 1,023-chip code in its dwell, so
  // the sign-change hypothesis is exact there
  task automatic test_flip_layout();
    int gps_slot = pick(100, 131);
    int other_slot = 100 + (gps_slot - 100 + 1 + pick(0, 30)) % 32;
    real delay;
    real doppler;

    start_up();
    code_stalls = 1'b1;
    record_stalls = 1'b1;

    // sign change at the first sample of the dwell, peak in pass 1
    delay = 0.4;
    doppler = 1000.0;
    flip_snapshot("flip, first sample", 1'b1, gps_slot, gps_slot, 48.0, doppler, delay, 1);
    searched("flip, first sample", flip_request(gps_slot, 0, 0, 1, doppler - STEP_HZ, 2, 1), delay,
             doppler, 1'b1, 1'b1);

    // sign change at mid-dwell, where only the hypothesis keeps the peak;
    // then the same snapshot without FLIP
    delay = FFT_POINTS / 2.0 + 0.3;
    doppler = -500.0;
    flip_snapshot("flip, middle", 1'b1, gps_slot, gps_slot, 48.0, doppler, delay, 1);
    searched("flip, middle", flip_request(gps_slot, 0, 0, 1, doppler, 1, 1), delay, doppler, 1'b1, 1'b1);
    searched("flip off after flip, middle", request(gps_slot, 0, 0, 1, doppler, 1, 1), delay, doppler,
             1'b1, 1'b0);

    // sign change at the last sample, peak on the lower edge of the span
    delay = FFT_POINTS - 0.6;
    doppler = 0.0;
    flip_snapshot("flip, last sample", 1'b1, gps_slot, gps_slot, 48.0, doppler, delay, 1);
    searched("flip, last sample, edge m = -2", flip_request(gps_slot, 0, 0, 1, doppler + 2 * STEP_HZ, 2, 1),
             delay, doppler, 1'b1, 1'b1);

    // a quarter into the dwell, peak on the upper edge of the span, two codes
    delay = FFT_POINTS / 4.0 + 0.2;
    doppler = 1500.0;
    flip_snapshot("flip, two codes", 1'b1, gps_slot, gps_slot, 48.0, doppler, delay, 1);
    searched("flip, two codes, edge m = +3", flip_request(gps_slot, other_slot, 1, 1, doppler - 3 * STEP_HZ,
             3, 1), delay, doppler, 1'b1, 1'b1);
    code_stalls = 1'b0;
    record_stalls = 1'b0;
    searched("flip off after flip, two codes", request(gps_slot, other_slot, 1, 1, doppler - 3 * STEP_HZ, 3,
             1), delay, doppler, 1'b1, 1'b0);

    refused_flip_search("flip refused during a capture", flip_request(gps_slot, other_slot, 1, 1, 0.0, 2, 1),
                        1'b0);
  endtask

  // the full build holds one period of a 4,092-chip code in each dwell, and
  // the stagger puts the odd dwell's epoch half a dwell away from the even one's
  task automatic test_flip();
    int prn = pick(0, 49);
    int data = 2 * prn;
    int pilot = 2 * prn + 1;
    real delay;
    real doppler;

    start_up();

    // epoch at the code wrap of dwell 0 and mid-dwell in dwell 1, code reads
    // stalled and records held back
    code_stalls = 1'b1;
    record_stalls = 1'b1;
    delay = 0.3;
    doppler = 875.0;
    flip_snapshot("flip, wrap low", 1'b0, data, pilot, 45.0, doppler, delay, 2);
    searched("flip, wrap low", flip_request(pilot, 0, 0, 0, doppler, 1, 2), delay, doppler, 1'b1, 1'b1);
    code_stalls = 1'b0;
    record_stalls = 1'b0;

    // epoch at the last sample of a single dwell, two codes, peak on the span
    // edge; then the same snapshot without FLIP
    delay = FFT_POINTS - 0.7;
    doppler = -1625.0;
    flip_snapshot("flip, wrap high", 1'b0, data, pilot, 45.0, doppler, delay, 1);
    searched("flip, wrap high, two codes, edge m = -1", flip_request(data, pilot, 1, 0, doppler + STEP_HZ, 1,
             2), delay, doppler, 1'b1, 1'b1);
    searched("flip off after flip, wrap high", request(pilot, 0, 0, 0, doppler, 1, 2), delay, doppler, 1'b1,
             1'b0);
  endtask

  // code frames of both code lengths and replicas, from slot A and slot B
  task automatic test_spectrum();
    capture_t command;
    int long_a = pick(0, 99);
    int long_b = pick(0, 99);
    int short_a = pick(100, 131);
    int short_b = pick(100, 131);

    start_up();
    capture_early_slot(bus_index() + 200 + longint'(pick(0, 1000)), 1, command);
    capture_accepted(command);
    wait_capture(command);
    searched("spectrum, 4,092 chips", request(long_a, 0, 0, 0, 0.0, 0, 1), 0.0, 0.0, 1'b0, 1'b0);
    searched("spectrum, 4,092 chips, two codes, BPSK", request(long_a, long_b, 1, 1, 0.0, 0, 1), 0.0,
             0.0, 1'b0, 1'b0);
    searched("spectrum, 1,023 chips", request(short_a, 0, 0, 0, 0.0, 0, 1), 0.0, 0.0, 1'b0, 1'b0);
    searched("spectrum, 1,023 chips, two codes, BPSK", request(short_a, short_b, 1, 1, 0.0, 0, 1), 0.0,
             0.0, 1'b0, 1'b0);
    if (spectrum_frames != 6) fail($sformatf("%0d code frames compared, expected 6", spectrum_frames));
  endtask

  task automatic refusal_record(input string what, output record_t record, output logic found);
    for (int count = 0; count < 200 && records.size() == 0; count++) @(posedge clk);
    found = records.size() != 0;
    if (found) record = records.pop_front();
    else fail($sformatf("%s: no refused record", what));
  endtask

  // a capture that must be refused; one that is taken is stopped by a reset
  task automatic late_case(input string what, input longint lead, input int dwells, input logic late,
                           inout longint release_cycle);
    capture_t command;
    record_t record;
    logic found;
    @(posedge clk);
    drive_capture(bus_index() + lead, dwells, command);
    end_commands();
    expect_refused(command.pulse, late);
    refusal_record(what, record, found);
    if (found) check_refused_capture(what, record, command, late);
    settle(4);
    check_pulses(what);
    if (capture_busy) begin
      fail($sformatf("%s: capture taken", what));
      reset_dut(8, release_cycle);
    end
  endtask

  task automatic test_refuse();
    capture_t command;
    capture_t running;
    capture_t late;
    capture_t other;
    search_t issued;
    search_t refused;
    search_t searching;
    record_t record;
    longint release_cycle;
    int prn = pick(0, 49);
    search_t pilot_search = request(2 * prn + 1, pick(0, 131), 0, 0, 250.0, 2, 3);
    real delay = uniform() * FFT_POINTS;
    capture_t queued[8];
    int done_before;
    int taken;

    // the signal stays the same for the whole test
    acq_signal_setup(seed, 1, 0, 2 * prn, 2 * prn + 1, 45.0, 250.0, phase_for_delay(delay, 250.0, 4092),
                     0.25, 0, int'($urandom), DATA_RANDOM);

    // a search with FLIP in the first cycle after reset, during the twiddle
    // fill
    reset_dut(8, release_cycle);
    issued = request(7, 9, 1, 1, -500.0, 5, 2);
    issued.flip = 1;
    drive_search(issued, refused);
    end_commands();
    if (refused.pulse != release_cycle) fail("search not in the first cycle after reset");
    expect_refused(refused.pulse, 1'b0);
    wait_record(record);
    check_refused_search("search during the twiddle fill", record, refused, 0);
    check_pulses("search during the twiddle fill");

    // late captures, one of them across the 32-bit boundary of the index,
    // all during the fill
    late_case("capture 63 samples ahead", 63, 1, 1'b1, release_cycle);
    late_case("capture in the past", -1000, 2, 1'b1, release_cycle);
    late_case("capture of no dwells", 10, 0, 1'b0, release_cycle);
    if (DWELLS < 7) late_case("capture of too many dwells", 100, DWELLS + 1, 1'b0, release_cycle);
    write_lag = 10;
    late_case("capture 63 samples after a write 10 samples before the pulse", 53, 1, 1'b1, release_cycle);
    write_lag = 0;
    while (bus_index() % 64'h1_0000_0000 < 64'hffff_ffe0) @(posedge clk);
    late_case("capture 63 samples ahead across 2^32", 63, 1, 1'b1, release_cycle);

    // capture ACQ_LEAD after its write, which came 64 samples before the
    // pulse, so the start is the index on the bus and the capture is taken
    write_lag = 64;
    capture_in_slot(pick(0, 5), 0, 1, running);
    write_lag = 0;
    capture_accepted(running);
    if (twiddle_ready) fail("twiddle fill ended before the capture test");
    wait_twiddle(release_cycle);

    // commands during the capture: a search, a late capture, and both at once
    search(pilot_search, refused);
    expect_refused(refused.pulse, 1'b0);
    wait_record(record);
    check_refused_search("search during a capture", record, refused, 0);
    capture(bus_index() + 5, 1, late);
    expect_refused(late.pulse, 1'b0);
    wait_record(record);
    check_refused_capture("late capture during a capture", record, late, 1'b0);
    @(posedge clk);
    drive_search(pilot_search, refused);
    drive_capture(bus_index() + 1000, 1, other);
    end_commands();
    expect_refused(refused.pulse, 1'b0);
    wait_record(record);
    check_refused_search("search beside a capture during a capture", record, refused, 0);
    wait_record(record);
    check_refused_capture("capture beside a search during a capture", record, other, 1'b0);
    settle(4);
    check_pulses("commands during a capture");
    wait_capture(running);

    // commands while the search needs the snapshot, then a capture after it
    search(pilot_search, searching);
    expect_busy_rise(searching.pulse, 1'b0);
    wait_cycle(searching.pulse + longint'(FFT_POINTS) * 3 / 2);
    capture(bus_index() + 1000, 1, other);
    expect_refused(other.pulse, 1'b0);
    wait_record(record);
    check_refused_capture("capture while a search needs the snapshot", record, other, 1'b0);
    capture(bus_index() + 3, 1, late);
    expect_refused(late.pulse, 1'b0);
    wait_record(record);
    check_refused_capture("late capture while a search needs the snapshot", record, late, 1'b0);
    search(pilot_search, refused);
    expect_refused(refused.pulse, 1'b0);
    wait_record(record);
    check_refused_search("search during a search", record, refused, 1);
    settle(4);
    check_pulses("commands while a search needs the snapshot");

    // after the reads of the last forward frame the snapshot is free
    wait_cycle(searching.pulse + longint'(FFT_POINTS) * 5 / 2);
    capture_in_slot(6, 1000, 1, command);
    capture_accepted(command);
    wait_record(record);
    check_search_record("search beside a new capture", record, searching, running.start, 1'b0);
    if (!near_truth(record, searching, acq_signal_delay(running.start), 250.0)) begin
      fail("search beside a new capture: peak away from the signal of its own snapshot");
    end
    wait_capture(command);
    settle(4);
    check_pulses("capture after the snapshot is free");

    // the capture waits for its start index in every slot of the pulse
    capture_in_slot(7, 1000, 1, other);
    capture_accepted(other);
    wait_capture(other);
    settle(4);
    check_pulses("capture commanded in slot 7");

    // a search and a capture in one cycle: the search is taken first
    @(posedge clk);
    drive_search(pilot_search, issued);
    drive_capture(bus_index() + 1000, 1, other);
    end_commands();
    expect_busy_rise(issued.pulse, 1'b0);
    expect_refused(other.pulse, 1'b0);
    wait_record(record);
    check_refused_capture("capture beside an accepted search", record, other, 1'b0);
    wait_record(record);
    check_search_record("search beside a capture", record, issued, snapshot_start, 1'b1);
    if (!near_truth(record, issued, acq_signal_delay(snapshot_start), 250.0)) begin
      fail("search beside a capture: peak away from the signal");
    end
    settle(4);
    check_pulses("search and capture in one cycle");

    // refusals while the record port is held: the writer holds one record,
    // three more commands get in before cmd_hold keeps the rest back, and
    // every command gets its record once the port is released
    settle(20);
    record_hold = 1'b1;
    hold_model = 1'b1;
    hold_seen = 1'b0;
    taken = 0;
    fork
      for (int count = 0; count < 8; count++) begin
        capture(bus_index() + 100, 0, queued[count]);
        expect_refused(queued[count].pulse, 1'b0);
        taken++;
      end
    join_none
    settle(400);
    $display("acq_refuse: %0d of eight refused commands taken with the record port held", taken);
    if (!hold_seen) fail("cmd_hold not raised with the record port held");
    if (taken != 4) fail($sformatf("%0d commands taken with the record port held, expected 4", taken));
    if (records.size() != 0) fail("a record with the record port held");
    record_hold = 1'b0;
    while (taken < 8) @(posedge clk);
    settle(400);
    hold_model = 1'b0;
    check_pulses("refusals while the record port is held");
    if (cmd_hold) fail("cmd_hold high with the queue empty");
    if (records.size() != 8) begin
      fail($sformatf("eight refused commands with the record port held gave %0d records", records.size()));
    end
    for (int count = 0; records.size() > 0; count++) begin
      record = records.pop_front();
      check_refused_capture("held refusal", record, queued[count], 1'b0);
    end

    // reset in mid-search: no record, the fill again, a capture in the first
    // cycle after reset, then a reset in mid-capture
    search(pilot_search, issued);
    expect_busy_rise(issued.pulse, 1'b0);
    wait_cycle(issued.pulse + longint'(5 * FFT_POINTS));
    done_before = search_done_count;
    reset_dut(4, release_cycle);
    drive_capture(bus_index() + 64, 1, command);
    end_commands();
    if (command.pulse != release_cycle) fail("capture not in the first cycle after reset");
    if (twiddle_ready) fail("twiddle_ready high after reset");
    capture_accepted(command);
    settle(8 * 2000);
    reset_dut(4, release_cycle);
    wait_twiddle(release_cycle);
    if (capture_busy) fail("capture_busy after a reset in mid-capture");
    search(pilot_search, refused);
    expect_refused(refused.pulse, 1'b0);
    wait_record(record);
    check_refused_search("search after resets in mid-search and mid-capture", record, refused, 0);
    settle(20 * FFT_POINTS);
    if (records.size() != 0) fail("a record after the reset in mid-search");
    if (search_done_count != done_before) fail("search_done after a reset in mid-search");
    check_pulses("resets");

    // a reset in the cycle of the code frame's end pulse, which must not be
    // counted after the reset, then a whole search
    capture_early_slot(bus_index() + 200, 1, command);
    capture_accepted(command);
    wait_capture(command);
    search(pilot_search, issued);
    expect_busy_rise(issued.pulse, 1'b0);
    while (!(dut.u_mul.sink_writing && (&dut.u_mul.sink_pos) && dut.u_mul.sink_kind_reg == 2'd1)) begin
      @(posedge clk);
    end
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    accepted_start = 0;
    if (records.size() != 0) fail("a record after the reset at the end of a code frame");
    wait_twiddle(release_cycle);
    capture_early_slot(bus_index() + 200, 1, command);
    capture_accepted(command);
    wait_capture(command);
    search(pilot_search, issued);
    expect_busy_rise(issued.pulse, 1'b0);
    wait_record(record);
    check_search_record("search after a reset at the end of a code frame", record, issued, command.start,
                        1'b1);
    settle(4);
    check_pulses("reset at the end of a code frame");

    // a reset in the cycle of the prime pulse at the end of a code load, after
    // which nothing of the stopped search may touch the engine's RAMs, then a
    // whole search
    search(pilot_search, issued);
    expect_busy_rise(issued.pulse, 1'b0);
    do @(negedge clk); while (!dut.u_code.prime_all_reg);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    accepted_start = 0;
    wait_twiddle(release_cycle);
    if (records.size() != 0) fail("a record after the reset at the end of a code load");
    capture_early_slot(bus_index() + 200, 1, command);
    capture_accepted(command);
    wait_capture(command);
    search(pilot_search, issued);
    expect_busy_rise(issued.pulse, 1'b0);
    wait_record(record);
    check_search_record("search after a reset at the end of a code load", record, issued, command.start,
                        1'b1);
    settle(4);
    check_pulses("reset at the end of a code load");
  endtask

  initial begin
    string test;
    longint base;
    watchdog = 400000000;
    errors = 0;
    first_error = "";
    figures_missed = "";
    accepted_start = 0;
    write_lag = 0;
    code_stalls = 1'b0;
    snapshot_start = 0;
    snapshot_dwells = 0;
    seed = 1;
    draw = 0;
    rst_n = 1'b0;
    slot = 0;
    sample_valid = 1'b0;
    sample_i = '0;
    sample_q = '0;
    capture_start = 1'b0;
    search_start = 1'b0;
    acq_half_span = '0;
    acq_dwells = '0;
    m_code_ready = 1'b0;
    m_code_rvalid = 1'b0;
    m_code_rdata = '0;
    code_accepted = '0;
    code_wait = 0;
    m_rec_ready = 1'b1;
    record_stalls = 1'b0;
    record_hold = 1'b0;
    hold_model = 1'b0;
    hold_seen = 1'b0;
    record_before = 1'b0;
    spectrum_busy_before = 1'b0;
    spectrum_active = 1'b0;
    spectrum_code = 0;
    spectrum_position = 0;
    spectrum_errors = 0;
    turned_errors = 0;
    spectrum_frames = 0;
    spectrum_frame_errors = 0;
    capture_done_count = 0;
    search_done_count = 0;
    capture_done_index = 0;
    capture_busy_before = 1'b0;
    search_busy_before = 1'b0;
    test = "";
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    if ($value$plusargs("index=%d", base)) next_index = base;
    else if (test == "acq_refuse") next_index = 64'hffff_ffe0 - 100;
    else next_index = longint'($urandom) * 1024;
    sample_index = 64'(next_index);
    acq_memory_fill(seed);
    for (int address = 0; address < 16384; address++) memory[address] = acq_memory_word(address);
    acq_signal_setup(seed, 0, 0, 0, 1, 0.0, 0.0, 0.0, 0.0, 0, 0, DATA_RANDOM);
    scramble_operands();

    case (test)
      "acq_cycles": watchdog = 40000000;
      "acq_map": watchdog = 120000000;
      "acq_refuse": watchdog = 40000000;
      "acq_layout": watchdog = 10000000;
      "acq_spectrum": watchdog = 10000000;
      "acq_flip": watchdog = 40000000;
      "acq_flip_layout": watchdog = 20000000;
      "acq_refused_dwells": watchdog = 4000000;
      default: watchdog = 64'd4000000000;
    endcase
    case (test)
      "acq_cycles": test_cycles();
      "acq_map": test_map();
      "acq_refuse": test_refuse();
      "acq_accuracy": test_accuracy(0);
      "acq_accuracy_flip": test_accuracy(1);
      "acq_layout": test_layout();
      "acq_spectrum": test_spectrum();
      "acq_flip": test_flip();
      "acq_flip_layout": test_flip_layout();
      "acq_refused_dwells": test_refused_dwells();
      default: fail($sformatf("unknown test '%s'", test));
    endcase

    settle(10);
    $display("code spectra: %0d frames compared, %0d and %0d outputs of lanes 0 and 1 differ from the model",
             spectrum_frames, spectrum_errors, turned_errors);
    if (spectrum_frames == 0) fail("no code frame compared with the model");
    if (errors != 0) $error("TEST FAILED: %s (%0d mismatches)", first_error, errors);
    else if (figures_missed != "") $error("TEST FAILED: figures missed: %s", figures_missed);
    else $display("TEST PASSED");
    $finish;
  end

endmodule

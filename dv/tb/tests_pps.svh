  import "DPI-C" function int model_reg_write_cycle(input int address, input int data, input int strb,
                                                    input longint index, input longint handshake);
  import "DPI-C" function int model_tm_mark(input longint edge_cycle);
  import "DPI-C" function int model_pps_mode(input longint cycle);
  import "DPI-C" function int model_pps_quiet(input longint first, input longint last);
  import "DPI-C" function int model_pps_report();
  import "DPI-C" function int model_pps_searches();
  import "DPI-C" function int model_pps_reports_ended();
  import "DPI-C" function void model_meas_hold(input longint first, input longint last);
  import "DPI-C" function int model_meas_flag_episodes();
  import "DPI-C" function int model_time_faults();
  import "DPI-C" function string model_time_fault_reason();
  import "DPI-C" function int model_evt_lost(input int source);

  localparam int ADDR_IRQ_ENABLE = 'h10014;
  localparam int ADDR_PPS_MODE = 'h10220;
  localparam int ADDR_PPS_TIME_FRAC = 'h10224;
  localparam int ADDR_PPS_TIME_LO = 'h10228;
  localparam int ADDR_PPS_TIME_HI = 'h1022C;
  localparam int ADDR_PPS_PERIOD = 'h10230;
  localparam int ADDR_PPS_WIDTH = 'h10234;
  localparam int ADDR_PPS_STATUS = 'h10238;
  localparam int ADDR_PPS_QERR = 'h1023C;
  localparam int ADDR_TM_STATUS = 'h10240;
  localparam int ADDR_TM_TIME_LO = 'h10244;
  localparam int ADDR_TM_TIME_HI = 'h10248;
  localparam int ADDR_TM_TIME_FRAC = 'h1024C;
  localparam int ADDR_PPS_PERIOD_FRAC = 'h10250;
  localparam int PPS_OFF = 0;
  localparam int PPS_FREE = 1;
  localparam int PPS_STEERED = 2;
  localparam int PPS_TIME_MARK = 3;
  localparam int PPS_LEAD = 16;
  localparam int PPS_STATUS_BITS = 'h301;
  localparam int TM_STATUS_BITS = 'hff0300;
  localparam int IRQ_PPS_BITS = 'he000;
  localparam int QERR_HALF = 1 << 28;
  localparam int MARK_SPACING = 16;
  localparam int MISSED_MAX = 255;
  localparam longint ARMING_SEARCH = 20000;
  localparam int CH_SLEW_PENDING = 'h4;
  localparam int GPS_CHIPS = 1023;
  localparam int GPS_SLOT0 = 100;
  localparam int FLAG_PARTIAL = 9;
  localparam int FLAG_MODE_APPLIED = 11;
  localparam int FLAG_SLEWED = 14;

  // a register write that the model takes with its handshake cycle
  task automatic timed_write(input int address, input logic [31:0] data, output longint handshake);
    axil_access_t access;
    host.write(17'(address), data, 4'hf, access, in_ifm_block(address));
    if (access.aborted || access.resp != 2'b00) fail($sformatf("write of %h to %h failed", data, address));
    handshake = longint'(access.address_cycle > access.data_cycle ? access.address_cycle : access.data_cycle) - 1;
    if (!in_ifm_block(address)) void'(model_reg_write_cycle(address, int'(data), 'hf, model_fe_index_at(handshake), handshake));
    else if (!access.to_model) fail($sformatf("testbench: the write of %h to %h reached no model", data, address));
  endtask

  task automatic pps_reg_write(input int address, input logic [31:0] data);
    longint handshake;
    timed_write(address, data, handshake);
    if (handshake < 0) fail("testbench: negative handshake cycle");
  endtask

  // with the host's delays at 0 and the slave idle, the handshake falls in the first cycle the host drives
  task automatic timed_write_planned(input int address, input logic [31:0] data, input longint planned);
    longint handshake;
    if (longint'(cycle) + 2 > planned) fail($sformatf("testbench: cycle %0d is too late for a write in cycle %0d", cycle, planned));
    do @(negedge clk); while (longint'(cycle) + 1 < planned);
    timed_write(address, data, handshake);
    if (handshake != planned) fail($sformatf("testbench: write handshake in cycle %0d, planned %0d", handshake, planned));
  endtask

  // an arming or apply handshake clear of edges and pulses, so that a test does not depend on the order of an
  // edge against a replacement or a mode change in the same few cycles
  function automatic longint arming_cycle_after(input longint earliest);
    longint planned = earliest;
    while (model_pps_quiet(planned - 2, planned + 10) == 0) begin
      if (++planned > earliest + ARMING_SEARCH) begin
        fail($sformatf("testbench: no cycle clear of edges within %0d cycles of %0d", ARMING_SEARCH, earliest));
        break;
      end
    end
    return planned;
  endfunction

  // the 64.32 time whose nearest edge starts a cycle, plus an error in 2^-32 sample
  function automatic logic [95:0] time_at_edge(input longint edge_cycle, input int error);
    logic [95:0] eighths = 96'(edge_cycle - model_pps_origin());
    return (eighths << 29) + {{64{error[31]}}, error};
  endfunction

  function automatic int random_error();
    return urandom_range_int(-QERR_HALF, QERR_HALF - 1);
  endfunction

  // write the time and arm it with the PPS_TIME_HI write in a planned cycle
  task automatic pps_command(input logic [95:0] time_value, input longint planned);
    pps_reg_write(ADDR_PPS_TIME_FRAC, time_value[31:0]);
    pps_reg_write(ADDR_PPS_TIME_LO, time_value[63:32]);
    timed_write_planned(ADDR_PPS_TIME_HI, time_value[95:64], planned);
  endtask

  // a command whose edge is lead cycles after the arming handshake
  task automatic pps_command_lead(input int lead, input int error, output longint edge_cycle);
    longint planned = arming_cycle_after(longint'(cycle) + 40);
    edge_cycle = planned + longint'(lead);
    pps_command(time_at_edge(edge_cycle, error), planned);
  endtask

  // the global set with a new PPS_MODE, taken at once while epochs are stopped
  task automatic pps_mode_apply(input int mode);
    pps_reg_write(ADDR_PPS_MODE, 32'(mode));
    timed_write_planned(ADDR_MEAS_CTRL, MEAS_APPLY, arming_cycle_after(longint'(cycle) + 20));
  endtask

  // the same in whatever cycle the write lands, a pulse included
  task automatic pps_mode_apply_now(input int mode);
    pps_reg_write(ADDR_PPS_MODE, 32'(mode));
    pps_reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
  endtask

  task automatic wait_cycle(input longint at_cycle);
    while (longint'(cycle) < at_cycle) @(negedge clk);
  endtask

  // status, error, time-mark and interrupt registers and the irq pin against the model
  task automatic pps_expect_status(input string what);
    int irq_status;
    int irq_enable;
    void'(model_pps_level(longint'(cycle)));
    model_read(ADDR_PPS_STATUS, PPS_STATUS_BITS);
    model_read(ADDR_PPS_QERR, 32'hffff_ffff);
    model_read(ADDR_TM_STATUS, TM_STATUS_BITS);
    model_read(ADDR_TM_TIME_LO, 32'hffff_ffff);
    model_read(ADDR_TM_TIME_HI, 32'hffff_ffff);
    model_read(ADDR_TM_TIME_FRAC, 32'hffff_ffff);
    model_read(ADDR_IRQ_STATUS, IRQ_PPS_BITS);
    void'(model_reg_read(ADDR_IRQ_STATUS, irq_status));
    void'(model_reg_read(ADDR_IRQ_ENABLE, irq_enable));
    if (irq !== 1'((irq_status & irq_enable & IRQ_PPS_BITS) != 0)) begin
      fail($sformatf("%s: irq is %b with IRQ_STATUS %h and IRQ_ENABLE %h in the model", what, irq, irq_status, irq_enable));
    end
  endtask

  task automatic pps_clear_status();
    pps_reg_write(ADDR_PPS_STATUS, 32'h300);
    pps_reg_write(ADDR_TM_STATUS, 32'h300);
    pps_reg_write(ADDR_IRQ_STATUS, IRQ_PPS_BITS);
  endtask

  task automatic pps_drain();
    ring_drain(3);
    check_mark_stamps();
  endtask

  // reset and alignment without the interrupt watch, because these tests enable the PPS interrupts
  task automatic pps_bring_up_ring(input int event_log2);
    model_reset();
    model_regs_reset(ENGINES);
    random_backpressure();
    start_front_end();
    reset_for(urandom_range_int(4, 20));
    wait_aligned();
    host.set_delays(0, 0);
    ring_setup(3, EVENT_RING, event_log2);
    marks_scanned = 0;
    pps_check = 1;
  endtask

  task automatic pps_bring_up();
    pps_bring_up_ring(6);
  endtask

  function automatic void pps_verdict(input string what, input int minimum_cycles);
    if (pps_cycles_checked < longint'(minimum_cycles)) fail($sformatf("pps compared in only %0d cycles", pps_cycles_checked));
    if (pps_rises != model_pps_rises()) fail($sformatf("pps rose %0d times, the model %0d times", pps_rises, model_pps_rises()));
    expect_all_published(3, sample_now() - 200);
    $display("%s: %0d edges in %0d pulses and %0d skips, pps compared in %0d cycles, %0d event records compared",
             what, model_pps_fired(), model_pps_rises(), model_pps_skipped(), pps_cycles_checked, ring_compared[3]);
  endfunction

  // steered commands: random times and widths, a tie, leads of K - 1, K and K + 1 cycles, late and replaced
  // commands, with the event records, status, error and interrupt against the model
  task automatic test_pps_steered();
    longint edge_cycle;
    longint planned;
    logic [95:0] far;
    int width;

    pps_bring_up();
    pps_reg_write(ADDR_IRQ_ENABLE, IRQ_PPS_BITS);
    pps_mode_apply(PPS_STEERED);
    repeat (20) @(posedge clk);
    if (model_pps_mode(longint'(cycle)) != PPS_STEERED) fail("testbench: the model is not in steered mode");
    pps_expect_status("after the mode apply");

    // random times and widths
    for (int k = 0; k < 12; k++) begin
      width = urandom_range_int(0, 6);
      pps_reg_write(ADDR_PPS_WIDTH, 32'(width));
      pps_command_lead(urandom_range_int(40, 3000), random_error(), edge_cycle);
      pps_expect_status("while a command is armed");
      wait_cycle(edge_cycle + 8 * (longint'(width) + 1) + 20);
      pps_expect_status("after an edge");
      pps_clear_status();
      pps_expect_status("after the clear");
    end

    // ties round up, and the largest error below them
    pps_reg_write(ADDR_PPS_WIDTH, 32'd1);
    pps_command_lead(urandom_range_int(40, 400), -QERR_HALF, edge_cycle);
    wait_cycle(edge_cycle + 40);
    pps_expect_status("after a tie");
    pps_command_lead(urandom_range_int(40, 400), QERR_HALF - 1, edge_cycle);
    wait_cycle(edge_cycle + 40);
    pps_expect_status("after the largest error");
    pps_clear_status();

    // R7: leads of K - 1, K and K + 1 cycles from the arming handshake
    for (int lead = PPS_LEAD - 1; lead <= PPS_LEAD + 1; lead++) begin
      pps_command_lead(lead, random_error(), edge_cycle);
      wait_cycle(edge_cycle + 40);
      pps_expect_status($sformatf("after a command with a lead of %0d cycles", lead));
      pps_clear_status();
    end

    // a command whose time has passed
    pps_command_lead(-urandom_range_int(1, 4000), random_error(), edge_cycle);
    if (edge_cycle < model_pps_origin()) fail("testbench: a time before sample 0");
    repeat (40) @(posedge clk);
    pps_expect_status("after a command in the past");
    pps_clear_status();

    // a far command is replaced by a near one, which is replaced by a nearer one before its time
    far = {32'd1, 32'($urandom), 32'($urandom)};
    planned = arming_cycle_after(longint'(cycle) + 40);
    pps_command(far, planned);
    pps_expect_status("with a far command armed");
    pps_command_lead(2000, random_error(), edge_cycle);
    pps_command_lead(urandom_range_int(100, 600), random_error(), edge_cycle);
    wait_cycle(edge_cycle + 3000);
    pps_expect_status("after the replaced commands");

    // a late command replaces an armed one, which then never fires
    pps_command_lead(1500, random_error(), edge_cycle);
    pps_command_lead(PPS_LEAD - 1 - urandom_range_int(0, 8), random_error(), edge_cycle);
    repeat (2000) @(posedge clk);
    pps_expect_status("after a late command replaced an armed one");

    repeat (400) @(posedge clk);
    pps_drain();
    pps_verdict("test_pps_steered", 20000);
  endtask

  // free-running series with fractional periods, a series of ties, the minimum period, a late first edge, a
  // replaced series, a period change that the running series ignores, and the mode turned off
  task automatic test_pps_free();
    longint edge_cycle;
    longint last_edge;
    int period;
    int width;
    logic [31:0] fraction;

    pps_bring_up();
    memory.configure(100, 100, 1, 20);
    pps_mode_apply(PPS_FREE);

    for (int series = 0; series < 3; series++) begin
      period = urandom_range_int(16, 48);
      fraction = $urandom;
      width = urandom_range_int(0, period / 4);
      pps_reg_write(ADDR_PPS_PERIOD, 32'(period));
      pps_reg_write(ADDR_PPS_PERIOD_FRAC, fraction);
      pps_reg_write(ADDR_PPS_WIDTH, 32'(width));
      pps_command_lead(urandom_range_int(40, 600), random_error(), edge_cycle);
      last_edge = edge_cycle + 8 * 20 * (longint'(period) + 1);
      if (series == 1) begin
        wait_cycle(edge_cycle + 8 * longint'(period) * 5);
        pps_reg_write(ADDR_PPS_PERIOD, 32'(period + 7));
        pps_reg_write(ADDR_PPS_PERIOD_FRAC, $urandom);
      end
      wait_cycle(last_edge);
      pps_drain();
      pps_expect_status($sformatf("in series %0d", series));
      pps_clear_status();
    end

    // a period of 20 1/16 samples from a tie puts every other edge on a tie
    pps_reg_write(ADDR_PPS_PERIOD, 32'd20);
    pps_reg_write(ADDR_PPS_PERIOD_FRAC, 32'h1000_0000);
    pps_reg_write(ADDR_PPS_WIDTH, 32'd2);
    pps_command_lead(urandom_range_int(40, 200), -QERR_HALF, edge_cycle);
    wait_cycle(edge_cycle + 8 * 21 * 16);
    pps_drain();
    pps_expect_status("after the ties");

    // a period under 16 samples runs at 16
    pps_reg_write(ADDR_PPS_PERIOD, 32'(urandom_range_int(0, 15)));
    pps_reg_write(ADDR_PPS_PERIOD_FRAC, 32'd0);
    pps_reg_write(ADDR_PPS_WIDTH, 32'd0);
    pps_command_lead(urandom_range_int(40, 200), random_error(), edge_cycle);
    wait_cycle(edge_cycle + 8 * 16 * 12);
    pps_drain();
    pps_expect_status("after the minimum period");
    pps_clear_status();

    // a late first edge is skipped and the series goes on one period later
    pps_reg_write(ADDR_PPS_PERIOD, 32'd24);
    pps_reg_write(ADDR_PPS_PERIOD_FRAC, $urandom);
    pps_reg_write(ADDR_PPS_WIDTH, 32'd3);
    pps_command_lead(PPS_LEAD - 1, random_error(), edge_cycle);
    wait_cycle(edge_cycle + 8 * 25 * 8);
    pps_drain();
    pps_expect_status("after a late first edge");
    pps_clear_status();

    // a series several periods in the past is skipped by one search and one record, and resumes with the first
    // edge that can fire after it
    pps_reg_write(ADDR_PPS_PERIOD, 32'd16);
    pps_reg_write(ADDR_PPS_PERIOD_FRAC, $urandom);
    pps_reg_write(ADDR_PPS_WIDTH, 32'd2);
    pps_command_lead(-8 * 16 * urandom_range_int(2, 4) - urandom_range_int(0, 100), random_error(), edge_cycle);
    wait_cycle(edge_cycle + 8 * 16 * 12);
    pps_drain();
    pps_expect_status("after a series that started in the past");
    pps_clear_status();

    // pulses wider than the period keep pps high, each edge restarting the width count, until the mode goes off
    // in the middle of a pulse
    pps_reg_write(ADDR_PPS_PERIOD, 32'd16);
    pps_reg_write(ADDR_PPS_PERIOD_FRAC, $urandom);
    pps_command_lead(urandom_range_int(60, 200), random_error(), edge_cycle);
    pps_reg_write(ADDR_PPS_WIDTH, 32'(urandom_range_int(17, 40)));
    wait_cycle(edge_cycle + 8 * 16 * 10 + 8 * 3);
    pps_drain();
    pps_mode_apply_now(PPS_OFF);
    repeat (8 * 25 * 6) @(posedge clk);
    pps_drain();
    pps_expect_status("after the mode went off");
    pps_verdict("test_pps_free", 20000);
  endtask

  // a mark in a chosen slot of the sample in which its stamp falls
  task automatic mark_in_slot(input int slot, input longint not_before, input int width, output longint stamp_edge);
    longint at_cycle = not_before;
    mark_sent_t sent;
    while (((at_cycle + 1 - model_pps_origin()) & 7) != longint'(slot)) at_cycle++;
    marks.pulse_random(longint'(at_cycle), width);
    stamp_edge = at_cycle + 1;
    sent.stamp_edge = stamp_edge;
    sent.time_cycles = marks.history[$].time_cycles;
    marks_sent.push_back(sent);
    void'(model_tm_mark(stamp_edge));
  endtask

  // time marks in each of the eight slots at random offsets, TM_TIME held while CAPTURED is set, marks closer
  // than 16 cycles, and MISSED up to its limit
  task automatic test_pps_time_mark();
    longint stamp;
    longint first;
    int slots[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int groups;
    int tm_status;

    pps_bring_up();
    memory.configure(100, 100, 1, 20);
    pps_reg_write(ADDR_IRQ_ENABLE, 32'h8000);

    // ignored while the mode is off
    mark_in_slot(urandom_range_int(0, 7), longint'(cycle) + 20, 2, stamp);
    pps_mode_apply(PPS_TIME_MARK);
    repeat (10) @(posedge clk);
    pps_expect_status("after the mode apply");

    for (int round = 0; round < 3; round++) begin
      slots.shuffle();
      foreach (slots[k]) begin
        mark_in_slot(slots[k], longint'(cycle) + longint'(urandom_range_int(30, 200)), urandom_range_int(2, 5), stamp);
        repeat (12) @(posedge clk);
        pps_expect_status($sformatf("after a mark in slot %0d", slots[k]));
        if (round != 1 || chance(50)) pps_clear_status();
      end
      pps_clear_status();
      pps_drain();
    end

    // closer than 16 cycles to the previous stored mark: the second is missed, the third is stored because it
    // is 16 or more after the first, and a fourth exactly 16 after the third is stored
    mark_in_slot(urandom_range_int(0, 7), longint'(cycle) + 40, 2, first);
    mark_in_slot(int'((first + 15 - model_pps_origin()) & 7), first + 14, 2, stamp);
    mark_in_slot(int'((first + 24 - model_pps_origin()) & 7), first + 23, 2, stamp);
    mark_in_slot(int'((stamp + longint'(MARK_SPACING) - model_pps_origin()) & 7), stamp + longint'(MARK_SPACING) - 1, 2,
                 stamp);
    mark_in_slot(int'((stamp + 4 - model_pps_origin()) & 7), stamp + 3, 2, stamp);
    repeat (20) @(posedge clk);
    pps_expect_status("after the close marks");
    pps_clear_status();

    // MISSED stops at 255 and is cleared only by reset
    groups = 0;
    do begin
      mark_in_slot(urandom_range_int(0, 7), longint'(cycle) + 40, 2, first);
      for (int k = 1; k <= 3; k++) mark_in_slot(int'((first + 4 * k - model_pps_origin()) & 7), first + 4 * k - 1, 2, stamp);
      if (++groups % 16 == 0) pps_drain();
      void'(model_reg_read(ADDR_TM_STATUS, tm_status));
    end while (((tm_status >> 16) & 'hff) < MISSED_MAX);
    mark_in_slot(urandom_range_int(0, 7), longint'(cycle) + 40, 2, first);
    mark_in_slot(int'((first + 5 - model_pps_origin()) & 7), first + 4, 2, stamp);
    repeat (20) @(posedge clk);
    pps_expect_status("with MISSED at its limit");
    pps_clear_status();
    pps_expect_status("after the clear with MISSED at its limit");

    repeat (400) @(posedge clk);
    pps_drain();
    if (marks_bounded < 30) fail($sformatf("only %0d time-mark stamps checked against their marks", marks_bounded));
    pps_verdict("test_pps_time_mark", 5000);
    $display("test_pps_time_mark: %0d marks sent, %0d stamps within 1/8 sample of their marks", marks_sent.size(),
             marks_bounded);
  endtask

  // the global set taken at a measurement epoch changes the PPS mode there: a steered command armed across the
  // epoch is dropped without an event, marks count only after it, and a free-running series stops at the next
  task automatic test_pps_mode_epoch();
    longint origin;
    longint edge_cycle;
    longint epoch_cycle;
    longint stamp;
    longint planned;

    pps_bring_up();
    pps_reg_write(ADDR_MEAS_PERIOD, PERIOD_10MS);
    pps_mode_apply(PPS_STEERED);

    // steered, with a command armed past the epoch at which time-mark capture takes over
    origin = sample_now() + 400;
    meas_start(origin);
    epoch_cycle = model_fe_bus_input_cycle(origin) + 1;
    pps_reg_write(ADDR_PPS_MODE, PPS_TIME_MARK);
    pps_reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
    planned = arming_cycle_after(longint'(cycle) + 40);
    pps_command(time_at_edge(epoch_cycle + 8 * 150 + longint'(urandom_range_int(0, 7)), random_error()), planned);
    pps_expect_status("with a command armed before the epoch");
    mark_in_slot(urandom_range_int(0, 7), epoch_cycle - 8 * 30, 2, stamp);
    if (model_pps_mode(stamp + 1) != PPS_STEERED) fail("testbench: the mark before the epoch is not in steered mode");
    wait_cycle(epoch_cycle + 8 * 20);
    if (model_pps_mode(longint'(cycle)) != PPS_TIME_MARK) fail("testbench: the model did not take the mode at the epoch");
    mark_in_slot(urandom_range_int(0, 7), epoch_cycle + 8 * 40, 2, stamp);
    wait_cycle(epoch_cycle + 8 * 300);
    pps_expect_status("after the epoch");
    pps_clear_status();

    // a restart's first epoch takes free-running mode, and a series runs until the next restart takes steered
    origin = sample_now() + 400;
    pps_reg_write(ADDR_PPS_MODE, PPS_FREE);
    pps_reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
    meas_start(origin);
    epoch_cycle = model_fe_bus_input_cycle(origin) + 1;
    pps_reg_write(ADDR_PPS_PERIOD, 32'd20);
    pps_reg_write(ADDR_PPS_PERIOD_FRAC, 32'd0);
    pps_reg_write(ADDR_PPS_WIDTH, 32'd1);
    wait_cycle(epoch_cycle + 8 * 20);
    pps_command_lead(urandom_range_int(100, 300), random_error(), edge_cycle);
    wait_cycle(edge_cycle + 8 * 20 * 4);

    // the next change lands half a period from the edges on either side
    origin = sample_now() + 400;
    epoch_cycle = model_fe_bus_input_cycle(origin) + 1;
    while ((epoch_cycle - edge_cycle) % (8 * 20) < 8 * 10 - 4 || (epoch_cycle - edge_cycle) % (8 * 20) >= 8 * 10 + 4) begin
      origin++;
      epoch_cycle += 8;
    end
    pps_reg_write(ADDR_PPS_MODE, PPS_STEERED);
    pps_reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
    meas_start(origin);
    wait_cycle(epoch_cycle + 8 * 20 * 5);
    if (model_pps_mode(longint'(cycle)) != PPS_STEERED) fail("testbench: the model is not in steered mode after the epoch");
    pps_command_lead(urandom_range_int(100, 300), random_error(), edge_cycle);
    wait_cycle(edge_cycle + 40);
    pps_expect_status("after a steered edge");
    pps_reg_write(ADDR_MEAS_CTRL, 32'd2);
    repeat (400) @(posedge clk);
    pps_drain();
    pps_verdict("test_pps_mode_epoch", 10000);
  endtask

  // a reset during a pulse takes pps low, clears the status and disarms the series; an access in the first cycle
  // after it reads reset values, and the unit fires again afterwards
  task automatic test_pps_reset();
    longint edge_cycle;
    longint stamp;
    axil_access_t access;

    pps_bring_up();
    pps_mode_apply(PPS_TIME_MARK);
    repeat (10) @(posedge clk);
    mark_in_slot(urandom_range_int(0, 7), longint'(cycle) + 30, 2, stamp);
    mark_in_slot(int'((stamp + 6 - model_pps_origin()) & 7), stamp + 5, 2, stamp);
    repeat (40) @(posedge clk);
    pps_expect_status("after a missed mark");
    pps_drain();

    pps_mode_apply(PPS_FREE);
    pps_reg_write(ADDR_PPS_PERIOD, 32'd64);
    pps_reg_write(ADDR_PPS_WIDTH, 32'd40);
    pps_command_lead(urandom_range_int(60, 200), random_error(), edge_cycle);
    wait_cycle(edge_cycle + longint'(urandom_range_int(4, 300)));
    if (pps !== 1'b1) fail("testbench: pps is not high when the reset comes");
    pps_check = 0;
    reset_for(urandom_range_int(2, 10));
    model_reset();
    model_regs_reset(ENGINES);
    model_fe_release(release_edge);
    pps_rises = 0;

    // the first access after the reset
    host.set_delays(0, 0);
    host.read(17'(ADDR_PPS_STATUS), access);
    if (access.aborted || access.resp != 2'b00 || access.data !== 32'd0) begin
      fail($sformatf("PPS_STATUS read right after reset gave %h (response %0d)", access.data, access.resp));
    end
    if (access.address_cycle > release_edge + 6) begin
      fail($sformatf("the first read was accepted %0d cycles after the release", access.address_cycle - release_edge));
    end
    pps_check = 1;
    pps_expect_status("after the reset");
    model_read(ADDR_PPS_MODE, 32'hffff_ffff);
    model_read(ADDR_PPS_WIDTH, 32'hffff_ffff);

    // no edge of the old series, and the unit works again once the front end has aligned
    wait_aligned();
    ring_setup(3, EVENT_RING, 6);
    marks_scanned = 0;
    repeat (8 * 64 * 3) @(posedge clk);
    pps_mode_apply(PPS_STEERED);
    pps_command_lead(urandom_range_int(40, 400), random_error(), edge_cycle);
    wait_cycle(edge_cycle + 40);
    pps_expect_status("after an edge after the reset");
    repeat (400) @(posedge clk);
    pps_drain();
    if (ring_compared[3] != 1) fail($sformatf("%0d event records after the reset, expected the one edge", ring_compared[3]));
    pps_verdict("test_pps_reset", 3000);
  endtask

  // a measurement ring disabled while the bursts of an epoch are outstanding stops only after their responses;
  // every allocated record is published with its sequence number and every other one is counted as dropped
  task automatic test_ring_disable();
    longint epochs[3];
    int accepted;
    int allocated;
    logic [31:0] value;
    logic [31:0] drops;
    axil_access_t access;
    longint unsigned polls[$];
    bit stopped_seen[$];
    longint unsigned last_response;
    int wait_bursts = urandom_range_int(1, 9);

    records_bring_up(6);
    memory.configure(aw_ready_percent, w_ready_percent, 200, 320);
    host.set_delays(0, 0);
    accepted = memory.bursts;
    epoch_now(epochs[0]);
    while (memory.bursts < accepted + wait_bursts) @(posedge clk);
    ring_write(0, RING_CTRL, 32'd0);
    do begin
      host.read(17'(RING_REGS + RING_STATUS), access);
      polls.push_back(access.address_cycle);
      stopped_seen.push_back(access.data[1]);
    end while (access.data[1] !== 1'b1);
    repeat (1500) @(posedge clk);

    // STOPPED rises in the cycle after the last response of the ring's allocated records
    ring_read(0, RING_ALLOC, value);
    allocated = int'(value);
    if (allocated < wait_bursts || allocated >= EPOCH_RECORDS) fail($sformatf("%0d records allocated before the disable took effect", allocated));
    if (memory.completions.size() != allocated) fail($sformatf("%0d bursts answered for %0d records", memory.completions.size(), allocated));
    last_response = memory.completions[$].responded;
    foreach (polls[k]) begin
      if (polls[k] <= last_response && stopped_seen[k]) fail($sformatf("STOPPED read in cycle %0d, the last response came in %0d", polls[k], last_response));
      if (polls[k] > last_response && !stopped_seen[k]) fail($sformatf("STOPPED not read in cycle %0d, the last response came in %0d", polls[k], last_response));
    end
    if (!(polls.size() > 1 && !stopped_seen[0])) fail("the ring reported STOPPED at once with bursts outstanding");

    // every allocated record is published, and every other one is counted
    ring_drops_expected[0] = EPOCH_RECORDS - allocated;
    ring_drain(0);
    ring_expect(0, RING_ALLOC, 32'(allocated), "RING_ALLOC after the disable");
    for (int channel = allocated; channel < EPOCH_RECORDS; channel++) begin
      model_record_lost(0, 1, channel, epochs[0]);
      if (memory.written(MEAS_RING + 64 * channel)) fail($sformatf("slot %0d was written after the disable", channel));
    end
    for (int slot = 0; slot < allocated; slot++) begin
      if (!slot_holds(slot, slot, epochs[0])) fail($sformatf("slot %0d does not hold channel %0d", slot, slot));
    end

    // a whole epoch while disabled is dropped and counted, and nothing is written
    accepted = memory.bursts;
    epoch_now(epochs[1]);
    repeat (3000) @(posedge clk);
    if (memory.bursts != accepted) fail($sformatf("%0d bursts written by a disabled ring", memory.bursts - accepted));
    for (int channel = 0; channel < EPOCH_RECORDS; channel++) model_record_lost(0, 1, channel, epochs[1]);
    ring_drops_expected[0] += EPOCH_RECORDS;
    ring_read(0, RING_DROPS, drops);
    if (int'(drops) != ring_drops_expected[0]) fail($sformatf("RING_DROPS %0d, expected %0d", drops, ring_drops_expected[0]));
    ring_expect(0, RING_STATUS, 32'h2, "RING_STATUS while disabled");

    // enabled again: the numbers go on from the allocation index and the first record carries DROP
    ring_write(0, RING_CTRL, 32'd1);
    ring_drop_flag[0] = 1;
    epoch_now(epochs[2]);
    wait_epoch_settled(0, allocated, ring_drops_expected[0], 0);
    ring_drain(0);
    ring_expect(0, RING_PROD, 32'(allocated + EPOCH_RECORDS), "RING_PROD after the enable");
    if (ring_compared[0] != allocated + EPOCH_RECORDS) fail($sformatf("%0d records compared", ring_compared[0]));
    expect_all_published(0, sample_now() - 2000);
    $display("test_ring_disable: %0d records allocated before the disable, STOPPED after the response in cycle %0d, %0d dropped",
             allocated, last_response, ring_drops_expected[0]);
  endtask

  // a GPS channel on its override rates, started at a chip of its code
  task automatic start_gps_channel(input int channel, input int pilot_slot, input int data_slot, input longint start,
                                   input int chip, input logic [31:0] fraction, input logic [31:0] code_rate,
                                   input logic [31:0] spacing);
    logic [31:0] loop_words[10];
    loop_words[0] = 32'h10 | (32'd3 << 8) | (32'd255 << 16) | (32'd3 << 24);
    loop_words[1] = coefficient(4.0 * 2.0 * 8589934592.0 / (15.15253 * SAMPLE_RATE));
    loop_words[2] = 32'd0;
    loop_words[3] = coefficient(1.414 * (10.0 / 0.53) * TWO_POW_32 / SAMPLE_RATE);
    loop_words[4] = 32'd0;
    loop_words[5] = 32'd0;
    loop_words[6] = 32'd0;
    loop_words[7] = 32'd120 | (32'd4 << 8) | (32'd8 << 12) | (32'd154 << 16) | (32'd4 << 24) | (32'd8 << 28);
    loop_words[8] = code_rate;
    loop_words[9] = 32'd0;

    channel_write(channel, CH_MODE, (32'(pilot_slot) << 4) | (32'(data_slot) << 12));
    channel_write(channel, CH_SPACING, spacing);
    for (int word = 0; word < 10; word++) channel_write(channel, CH_LOOP_CTRL + 4 * word, loop_words[word]);
    channel_write(channel, CH_START_LO, 32'(start));
    channel_write(channel, CH_START_HI, 32'(start >> 32));
    channel_write(channel, CH_START_FRAC, fraction);
    channel_write(channel, CH_START_POS, 32'(chip));
    channel_write(channel, CH_START_SEC, 32'd0);
    channel_write(channel, CH_START_CARR, $urandom);
    channel_write(channel, CH_CODE_RATE, code_rate);
    channel_write(channel, CH_CARR_RATE, 32'd0);
    if (sample_now() + 70 > start) fail("channel set-up took longer than its start lead");
    channel_write(channel, CH_CMD, CMD_START);
  endtask

  // dump records of a ring's published range that start at a sample index, with their headers
  task automatic dumps_at(input longint first, output int count, output logic [63:0] headers[$]);
    logic [63:0] words[16];
    count = 0;
    headers.delete();
    for (int k = 0; k < ring_checked[1]; k++) begin
      if (k + (1 << ring_log2[1]) < ring_checked[1]) continue;
      ring_record(1, k, words);
      if (words[1] == 64'(first)) begin
        count++;
        headers.push_back(words[0]);
      end
    end
  endtask

  // R2: all 32 channels cross a code epoch in one sample, where a +0.5 chip slew applies on every one, with a
  // measurement epoch latched in the same sample; every record against the model
  task automatic test_r2_top();
    longint start;
    longint boundaries[3];
    longint index;
    logic [31:0] code_rate = 32'(longint'(CHIP_RATE / SAMPLE_RATE * TWO_POW_32 + 0.5)) + 32'(urandom_range_int(-2000, 2000));
    int chip = GPS_CHIPS - urandom_range_int(8, 30);
    logic [31:0] fraction = $urandom;
    logic [63:0] headers[$];
    int count;

    tracking_bring_up();
    ring_setup(0, MEAS_RING, 6);
    ring_setup(1, DUMP_RING, 8);
    ring_setup(3, EVENT_RING, 6);
    meas_apply(PERIOD_10MS);

    // 32 GPS codes, one per channel, with a 0.5 chip very early spacing
    host.set_delays(0, 0);
    start = sample_now() + 1200;
    for (int channel = 0; channel < EPOCH_RECORDS; channel++) begin
      start_gps_channel(channel, GPS_SLOT0 + channel, GPS_SLOT0 + (channel + 7) % 32, start, chip, fraction, code_rate,
                        32'h8000_4000);
    end
    wait_sample(start + 1);
    for (int channel = 0; channel < EPOCH_RECORDS; channel++) begin
      if (model_channel_running(channel) != 1) fail($sformatf("model channel %0d is not running", channel));
    end
    boundaries[0] = model_next_boundary(0);
    boundaries[1] = model_boundary_after(0, 2);
    for (int channel = 1; channel < EPOCH_RECORDS; channel++) begin
      if (model_boundary_after(channel, 2) != boundaries[1]) fail("testbench: the channels do not share their boundaries");
    end

    // the slews wait through the partial START integration and apply at the second boundary
    for (int channel = 0; channel < EPOCH_RECORDS; channel++) begin
      channel_write(channel, CH_SLEW_FRAC, 32'h8000_0000);
      channel_write(channel, CH_SLEW_CHIPS, 32'd0);
      command_write(channel_register(channel, CH_CMD), CMD_SLEW, index);
    end
    if (index + 64 > boundaries[1]) fail("testbench: the slews were written too late");
    meas_start(boundaries[1]);
    host.set_delays(1, 1);
    run_until(boundaries[1] + 2);
    boundaries[2] = model_next_boundary(0);
    run_until(boundaries[2] + 4000);

    // all 32 dumps that start at the slew are partial and slewed
    dumps_at(boundaries[1], count, headers);
    if (count != EPOCH_RECORDS) fail($sformatf("%0d dumps start at the slew boundary %0d", count, boundaries[1]));
    foreach (headers[k]) begin
      if (!headers[k][FLAG_SLEWED] || !headers[k][FLAG_PARTIAL]) fail($sformatf("dump header %h at the slew boundary", headers[k]));
    end
    if (ring_compared[0] != EPOCH_RECORDS) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(1, sample_now() - 3000);
    replay_check(EPOCH_RECORDS);
    $display("test_r2_top: boundaries %0d, %0d and %0d, %0d dump and %0d measurement records compared", boundaries[0],
             boundaries[1], boundaries[2], ring_compared[1], ring_compared[0]);
  endtask

  // a slot-change MODE with a SLEW pending is replaced by an ordinary MODE less than SLEW_LEAD before a boundary:
  // the slew waits for the boundary after it; on a second channel the same pair is not replaced and applies there
  task automatic test_slew_replaced();
    int replaced = urandom_range_int(0, 15);
    int control = urandom_range_int(16, 31);
    int channels[2];
    longint start;
    longint boundaries[3];
    longint planned;
    longint index;
    logic [31:0] code_rate = 32'(longint'(CHIP_RATE / SAMPLE_RATE * TWO_POW_32 + 0.5)) + 32'(urandom_range_int(-5000, 5000));
    logic [31:0] slew_chips = 32'(urandom_range_int(-900, 900));
    logic [31:0] fraction = $urandom;
    logic [63:0] headers[$];
    int count;
    int found;

    channels[0] = replaced;
    channels[1] = control;
    tracking_bring_up();
    ring_setup(1, DUMP_RING, 6);
    ring_setup(3, EVENT_RING, 5);
    host.set_delays(0, 0);
    start = sample_now() + 200;
    foreach (channels[k]) begin
      start_gps_channel(channels[k], GPS_SLOT0 + 2 * k, GPS_SLOT0 + 2 * k, start, GPS_CHIPS - 20, fraction, code_rate,
                        32'h8000_2000);
    end
    wait_sample(start + 1);
    boundaries[0] = model_boundary_after(replaced, 1);
    boundaries[1] = model_boundary_after(replaced, 2);
    if (model_boundary_after(control, 2) != boundaries[1]) fail("testbench: the two channels do not share their boundaries");

    // a slot change and a slew on both channels, due well before the second boundary
    run_until(boundaries[0] + 100);
    foreach (channels[k]) begin
      channel_write(channels[k], CH_MODE, (32'(GPS_SLOT0 + 2 * k + 1) << 4) | (32'(GPS_SLOT0 + 2 * k + 1) << 12));
      channel_write(channels[k], CH_CMD, CMD_APPLY);
      channel_write(channels[k], CH_SLEW_FRAC, $urandom);
      channel_write(channels[k], CH_SLEW_CHIPS, slew_chips);
      command_write(channel_register(channels[k], CH_CMD), CMD_SLEW, index);
    end
    if (index + 64 > boundaries[1]) fail("testbench: the slews were written too late");

    // an ordinary MODE, the slots in force with new spacings, replaces the slot change 10 to 60 samples before
    // the second boundary
    channel_write(replaced, CH_MODE, 32'(GPS_SLOT0) << 4 | 32'(GPS_SLOT0) << 12);
    channel_write(replaced, CH_SPACING, 32'h6000_3000);
    wait_sample(boundaries[1] - 400);
    planned = boundaries[1] - longint'(urandom_range_int(10, 60));
    write_in_sample(channel_register(replaced, CH_CMD), CMD_APPLY, planned);
    wait_sample(boundaries[1] + 200);
    expect_register(channel_register(replaced, CH_STATUS), CH_RUNNING | CH_SLEW_PENDING, 32'h0f,
                    "CH_STATUS of the channel whose slew waits");
    expect_register(channel_register(control, CH_STATUS), CH_RUNNING, 32'h0f, "CH_STATUS of the control channel");
    boundaries[2] = model_next_boundary(replaced);

    // the dumps that start at the third boundary end at the fourth
    run_until(boundaries[2] + 2);
    run_until(model_next_boundary(replaced) + 3000);

    // the replaced channel takes its mode at the second boundary and its slew at the third
    dumps_at(boundaries[1], count, headers);
    if (count != 2) fail($sformatf("%0d dumps start at the second boundary", count));
    foreach (headers[k]) begin
      bit is_replaced = int'(headers[k][23:16]) == replaced;
      if (headers[k][FLAG_SLEWED] !== !is_replaced || !headers[k][FLAG_MODE_APPLIED]) begin
        fail($sformatf("channel %0d dump at the second boundary has header %h", headers[k][23:16], headers[k]));
      end
    end
    dumps_at(boundaries[2], count, headers);
    found = 0;
    foreach (headers[k]) begin
      bit is_replaced = int'(headers[k][23:16]) == replaced;
      found += int'(is_replaced);
      if (headers[k][FLAG_SLEWED] !== is_replaced) fail($sformatf("channel %0d dump at the third boundary has header %h", headers[k][23:16], headers[k]));
    end
    if (found != 1) fail($sformatf("the replaced channel has %0d dumps that start at the third boundary %0d", found, boundaries[2]));
    expect_all_published(1, sample_now() - 3000);
    $display("test_slew_replaced: channel %0d replaced in sample %0d before the boundary %0d, its slew of %0d chips at %0d",
             replaced, planned, boundaries[1], int'(signed'(slew_chips)), boundaries[2]);
  endtask

  localparam int SOURCE_PPS = 0;
  localparam int SOURCE_DROP = 2;
  localparam int EVT_PPS_FIRED = 'h20;
  localparam int EVT_PPS_SKIPPED = 'h21;
  localparam int EVT_EPOCH_DROPPED = 'h23;
  localparam int MEAS_QUEUE_RECORDS = 8;
  localparam int IRQ_EPOCH_DROPPED = 1 << 16;
  localparam int MEAS_EPOCH_DROPPED = 1 << 9;

  function automatic void time_verdict();
    if (model_time_faults() != 0) fail($sformatf("reference model: %s", model_time_fault_reason()));
  endfunction

  // commands whose time has passed, their PPS_TIME_HI writes five cycles apart from a planned cycle: each check
  // then ends before the next arm, and the skips come faster than the event writer takes them
  task automatic pps_past_burst(input int commands, input longint planned);
    logic [95:0] past = time_at_edge(model_pps_origin() + 8 * longint'(urandom_range_int(1, 3)), random_error());
    pps_reg_write(ADDR_PPS_TIME_FRAC, past[31:0]);
    pps_reg_write(ADDR_PPS_TIME_LO, past[63:32]);
    for (int k = 0; k < commands; k++) timed_write_planned(ADDR_PPS_TIME_HI, past[95:64], planned + 5 * k);
  endtask

  // the memory holds its write channels while three starts follow each other: the first start's epoch 0 fills one
  // latch bank, the second start's the other, and the third start's epoch 0 finds the first still full and is
  // dropped. Its epoch 1 comes after the hold. Past commands in quick succession lose PPS records in dm_time's
  // queue before the hold, and more meet the dropped-epoch record in the event writer.
  task automatic test_epoch_dropped();
    longint origins[3];
    longint hold_from;
    longint hold_until;
    longint drop_cycle;
    longint flagged_epoch = -1;
    int flagged = 0;
    int flagged_channel = -1;
    int drop_records = 0;
    int lost_before;
    logic [63:0] words[16];

    pps_bring_up();
    ring_setup(0, MEAS_RING, 7);
    pps_reg_write(ADDR_MEAS_PERIOD, PERIOD_10MS);
    pps_mode_apply(PPS_STEERED);

    pps_past_burst(8, arming_cycle_after(longint'(cycle) + 40));
    repeat (200) @(posedge clk);
    pps_expect_status("after eight past commands five cycles apart");
    lost_before = model_evt_lost(SOURCE_PPS);
    if (lost_before == 0) fail("testbench: the burst lost no PPS record in the model");
    pps_drain();
    pps_clear_status();

    // three starts 400 samples apart inside the hold
    hold_from = sample_now() + 100;
    origins[0] = hold_from + 300;
    origins[1] = origins[0] + 400;
    origins[2] = origins[1] + 400;
    hold_until = origins[2] + 3000;
    model_meas_hold(hold_from, hold_until);
    wait_sample(hold_from);
    memory.configure(0, 0, b_delay_min, b_delay_max);
    meas_start(origins[0]);
    wait_sample(origins[0] + 100);
    meas_start(origins[1]);
    wait_sample(origins[1] + 100);
    meas_start(origins[2]);

    // the dropped-epoch record and five more past commands meet in the event writer
    drop_cycle = model_fe_bus_input_cycle(origins[2]) + 3;
    wait_cycle(drop_cycle - 300);
    pps_past_burst(5, drop_cycle - 9 - longint'(urandom_range_int(0, 6)));
    wait_sample(hold_until);
    memory.configure(aw_ready_percent, w_ready_percent, b_delay_min, b_delay_max);
    run_until(hold_until + 3000);
    if (model_meas_dropped() != 1 || model_meas_epoch() != 0) fail("testbench: the model did not drop epoch 0 of the third start");
    expect_register(ADDR_MEAS_EPOCH, 32'd0, 32'hffff_ffff, "MEAS_EPOCH after the drop");
    expect_register(ADDR_MEAS_DROPPED, 32'd1, 32'hffff_ffff, "MEAS_DROPPED after the drop");
    model_read(ADDR_MEAS_STATUS, MEAS_EPOCH_DROPPED);
    model_read(ADDR_IRQ_STATUS, IRQ_EPOCH_DROPPED);

    // epoch 1 of the third start carries the dropped count
    run_until(origins[2] + longint'(PERIOD_10MS) + 3000);
    pps_drain();

    // exactly one record carries EPOCH_DROPPED: the first of the first start's epoch 0 that dm_time showed after the
    // drop, past the eight that dm_dma's measurement queue took
    for (int k = 0; k < ring_checked[0]; k++) begin
      ring_record(0, k, words);
      if (words[0][9]) begin
        flagged++;
        flagged_channel = int'(words[0][23:16]);
        flagged_epoch = longint'(words[1]);
      end
    end
    if (ring_compared[0] != 3 * EPOCH_RECORDS) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    if (flagged != 1 || model_meas_flag_episodes() != 1) begin
      fail($sformatf("%0d records carry EPOCH_DROPPED, the model flags %0d drops", flagged, model_meas_flag_episodes()));
    end
    if (flagged_epoch != origins[0] || flagged_channel <= MEAS_QUEUE_RECORDS) begin
      fail($sformatf("EPOCH_DROPPED on channel %0d of the epoch at %0d, the first start's epoch 0 is at %0d",
                     flagged_channel, flagged_epoch, origins[0]));
    end

    // one dropped-epoch record, of the third start's epoch 0
    for (int k = 0; k < ring_checked[3]; k++) begin
      ring_record(3, k, words);
      if (words[0][3:0] == 4'd4 && int'(words[0][23:16]) == EVT_EPOCH_DROPPED) begin
        drop_records++;
        if (words[1] != 64'(origins[2]) || words[2] != 64'd0) begin
          fail($sformatf("dropped-epoch record for sample %0d, epoch %0d", words[1], words[2]));
        end
      end
    end
    if (drop_records != 1) fail($sformatf("%0d dropped-epoch records", drop_records));
    expect_register(ADDR_MEAS_EPOCH, 32'd1, 32'hffff_ffff, "MEAS_EPOCH");
    expect_register(ADDR_MEAS_DROPPED, 32'd1, 32'hffff_ffff, "MEAS_DROPPED");
    pps_expect_status("after the hold");
    expect_all_published(0, sample_now() - 2000);
    time_verdict();
    pps_verdict("test_epoch_dropped", 20000);
    $display("test_epoch_dropped: starts at %0d, %0d and %0d, the third's epoch 0 dropped, EPOCH_DROPPED on channel %0d; %s",
             origins[0], origins[1], origins[2], flagged_channel,
             $sformatf("PPS records lost %0d then %0d", lost_before, model_evt_lost(SOURCE_PPS)));
  endtask

  // PPS records of a series, in ring order
  typedef struct {
    int code;
    logic [95:0] series_time;
    logic [63:0] words[8];
  } series_record_t;

  series_record_t series_records[$];
  int series_scanned;

  task automatic pps_series_scan();
    logic [63:0] words[16];
    pps_drain();
    while (series_scanned < ring_checked[3]) begin
      series_record_t record;
      ring_record(3, series_scanned, words);
      record.code = int'(words[0][23:16]);
      record.series_time = {words[2], words[3][31:0]};
      foreach (record.words[w]) record.words[w] = words[w];
      if (words[0][3:0] == 4'd4 && (record.code == EVT_PPS_FIRED || record.code == EVT_PPS_SKIPPED)) begin
        series_records.push_back(record);
      end
      series_scanned++;
    end
  endtask

  // run until the series has fired a number of edges and its skip report is written, draining as it goes
  task automatic pps_series_run(input int edges, input longint limit);
    int fired_before = model_pps_fired();
    do begin
      repeat (3000) @(posedge clk);
      pps_series_scan();
      if (longint'(cycle) > limit) fail($sformatf("the series fired %0d edges with its report in state %0d by cycle %0d",
                                                  model_pps_fired() - fired_before, model_pps_report(), limit));
    end while (model_pps_fired() - fired_before < edges || model_pps_report() != 0);
    repeat (500) @(posedge clk);
    pps_series_scan();
  endtask

  localparam longint PPS_SEARCH = 256;
  localparam longint PPS_STEP = 8;
  localparam int PPS_SEARCH_EVERY = 16;
  localparam longint PPS_MIN_CHECK = 14;
  localparam longint PPS_RESUME_LEAD = PPS_SEARCH + PPS_MIN_CHECK;
  localparam longint PPS_FIRST_SEARCH = (PPS_SEARCH_EVERY - 1) * PPS_STEP;
  localparam longint PPS_SEARCH_COUNTED = 191;

  // the count of the search after a late edge checked from cycle start: the least m >= 1 whose edge fires at least
  // 270 cycles after the start, 14 after the start of its own check 256 cycles on
  function automatic longint unsigned pps_search_edges(input logic [95:0] edge_time, input logic [95:0] period,
                                                       input longint start);
    logic [95:0] earliest = time_at_edge(start + PPS_RESUME_LEAD, 0) - 96'h1000_0000;
    logic [95:0] distance = earliest - edge_time;
    return 64'((distance - 96'd1) / period) + 64'd1;
  endfunction

  // the edges that a series armed in cycle arm skips on a steady bus: the first 15 late edges step, each checked
  // eight cycles after the one before, and the 16th searches
  function automatic longint unsigned pps_skipped_edges(input logic [95:0] first, input logic [95:0] period,
                                                        input longint arm);
    for (int k = 0; k < PPS_SEARCH_EVERY; k++) begin
      logic [127:0] advance = 128'(k) * {32'd0, period};
      logic [95:0] edge_time = first + advance[95:0];
      logic [95:0] rounded = edge_time + 96'(1 << 28);
      longint fire = model_pps_origin() + longint'(rounded[95:29]);
      if (fire >= arm + PPS_STEP * longint'(k) + PPS_MIN_CHECK) return 64'(k);
      if (k == PPS_SEARCH_EVERY - 1) return 64'(k) + pps_search_edges(edge_time, period, arm + PPS_FIRST_SEARCH);
    end
    return 0;
  endfunction

  // From the series alone: its first skipped edges are in one skipped record with the time of edge 0 and their
  // count, and every later edge fires on its nearest cycle, once and in order, each with its own error. Records of
  // other series are left out by their times.
  task automatic series_check(input string what, input logic [95:0] first, input logic [95:0] period,
                              input longint unsigned skipped, input int fired_min);
    series_record_t fired_records[$];
    int skip_records = 0;
    foreach (series_records[k]) begin
      logic [95:0] offset = series_records[k].series_time - first;
      if (offset % period != 96'd0 || offset / period >= (96'd1 << 62)) continue;
      if (series_records[k].code == EVT_PPS_FIRED) begin
        fired_records.push_back(series_records[k]);
      end else begin
        skip_records++;
        if (offset != 96'd0 || series_records[k].words[4] != 64'(skipped)) begin
          fail($sformatf("%s: skipped record of edge %0d counts %0d edges, expected edge 0 and %0d", what,
                         offset / period, series_records[k].words[4], skipped));
        end
      end
    end
    if (skip_records != (skipped != 0 ? 1 : 0)) fail($sformatf("%s: %0d skipped records", what, skip_records));
    if (fired_records.size() < fired_min) fail($sformatf("%s: %0d fired records", what, fired_records.size()));
    foreach (fired_records[k]) begin
      logic [127:0] advance = 128'(skipped + 64'(k)) * {32'd0, period};
      logic [95:0] edge_time = first + advance[95:0];
      logic [95:0] rounded = edge_time + 96'(1 << 28);
      logic [66:0] position = rounded[95:29];
      logic [31:0] error = {{3{edge_time[28]}}, edge_time[28:0]};
      if (fired_records[k].series_time !== edge_time || fired_records[k].words[1] !== 64'(position >> 3) ||
          fired_records[k].words[4][2:0] !== position[2:0] || fired_records[k].words[3][63:32] !== error) begin
        fail($sformatf("%s: fired record %0d is of %h at %0d.%0d with error %h, expected edge %0d at %h, %0d.%0d, %h",
                       what, k, fired_records[k].series_time, fired_records[k].words[1], fired_records[k].words[4][2:0],
                       fired_records[k].words[3][63:32], skipped + 64'(k), edge_time, position >> 3, position[2:0],
                       error));
        return;
      end
    end
  endtask

  // The time of a free-running series armed in a planned cycle whose first behind edges are late. Up to 15 they are
  // stepped through, eight cycles apart, and the period must then be whole samples. From 16 on the 16th late edge,
  // 120 cycles after the arm, searches, and edge behind fires slack cycles after the earliest edge that can fire
  // 256 cycles later.
  function automatic logic [95:0] pps_behind_time(input longint planned, input longint unsigned behind,
                                                  input logic [95:0] period, input int slack);
    longint arm = planned + 2;
    logic [127:0] back = 128'(behind) * {32'd0, period};
    if (behind < 64'(PPS_SEARCH_EVERY)) begin
      longint gain = 8 * longint'(period[63:32]) - PPS_STEP;
      return time_at_edge(arm + PPS_MIN_CHECK - longint'(behind - 1) * gain - longint'(urandom_range_int(1, int'(gain))),
                          random_error());
    end
    return time_at_edge(arm + PPS_FIRST_SEARCH + PPS_RESUME_LEAD + longint'(slack), random_error()) - back[95:0];
  endfunction

  task automatic pps_series_period(input logic [31:0] whole, input bit fraction, output logic [95:0] period);
    period = {32'd0, whole, fraction ? 32'($urandom) : 32'd0};
    if (whole < 32'd16) period = {32'd0, 32'd16, 32'd0};
    pps_reg_write(ADDR_PPS_PERIOD, whole);
    pps_reg_write(ADDR_PPS_PERIOD_FRAC, period[31:0]);
  endtask

  // series 1, 2, 15, 16, 17, 1,000, 2^32 and 2^40 edges behind, and a few at random: each gives one skipped record
  // with the time of its edge 0 and its count, then fires every edge from the one it resumes with
  task automatic test_pps_skip_behind();
    longint unsigned behind[$] = '{1, 2, 15, 16, 17, 1000, 64'd1 << 32, 64'd1 << 32, 64'd1 << 40};
    logic [31:0] whole[$] = '{32'(urandom_range_int(16, 60)), 32'(urandom_range_int(16, 40)),
                              32'(urandom_range_int(16, 40)), 32'(urandom_range_int(38, 60)),
                              32'(urandom_range_int(19, 40)), 32'(urandom_range_int(16, 40)), 32'd16,
                              32'(urandom_range_int(16, 100)), 32'(urandom_range_int(16, 1000))};
    for (int k = 0; k < 4; k++) begin
      behind.push_back(64'(urandom_range_int(1, 5000)));
      whole.push_back(32'(urandom_range_int(38, 200)));
    end

    pps_bring_up_ring(10);
    memory.configure(100, 100, 1, 20);
    pps_mode_apply(PPS_FREE);
    foreach (behind[k]) begin
      logic [95:0] period;
      logic [95:0] first;
      longint planned;
      int searches = model_pps_searches();
      pps_series_period(whole[k], behind[k] >= 64'(PPS_SEARCH_EVERY), period);
      pps_reg_write(ADDR_PPS_WIDTH, 32'(urandom_range_int(0, 3)));
      planned = arming_cycle_after(longint'(cycle) + 60);
      first = pps_behind_time(planned, behind[k], period, urandom_range_int(0, 40));
      series_records.delete();
      series_scanned = ring_checked[3];
      pps_command(first, planned);
      pps_series_run(6, planned + 400000);
      if (model_pps_searches() != searches + (behind[k] >= 64'(PPS_SEARCH_EVERY) ? 1 : 0)) begin
        fail("testbench: the model searched a wrong number of times");
      end
      series_check($sformatf("series %0d behind", behind[k]), first, period, behind[k], 6);
      pps_expect_status($sformatf("after the series %0d behind", behind[k]));
      pps_clear_status();
      $display("test_pps_skip_behind: series %0d edges behind, period %h, armed in cycle %0d", behind[k], period,
               planned + 2);
    end
    pps_mode_apply(PPS_STEERED);
    pps_drain();
    time_verdict();
    pps_verdict("test_pps_skip_behind", 10000);
  endtask

  // A series far behind is replaced by a new command, or dropped by a mode change, a chosen number of cycles after
  // its arm: just after its first edge's late decision, during its steps and its search, in the check of the edge it
  // resumes with, in the cycle of the report's pulse and after it. Its report is closed and written as one skipped
  // record with the time of edge 0 and the edges decided late before the drop, the whole search once the drop comes
  // 191 cycles after the search's start, and it sets PPS_STATUS.SKIPPED and IRQ_STATUS.PPS_SKIPPED. No edge of the
  // series fires, but for the resumed edge when the drop comes after its decision. The model hears of a write only
  // after its handshake, when it may have decided the cycles up to then, so the command never lands in the cycle of a
  // late decision, of the resumed edge's decision or of a report's decision, and those cycles are left to the unit
  // test. Two register writes cannot land closer than five cycles apart, and the mode changes four cycles after the
  // APPLY write.
  task automatic pps_skip_drop(input bit by_mode, input int offset);
    logic [95:0] period;
    logic [95:0] first;
    longint planned;
    longint unsigned behind;
    longint unsigned expected;
    int fired = 0;
    int ended = model_pps_reports_ended();
    int skipped = model_pps_skipped();
    longint edge_cycle;
    axil_access_t access;
    pps_clear_status();
    pps_series_period(32'(urandom_range_int(16, 40)), 1, period);
    planned = arming_cycle_after(longint'(cycle) + 60);
    behind = 64'd1 << urandom_range_int(5, 40);
    first = pps_behind_time(planned, behind, period, urandom_range_int(0, 40));
    if (by_mode) pps_reg_write(ADDR_PPS_MODE, PPS_STEERED);
    series_records.delete();
    series_scanned = ring_checked[3];
    pps_command(first, planned);

    // the second write lands offset cycles after the arm, which follows its handshake by two cycles
    if (by_mode) begin
      timed_write_planned(ADDR_MEAS_CTRL, MEAS_APPLY, planned + longint'(offset) - 2);
    end else begin
      // about 2^32 samples ahead of the bus, so the new series is never late
      timed_write_planned(ADDR_PPS_TIME_HI, 32'(sample_now() >> 32) + 32'd1, planned + longint'(offset));
    end
    repeat (400) @(posedge clk);
    void'(model_pps_level(longint'(cycle)));
    pps_series_scan();

    // late decisions come 4, 12, ..., 124 cycles after the arm, the last one searching
    if (offset <= 4) expected = 0;
    else if (longint'(offset) >= PPS_FIRST_SEARCH + PPS_SEARCH_COUNTED) expected = behind;
    else if (longint'(offset) > PPS_FIRST_SEARCH + 4) expected = 64'(PPS_SEARCH_EVERY);
    else expected = 64'((offset - 5) / int'(PPS_STEP) + 1);
    series_check($sformatf("series dropped %0d cycles after its arm", offset), first, period, expected, 0);
    foreach (series_records[k]) begin
      logic [95:0] from_first = series_records[k].series_time - first;
      if (series_records[k].code == EVT_PPS_FIRED && from_first % period == 96'd0) fired++;
    end
    if (fired > (longint'(offset) > PPS_FIRST_SEARCH + PPS_SEARCH + 4 ? 1 : 0))
      fail($sformatf("series dropped %0d cycles after its arm fired %0d edges", offset, fired));
    host.read(17'(ADDR_PPS_STATUS), access);
    if (access.data[9] !== (expected != 0))
      fail($sformatf("PPS_STATUS %h after a drop %0d cycles after the arm, %0d edges skipped", access.data, offset,
                     expected));
    host.read(17'(ADDR_IRQ_STATUS), access);
    if (access.data[14] !== (expected != 0))
      fail($sformatf("IRQ_STATUS %h after a drop %0d cycles after the arm, %0d edges skipped", access.data, offset,
                     expected));
    $display("pps_skip_drop: %s %0d cycles after the arm: %0d of %0d edges in the skipped record, %0d fired, %0d closed",
             by_mode ? "mode change" : "new command", offset, expected, behind, fired, model_pps_reports_ended() - ended);
    if (offset > 4 && longint'(offset) <= PPS_FIRST_SEARCH + PPS_SEARCH + 4 && model_pps_reports_ended() != ended + 1)
      fail($sformatf("testbench: the model closed no report at the drop %0d cycles after the arm", offset));
    if (model_pps_skipped() != skipped + (expected != 0 ? 1 : 0))
      fail($sformatf("testbench: the model gave %0d skipped records", model_pps_skipped() - skipped));

    // a steered edge whose record carries the count
    if (!by_mode) begin
      pps_reg_write(ADDR_PPS_MODE, PPS_STEERED);
      pps_mode_apply(PPS_STEERED);
    end
    pps_command_lead(urandom_range_int(100, 300), random_error(), edge_cycle);
    wait_cycle(edge_cycle + 100);
    pps_drain();
    pps_expect_status($sformatf("after a %s %0d cycles after the arm", by_mode ? "mode change" : "new command", offset));
    pps_clear_status();
    pps_mode_apply(PPS_FREE);
  endtask

  task automatic test_pps_skip_drop(input bit by_mode);
    int offsets[$] = by_mode ? '{7, 14, 102, 125, 126, 200, 310, 311, 312, 375, 376, 377, 381, 382, 420} :
                               '{5, 6, 14, 102, 125, 126, 200, 310, 311, 312, 375, 376, 377, 381, 382, 420};
    for (int k = 0; k < 3; k++) offsets.push_back(urandom_range_int(130, 370));
    pps_bring_up_ring(10);
    memory.configure(100, 100, 1, 20);
    pps_mode_apply(PPS_FREE);
    foreach (offsets[k]) pps_skip_drop(by_mode, offsets[k]);
    time_verdict();
    pps_verdict(by_mode ? "test_pps_skip_mode" : "test_pps_skip_rearm", 10000);
  endtask

  // free-running series whose times lie far in the past: every edge before the series catches up is in its one
  // skipped record, and every later edge fires on its nearest cycle; a new command and a mode change during the
  // search close the report, which is still written
  task automatic test_pps_past();
    logic [95:0] first;
    logic [95:0] period;
    longint planned;
    longint lag;
    int width;
    int lost;
    int ended;
    longint unsigned skipped;

    pps_bring_up_ring(12);
    memory.configure(100, 100, 1, 20);
    pps_mode_apply(PPS_FREE);

    for (int series = 0; series < 2; series++) begin
      period = {32'(urandom_range_int(16, 40)), 32'($urandom)};
      width = urandom_range_int(0, 4);
      lag = longint'(urandom_range_int(8000, 30000));
      pps_reg_write(ADDR_PPS_PERIOD, period[63:32]);
      pps_reg_write(ADDR_PPS_PERIOD_FRAC, period[31:0]);
      pps_reg_write(ADDR_PPS_WIDTH, 32'(width));
      wait_sample(lag + 500);
      planned = arming_cycle_after(longint'(cycle) + 60);
      first = time_at_edge(planned - 8 * lag, random_error());
      series_records.delete();
      series_scanned = ring_checked[3];
      pps_command(first, planned);
      pps_series_run(12, planned + 200000);
      skipped = pps_skipped_edges(first, period, planned + 2);
      series_check($sformatf("series %0d", series), first, period, skipped, 12);
      if (skipped < 100) fail($sformatf("testbench: only %0d edges of series %0d were late", skipped, series));
      pps_expect_status($sformatf("after series %0d caught up", series));
      pps_clear_status();
      $display("test_pps_past: series %0d, %0d samples in the past, period %h, %0d edges skipped, %0d fired", series,
               lag, period, skipped, model_pps_fired());
    end

    // a new command during the search closes the report, which is written and nothing is lost
    lost = model_evt_lost(SOURCE_PPS);
    ended = model_pps_reports_ended();
    planned = arming_cycle_after(longint'(cycle) + 60);
    pps_command(time_at_edge(planned - 8 * (sample_now() / 2), random_error()), planned);
    planned = planned + 2 + longint'(urandom_range_int(40, 200));
    pps_command(time_at_edge(planned + longint'(urandom_range_int(400, 800)), random_error()), planned);
    repeat (200) @(posedge clk);
    if (model_evt_lost(SOURCE_PPS) != lost || model_pps_reports_ended() != ended + 1)
      fail("testbench: the replacement closed no report in the model");
    pps_series_run(4, longint'(cycle) + 400000);
    pps_expect_status("after a series replaced during its search");
    pps_clear_status();

    // a mode change during the search closes the report too
    lost = model_evt_lost(SOURCE_PPS);
    ended = model_pps_reports_ended();
    planned = arming_cycle_after(longint'(cycle) + 60);
    pps_command(time_at_edge(planned - 8 * (sample_now() / 2), random_error()), planned);
    pps_reg_write(ADDR_PPS_MODE, PPS_STEERED);
    timed_write_planned(ADDR_MEAS_CTRL, MEAS_APPLY, planned + longint'(urandom_range_int(40, 200)));
    repeat (300) @(posedge clk);
    if (model_evt_lost(SOURCE_PPS) != lost || model_pps_reports_ended() != ended + 1)
      fail("testbench: the mode change closed no report in the model");
    pps_command_lead(urandom_range_int(100, 400), random_error(), planned);
    wait_cycle(planned + 200);
    pps_series_scan();
    pps_expect_status("after the mode change and a steered edge");
    time_verdict();
    pps_verdict("test_pps_past", 100000);
  endtask

  task automatic run_pps_ring_test(input string name);
    case (name)
      "pps_steered": test_pps_steered();
      "pps_free": test_pps_free();
      "pps_time_mark": test_pps_time_mark();
      "pps_mode_epoch": test_pps_mode_epoch();
      "pps_reset": test_pps_reset();
      "ring_disable": test_ring_disable();
      "r2_top": test_r2_top();
      "slew_replaced": test_slew_replaced();
      "epoch_dropped": test_epoch_dropped();
      "pps_past": test_pps_past();
      "pps_skip_behind": test_pps_skip_behind();
      "pps_skip_rearm": test_pps_skip_drop(0);
      "pps_skip_mode": test_pps_skip_drop(1);
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

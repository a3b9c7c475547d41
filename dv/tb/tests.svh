  localparam int RESP_SLVERR = 2;
  localparam int REG_COMMAND = 'h04;
  localparam int REG_VOLATILE = 'h08;
  localparam int REG_UNDEFINED = 'h20;
  localparam int ADDR_ID = 'h10000;
  localparam int ADDR_SEC_CODE0 = 'h10020;
  localparam int ADDR_SEC_CODE1 = 'h10024;
  localparam int ADDR_ACQ_STATUS = 'h10404;
  localparam int ADDR_TIME_NOW_LO = 'h10018;
  localparam int CODE_WORDS = 13824;

  // the front-end block (0x10040 to 0x1007F) has no register table yet, so it is not probed
  int unmapped[] = '{
      'h0D800,
      'h0FFFC,
      'h10030,
      'h1003C,
      'h10080,
      'h101FC,
      'h1021C,
      'h10250,
      'h10424,
      'h105FC,
      'h10630,
      'h106FC,
      'h10700,
      'h10FFC,
      'h11070,
      'h1107C,
      'h11FFC,
      'h12000,
      'h1FFFC
  };

  task automatic start_front_end();
    front_end.start(urandom_range_int(0, 7));
  endtask

  task automatic expect_read(input int address, input int resp, input logic [31:0] data, input logic [31:0] mask);
    axil_access_t access;
    host.read(17'(address), access);
    if (access.aborted) fail($sformatf("read of %h aborted", address));
    if (int'(access.resp) != resp) fail($sformatf("read of %h answered %0d, expected %0d", address, access.resp, resp));
    if ((access.data & mask) !== (data & mask)) begin
      fail($sformatf("read of %h gave %h, expected %h (mask %h)", address, access.data, data, mask));
    end
  endtask

  task automatic expect_write(input int address, input logic [31:0] data, input logic [3:0] strb, input int resp);
    axil_access_t access;
    host.write(17'(address), data, strb, access);
    if (access.aborted) fail($sformatf("write of %h aborted", address));
    if (int'(access.resp) != resp) fail($sformatf("write of %h to %h answered %0d, expected %0d", data, address, access.resp, resp));
  endtask

  // expected values come from the register model, which keeps every write
  task automatic model_write(input int address, input logic [31:0] data, input logic [3:0] strb);
    int resp = model_reg_write(address, int'(data), int'(strb));
    expect_write(address, data, strb, resp);
  endtask

  task automatic model_read(input int address, input logic [31:0] mask);
    int data;
    int resp = model_reg_read(address, data);
    expect_read(address, resp, 32'(data), mask);
  endtask

  // TIME_NOW_LO counts, and TWIDDLE_READY rises once the tables are filled after reset
  function automatic logic [31:0] read_mask(input int address);
    if (address == ADDR_TIME_NOW_LO) return 32'h0;
    if (address == ADDR_ACQ_STATUS) return 32'hffff_fffe;
    return 32'hffff_ffff;
  endfunction

  // nothing in the register tests sets an interrupt status bit
  task automatic bring_up(input int reset_cycles);
    model_reset();
    model_regs_reset(ENGINES);
    memory.configure(100, 100, 1, 4);
    start_front_end();
    reset_for(reset_cycles);
    fork
      forever begin
        @(host.irq_rise);
        fail("interrupt raised with no event enabled and set");
      end
    join_none
  endtask

  // one model entry; each test uses only some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int register_entry(input int index, output int address, output int rw_mask);
    int reset;
    int w1c_mask;
    return model_reg_info(index, address, reset, rw_mask, w1c_mask);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // firmware's code load through the window, mirrored into the model
  task automatic load_codes();
    host.set_delays(0, 0);
    for (int word = 0; word < CODE_WORDS; word++) begin
      int value = fe_code_word(word);
      void'(model_reg_write(4 * word, value, 'hf));
      host.write32(17'(4 * word), 32'(value));
    end
    for (int k = 0; k < 4; k++) begin
      int value = fe_secondary_code(k);
      void'(model_reg_write_at(ADDR_SEC_CODE0 + 4 * k, value, 'hf, 0));
      host.write32(17'(ADDR_SEC_CODE0 + 4 * k), 32'(value));
    end
  endtask

  // every register against its reset value, and an access right after reset
  task automatic test_reg_reset();
    int address;
    int rw_mask;
    int checked = 0;
    int writable = 0;

    bring_up(urandom_range_int(4, 20));
    host.set_delays(0, 0);
    model_read(ADDR_ID, 32'hffff_ffff);
    host.set_delays(3, 3);

    for (int k = 0; k < model_reg_count(); k++) begin
      void'(register_entry(k, address, rw_mask));
      model_read(address, read_mask(address));
      checked++;
      writable += int'(rw_mask != 0);
    end
    foreach (unmapped[k]) begin
      expect_read(unmapped[k], RESP_SLVERR, 32'd0, 32'hffff_ffff);
      expect_write(unmapped[k], $urandom, 4'hf, RESP_SLVERR);
    end
    expect_read(CODE_WORDS * 4, RESP_SLVERR, 32'd0, 32'hffff_ffff);
    $display("test_reg_reset: %0d registers (%0d writable) and %0d unmapped addresses checked", checked, writable,
             unmapped.size());
  endtask

  // access types: RW masks, RO and WO, W1C, command bits, strobes, code window
  task automatic test_reg_access();
    int address;
    int rw_mask;
    int flags;
    int written = 0;

    bring_up(urandom_range_int(4, 20));
    host.set_delays(4, 4);

    for (int k = 0; k < model_reg_count(); k++) begin
      flags = register_entry(k, address, rw_mask);
      if ((flags & (REG_VOLATILE | REG_UNDEFINED)) != 0) continue;
      if ((flags & REG_COMMAND) != 0) begin
        model_read(address, 32'hffff_ffff);
        model_write(address, 32'h0, 4'hf);
        model_write(address, 32'h3, 4'hf);
        continue;
      end
      model_write(address, $urandom, 4'hf);
      model_read(address, read_mask(address));
      if (rw_mask != 0) begin
        model_write(address, $urandom, 4'(urandom_range_int(0, 14)));
        model_read(address, read_mask(address));
      end
      written++;
    end

    // leave the rings disabled
    for (int ring = 0; ring < 4; ring++) model_write('h1060C + 'h40 * ring, 32'h0, 4'hf);

    for (int k = 0; k < 16; k++) begin
      int word = urandom_range_int(0, CODE_WORDS - 1);
      model_write(4 * word, $urandom, 4'hf);
      model_read(4 * word, 32'hffff_ffff);
    end
    model_write(4 * CODE_WORDS, $urandom, 4'hf);
    model_write(4 * urandom_range_int(0, CODE_WORDS - 1), $urandom, 4'b1011);
    $display("test_reg_access: %0d registers written", written);
  endtask

  // a reset in the middle of register traffic, then an access in the first cycle
  task automatic test_reg_reset_traffic();
    bring_up(8);
    host.set_delays(2, 2);
    model_write(ADDR_SEC_CODE0, $urandom, 4'hf);
    model_read(ADDR_SEC_CODE0, 32'hffff_ffff);

    fork
      begin
        /* verilator lint_off UNUSEDSIGNAL */
        axil_access_t ignored;
        /* verilator lint_on UNUSEDSIGNAL */
        host.write(17'(ADDR_SEC_CODE1), $urandom, 4'hf, ignored);
      end
      begin
        repeat (urandom_range_int(0, 6)) @(posedge clk);
        reset_for(urandom_range_int(2, 10));
      end
    join

    // the write may or may not have landed before the reset, which clears it anyway
    model_regs_reset(ENGINES);
    host.set_delays(0, 0);
    model_read(ADDR_SEC_CODE1, 32'hffff_ffff);
    model_read(ADDR_SEC_CODE0, 32'hffff_ffff);
    host.set_delays(3, 3);
    model_write(ADDR_SEC_CODE1, $urandom, 4'hf);
    model_read(ADDR_SEC_CODE1, 32'hffff_ffff);
  endtask

  localparam int CHANNEL_PAGES = 'h11000;
  localparam int CH_CMD = 'h00;
  localparam int CH_MODE = 'h08;
  localparam int CH_SPACING = 'h0C;
  localparam int CH_LOOP_CTRL = 'h14;
  localparam int CH_START_LO = 'h3C;
  localparam int CH_START_HI = 'h40;
  localparam int CH_START_FRAC = 'h44;
  localparam int CH_START_POS = 'h48;
  localparam int CH_START_SEC = 'h4C;
  localparam int CH_START_CARR = 'h50;
  localparam int CH_CODE_RATE = 'h54;
  localparam int CH_CARR_RATE = 'h58;
  localparam real SAMPLE_RATE = 56.25e6;
  localparam real CHIP_RATE = 1.023e6;
  localparam real TWO_POW_32 = 4294967296.0;

  // a register write whose side effects the model takes at the write's sample index
  task automatic command_write(input int address, input logic [31:0] data);
    axil_access_t access;
    host.write(17'(address), data, 4'hf, access);
    if (access.aborted || access.resp != 2'b00) fail($sformatf("write of %h to %h failed", data, address));
    void'(model_reg_write_at(address, int'(data), 'hf,
                             model_fe_index_at(longint'(access.address_cycle > access.data_cycle ?
                                                        access.address_cycle : access.data_cycle) - 1)));
  endtask

  task automatic channel_write(input int channel, input int offset, input logic [31:0] data);
    command_write(CHANNEL_PAGES + 'h80 * channel + offset, data);
  endtask

  // firmware's loop coefficient, the smallest exponent that keeps the mantissa in 16 bits
  function automatic logic [31:0] coefficient(input real value);
    for (int exponent = 0; exponent < 32; exponent++) begin
      real mantissa = $floor(value * (2.0 ** (16 - exponent)) + 0.5);
      if (mantissa < 65536.0) return 32'(longint'(mantissa)) | (32'(exponent) << 16);
    end
    return 32'h001f_ffff;
  endfunction

  // start a channel on the true phase of a front-end satellite
  task automatic start_on_truth(input int channel, input int sat, input int pilot_slot, input int data_slot,
                                input real doppler, input longint lead_samples);
    longint now = model_fe_index_at(longint'(cycle));
    longint start = now + lead_samples;
    longint fe_sample = (model_fe_input_cycle(start) - front_end.first_cycle) / 8;
    real phase = fe_code_phase(sat, fe_sample);
    real carrier = fe_carrier_phase(sat, fe_sample);
    longint whole = longint'($floor(phase));
    real w0 = 10.0 / 0.53;
    real c = TWO_POW_32 / SAMPLE_RATE;
    logic [31:0] loop_words[10];

    loop_words[0] = (32'd3 << 8) | (32'd255 << 16) | (32'd3 << 24);
    loop_words[1] = coefficient(4.0 * 2.0 * 8589934592.0 / (15.15253 * SAMPLE_RATE));
    loop_words[2] = 32'd0;
    loop_words[3] = coefficient(1.414 * w0 * c);
    loop_words[4] = coefficient(w0 * w0 * 0.004 * c);
    loop_words[5] = 32'd0;
    loop_words[6] = coefficient(4.0 * 4.0 * c);
    loop_words[7] = 32'd120 | (32'd4 << 8) | (32'd8 << 12) | (32'd154 << 16) | (32'd4 << 24) | (32'd8 << 28);
    loop_words[8] = 32'd0;
    loop_words[9] = 32'd0;

    channel_write(channel, CH_MODE, 32'd3 | (32'd2 << 2) | (32'(pilot_slot) << 4) | (32'(data_slot) << 12));
    channel_write(channel, CH_SPACING, 32'h8000_0ccd);
    for (int word = 0; word < 10; word++) channel_write(channel, CH_LOOP_CTRL + 4 * word, loop_words[word]);
    channel_write(channel, CH_START_LO, 32'(start));
    channel_write(channel, CH_START_HI, 32'(start >> 32));
    channel_write(channel, CH_START_FRAC, 32'(longint'((phase - real'(whole)) * TWO_POW_32)));
    channel_write(channel, CH_START_POS, 32'(whole % 4092) | (32'((whole / 4092) % 25) << 12));
    channel_write(channel, CH_START_SEC, 32'd0);
    channel_write(channel, CH_START_CARR, 32'(longint'((carrier - $floor(carrier)) * TWO_POW_32)));
    channel_write(channel, CH_CODE_RATE, 32'(longint'((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE * TWO_POW_32 + 0.5)));
    channel_write(channel, CH_CARR_RATE, 32'(longint'(doppler / SAMPLE_RATE * TWO_POW_32)));
    if (model_fe_index_at(longint'(cycle)) + 70 > start) fail("channel set-up took longer than its start lead");
    channel_write(channel, CH_CMD, 32'd1);
  endtask

  // one E1 satellite from capture to correlator-dump records, against the model
  task automatic test_track_e1();
    int sat;
    longint limit;
    fe_set_front(2.5, 32, 0.5, 0.3, -0.2, 0);
    sat = fe_add_e1(10, 60, 0, 45.0, 4092.0 * 25.0 - 2500.0, -1234.0, 0.0, 0.25);
    if (sat < 0) fail("front-end satellite not added");
    bring_up(urandom_range_int(4, 20));
    model_running = 1;
    memory.configure(70, 80, 2, 40);
    repeat (2200) @(posedge clk);
    if (model_fe_aligned() == 0) fail("model front end did not align");
    load_codes();
    host.set_delays(2, 2);
    ring_setup(1, 64'h80_0000_0000, 4);
    ring_setup(3, 64'h80_0010_0000, 4);
    start_on_truth(3, sat, 60, 10, -1234.0, 3000);

    // the partial dump up to the epoch, one full dump and the loop run's record
    limit = longint'(cycle) + 8 * 260000;
    while (longint'(cycle) < limit) begin
      repeat (50000) @(posedge clk);
      ring_drain(1);
      ring_drain(3);
    end
    repeat (30000) @(posedge clk);
    ring_drain(1);
    ring_drain(3);
    if (ring_compared[1] < 2) fail($sformatf("only %0d correlator-dump records compared", ring_compared[1]));
    if (model_unmatched_before(1, model_fe_index_at(longint'(cycle)) - 4000) != 0) begin
      fail($sformatf("%0d model dump records never published", model_unmatched_before(1, model_fe_index_at(longint'(cycle)) - 4000)));
    end
    $display("test_track_e1: %0d dump and %0d event records compared", ring_compared[1], ring_compared[3]);
  endtask

  task automatic run_test(input string name);
    case (name)
      "reg_reset": test_reg_reset();
      "reg_access": test_reg_access();
      "reg_reset_traffic": test_reg_reset_traffic();
      "track_e1": test_track_e1();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

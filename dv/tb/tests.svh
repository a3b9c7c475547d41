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

  int unmapped[] = '{
      'h0D800,
      'h0FFFC,
      'h10038,
      'h1003C,
      'h10068,
      'h1007C,
      'h10080,
      'h101FC,
      'h1021C,
      'h10254,
      'h10424,
      'h105FC,
      'h10630,
      'h106FC,
      'h10700,
      'h10FFC,
      'h11078,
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

  // TIME_NOW_LO counts, TWIDDLE_READY rises once the tables are filled after reset, and the
  // front-end status follows the alignment and the signal
  function automatic logic [31:0] read_mask(input int address);
    if (address == ADDR_TIME_NOW_LO) return 32'h0;
    if (address == 'h10044 || address == 'h1004C || address == 'h10060 || address == 'h10064) return 32'h0;
    if (address == ADDR_ACQ_STATUS) return 32'hffff_fffe;
    return 32'hffff_ffff;
  endfunction

  // the notch sections adapt to the noise from the first sample, so their detection, frequency and ratio are
  // left out; every other word of the mitigation block is checked whole
  function automatic logic [31:0] ifm_read_mask(input int address);
    if (address == 'h10140) return 32'hffff_fff5;
    if (address == 'h10148 || address == 'h1014C) return 32'h0;
    return 32'hffff_ffff;
  endfunction

  // every test draws its own AW, W and B backpressure from the seed
  int aw_ready_percent;
  int w_ready_percent;
  int b_delay_min;
  int b_delay_max;

  task automatic random_backpressure();
    aw_ready_percent = urandom_range_int(25, 100);
    w_ready_percent = urandom_range_int(25, 100);
    b_delay_min = urandom_range_int(1, 40);
    b_delay_max = b_delay_min + urandom_range_int(0, 120);
    memory.configure(aw_ready_percent, w_ready_percent, b_delay_min, b_delay_max);
    $display("backpressure: AW ready %0d%%, W ready %0d%%, B after %0d to %0d cycles", aw_ready_percent,
             w_ready_percent, b_delay_min, b_delay_max);
  endtask

  // no test enables an interrupt
  task automatic bring_up(input int reset_cycles);
    model_reset();
    model_regs_reset(ENGINES);
    random_backpressure();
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

    // mitigation block, listed and unlisted words
    for (int ifm_address = 'h10100; ifm_address < 'h10180; ifm_address += 4) begin
      model_read(ifm_address, ifm_read_mask(ifm_address));
      checked++;
    end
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

    // mitigation block; APPLY stays clear so that the random shadow never reaches the bus
    for (int ifm_address = 'h10100; ifm_address < 'h10180; ifm_address += 4) begin
      logic [31:0] data = $urandom;
      if (ifm_address == 'h10130) data[0] = 1'b0;
      model_write(ifm_address, data, 4'hf);
      model_read(ifm_address, ifm_read_mask(ifm_address));
      data = $urandom;
      if (ifm_address == 'h10130) data[0] = 1'b0;
      model_write(ifm_address, data, 4'(urandom_range_int(0, 14)));
      model_read(ifm_address, ifm_read_mask(ifm_address));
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

    reset_mid_read();
    reads_meeting_writes();
  endtask

  // a reset while a read waits for its data ends the read without a response, and a read
  // in the first cycle out of reset is answered normally
  task automatic reset_mid_read();
    axil_access_t access;
    model_write(ADDR_SEC_CODE0, $urandom, 4'hf);
    host.set_delays(0, 30);
    host.ready_delay_min = 20;
    fork
      host.read(17'(ADDR_SEC_CODE0), access);
      begin
        @(posedge clk iff (s_axil_arvalid && s_axil_arready));
        repeat (urandom_range_int(0, 3)) @(posedge clk);
        reset_for(urandom_range_int(2, 10));
      end
    join
    host.ready_delay_min = 0;
    if (!access.aborted) fail($sformatf("a read of %h outstanding at reset was answered", ADDR_SEC_CODE0));

    model_regs_reset(ENGINES);
    host.set_delays(0, 0);
    model_read(ADDR_SEC_CODE0, 32'hffff_ffff);
    model_read(ADDR_SEC_CODE1, 32'hffff_ffff);
  endtask

  // a read of a register meeting a write of it in every order of their handshakes: a read
  // accepted by the cycle in which the write's address and data pair up returns the value
  // before the write, and one accepted later the value after it
  task automatic reads_meeting_writes();
    int met = 0;
    for (int k = 0; k < 27; k++) begin
      axil_access_t write_access;
      axil_access_t read_access;
      logic [31:0] data = $urandom;
      int old_value;
      int new_value;
      int read_resp = model_reg_read(ADDR_SEC_CODE1, old_value);
      int write_resp = model_reg_write(ADDR_SEC_CODE1, int'(data), 'hf);
      longint paired;
      void'(model_reg_read(ADDR_SEC_CODE1, new_value));

      host.write_and_read(17'(ADDR_SEC_CODE1), data, 17'(ADDR_SEC_CODE1), k % 3, k / 3 % 3, k / 9,
                          write_access, read_access);
      if (write_access.aborted || read_access.aborted) fail("a write with a read was aborted");
      if (int'(write_access.resp) != write_resp || int'(read_access.resp) != read_resp) begin
        fail($sformatf("write with a read answered %0d and %0d, expected %0d and %0d", write_access.resp,
                       read_access.resp, write_resp, read_resp));
      end
      paired = write_access.address_cycle > write_access.data_cycle ? write_access.address_cycle :
          write_access.data_cycle;
      if (read_access.address_cycle == paired) met++;
      if (read_access.address_cycle <= paired && read_access.data !== 32'(old_value)) begin
        fail($sformatf("read accepted in cycle %0d with the write paired in cycle %0d gave %h, expected %h",
                       read_access.address_cycle, paired, read_access.data, old_value));
      end
      if (read_access.address_cycle > paired && read_access.data !== 32'(new_value)) begin
        fail($sformatf("read accepted in cycle %0d with the write paired in cycle %0d gave %h, expected %h",
                       read_access.address_cycle, paired, read_access.data, new_value));
      end
    end
    $display("reads_meeting_writes: %0d of 27 reads accepted in the cycle of the write's pairing", met);
    if (met == 0) fail("no read was accepted in the cycle in which a write paired up");
  endtask

  localparam int CHANNEL_PAGES = 'h11000;
  localparam int CH_CMD = 'h00;
  localparam int CH_STATUS = 'h04;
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
  localparam int CH_SLEW_FRAC = 'h5C;
  localparam int CH_SLEW_CHIPS = 'h60;
  localparam int CMD_START = 1;
  localparam int CMD_SLEW = 4;
  localparam int CMD_APPLY = 8;
  localparam int ADDR_IRQ_STATUS = 'h10010;
  localparam int ADDR_FE_DC = 'h10048;
  localparam int ADDR_FE_DC_EST = 'h1004C;
  localparam int ADDR_FE_AGC_CTRL = 'h10050;
  localparam int ADDR_FE_AGC_TARGET = 'h10054;
  localparam int ADDR_FE_AGC_HYST = 'h10058;
  localparam int ADDR_FE_AGC_LIMITS = 'h1005C;
  localparam int ADDR_MEAS_CTRL = 'h10200;
  localparam int ADDR_MEAS_ORIGIN_LO = 'h10204;
  localparam int ADDR_MEAS_ORIGIN_HI = 'h10208;
  localparam int ADDR_MEAS_PERIOD = 'h1020C;
  localparam int ADDR_MEAS_STATUS = 'h10210;
  localparam int ADDR_MEAS_EPOCH = 'h10214;
  localparam int ADDR_MEAS_DROPPED = 'h10218;
  localparam int MEAS_START = 1;
  localparam int MEAS_APPLY = 4;
  localparam int PERIOD_10MS = 562500;
  localparam int EPOCH_RECORDS = 32;
  localparam real SAMPLE_RATE = 56.25e6;
  localparam real CHIP_RATE = 1.023e6;
  localparam real TWO_POW_32 = 4294967296.0;
  localparam longint unsigned MEAS_RING = 64'h80_0020_0000;
  localparam longint unsigned DUMP_RING = 64'h80_0000_0000;
  localparam longint unsigned EVENT_RING = 64'h80_0010_0000;

  function automatic longint sample_now();
    return model_fe_index_at(longint'(cycle));
  endfunction

  task automatic wait_sample(input longint index);
    while (sample_now() < index) @(posedge clk);
  endtask

  task automatic wait_aligned();
    model_running = 1;
    while (model_fe_aligned() == 0 || sample_now() < 4) @(posedge clk);
  endtask

  // The mitigation unit takes a new set at the end of the sample period of the APPLY, which can end before the
  // write's response, so the model takes a write of that block before the rising edge of its handshake.
  localparam int IFM_BLOCK_FIRST = 'h10100;
  localparam int IFM_BLOCK_LAST = 'h1017C;

  function automatic bit in_ifm_block(input int address);
    return address >= IFM_BLOCK_FIRST && address <= IFM_BLOCK_LAST;
  endfunction

  // A START lowers epoch_armed three cycles after its handshake, which can be before the write's response, so the
  // model takes a START with its handshake cycle, as it takes the mitigation block.
  function automatic bit at_handshake(input int address, input logic [31:0] data);
    return in_ifm_block(address) || (address == ADDR_MEAS_CTRL && data == 32'(MEAS_START));
  endfunction

  // a register write whose side effects the model takes at the write's sample index
  task automatic command_write(input int address, input logic [31:0] data, output longint index);
    axil_access_t access;
    host.write(17'(address), data, 4'hf, access, at_handshake(address, data));
    if (access.aborted || access.resp != 2'b00) fail($sformatf("write of %h to %h failed", data, address));
    index = model_fe_index_at(longint'(access.address_cycle > access.data_cycle ? access.address_cycle :
                                                                                    access.data_cycle) - 1);
    if (!at_handshake(address, data)) void'(model_reg_write_at(address, int'(data), 'hf, index));
    else if (!access.to_model) fail($sformatf("testbench: the write of %h to %h reached no model", data, address));
  endtask

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic reg_write(input int address, input logic [31:0] data);
    longint index;
    command_write(address, data, index);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic channel_write(input int channel, input int offset, input logic [31:0] data);
    reg_write(CHANNEL_PAGES + 'h80 * channel + offset, data);
  endtask

  task automatic expect_register(input int address, input logic [31:0] expected, input logic [31:0] mask,
                                 input string what);
    logic [31:0] seen;
    host.read32(17'(address), seen);
    if ((seen & mask) !== (expected & mask)) begin
      fail($sformatf("%s at %h reads %h, expected %h", what, address, seen & mask, expected & mask));
    end
  endtask

  task automatic meas_start(input longint origin);
    reg_write(ADDR_MEAS_ORIGIN_LO, 32'(origin));
    reg_write(ADDR_MEAS_ORIGIN_HI, 32'(origin >> 32));
    reg_write(ADDR_MEAS_CTRL, MEAS_START);
  endtask

  task automatic meas_apply(input int period);
    reg_write(ADDR_MEAS_PERIOD, 32'(period));
    reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
  endtask

  // firmware's loop coefficient, the smallest exponent that keeps the mantissa in 16 bits
  function automatic logic [31:0] coefficient(input real value);
    for (int exponent = 0; exponent < 32; exponent++) begin
      real mantissa = $floor(value * (2.0 ** (16 - exponent)) + 0.5);
      if (mantissa < 65536.0) return 32'(longint'(mantissa)) | (32'(exponent) << 16);
    end
    return 32'h001f_ffff;
  endfunction

  function automatic longint fe_sample_of(input longint index);
    return (model_fe_input_cycle(index) - front_end.first_cycle) / 8;
  endfunction

  // START_POS and START_FRAC of a code phase in chips. The phase is rounded to 2^-32 chip as one number, because a
  // fraction rounded on its own can reach a whole chip and leave the start one chip early.
  function automatic void start_position(input real phase, input int chips, input int periods,
                                         output logic [31:0] position, output logic [31:0] fraction);
    longint fixed = longint'(phase * TWO_POW_32);
    longint whole = fixed >>> 32;
    fraction = fixed[31:0];
    position = 32'(whole % chips) | (32'((whole / chips) % periods) << 12);
  endfunction

  // an E1 satellite whose code epoch falls a given number of chips after the sample index
  function automatic int add_e1_before_epoch(input int data_slot, input int pilot_slot, input real cn0,
                                             input real doppler, input longint index, input real chips);
    real t = real'(fe_sample_of(index)) / SAMPLE_RATE;
    real advance = CHIP_RATE * t + doppler * t / 1540.0;
    int sat = fe_add_e1(data_slot, pilot_slot, 0, cn0, 4092.0 * 100.0 - chips - advance, doppler, 0.0,
                        real'($urandom) / TWO_POW_32);
    if (sat < 0) fail("front-end satellite not added");
    return sat;
  endfunction

  // start a channel on the true phase of a front-end satellite
  task automatic start_on_truth(input int channel, input int sat, input int pilot_slot, input int data_slot,
                                input real doppler, input longint start, input bit override);
    longint fe_sample = fe_sample_of(start);
    real phase = fe_code_phase(sat, fe_sample);
    real carrier = fe_carrier_phase(sat, fe_sample);
    logic [31:0] position;
    logic [31:0] fraction;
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
    loop_words[8] = 32'(longint'((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE * TWO_POW_32 + 0.5));
    loop_words[9] = 32'(longint'(doppler / SAMPLE_RATE * TWO_POW_32));
    if (override) loop_words[0] |= 32'h10;

    channel_write(channel, CH_MODE, 32'd3 | (32'd2 << 2) | (32'(pilot_slot) << 4) | (32'(data_slot) << 12));
    channel_write(channel, CH_SPACING, 32'h8000_0ccd);
    for (int word = 0; word < 10; word++) channel_write(channel, CH_LOOP_CTRL + 4 * word, loop_words[word]);
    channel_write(channel, CH_START_LO, 32'(start));
    channel_write(channel, CH_START_HI, 32'(start >> 32));
    start_position(phase, 4092, 25, position, fraction);
    channel_write(channel, CH_START_FRAC, fraction);
    channel_write(channel, CH_START_POS, position);
    channel_write(channel, CH_START_SEC, 32'd0);
    channel_write(channel, CH_START_CARR, 32'(longint'((carrier - $floor(carrier)) * TWO_POW_32)));
    channel_write(channel, CH_CODE_RATE, 32'(longint'((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE * TWO_POW_32 + 0.5)));
    channel_write(channel, CH_CARR_RATE, 32'(longint'(doppler / SAMPLE_RATE * TWO_POW_32)));
    if (sample_now() + 70 > start) fail("channel set-up took longer than its start lead");
    channel_write(channel, CH_CMD, CMD_START);
  endtask

  task automatic drain_all();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_log2[ring] != 0) ring_drain(ring);
    end
  endtask

  // run to a sample index, checking the rings on the way
  task automatic run_until(input longint index);
    while (sample_now() < index) begin
      repeat (100000) begin
        if (sample_now() >= index) break;
        @(posedge clk);
      end
      drain_all();
    end
    repeat (2000) @(posedge clk);
    drain_all();
  endtask

  function automatic void expect_all_published(input int ring, input longint limit);
    int missing = model_unmatched_before(ring, limit);
    int shown = 0;
    if (missing == 0) return;
    for (int k = 0; k < model_expected_count(ring) && shown < 4; k++) begin
      if (model_expected_matched(ring, k) == 0 && model_expected_word(ring, k, 1) < limit) begin
        $display("unpublished: ring %0d model record %0d header %h index %0d", ring, k, model_expected_word(ring, k, 0),
                 model_expected_word(ring, k, 1));
        shown++;
      end
    end
    fail($sformatf("%0d model records of ring %0d ending before %0d never published", missing, ring, limit));
  endfunction

  task automatic tracking_bring_up();
    fe_set_front(2.5, 32, 0.5, 0.3, -0.2, 0);
    bring_up(urandom_range_int(4, 20));
    wait_aligned();
    load_codes();
    host.set_delays(2, 2);
  endtask

  // one E1 satellite from capture to correlator-dump records, against the model
  task automatic test_track_e1();
    int sat;
    int channel = urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    longint start;
    longint boundary;
    tracking_bring_up();
    ring_setup(1, DUMP_RING, 4);
    ring_setup(3, EVENT_RING, 4);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(10, 60, 45.0, doppler, start, 30.0);
    start_on_truth(channel, sat, 60, 10, doppler, start, 0);

    // the partial dump up to the epoch, one full dump and the loop run's record
    wait_sample(start + 2000);
    boundary = model_next_boundary(channel);
    if (boundary < 0) fail("the model channel is not running");
    run_until(boundary + 3000);
    if (ring_compared[1] < 2) fail($sformatf("only %0d correlator-dump records compared", ring_compared[1]));
    expect_all_published(1, sample_now() - 4000);
    $display("test_track_e1: %0d dump and %0d event records compared", ring_compared[1], ring_compared[3]);
  endtask

  // four satellites on the four engines and measurement epochs 10 ms apart; at epoch 1 a code epoch, the
  // latch, a mode apply with a slew, a loop update and a global apply meet in one sample
  task automatic test_meas_epochs();
    int channels[4];
    int sats[4];
    real dopplers[4];
    longint start;
    longint epoch0;
    longint epoch1;
    longint last_boundary;
    longint third_boundary;
    int slot_offset;
    logic [63:0] words[8];
    int changed = PERIOD_10MS + 8 * urandom_range_int(1, 7000);

    tracking_bring_up();
    ring_setup(0, MEAS_RING, 7);
    ring_setup(1, DUMP_RING, 6);
    ring_setup(3, EVENT_RING, 4);
    start = sample_now() + 3000;
    for (int k = 0; k < 4; k++) begin
      channels[k] = 8 * k + urandom_range_int(0, 7);
      dopplers[k] = real'(urandom_range_int(-4500, 4500));
      sats[k] = add_e1_before_epoch(10 + k, 60 + k, real'(urandom_range_int(40, 48)), dopplers[k], start + 16 * k,
                                    10.0 + 9.0 * k + real'(urandom_range_int(0, 8)));
    end
    // channel 0 runs on its override rates, so its boundaries are known an epoch ahead
    for (int k = 0; k < 4; k++) begin
      start_on_truth(channels[k], sats[k], 60 + k, 10 + k, dopplers[k], start + 16 * k, k == 0);
    end

    // the period applies at once while the epochs are stopped
    meas_apply(PERIOD_10MS);
    if (model_meas_period() != PERIOD_10MS) fail("the model did not take the period at once");

    // epoch 1 falls on the fourth boundary of channel 0, the earliest, so every dump that holds it is
    // published soon after it
    wait_sample(start + 3000);
    epoch1 = model_boundary_after(channels[0], 3);
    third_boundary = model_boundary_after(channels[0], 2);
    epoch0 = epoch1 - longint'(PERIOD_10MS);
    meas_start(epoch0);
    run_until(epoch0 + 20000);

    // a period, a slot change with new spacings and a slew of -2.5 chips, all taken at epoch 1
    meas_apply(changed);
    run_until(third_boundary + 200);
    channel_write(channels[0], CH_MODE, 32'd3 | (32'd2 << 2) | (32'd60 << 4) | (32'd14 << 12));
    channel_write(channels[0], CH_SPACING, 32'h6000_0a00);
    channel_write(channels[0], CH_CMD, CMD_APPLY);
    channel_write(channels[0], CH_SLEW_FRAC, 32'h8000_0000);
    channel_write(channels[0], CH_SLEW_CHIPS, 32'hffff_fffd);
    channel_write(channels[0], CH_CMD, CMD_SLEW);
    wait_sample(epoch1 + 1);

    // run until the dump that holds epoch 1 is published on every channel
    last_boundary = 0;
    for (int k = 0; k < 4; k++) begin
      if (model_next_boundary(channels[k]) > last_boundary) last_boundary = model_next_boundary(channels[k]);
    end
    if (last_boundary > epoch1 + 10000) fail($sformatf("a channel's boundary %0d is far past epoch 1", last_boundary));
    run_until(last_boundary + 2500);

    // channel 0's record at epoch 1 carries the slew and the period taken there
    slot_offset = 64 * (EPOCH_RECORDS + channels[0]);
    for (int w = 0; w < 8; w++) words[w] = memory.read64(MEAS_RING + 64'(slot_offset) + 64'(8 * w));
    if (words[1] != 64'(epoch1) || int'(words[0][23:16]) != channels[0]) fail("channel 0's record at epoch 1 is not in its slot");
    if (words[3][55:48] != 8'd1) fail($sformatf("latched slew count %0d, expected 1", words[3][55:48]));
    if (words[6][31:0] != 32'(changed)) fail($sformatf("latched period %0d, expected %0d", words[6][31:0], changed));

    expect_register(ADDR_MEAS_EPOCH, 32'(model_meas_epoch()), 32'hffff_ffff, "MEAS_EPOCH");
    expect_register(ADDR_MEAS_DROPPED, 32'd0, 32'hffff_ffff, "MEAS_DROPPED");
    expect_register(ADDR_MEAS_STATUS, 32'h405, 32'h707, "MEAS_STATUS");
    if (model_meas_epoch() != 1) fail($sformatf("the model took %0d epochs", model_meas_epoch() + 1));
    if (ring_compared[0] != 2 * EPOCH_RECORDS) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(1, sample_now() - 4000);
    replay_check(8);
    $display("test_meas_epochs: epochs at %0d and %0d, period %0d then %0d; %0d measurement, %0d dump, %0d event records",
             epoch0, epoch1, PERIOD_10MS, changed, ring_compared[0], ring_compared[1], ring_compared[3]);
  endtask

  task automatic records_bring_up(input int meas_log2);
    bring_up(urandom_range_int(4, 20));
    wait_aligned();
    host.set_delays(1, 1);
    ring_setup(0, MEAS_RING, meas_log2);
  endtask

  // wait until an epoch's 32 records are all allocated or dropped and every allocated one is answered
  task automatic wait_epoch_settled(input int ring, input int allocated_before, input int drops_before,
                                    input bit halted);
    logic [31:0] alloc;
    logic [31:0] prod;
    logic [31:0] drops;
    int waited = 0;
    do begin
      repeat (200) @(posedge clk);
      ring_read(ring, RING_ALLOC, alloc);
      ring_read(ring, RING_PROD, prod);
      ring_read(ring, RING_DROPS, drops);
      if (++waited > 400) fail("the epoch's records never settled");
    end while (!(halted ? int'(drops) - drops_before == EPOCH_RECORDS :
                 (int'(alloc) - allocated_before) + (int'(drops) - drops_before) == EPOCH_RECORDS && prod == alloc));
  endtask

  task automatic epoch_now(output longint epoch);
    epoch = sample_now() + 100;
    meas_start(epoch);
    wait_sample(epoch + 2);
  endtask

  // the record of a channel at an epoch, read from a slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit slot_holds(input int slot, input int channel, input longint epoch);
    logic [63:0] word0 = memory.read64(MEAS_RING + 64 * slot);
    logic [63:0] word1 = memory.read64(MEAS_RING + 64 * slot + 8);
    return word0[3:0] == 4'd1 && int'(word0[23:16]) == channel && word1 == 64'(epoch);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a 16-slot measurement ring meets a 32-channel epoch, then frees a random number of slots
  task automatic test_ring_full();
    longint first;
    longint second;
    int freed = urandom_range_int(1, 16);

    records_bring_up(4);
    epoch_now(first);
    wait_epoch_settled(0, 0, 0, 0);
    ring_drops_expected[0] = 16;
    for (int k = 0; k < 16; k++) check_record(0, k);
    ring_checked[0] = 16;
    ring_expect(0, RING_DROPS, 32'd16, "RING_DROPS");
    for (int slot = 0; slot < 16; slot++) begin
      if (!slot_holds(slot, slot, first)) fail($sformatf("slot %0d does not hold channel %0d", slot, slot));
    end

    // firmware hands back only some of the slots
    ring_write(0, RING_CONS, 32'(freed));
    epoch_now(second);
    wait_epoch_settled(0, 16, 16, 0);
    ring_drops_expected[0] = 16 + EPOCH_RECORDS - freed;
    ring_drop_flag[0] = 1;
    for (int k = 0; k < freed; k++) check_record(0, 16 + k);
    ring_expect(0, RING_PROD, 32'(16 + freed), "RING_PROD");
    ring_expect(0, RING_ALLOC, 32'(16 + freed), "RING_ALLOC");
    ring_expect(0, RING_DROPS, 32'(ring_drops_expected[0]), "RING_DROPS");
    for (int slot = 0; slot < 16; slot++) begin
      if (slot < freed && !slot_holds(slot, slot, second)) fail($sformatf("slot %0d does not hold the new record", slot));
      if (slot >= freed && !slot_holds(slot, slot, first)) fail($sformatf("unconsumed slot %0d was overwritten", slot));
    end
    $display("test_ring_full: 16 then %0d records written, %0d dropped", freed, ring_drops_expected[0]);
  endtask

  // a two-slot ring fills with two records in flight, then an error on the first of eight outstanding bursts
  task automatic test_ring_error();
    logic [31:0] status;
    longint first;
    longint second;
    longint third;
    int failing;
    logic [63:0] word0;

    records_bring_up(1);
    memory.configure(aw_ready_percent, w_ready_percent, 300, 400);
    epoch_now(first);
    wait_epoch_settled(0, 0, 0, 0);
    ring_drops_expected[0] = EPOCH_RECORDS - 2;
    ring_drain(0);
    if (!slot_holds(0, 0, first) || !slot_holds(1, 1, first)) fail("the two slots do not hold channels 0 and 1");

    // a 32-slot ring, the first burst answered SLVERR while seven more are outstanding
    ring_write(0, RING_CTRL, 32'd0);
    do ring_read(0, RING_STATUS, status); while (status !== 32'h2);
    ring_log2[0] = 5;
    ring_write(0, RING_SIZE, 32'd5);
    ring_write(0, RING_CTRL, 32'd1);
    failing = memory.bursts;
    memory.inject_error(failing, 2'b10);
    memory.max_outstanding = 0;
    epoch_now(second);
    wait_epoch_settled(0, 2, ring_drops_expected[0], 1);
    ring_drops_expected[0] += EPOCH_RECORDS;
    if (memory.max_outstanding != 8) fail($sformatf("%0d bursts outstanding, expected 8", memory.max_outstanding));
    ring_expect(0, RING_STATUS, 32'h9, "RING_STATUS");
    ring_expect(0, RING_FAIL, 32'd2, "RING_FAIL");
    ring_expect(0, RING_ALLOC, 32'd2, "RING_ALLOC");
    ring_expect(0, RING_PROD, 32'd2, "RING_PROD");
    ring_expect(0, RING_DROPS, 32'(ring_drops_expected[0]), "RING_DROPS");
    expect_register(ADDR_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.RING_HALT");

    // restart: the first record carries DROP and a sequence number past every allocation before the halt
    ring_write(0, RING_CTRL, 32'd3);
    ring_exact_sequence[0] = 0;
    ring_last_sequence[0] = 2 + 8 - 1;
    ring_drop_flag[0] = 1;
    epoch_now(third);
    wait_epoch_settled(0, 2, ring_drops_expected[0], 0);
    word0 = memory.read64(MEAS_RING + 64 * 2);
    if (word0[63:32] > 32'(2 + EPOCH_RECORDS)) fail($sformatf("first sequence number after restart %0d", word0[63:32]));
    ring_drain(0);
    if (ring_compared[0] != 2 + EPOCH_RECORDS) fail($sformatf("%0d records compared", ring_compared[0]));
    $display("test_ring_error: epochs at %0d, %0d and %0d, failing index 2, first record after restart %h", first,
             second, third, word0);
  endtask

  // reset in mid-burst and mid-traffic, an access in the first cycle after it, then a disable in mid-burst
  task automatic test_reset_burst();
    longint epoch;
    int accepted;
    int beats;
    axil_access_t access;
    longint unsigned stopped_cycle;
    longint unsigned last_response;
    bit saw_running = 0;
    logic [31:0] drops;
    logic [31:0] alloc;

    records_bring_up(6);
    memory.configure(100, 30, 20, 60);
    epoch_now(epoch);

    // a burst whose address is taken and whose data has started
    accepted = memory.bursts;
    beats = 0;
    while (!(memory.bursts > accepted && beats > 0 && beats % 8 != 0)) begin
      @(negedge clk);
      if (m_axi_wvalid && m_axi_wready) beats++;
    end
    fork
      begin
        /* verilator lint_off UNUSEDSIGNAL */
        axil_access_t ignored;
        /* verilator lint_on UNUSEDSIGNAL */
        host.set_delays(2, 2);
        host.write(17'(ADDR_SEC_CODE1), $urandom, 4'hf, ignored);
      end
      begin
        repeat (urandom_range_int(0, 2)) @(posedge clk);
        reset_for(urandom_range_int(2, 10));
      end
    join
    if (memory.dropped_by_reset == 0) fail("the reset did not meet a burst in flight");
    model_reset();
    model_regs_reset(ENGINES);
    model_fe_release(release_edge);
    memory.clear();

    // the first access after reset, then the reset state of the ring
    host.set_delays(0, 0);
    model_read(ADDR_ID, 32'hffff_ffff);
    model_read(ADDR_SEC_CODE1, 32'hffff_ffff);
    ring_expect(0, RING_STATUS, 32'h2, "RING_STATUS after reset");
    ring_expect(0, RING_ALLOC, 32'd0, "RING_ALLOC after reset");
    ring_expect(0, RING_PROD, 32'd0, "RING_PROD after reset");
    ring_expect(0, RING_DROPS, 32'd0, "RING_DROPS after reset");

    // records after reset start again at index 0
    wait_aligned();
    host.set_delays(1, 1);
    ring_setup(0, MEAS_RING, 6);
    epoch_now(epoch);
    wait_epoch_settled(0, 0, 0, 0);
    ring_drain(0);
    if (ring_compared[0] != EPOCH_RECORDS) fail($sformatf("%0d records after reset", ring_compared[0]));

    // disable in mid-burst: STOPPED only after the last response
    memory.configure(aw_ready_percent, w_ready_percent, 200, 300);
    accepted = memory.bursts;
    epoch_now(epoch);
    while (memory.bursts < accepted + 4) @(posedge clk);
    ring_write(0, RING_CTRL, 32'd0);
    do begin
      host.read(17'(RING_REGS + RING_STATUS), access);
      stopped_cycle = access.address_cycle;
      if (access.data[1] == 1'b0) saw_running = 1;
    end while (access.data[1] !== 1'b1);
    repeat (2000) @(posedge clk);
    last_response = memory.completions[$].responded;
    if (!saw_running) fail("the ring reported STOPPED at once with bursts outstanding");
    if (stopped_cycle <= last_response) fail($sformatf("STOPPED read at cycle %0d, last response at %0d", stopped_cycle, last_response));
    ring_read(0, RING_ALLOC, alloc);
    ring_read(0, RING_DROPS, drops);
    if (int'(alloc) - EPOCH_RECORDS + int'(drops) != EPOCH_RECORDS) fail($sformatf("%0d allocated and %0d dropped", alloc, drops));
    ring_drops_expected[0] = int'(drops);
    ring_drain(0);
    $display("test_reset_burst: epoch at %0d, %0d records before the disable, %0d dropped after it", epoch,
             int'(alloc) - EPOCH_RECORDS, drops);
  endtask

`ifndef TB_COVERAGE_SUBSET
  localparam int PULSE_ACROSS_EDGE = 0;
  localparam int PULSE_EDGE_TO_EDGE = 1;
  localparam int PULSE_NO_EDGE = 2;

  // handshake outputs in the middle of every cycle while watched
  bit pulse_watch;
  logic [3:0] ready_at[longint];
  logic [5:0] quiet_at[longint];
  always @(negedge clk) begin
    if (pulse_watch) begin
      ready_at[longint'(cycle)] = {s_axil_awready, s_axil_wready, s_axil_arready, m_axi_bready};
      quiet_at[longint'(cycle)] = {s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, pps, irq};
    end
  end

  // pin low across one rising edge, or across none; pulse_edge is the cycle count after
  // that edge, or the cycle in which a pulse with no edge lies
  task automatic drive_reset_pulse(input int kind, output longint pulse_edge);
    longint now;
    repeat (3) @(negedge clk);
    now = longint'(cycle);
    /* verilator lint_off ZERODLY */
    case (kind)
      PULSE_ACROSS_EDGE: begin
        #(urandom_range_int(1, CLOCK_PERIOD / 2 - 2));
        rst_n = 1'b0;
        @(posedge clk);
        #(urandom_range_int(1, CLOCK_PERIOD / 2 - 2));
        rst_n = 1'b1;
        pulse_edge = now + 1;
      end
      PULSE_EDGE_TO_EDGE: begin
        @(posedge clk);
        #(urandom_range_int(1, 8));
        rst_n = 1'b0;
        @(posedge clk);
        #(urandom_range_int(1, 8));
        rst_n = 1'b1;
        pulse_edge = now + 2;
      end
      default: begin
        @(posedge clk);
        #(urandom_range_int(1, CLOCK_PERIOD / 2));
        rst_n = 1'b0;
        #(urandom_range_int(1, CLOCK_PERIOD / 2 - 4));
        rst_n = 1'b1;
        pulse_edge = now + 1;
      end
    endcase
    /* verilator lint_on ZERODLY */
  endtask

  function automatic void show_outputs(input longint edge_k, input string what);
    string line = "";
    for (longint at = edge_k - 2; at <= edge_k + 6; at++) begin
      if (ready_at.exists(at)) line = {line, $sformatf(" %0d:%b/%b", at - edge_k, ready_at[at], quiet_at[at])};
    end
    $display("%s, cycles from edge k:%s", what, line);
  endfunction

  function automatic void expect_outputs(input longint at, input logic [3:0] ready, input logic [3:0] ready_mask,
                                         input logic [5:0] quiet_mask, input string what);
    if (!ready_at.exists(at)) begin
      fail($sformatf("%s: cycle %0d was not sampled", what, at));
      return;
    end
    if ((ready_at[at] & ready_mask) !== (ready & ready_mask)) begin
      fail($sformatf("%s: awready, wready, arready, m_axi_bready %b in cycle %0d, expected %b (mask %b)", what,
                     ready_at[at], at, ready, ready_mask));
    end
    if ((quiet_at[at] & quiet_mask) !== 6'b0) begin
      fail($sformatf("%s: bvalid, rvalid, m_axi_awvalid, m_axi_wvalid, pps, irq %b in cycle %0d", what,
                     quiet_at[at], at));
    end
  endfunction

  task automatic expect_register_map();
    int address;
    int rw_mask;
    for (int k = 0; k < model_reg_count(); k++) begin
      void'(register_entry(k, address, rw_mask));
      model_read(address, read_mask(address));
    end
    for (int ifm_address = 'h10100; ifm_address < 'h10180; ifm_address += 4) begin
      model_read(ifm_address, ifm_read_mask(ifm_address));
    end
  endtask

  // registers away from their reset values, and a code word, which a reset keeps
  task automatic dirty_registers(input int code_word);
    int channel = urandom_range_int(0, 8 * ENGINES - 1);
    for (int k = 0; k < 4; k++) model_write(ADDR_SEC_CODE0 + 4 * k, $urandom | 32'h1, 4'hf);
    model_write(CHANNEL_PAGES + 'h80 * channel + CH_SPACING, $urandom, 4'hf);
    model_write(CHANNEL_PAGES + 'h80 * channel + CH_LOOP_CTRL, $urandom, 4'hf);
    model_write(4 * code_word, $urandom, 4'hf);
  endtask

  // low pulses of about one cycle on rst_n, where cycle k + n is the cycle after edge k + n. A pin low
  // at edge k holds the core in reset in cycle k + 1 only, so a request presented in cycle k + 2 is
  // taken in cycle k + 3. A pulse between two edges resets nothing.
  task automatic test_reset_pulse();
    int kinds[$];
    int code_word = urandom_range_int(0, CODE_WORDS - 1);
    longint read_latency;
    longint write_latency;
    axil_access_t access;
    int pulses = 0;
    int quiet_pulses = 0;

    bring_up(urandom_range_int(4, 20));
    wait_core_out_of_reset();
    host.set_delays(0, 0);

    // latencies of an ordinary write and read
    host.write(17'(ADDR_SEC_CODE1), 32'h0, 4'hf, access);
    void'(model_reg_write(ADDR_SEC_CODE1, 0, 'hf));
    write_latency = longint'(access.response_cycle - access.address_cycle);
    host.read(17'(ADDR_SEC_CODE1), access);
    read_latency = longint'(access.response_cycle - access.address_cycle);
    if (access.aborted || access.resp != 2'b00 || access.data !== 32'h0) fail("an ordinary read after a write failed");

    for (int k = 0; k < 8; k++) kinds.push_back(k % 3);
    kinds.shuffle();

    foreach (kinds[n]) begin
      longint edge_k;
      bit write_first = n % 2 == 1;
      logic [31:0] value = $urandom;
      string what = $sformatf("pulse %0d (kind %0d)", n, kinds[n]);

      dirty_registers(code_word);
      repeat (urandom_range_int(0, 7)) @(posedge clk);
      ready_at.delete();
      quiet_at.delete();
      pulse_watch = 1;
      drive_reset_pulse(kinds[n], edge_k);

      if (kinds[n] == PULSE_NO_EDGE) begin
        repeat (8) @(negedge clk);
        pulse_watch = 0;
        show_outputs(edge_k, what);
        for (longint at = edge_k - 2; at <= edge_k + 6; at++) expect_outputs(at, 4'hf, 4'hf, 6'h3f, what);

        // nothing was reset
        expect_register_map();
        model_read(4 * code_word, 32'hffff_ffff);
        quiet_pulses++;
        continue;
      end

      model_reset();
      model_regs_reset(ENGINES);
      release_edge = edge_k + 3;
      model_fe_release(release_edge);

      // first request in the first cycle out of reset
      while (longint'(cycle) < edge_k + 1) @(negedge clk);
      if (longint'(cycle) != edge_k + 1) fail($sformatf("%s: testbench late for the first request", what));
      if (write_first) begin
        int resp = model_reg_write(ADDR_SEC_CODE1, int'(value), 'hf);
        host.write(17'(ADDR_SEC_CODE1), value, 4'hf, access);
        if (access.aborted || int'(access.resp) != resp) begin
          fail($sformatf("%s: first write answered %0d, expected %0d", what, access.resp, resp));
        end
        if (access.data_cycle != access.address_cycle) begin
          fail($sformatf("%s: first write's address and data taken in different cycles", what));
        end
        if (longint'(access.response_cycle - access.address_cycle) != write_latency) begin
          fail($sformatf("%s: first write answered %0d cycles after its handshake, normally %0d", what,
                         access.response_cycle - access.address_cycle, write_latency));
        end
      end else begin
        int data;
        int resp = model_reg_read(ADDR_SEC_CODE0, data);
        host.read(17'(ADDR_SEC_CODE0), access);
        if (access.aborted || int'(access.resp) != resp || access.data !== 32'(data)) begin
          fail($sformatf("%s: first read gave %h (response %0d), expected %h", what, access.data, access.resp, data));
        end
        if (longint'(access.response_cycle - access.address_cycle) != read_latency) begin
          fail($sformatf("%s: first read answered %0d cycles after its handshake, normally %0d", what,
                         access.response_cycle - access.address_cycle, read_latency));
        end
      end
      if (longint'(access.address_cycle) != edge_k + 4) begin
        fail($sformatf("%s: pin low at the edge into cycle %0d, first request taken in cycle %0d, expected %0d", what,
                       edge_k, access.address_cycle - 1, edge_k + 3));
      end
      pulse_watch = 0;
      show_outputs(edge_k, what);

      // high up to the core reset, low in it, slave readies low one cycle more
      for (longint at = edge_k - 2; at <= edge_k; at++) expect_outputs(at, 4'hf, 4'hf, 6'h3f, what);
      expect_outputs(edge_k + 1, 4'h0, 4'hf, 6'h3f, what);
      expect_outputs(edge_k + 2, 4'h1, 4'hf, 6'h3f, what);
      expect_outputs(edge_k + 3, 4'hf, 4'hf, 6'h3f, what);
      expect_outputs(edge_k + 4, write_first ? 4'h3 : 4'hd, 4'hf, write_first ? 6'h1f : 6'h2f, what);

      // every register back at its reset value, the code memory kept
      if (write_first) model_read(ADDR_SEC_CODE1, 32'hffff_ffff);
      expect_register_map();
      model_read(4 * code_word, 32'hffff_ffff);
      pulses++;
    end
    $display("test_reset_pulse: %0d pulses across one edge, %0d between edges", pulses, quiet_pulses);
  endtask
`endif

  // a channel start with a lead of 63 samples is refused, one of 64 runs
  task automatic start_with_lead(input int channel, input int lead, input int sat, input real doppler,
                                 output longint start);
    longint planned = sample_now() + 20;
    longint index;
    longint fe_sample = fe_sample_of(planned + longint'(lead));
    real phase = fe_code_phase(sat, fe_sample);
    logic [31:0] position;
    logic [31:0] fraction;

    start_position(phase, 4092, 25, position, fraction);
    host.set_delays(0, 0);
    channel_write(channel, CH_START_LO, 32'(planned + longint'(lead)));
    channel_write(channel, CH_START_HI, 32'((planned + longint'(lead)) >> 32));
    channel_write(channel, CH_START_FRAC, fraction);
    channel_write(channel, CH_START_POS, position);
    channel_write(channel, CH_CODE_RATE, 32'(longint'((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE * TWO_POW_32 + 0.5)));
    channel_write(channel, CH_CARR_RATE, 32'(longint'(doppler / SAMPLE_RATE * TWO_POW_32)));

    // the write starts so that its handshake falls in the middle of the planned sample
    if (sample_now() >= planned) fail("testbench: the start set-up overran its planned sample");
    do @(negedge clk);
    while (model_fe_index_at(longint'(cycle) - 2) != planned || model_fe_index_at(longint'(cycle) + 3) != planned);
    command_write(CHANNEL_PAGES + 'h80 * channel + CH_CMD, CMD_START, index);
    if (index != planned) fail($sformatf("testbench: the start write landed in sample %0d, planned %0d", index, planned));
    start = planned + longint'(lead);
  endtask

  task automatic test_start_lead();
    int sat;
    int late_channel = urandom_range_int(0, 15);
    int early_channel = urandom_range_int(16, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    longint start;
    longint refused_start;
    longint boundary;

    tracking_bring_up();
    ring_setup(1, DUMP_RING, 4);
    ring_setup(3, EVENT_RING, 4);
    start = sample_now() + 2000;
    sat = add_e1_before_epoch(30, 80, 45.0, doppler, start, 8.0);
    channel_write(late_channel, CH_MODE, 32'd3 | (32'd2 << 2) | (32'd80 << 4) | (32'd30 << 12));
    channel_write(early_channel, CH_MODE, 32'd3 | (32'd2 << 2) | (32'd80 << 4) | (32'd30 << 12));
    channel_write(early_channel, CH_SPACING, 32'h8000_0ccd);
    wait_sample(start - 400);
    start_with_lead(late_channel, 63, sat, doppler, refused_start);
    start_with_lead(early_channel, 64, sat, doppler, start);
    host.set_delays(2, 2);

    // the refused start leaves its event and flags, the other channel runs to its first epoch
    wait_sample(start + 2);
    boundary = model_next_boundary(early_channel);
    if (boundary < 0 || boundary > start + 5000) fail($sformatf("first boundary %0d after a start at %0d", boundary, start));
    run_until(boundary + 1500);
    expect_register(CHANNEL_PAGES + 'h80 * late_channel + CH_STATUS, 32'h100, 32'h101, "CH_STATUS of the late channel");
    expect_register(CHANNEL_PAGES + 'h80 * early_channel + CH_STATUS, 32'h001, 32'h101, "CH_STATUS of the started channel");
    expect_register(ADDR_IRQ_STATUS, 32'h1000, 32'h1000, "IRQ_STATUS.START_LATE");
    if (ring_compared[3] != 1) fail($sformatf("%0d event records, expected the one start-late event", ring_compared[3]));
    if (model_channel_running(late_channel) != 0 || model_channel_running(early_channel) != 1) fail("model channel states");
    if (ring_compared[1] < 1) fail("no correlator dump from the started channel");
    expect_all_published(1, sample_now() - 1000);
    expect_all_published(3, sample_now() - 1000);
    $display("test_start_lead: channel %0d refused for sample %0d, channel %0d started at sample %0d", late_channel,
             refused_start, early_channel, start);
  endtask

  // the gain word and the DC estimates follow a level step and a DC offset
  task automatic test_agc_dc();
    int window = urandom_range_int(6, 8);
    int target = (2 << window) * 3 / 100;
    int steps_down;
    int reads = 0;

    fe_set_front(2.5, 32, 0.5, 0.6, -0.4, 0);
    bring_up(urandom_range_int(4, 20));
    model_running = 1;
    host.set_delays(0, 0);
    reg_write(ADDR_FE_DC, 32'h0000_0601);
    reg_write(ADDR_FE_AGC_CTRL, 32'(window) | (32'd6 << 8));
    reg_write(ADDR_FE_AGC_TARGET, 32'(target));
    reg_write(ADDR_FE_AGC_HYST, 32'(target / 4 + 1));
    reg_write(ADDR_FE_AGC_LIMITS, 32'h0000_3a08);
    if (model_fe_aligned() != 0) fail("the configuration was not written before the alignment ended");
    gain_check = 1;
    wait_aligned();

    for (int phase = 0; phase < 3; phase++) begin
      if (phase == 1) fe_set_front(5.0, 32, 0.5, -1.3, 0.9, 0);
      if (phase == 2) fe_set_front(1.5, 32, 0.5, 0.2, 1.6, 0);
      repeat (40) begin
        axil_access_t access;
        int expected;
        repeat (urandom_range_int(500, 2000)) @(posedge clk);
        host.read(17'(ADDR_FE_DC_EST), access);
        expected = (model_fe_dc(0, longint'(access.address_cycle)) & 'h3f) |
                   ((model_fe_dc(1, longint'(access.address_cycle)) & 'h3f) << 8);
        if (access.data !== 32'(expected)) begin
          fail($sformatf("FE_DC_EST reads %h, model %h", access.data, expected));
        end
        reads++;
      end
    end
    steps_down = 32 - gain_lowest;
    gain_check = 0;
    if (gain_checked < 100000) fail($sformatf("the gain word was compared in only %0d cycles", gain_checked));
    if (steps_down < 4) fail($sformatf("the gain word stepped down by only %0d", steps_down));
    $display("test_agc_dc: window 2^%0d, %0d DC reads, gain compared in %0d cycles, lowest gain %0d", window, reads,
             gain_checked, gain_lowest);
  endtask

  localparam int CMD_STOP = 2;
  localparam int CH_RUNNING = 'h1;
  localparam int CH_APPLY_PENDING = 'h40;
  localparam int ADDR_ACQ_CMD = 'h10400;
  localparam int ADDR_ACQ_CAPTURE_LO = 'h10408;
  localparam int ADDR_ACQ_CAPTURE_HI = 'h1040C;
  localparam int ADDR_ACQ_CAPTURE_DWELLS = 'h10410;
  localparam int ADDR_ACQ_SEARCH = 'h10414;
  localparam int ADDR_ACQ_CENTRE = 'h10418;
  localparam int ADDR_ACQ_SPAN = 'h1041C;
  localparam int ADDR_ACQ_DWELLS = 'h10420;
  localparam int ACQ_CAPTURE = 1;
  localparam int ACQ_SEARCH = 2;
  localparam int ACQ_TWIDDLE_READY = 'h1;
  localparam int ACQ_CAPTURE_BUSY = 'h2;
  localparam int ACQ_SEARCH_BUSY = 'h4;
  localparam int ACQ_CAPTURE_DONE = 'h100;
  localparam int ACQ_SEARCH_DONE = 'h200;
  localparam int ACQ_REFUSED = 'h400;
  localparam int ACQ_CAPTURE_LATE = 'h800;
  localparam int ACQ_STATUS_BITS = 'hf07;
  localparam int IRQ_BITS = 'h1ffff;
  localparam int IRQ_SEARCH_DONE = 'h100;
  localparam int IRQ_CAPTURE_DONE = 'h200;
  localparam int IRQ_ACQ_REFUSED = 'h400;
  localparam longint ACQ_LEAD = 64;
  localparam int ACQ_STAGGER_MS = 6;
  localparam int RESAMPLE_RATE = 312749975;
  localparam real ACQ_SAMPLE_RATE = 4.096e6;
  localparam real ACQ_STEP_HZ = 125.0;
  localparam longint TWIDDLE_FILL_CYCLES = 20 * FFT_POINTS / 8;
  localparam longint DWELL_INPUTS = 225000;
  localparam longint unsigned ACQ_RING = 64'h80_0030_0000;

  // a command write whose handshake falls in a planned sample; the host must run without delays
  task automatic write_in_sample(input int address, input logic [31:0] data, input longint planned);
    longint index;
    if (sample_now() >= planned) fail("testbench: the set-up overran its planned sample");
    do @(negedge clk);
    while (model_fe_index_at(longint'(cycle) - 2) != planned || model_fe_index_at(longint'(cycle) + 3) != planned);
    command_write(address, data, index);
    if (index != planned) fail($sformatf("testbench: the write landed in sample %0d, planned %0d", index, planned));
  endtask

  function automatic int channel_register(input int channel, input int offset);
    return CHANNEL_PAGES + 'h80 * channel + offset;
  endfunction

  // dumps of a channel published so far, and the end of the latest
  function automatic int published_dumps(input int channel, output longint unsigned last_end);
    int count = 0;
    last_end = 0;
    foreach (dumps_seen[k]) begin
      if (dumps_seen[k].channel == channel) begin
        count++;
        if (dumps_seen[k].first + dumps_seen[k].length > last_end) last_end = dumps_seen[k].first + dumps_seen[k].length;
      end
    end
    return count;
  endfunction

  // RUNNING of a channel's measurement record in a slot of the measurement ring
  task automatic expect_latched_running(input int slot, input int channel, input longint epoch, input bit running);
    logic [63:0] word0 = memory.read64(MEAS_RING + 64 * slot);
    if (!slot_holds(slot, channel, epoch)) begin
      fail($sformatf("slot %0d does not hold channel %0d at epoch %0d", slot, channel, epoch));
    end
    if (word0[10] !== running) begin
      fail($sformatf("channel %0d at epoch %0d has header %h, expected RUNNING %0d", channel, epoch, word0, running));
    end
  endtask

  // the model's record of a channel that the block dropped or never wrote, so that it is not counted as missing
  task automatic model_record_lost(input int ring, input int record_type, input int channel, input longint index);
    int match = model_find_record(ring, longint'(record_type) | (longint'(channel) << 16), index);
    if (match < 0) fail($sformatf("the model has no ring %0d record of channel %0d at %0d", ring, channel, index));
    model_mark_matched(ring, match);
  endtask

  // two channels run, one is stopped: its dumps end at its first boundary CMD_LEAD after the STOP, while an
  // APPLY on the other channel leaves it running
  task automatic test_chan_stop();
    int stopped = urandom_range_int(0, 31);
    int other = (stopped + urandom_range_int(1, 31)) % 32;
    real dopplers[2];
    int sats[2];
    longint start;
    longint epochs[2];
    longint stop_index;
    longint stop_boundary;
    longint other_boundary;
    longint unsigned last_end;
    int dumps;

    tracking_bring_up();
    ring_setup(0, MEAS_RING, 6);
    ring_setup(1, DUMP_RING, 4);
    ring_setup(3, EVENT_RING, 4);
    start = sample_now() + 3000;
    for (int k = 0; k < 2; k++) begin
      dopplers[k] = real'(urandom_range_int(-3000, 3000));
      sats[k] = add_e1_before_epoch(10 + k, 60 + k, 45.0, dopplers[k], start,
                                    20.0 + 30.0 * k + real'(urandom_range_int(0, 9)));
    end
    start_on_truth(stopped, sats[0], 60, 10, dopplers[0], start, 0);
    start_on_truth(other, sats[1], 61, 11, dopplers[1], start, 0);
    wait_sample(start + 2);
    if (model_channel_running(stopped) != 1 || model_channel_running(other) != 1) begin
      fail("the model did not start both channels");
    end

    // both running at the first epoch, after the partial START dumps
    wait_sample(model_next_boundary(other) + 200);
    epoch_now(epochs[0]);
    wait_epoch_settled(0, 0, 0, 0);
    ring_drain(0);
    expect_latched_running(stopped, stopped, epochs[0], 1);
    expect_latched_running(other, other, epochs[0], 1);

    // STOP on one channel, APPLY of the same mode on the other
    command_write(channel_register(stopped, CH_CMD), CMD_STOP, stop_index);
    stop_boundary = model_next_boundary(stopped);
    if (stop_boundary < stop_index + 4) fail("testbench: the STOP was written too close to a boundary");
    channel_write(other, CH_CMD, CMD_APPLY);
    other_boundary = model_next_boundary(other);
    expect_register(channel_register(stopped, CH_STATUS), CH_RUNNING, CH_RUNNING, "CH_STATUS of the channel waiting to stop");
    expect_register(channel_register(other, CH_STATUS), CH_RUNNING | CH_APPLY_PENDING, CH_RUNNING | CH_APPLY_PENDING,
                    "CH_STATUS of the channel after its APPLY");

    // the stop boundary passes
    run_until(stop_boundary + 2000);
    if (model_channel_running(stopped) != 0) fail("the model channel still runs after its stop boundary");
    expect_register(channel_register(stopped, CH_STATUS), 32'h0, CH_RUNNING, "CH_STATUS of the stopped channel");
    expect_register(channel_register(other, CH_STATUS), CH_RUNNING, CH_RUNNING, "CH_STATUS of the other channel");
    dumps = published_dumps(stopped, last_end);
    if (dumps != 2 || last_end != longint'(stop_boundary)) begin
      fail($sformatf("the stopped channel published %0d dumps ending at %0d, expected 2 ending at %0d", dumps,
                     last_end, stop_boundary));
    end

    // the next epoch latches the stopped channel as not running
    epoch_now(epochs[1]);
    wait_epoch_settled(0, EPOCH_RECORDS, 0, 0);
    ring_drain(0);
    expect_latched_running(EPOCH_RECORDS + stopped, stopped, epochs[1], 0);
    expect_latched_running(EPOCH_RECORDS + other, other, epochs[1], 1);

    // the other channel dumps on and takes its mode
    run_until(other_boundary + 2500);
    expect_register(channel_register(other, CH_STATUS), CH_RUNNING, CH_RUNNING | CH_APPLY_PENDING,
                    "CH_STATUS of the other channel after its mode applied");
    void'(published_dumps(other, last_end));
    if (last_end != longint'(other_boundary)) begin
      fail($sformatf("the other channel's last dump ends at %0d, expected %0d", last_end, other_boundary));
    end
    if (published_dumps(stopped, last_end) != 2) fail("the stopped channel dumped again");
    if (ring_compared[0] != 2 * EPOCH_RECORDS) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(1, sample_now() - 4000);
    expect_all_published(3, sample_now() - 4000);
    $display("test_chan_stop: channel %0d stopped by a STOP at sample %0d at its boundary %0d, channel %0d dumped to %0d",
             stopped, stop_index, stop_boundary, other, other_boundary);
  endtask

  // the words of an acquisition record as its fields are laid out, sequence number and DROP aside
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void acq_words(input bit refused, input bit late, input bit capture, input logic [31:0] search,
                                    input longint index, input logic [31:0] centre, input int span, input int dwells,
                                    output logic [63:0] words[8]);
    foreach (words[w]) words[w] = 64'd0;
    words[0] = 64'd3 | (64'(refused) << 9) | (64'(late) << 10) | (64'(search[16]) << 11) | (64'(search[17]) << 12) |
               (64'(capture) << 13) | (64'(search[18]) << 14) | (64'(search[7:0]) << 16) | (64'(search[15:8]) << 24);
    words[1] = 64'(index);
    words[5] = 64'(centre) | (64'(span) << 32) | (64'(dwells) << 40) | (64'(ACQ_STAGGER_MS) << 48);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // wait for an acquisition record to be published and read it
  task automatic acq_record(input int index, input int timeout_cycles, output logic [63:0] words[8]);
    logic [31:0] producer;
    int slot = index & ((1 << ring_log2[2]) - 1);
    longint unsigned address = ACQ_RING + 64 * longint'(slot);
    int waited = 0;
    do begin
      ring_read(2, RING_PROD, producer);
      if (int'(producer) <= index) repeat (500) @(posedge clk);
      waited += 500;
      if (waited > timeout_cycles) begin
        fail($sformatf("acquisition record %0d not published within %0d cycles", index, timeout_cycles));
      end
    end while (int'(producer) <= index);
    foreach (words[w]) begin
      if (!memory.written(address + 8 * w)) fail($sformatf("acquisition record %0d word %0d never written", index, w));
      words[w] = memory.read64(address + 8 * w);
    end
    if (words[0][63:32] != 32'(index) || words[0][8] !== 1'b0) begin
      fail($sformatf("acquisition record %0d header %h", index, words[0]));
    end
    ring_compared[2]++;
  endtask

  task automatic expect_acq_record(input int index, input logic [63:0] expected[8], input string what);
    logic [63:0] words[8];
    acq_record(index, 20000, words);
    words[0][63:32] = 32'd0;
    foreach (words[w]) begin
      if (words[w] !== expected[w]) begin
        fail($sformatf("%s: acquisition record word %0d is %h, expected %h", what, w, words[w], expected[w]));
      end
    end
  endtask

  task automatic expect_acq_status(input logic [31:0] status, input logic [31:0] interrupts, input string what);
    repeat (20) @(posedge clk);
    expect_register(ADDR_ACQ_STATUS, status, ACQ_STATUS_BITS, {"ACQ_STATUS ", what});
    expect_register(ADDR_IRQ_STATUS, interrupts, IRQ_BITS, {"IRQ_STATUS ", what});
  endtask

  task automatic clear_acq_status();
    reg_write(ADDR_IRQ_STATUS, IRQ_BITS);
    reg_write(ADDR_ACQ_STATUS, 32'h0f00);
  endtask

  // refused acquisition commands: a search during the twiddle fill, a capture one sample short of ACQ_LEAD, and
  // a search and a late capture of a bad dwell count while a capture runs
  task automatic test_acq_irq();
    logic [31:0] search = 32'(urandom_range_int(0, 99)) | (32'(urandom_range_int(0, 99)) << 8) | 32'h1_0000 |
                          (32'(urandom_range_int(0, 1)) << 17) | (32'(urandom_range_int(0, 1)) << 18);
    logic [31:0] centre = $urandom;
    logic [63:0] expected[8];
    logic [31:0] status;
    axil_access_t access;
    int dwells = urandom_range_int(1, DWELLS);
    longint planned;
    longint late_start;
    longint capture_start;
    longint unsigned ready_cycle;

    bring_up(urandom_range_int(4, 20));
    model_running = 1;
    host.set_delays(0, 0);
    ring_setup(2, ACQ_RING, 3);

    // a search right after reset
    reg_write(ADDR_ACQ_SEARCH, search);
    reg_write(ADDR_ACQ_CENTRE, centre);
    reg_write(ADDR_ACQ_CMD, ACQ_SEARCH);
    expect_acq_status(ACQ_REFUSED, IRQ_ACQ_REFUSED, "after a search during the twiddle fill");
    acq_words(1, 0, 0, search, 0, centre, 0, 0, expected);
    expect_acq_record(0, expected, "search during the twiddle fill");
    clear_acq_status();
    expect_acq_status(0, 0, "after the clear");

    // the fill takes 20 cycles per entry of the larger twiddle RAM
    do begin
      repeat (250) @(posedge clk);
      host.read(17'(ADDR_ACQ_STATUS), access);
    end while (access.data[0] !== 1'b1 && access.address_cycle < release_edge + 4 * TWIDDLE_FILL_CYCLES);
    ready_cycle = access.address_cycle;
    if (ready_cycle < release_edge + TWIDDLE_FILL_CYCLES || ready_cycle > release_edge + TWIDDLE_FILL_CYCLES + 1000) begin
      fail($sformatf("TWIDDLE_READY seen %0d cycles after reset, the fill takes %0d", ready_cycle - release_edge,
                     TWIDDLE_FILL_CYCLES));
    end
    wait_aligned();

    // a capture one sample short of its lead
    planned = sample_now() + 40;
    late_start = planned + ACQ_LEAD - 1;
    reg_write(ADDR_ACQ_CAPTURE_LO, 32'(late_start));
    reg_write(ADDR_ACQ_CAPTURE_HI, 32'(late_start >> 32));
    reg_write(ADDR_ACQ_CAPTURE_DWELLS, 32'(dwells));
    write_in_sample(ADDR_ACQ_CMD, ACQ_CAPTURE, planned);
    expect_acq_status(ACQ_TWIDDLE_READY | ACQ_REFUSED | ACQ_CAPTURE_LATE, IRQ_ACQ_REFUSED, "after a late capture");
    acq_words(1, 1, 1, 0, late_start, 0, 0, dwells, expected);
    expect_acq_record(1, expected, "late capture");
    clear_acq_status();

    // a capture with exactly the lead runs
    planned = sample_now() + 40;
    capture_start = planned + ACQ_LEAD;
    reg_write(ADDR_ACQ_CAPTURE_LO, 32'(capture_start));
    reg_write(ADDR_ACQ_CAPTURE_HI, 32'(capture_start >> 32));
    write_in_sample(ADDR_ACQ_CMD, ACQ_CAPTURE, planned);
    expect_acq_status(ACQ_TWIDDLE_READY | ACQ_CAPTURE_BUSY, 0, "after a capture with its lead");

    // while it runs, a search is refused, and so is a capture of five dwells, which is not late
    search = 32'(urandom_range_int(100, 131)) | (32'(urandom_range_int(100, 131)) << 8) |
             (32'(urandom_range_int(0, 7)) << 16);
    reg_write(ADDR_ACQ_SEARCH, search);
    reg_write(ADDR_ACQ_CMD, ACQ_SEARCH);
    expect_acq_status(ACQ_TWIDDLE_READY | ACQ_CAPTURE_BUSY | ACQ_REFUSED, IRQ_ACQ_REFUSED,
                      "after a search during a capture");
    acq_words(1, 0, 0, search, capture_start, centre, 0, 0, expected);
    expect_acq_record(2, expected, "search during a capture");
    clear_acq_status();

    planned = sample_now() + 40;
    reg_write(ADDR_ACQ_CAPTURE_LO, 32'(planned + 10));
    reg_write(ADDR_ACQ_CAPTURE_DWELLS, 32'd5);
    write_in_sample(ADDR_ACQ_CMD, ACQ_CAPTURE, planned);
    expect_acq_status(ACQ_TWIDDLE_READY | ACQ_CAPTURE_BUSY | ACQ_REFUSED, IRQ_ACQ_REFUSED,
                      "after a capture during a capture");
    acq_words(1, 0, 1, 0, planned + 10, 0, 0, 5, expected);
    expect_acq_record(3, expected, "capture during a capture");

    ring_expect(2, RING_PROD, 32'd4, "RING_PROD");
    ring_expect(2, RING_DROPS, 32'd0, "RING_DROPS");
    host.read32(17'(ADDR_ACQ_STATUS), status);
    $display("test_acq_irq: four refused records, twiddle fill seen after %0d cycles, capture from %0d busy (status %h)",
             ready_cycle - release_edge, capture_start, status);
  endtask

  // circular distance of a delay from the truth, in resampled samples
  function automatic real delay_error(input real delay, input real truth, input int length);
    real error = delay - truth;
    error -= real'(length) * $floor(error / real'(length) + 0.5);
    return error < 0.0 ? -error : error;
  endfunction

  // capture one dwell of an E1 satellite and search its pilot code over +/-500 Hz around a centre near its Doppler
  task automatic test_acq_e1();
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    real doppler = real'(urandom_range_int(-40000, 40000)) / 10.0;
    real centre_hz = 500.0 * $floor(doppler / 500.0 + 0.5) + ACQ_STEP_HZ * real'(urandom_range_int(-2, 2));
    logic [31:0] centre = 32'(longint'($floor(centre_hz / ACQ_SAMPLE_RATE * TWO_POW_32 + 0.5)));
    int span = 4;
    real target;
    real phase;
    real chips;
    real truth;
    real found_hz;
    int sat;
    int peak_delay;
    int peak_m;
    int second_delay;
    int second_m;
    int slots;
    longint points = longint'(FFT_POINTS);
    longint expected_cycles;
    longint capture_start;
    longint index;
    logic [31:0] status;
    logic [63:0] words[8];
    logic [63:0] expected[8];

    tracking_bring_up();
    ring_setup(2, ACQ_RING, 3);
    expect_register(ADDR_ACQ_STATUS, ACQ_TWIDDLE_READY, ACQ_STATUS_BITS, "ACQ_STATUS before the capture");
    reg_write(ADDR_ACQ_SPAN, 32'(span));
    reg_write(ADDR_ACQ_DWELLS, 32'd1);
    reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
    repeat (20) @(posedge clk);
    expect_register(ADDR_MEAS_STATUS, 32'h0, 32'h2, "MEAS_STATUS.APPLY_PENDING after the global apply");

    // the code epoch falls in the first or last tenth of the dwell, so that a sign change there costs little
    target = real'(FFT_POINTS) * (real'(urandom_range_int(20, 100)) / 1000.0);
    if (chance(50)) target = real'(FFT_POINTS) - target;
    capture_start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 48.0, doppler, capture_start,
                              target * CHIP_RATE / ACQ_SAMPLE_RATE);
    phase = fe_code_phase(sat, fe_sample_of(capture_start));
    chips = 4092.0 - (phase - 4092.0 * $floor(phase / 4092.0));
    truth = chips / ((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE) * real'(RESAMPLE_RATE) / TWO_POW_32;

    // capture
    reg_write(ADDR_ACQ_CAPTURE_LO, 32'(capture_start));
    reg_write(ADDR_ACQ_CAPTURE_HI, 32'(capture_start >> 32));
    reg_write(ADDR_ACQ_CAPTURE_DWELLS, 32'd1);
    command_write(ADDR_ACQ_CMD, ACQ_CAPTURE, index);
    if (capture_start < index + ACQ_LEAD) fail("testbench: the capture was written too late");
    expect_register(ADDR_ACQ_STATUS, ACQ_TWIDDLE_READY | ACQ_CAPTURE_BUSY, ACQ_STATUS_BITS,
                    "ACQ_STATUS during the capture");
    do begin
      repeat (4000) @(posedge clk);
      host.read32(17'(ADDR_ACQ_STATUS), status);
      if ((status & ACQ_CAPTURE_DONE) == 0 && sample_now() > capture_start + DWELL_INPUTS + 2000) begin
        fail("the capture never finished");
      end
    end while ((status & ACQ_CAPTURE_DONE) == 0);
    if (sample_now() < capture_start + DWELL_INPUTS) fail($sformatf("the capture finished at sample %0d", sample_now()));
    expect_register(ADDR_ACQ_STATUS, ACQ_TWIDDLE_READY | ACQ_CAPTURE_DONE, ACQ_STATUS_BITS,
                    "ACQ_STATUS after the capture");

    // one code, one dwell and two empty slots, then the inverse frames of both passes, LAT, the two peak
    // sweeps, the code words, the code memory latency and the record
    slots = 1 + 1 + 2 + (2 * span + 1);
    expected_cycles = longint'(slots) * points + (points + 6 * longint'($clog2(FFT_POINTS)) - 8) + points + 128 + 3 + 55;
    reg_write(ADDR_ACQ_SEARCH, 32'(pilot_slot));
    reg_write(ADDR_ACQ_CENTRE, centre);
    reg_write(ADDR_ACQ_CMD, ACQ_SEARCH);
    repeat (20) @(posedge clk);
    expect_register(ADDR_ACQ_STATUS, ACQ_TWIDDLE_READY | ACQ_CAPTURE_DONE | ACQ_SEARCH_BUSY, ACQ_STATUS_BITS,
                    "ACQ_STATUS during the search");
    acq_record(0, 2 * int'(expected_cycles), words);
    expect_acq_status(ACQ_TWIDDLE_READY | ACQ_CAPTURE_DONE | ACQ_SEARCH_DONE, IRQ_CAPTURE_DONE | IRQ_SEARCH_DONE,
                      "after the search");

    // header, capture index and settings as commanded; the search results against the signal
    acq_words(0, 0, 0, 32'(pilot_slot), capture_start, centre, span, 1, expected);
    foreach (words[w]) begin
      logic [63:0] mask = w == 0 ? 64'h0000_0000_ffff_ffff : (w == 2 || w == 3 || w == 4) ? 64'h0 : '1;
      if ((words[w] & mask) !== (expected[w] & mask)) begin
        fail($sformatf("search record word %0d is %h, expected %h", w, words[w], expected[w]));
      end
    end
    peak_delay = int'(words[3][15:0]);
    peak_m = int'(signed'(words[3][31:16]));
    second_delay = int'(words[3][47:32]);
    second_m = int'(signed'(words[3][63:48]));
    found_hz = real'(signed'(centre)) * ACQ_SAMPLE_RATE / TWO_POW_32 + ACQ_STEP_HZ * real'(peak_m);
    if (words[4][63:32] != 32'(expected_cycles)) begin
      fail($sformatf("search took %0d cycles, expected %0d", words[4][63:32], expected_cycles));
    end
    if (peak_delay >= FFT_POINTS || second_delay >= FFT_POINTS) fail("a peak delay lies outside the profile");
    if (peak_m < -span || peak_m > span || second_m < -span || second_m > span) fail("a peak Doppler lies outside the span");
    if (delay_error(real'(second_delay), real'(peak_delay), FFT_POINTS) <= 4.0) begin
      fail("the second peak lies within one chip of the peak");
    end
    if (words[2][31:0] < words[2][63:32] || words[4][31:0] == 32'd0) fail("the peak is below the second peak, or the mean is 0");
    if (delay_error(real'(peak_delay), truth, FFT_POINTS) > 1.0 || found_hz - doppler > ACQ_STEP_HZ ||
        doppler - found_hz > ACQ_STEP_HZ) begin
      fail($sformatf("peak at delay %0d and %0.1f Hz, the signal at %0.2f and %0.1f Hz", peak_delay, found_hz, truth, doppler));
    end
    ring_expect(2, RING_PROD, 32'd1, "RING_PROD");
    $display("test_acq_e1: slot %0d at delay %0.2f and %0.1f Hz found at %0d and %0.1f Hz (m %0d), peak %0d, %s",
             pilot_slot, truth, doppler, peak_delay, found_hz, peak_m, words[2][31:0],
             $sformatf("second %0d, mean %0d, %0d cycles", words[2][63:32], words[4][31:0], words[4][63:32]));
  endtask

  import "DPI-C" function void acq_map_clear();
  import "DPI-C" function void acq_map_sample(input int sample_i, input int sample_q);
  import "DPI-C" function int acq_map_count();
  import "DPI-C" function int acq_map_check(
    input string script,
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

  bit acq_recording;
  longint acq_record_start;

  // the engine's own input samples of a capture, for the map; a gate netlist
  // has no such hierarchy, and its test does not search
`ifndef TB_NETLIST
  always @(posedge clk) begin
    if (acq_recording && dut.u_acq.sample_valid && longint'(dut.u_acq.sample_index) >= acq_record_start &&
        longint'(dut.u_acq.sample_index) < acq_record_start + DWELL_INPUTS) begin
      acq_map_sample(int'(signed'(dut.u_acq.sample_i)), int'(signed'(dut.u_acq.sample_q)));
    end
  end
`endif

  // map tolerance of the unit bench: 2.5 LSB per output component, the
  // twiddle and table gains, and the power floor of every frame
  function automatic real acq_tolerance(input real value, input int frames);
    return 0.002 * value + 15.0 * $sqrt(value / 2.0) + 2.0 * real'(frames);
  endfunction

  function automatic real acq_magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // a record's peak, second peak and mean against the floating-point map
  // and the direct correlation of dv/scripts/acq_map.py
  task automatic acq_against_map(input string what, input logic [63:0] words[8], input int slot, input int flip,
                                 input logic [31:0] centre, input int span);
    real peak = real'(words[2][31:0]);
    real second = real'(words[2][63:32]);
    real mean = real'(words[4][31:0]);
    int peak_delay = int'(words[3][15:0]);
    int peak_m = int'(signed'(words[3][31:16]));
    int second_delay = int'(words[3][47:32]);
    int second_m = int'(signed'(words[3][63:48]));
    real model_peak, model_second, model_mean, at_peak, at_second, direct_peak, direct_second;
    int model_peak_delay, model_peak_m, model_second_delay, model_second_m;

    if (acq_map_check("dv/scripts/acq_map.py", FFT_POINTS, 1, slot, 0, 0, 0, flip, int'(centre), span, peak_delay,
                      peak_m, second_delay, second_m, model_peak, model_peak_delay, model_peak_m, model_second,
                      model_second_delay, model_second_m, model_mean, at_peak, at_second, direct_peak,
                      direct_second) != 0) begin
      fail($sformatf("%s: the floating-point map could not be computed", what));
      return;
    end
    $display("%s: record peak %0.0f at (%0d, %0d), second %0.0f at (%0d, %0d), mean %0.0f", what, peak, peak_delay,
             peak_m, second, second_delay, second_m, mean);
    $display("%s: map peak %0.1f at (%0d, %0d), second %0.1f at (%0d, %0d), mean %0.1f, direct %0.1f and %0.1f",
             what, model_peak, model_peak_delay, model_peak_m, model_second, model_second_delay, model_second_m,
             model_mean, direct_peak, direct_second);
    if (acq_magnitude(peak - at_peak) > acq_tolerance(at_peak, 1)) fail($sformatf("%s: peak %0.0f, map %0.1f", what, peak, at_peak));
    // the front end's dc offset can clip bin 0 of the snapshot's transform, which only the map models
    if (direct_peak < 0.0 || direct_second < 0.0) begin
      $display("%s: the map's transforms clip, so the record is compared with the map alone", what);
    end
    if (direct_peak >= 0.0 && acq_magnitude(peak - direct_peak) > acq_tolerance(direct_peak, 1)) begin
      fail($sformatf("%s: peak %0.0f, direct correlation %0.1f", what, peak, direct_peak));
    end
    if (direct_second >= 0.0 && acq_magnitude(second - direct_second) > acq_tolerance(direct_second, 1)) begin
      fail($sformatf("%s: second peak %0.0f, direct correlation %0.1f", what, second, direct_second));
    end
    if (at_peak < model_peak - acq_tolerance(model_peak, 1) - acq_tolerance(at_peak, 1)) begin
      fail($sformatf("%s: peak at (%0d, %0d), map peak at (%0d, %0d)", what, peak_delay, peak_m, model_peak_delay,
                     model_peak_m));
    end
    if (acq_magnitude(mean - model_mean) > acq_tolerance(model_mean, 1)) begin
      fail($sformatf("%s: mean %0.0f, map %0.1f", what, mean, model_mean));
    end
  endtask

  // one dwell of an E1 satellite whose pilot changes sign at a code epoch near mid-dwell, searched with FLIP
  task automatic test_acq_e1_flip();
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    logic [31:0] secondary = 32'(fe_secondary_code(0));
    int period = -1;
    real doppler = real'(urandom_range_int(-40000, 40000)) / 10.0;
    real centre_hz = 500.0 * $floor(doppler / 500.0 + 0.5) + ACQ_STEP_HZ * real'(urandom_range_int(-1, 1));
    logic [31:0] centre = 32'(longint'($floor(centre_hz / ACQ_SAMPLE_RATE * TWO_POW_32 + 0.5)));
    int span = 2;
    logic [31:0] search = 32'(pilot_slot) | (32'd1 << 18);
    real target;
    real t;
    real chips;
    real phase;
    real truth;
    real found_hz;
    int sat;
    int peak_delay;
    int peak_m;
    longint points = longint'(FFT_POINTS);
    longint expected_cycles;
    longint capture_start;
    longint index;
    logic [31:0] status;
    logic [63:0] words[8];
    logic [63:0] expected[8];

    tracking_bring_up();
    ring_setup(2, ACQ_RING, 3);
    reg_write(ADDR_ACQ_SPAN, 32'(span));
    reg_write(ADDR_ACQ_DWELLS, 32'd1);
    reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
    repeat (20) @(posedge clk);

    // period P starts at the epoch; its secondary chip differs from that of P - 1
    for (int p = 1; p <= 25 && period < 0; p++) begin
      if (secondary[p - 1] != secondary[p % 25]) period = 100 + p;
    end
    if (period < 0) fail("testbench: the secondary code has no sign change");
    target = real'(FFT_POINTS) * (real'(urandom_range_int(400, 600)) / 1000.0);
    capture_start = sample_now() + 3000;
    t = real'(fe_sample_of(capture_start)) / SAMPLE_RATE;
    sat = fe_add_e1(data_slot, pilot_slot, 0, 50.0,
                    4092.0 * real'(period) - target * CHIP_RATE / ACQ_SAMPLE_RATE - CHIP_RATE * t - doppler * t / 1540.0,
                    doppler, 0.0, real'($urandom) / TWO_POW_32);
    if (sat < 0) fail("front-end satellite not added");
    phase = fe_code_phase(sat, fe_sample_of(capture_start));
    chips = 4092.0 - (phase - 4092.0 * $floor(phase / 4092.0));
    truth = chips / ((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE) * real'(RESAMPLE_RATE) / TWO_POW_32;

    // capture, recording the engine's input samples
    acq_map_clear();
    acq_record_start = capture_start;
    acq_recording = 1'b1;
    reg_write(ADDR_ACQ_CAPTURE_LO, 32'(capture_start));
    reg_write(ADDR_ACQ_CAPTURE_HI, 32'(capture_start >> 32));
    reg_write(ADDR_ACQ_CAPTURE_DWELLS, 32'd1);
    command_write(ADDR_ACQ_CMD, ACQ_CAPTURE, index);
    if (capture_start < index + ACQ_LEAD) fail("testbench: the capture was written too late");
    do begin
      repeat (4000) @(posedge clk);
      host.read32(17'(ADDR_ACQ_STATUS), status);
      if ((status & ACQ_CAPTURE_DONE) == 0 && sample_now() > capture_start + DWELL_INPUTS + 2000) begin
        fail("the capture never finished");
        return;
      end
    end while ((status & ACQ_CAPTURE_DONE) == 0);
    acq_recording = 1'b0;
    if (acq_map_count() != int'(DWELL_INPUTS)) fail($sformatf("%0d input samples recorded", acq_map_count()));

    // the search with FLIP
    expected_cycles = longint'(1 + 1 + 2 + (2 * span + 1)) * points + (points + 6 * longint'($clog2(FFT_POINTS)) - 8) +
                      points + 128 + 3 + 55;
    begin
      string what = "acq_e1_flip";
      reg_write(ADDR_ACQ_SEARCH, search);
      reg_write(ADDR_ACQ_CENTRE, centre);
      reg_write(ADDR_ACQ_CMD, ACQ_SEARCH);
      acq_record(0, 2 * int'(expected_cycles), words);
      acq_words(0, 0, 0, search, capture_start, centre, span, 1, expected);
      foreach (words[w]) begin
        logic [63:0] mask = w == 0 ? 64'h0000_0000_ffff_ffff : (w == 2 || w == 3 || w == 4) ? 64'h0 : '1;
        if ((words[w] & mask) !== (expected[w] & mask)) begin
          fail($sformatf("%s: record word %0d is %h, expected %h", what, w, words[w], expected[w]));
        end
      end
      if (words[4][63:32] != 32'(expected_cycles)) begin
        fail($sformatf("%s: search took %0d cycles, expected %0d", what, words[4][63:32], expected_cycles));
      end
      acq_against_map(what, words, pilot_slot, 1, centre, span);
      peak_delay = int'(words[3][15:0]);
      peak_m = int'(signed'(words[3][31:16]));
      found_hz = real'(signed'(centre)) * ACQ_SAMPLE_RATE / TWO_POW_32 + ACQ_STEP_HZ * real'(peak_m);
      $display("%s: pilot slot %0d, epoch %0.1f samples into the dwell, signal at %0.2f and %0.1f Hz, peak at %0d and %0.1f Hz",
               what, pilot_slot, target, truth, doppler, peak_delay, found_hz);
      if (delay_error(real'(peak_delay), truth, FFT_POINTS) > 1.0 || found_hz - doppler > ACQ_STEP_HZ ||
          doppler - found_hz > ACQ_STEP_HZ) begin
        fail($sformatf("%s: peak at delay %0d and %0.1f Hz, the signal at %0.2f and %0.1f Hz", what, peak_delay,
                       found_hz, truth, doppler));
      end
    end
    ring_expect(2, RING_PROD, 32'd1, "RING_PROD");
  endtask

  // all 32 channels run and the measurement ring has room for only part of an epoch
  task automatic test_ring_full_32();
    int sats[8];
    real dopplers[8];
    longint start;
    longint epochs[3];
    int freed = urandom_range_int(1, EPOCH_RECORDS - 1);

    tracking_bring_up();
    ring_setup(0, MEAS_RING, 5);
    start = sample_now() + 5000;
    foreach (sats[k]) begin
      dopplers[k] = real'(urandom_range_int(-4000, 4000));
      sats[k] = add_e1_before_epoch(10 + k, 60 + k, real'(urandom_range_int(40, 48)), dopplers[k], start,
                                    5.0 + real'(urandom_range_int(0, 60)));
    end
    host.set_delays(0, 0);
    for (int channel = 0; channel < EPOCH_RECORDS; channel++) begin
      start_on_truth(channel, sats[channel % 8], 60 + channel % 8, 10 + channel % 8, dopplers[channel % 8], start, 0);
    end
    host.set_delays(1, 1);
    wait_sample(start + 1);
    for (int channel = 0; channel < EPOCH_RECORDS; channel++) begin
      if (model_channel_running(channel) != 1) fail($sformatf("model channel %0d is not running", channel));
    end

    // the first epoch fills the 32-slot ring exactly
    epoch_now(epochs[0]);
    wait_epoch_settled(0, 0, 0, 0);
    for (int k = 0; k < EPOCH_RECORDS; k++) begin
      check_record(0, k);
      expect_latched_running(k, k, epochs[0], 1);
    end
    ring_checked[0] = EPOCH_RECORDS;
    ring_expect(0, RING_DROPS, 32'd0, "RING_DROPS after a full fit");

    // firmware frees some slots, and the next epoch writes exactly that many
    ring_write(0, RING_CONS, 32'(freed));
    epoch_now(epochs[1]);
    wait_epoch_settled(0, EPOCH_RECORDS, 0, 0);
    for (int k = 0; k < freed; k++) check_record(0, EPOCH_RECORDS + k);
    ring_checked[0] = EPOCH_RECORDS + freed;
    for (int channel = freed; channel < EPOCH_RECORDS; channel++) model_record_lost(0, 1, channel, epochs[1]);
    ring_drops_expected[0] = EPOCH_RECORDS - freed;
    ring_expect(0, RING_ALLOC, 32'(EPOCH_RECORDS + freed), "RING_ALLOC");
    ring_expect(0, RING_PROD, 32'(EPOCH_RECORDS + freed), "RING_PROD");
    ring_expect(0, RING_DROPS, 32'(ring_drops_expected[0]), "RING_DROPS");
    for (int slot = 0; slot < EPOCH_RECORDS; slot++) begin
      expect_latched_running(slot, slot, slot < freed ? epochs[1] : epochs[0], 1);
    end

    // with the ring consumed, the next record carries DROP
    ring_write(0, RING_CONS, 32'(EPOCH_RECORDS + freed));
    ring_drop_flag[0] = 1;
    epoch_now(epochs[2]);
    wait_epoch_settled(0, EPOCH_RECORDS + freed, ring_drops_expected[0], 0);
    ring_drain(0);
    if (ring_compared[0] != 2 * EPOCH_RECORDS + freed) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    expect_all_published(0, sample_now() - 2000);
    $display("test_ring_full_32: epochs at %0d, %0d and %0d; %0d records fit the second, %0d dropped", epochs[0],
             epochs[1], epochs[2], freed, EPOCH_RECORDS - freed);
  endtask

  `include "tests_pps.svh"
  // the coverage build leaves out the tests that its selection never runs, which shortens its compile
`ifndef TB_COVERAGE_SUBSET
  `include "tests_chan.svh"
  `include "tests_model.svh"
`endif
  `include "tests_ifm.svh"
`ifndef TB_COVERAGE_SUBSET
  `include "tests_ifm_drop.svh"
`endif

  task automatic run_test(input string name);
    case (name)
      "reg_reset": test_reg_reset();
      "reg_access": test_reg_access();
      "reg_reset_traffic": test_reg_reset_traffic();
      "track_e1": test_track_e1();
      "meas_epochs": test_meas_epochs();
      "ring_full": test_ring_full();
      "ring_error": test_ring_error();
      "reset_burst": test_reset_burst();
      "start_lead": test_start_lead();
      "agc_dc": test_agc_dc();
      "chan_stop": test_chan_stop();
      "acq_irq": test_acq_irq();
      "acq_e1": test_acq_e1();
      "acq_e1_flip": test_acq_e1_flip();
      "ring_full_32": test_ring_full_32();
`ifndef TB_COVERAGE_SUBSET
      "chan_gps_track", "chan_replicas", "chan_mode_regs", "chan_acq_gps", "bj_top_early", "bj_top_queue", "bj_top_late", "bj_top_fail", "bj_top_meet", "sync_coh", "chan_closed_loop",
          "chan_late_start", "chan_restarts", "chan_stop_mode", "chan_start_replace", "chan_run_tags", "sync_stop_close",
          "chan_apply_meet": run_chan_test(name);
      "model_status", "model_twelve", "model_sync_stall": run_model_test(name);
      "epoch_dropped_record": test_epoch_dropped_record();
      "epoch_restart_record": test_epoch_restart_record();
      "reset_pulse": test_reset_pulse();
`endif
      "pps_steered", "pps_free", "pps_time_mark", "pps_mode_epoch", "pps_reset", "ring_disable", "r2_top", "slew_replaced",
          "epoch_dropped", "pps_past", "pps_skip_behind", "pps_skip_rearm", "pps_skip_mode": run_pps_ring_test(name);
      "ifm_top_bypass", "ifm_top_active", "ifm_top_record", "ifm_top_ring_full", "ifm_top_pps_leads", "ifm_top_apply",
          "ifm_top_reset", "ifm_lock_tone", "ifm_top_slew_sync": run_ifm_test(name);
      default: fail($sformatf("unknown test %s", name));
    endcase
    scoreboard_verdict();
  endtask

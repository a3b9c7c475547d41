  localparam int CH_BJ = 'h10;
  localparam int CH_BJ_STATUS = 'h70;
  localparam int CH_SYNC_STATUS = 'h74;
  localparam int ADDR_TRK_OVERRUN = 'h10030;
  localparam int ADDR_SYNC_CFG = 'h10034;
  localparam int IRQ_BJ_JUMP = 1 << 18;
  localparam int IRQ_BJ_VERIFY_FAILED = 1 << 19;
  localparam int BJ_ENABLE = 1 << 24;
  localparam int BJ_VERIFIED = 'h1;
  localparam int BJ_FAILED = 'h2;
  localparam int BJ_FROZEN = 'h4;
  localparam int GPS_BASE = 100;
  localparam int GPS_PERIODS = 20;
  localparam int E1_CHIPS = 4092;
  localparam int E1_PERIODS = 25;
  localparam int REPLICA_BPSK = 0;
  localparam int REPLICA_BOC = 1;
  localparam int REPLICA_CBOC_PLUS = 2;
  localparam int REPLICA_CBOC_MINUS = 3;
  localparam int DUMP_PARTIAL = 1 << 9;
  localparam int DUMP_MODE_APPLIED = 1 << 11;
  localparam int DUMP_JUMPED = 1 << 13;
  localparam int DUMP_SLEWED = 1 << 14;
  localparam int SPACING_BJ = 32'h8000_0ccd;
  localparam real EPOCH_SAMPLES = 225000.0;
  localparam real GPS_EPOCH_SAMPLES = 56250.0;
  localparam longint unsigned CHAN_EVENT_RING = 64'h80_0040_0000;

  function automatic logic [31:0] chan_mode(input int pilot_replica, input int data_replica, input int pilot_slot,
                                            input int data_slot, input bit bj_enable);
    return 32'(pilot_replica) | (32'(data_replica) << 2) | (32'(pilot_slot) << 4) | (32'(data_slot) << 12) |
           (bj_enable ? 32'(BJ_ENABLE) : 32'd0);
  endfunction

  function automatic logic [31:0] chan_bj(input int threshold, input int pass, input int window, input int cn0_min);
    return 32'(threshold) | (32'(pass) << 5) | (32'(window) << 9) | (32'(cn0_min) << 12);
  endfunction

  // loop words for a 4 ms E1 or 1 ms GPS dump, with the signal's own override rates
  function automatic void chan_loop(input bit gps, input bit override, input real doppler, output logic [31:0] words[10]);
    real update = gps ? 0.001 : 0.004;
    real gain = gps ? 2.6667 : 15.15253;
    real w0 = 15.0 / 0.53;
    real c = TWO_POW_32 / SAMPLE_RATE;
    words[0] = (gps ? 32'd1 << 8 : 32'd3 << 8) | (32'd255 << 16) | (32'd3 << 24) | (override ? 32'h10 : 32'h0);
    words[1] = coefficient(4.0 * 2.0 * 8589934592.0 / (gain * SAMPLE_RATE));
    words[2] = 32'd0;
    words[3] = coefficient(1.414 * w0 * c);
    words[4] = coefficient(w0 * w0 * update * c);
    words[5] = 32'd0;
    words[6] = coefficient(4.0 * 4.0 * c);
    words[7] = 32'd120 | (32'd4 << 8) | (32'd8 << 12) | (32'd154 << 16) | (32'd4 << 24) | (32'd8 << 28);
    words[8] = 32'(longint'((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE * TWO_POW_32 + 0.5));
    words[9] = 32'(longint'(doppler / SAMPLE_RATE * TWO_POW_32));
  endfunction

  // a CH_CMD write that the bump-jump and sync models also see
  task automatic chan_command(input int channel, input int command, output longint index);
    command_write(channel_register(channel, CH_CMD), 32'(command), index);
    model_chan_command(channel, command);
  endtask

  task automatic chan_shadow(input int channel, input logic [31:0] mode, input logic [31:0] spacing,
                             input logic [31:0] bj, input logic [31:0] loop_words[10]);
    channel_write(channel, CH_MODE, mode);
    channel_write(channel, CH_SPACING, spacing);
    channel_write(channel, CH_BJ, bj);
    for (int word = 0; word < 10; word++) channel_write(channel, CH_LOOP_CTRL + 4 * word, loop_words[word]);
  endtask

  // a GPS satellite whose code epoch falls a given number of chips after the sample index
  function automatic int add_gps_before_epoch(input int slot, input real cn0, input real doppler, input longint index,
                                              input real chips);
    real t = real'(fe_sample_of(index)) / SAMPLE_RATE;
    real advance = CHIP_RATE * t + doppler * t / 1540.0;
    int sat = fe_add_gps(slot, cn0, 1023.0 * 1000.0 - chips - advance, doppler, 0.0, real'($urandom) / TWO_POW_32);
    if (sat < 0) fail("front-end GPS satellite not added");
    return sat;
  endfunction

  // start a channel on a satellite's code phase plus an offset in chips, with the shadow set already written
  task automatic chan_start(input int channel, input int sat, input bit gps, input real offset, input real doppler,
                            input longint start);
    longint index;
    chan_start_page(channel, sat, gps, offset, doppler, start);
    if (sample_now() + 70 > start) fail("testbench: channel set-up took longer than its start lead");
    chan_command(channel, CMD_START, index);
  endtask

  // the start registers of a channel for a satellite's code phase plus an offset in chips at a start index
  task automatic chan_start_page(input int channel, input int sat, input bit gps, input real offset, input real doppler,
                                 input longint start);
    longint fe_sample = fe_sample_of(start);
    real period = gps ? 1023.0 * real'(GPS_PERIODS) : real'(E1_CHIPS * E1_PERIODS);
    real phase = fe_code_phase(sat, fe_sample) + offset;
    real carrier = fe_carrier_phase(sat, fe_sample);
    int chips = gps ? 1023 : E1_CHIPS;
    int periods = gps ? GPS_PERIODS : E1_PERIODS;
    logic [31:0] position;
    logic [31:0] fraction;
    phase = phase - period * $floor(phase / period);
    start_position(phase, chips, periods, position, fraction);
    channel_write(channel, CH_START_LO, 32'(start));
    channel_write(channel, CH_START_HI, 32'(start >> 32));
    channel_write(channel, CH_START_FRAC, fraction);
    channel_write(channel, CH_START_POS, position);
    channel_write(channel, CH_START_SEC, 32'd0);
    channel_write(channel, CH_START_CARR, 32'(longint'((carrier - $floor(carrier)) * TWO_POW_32)));
    channel_write(channel, CH_CODE_RATE, 32'(longint'((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE * TWO_POW_32 + 0.5)));
    channel_write(channel, CH_CARR_RATE, 32'(longint'(doppler / SAMPLE_RATE * TWO_POW_32)));
  endtask

  task automatic chan_run_until(input longint index);
    run_until(index);
    chan_scan();
  endtask

  task automatic chan_bring_up(input int dump_log2);
    tracking_bring_up();
    ring_setup(1, DUMP_RING, dump_log2);
    ring_setup(3, CHAN_EVENT_RING, 10);
    chan_records.delete();
    chan_dumps.delete();
    chan_scanned = 0;
    chan_dumps_scanned = 0;
  endtask

  // dumps of a channel with every flag of a mask set
  function automatic int chan_dumps_with(input int channel, input int flags, output chan_dump_t found);
    int count = 0;
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel && (chan_dumps[k].header & 64'(flags)) == 64'(flags)) begin
        if (count == 0) found = chan_dumps[k];
        count++;
      end
    end
    return count;
  endfunction

  function automatic int chan_dump_count(input int channel);
    int count = 0;
    foreach (chan_dumps[k]) count += int'(chan_dumps[k].channel == channel);
    return count;
  endfunction

  function automatic void chan_print_dumps(input int channel);
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel) begin
        $display("dump of channel %0d at %0d, %0d samples, header %h, position %h, status %h, prompt %h, R and LM %h",
                 channel, chan_dumps[k].first, chan_dumps[k].length, chan_dumps[k].header, chan_dumps[k].position,
                 chan_dumps[k].loop_word, chan_dumps[k].prompt, chan_dumps[k].statistics);
      end
    end
  endfunction

  task automatic chan_finish(input int dump_margin);
    chan_scan();
    expect_all_published(1, sample_now() - dump_margin);
    expect_all_published(3, sample_now() - dump_margin);
    chan_verdict();
  endtask

  // GPS: a BPSK channel tracks a 1,023-chip satellite with its loops closed
  task automatic test_chan_gps_track();
    int channel = urandom_range_int(0, 31);
    int slot = GPS_BASE + urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    logic [31:0] words[10];
    longint start;
    longint lock;
    int sat;

    chan_bring_up(8);
    start = sample_now() + 3000;
    sat = add_gps_before_epoch(slot, 45.0, doppler, start, 20.0 + real'(urandom_range_int(0, 200)));
    chan_loop(1, 0, doppler, words);
    chan_shadow(channel, chan_mode(REPLICA_BPSK, REPLICA_BPSK, slot, slot, 0), 32'h8000_4000, 32'd0, words);
    chan_start(channel, sat, 1, 0.0, doppler, start);
    chan_run_until(start + longint'(14.0 * GPS_EPOCH_SAMPLES));

    lock = chan_event_index(channel, 'h10);
    if (lock < 0) begin
      chan_print_dumps(channel);
      fail("the GPS channel gained no code lock");
    end
    if (chan_dump_count(channel) < 12) fail($sformatf("only %0d dumps of the GPS channel", chan_dump_count(channel)));
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel && chan_dumps[k].header[30] !== 1'b1) fail("a GPS dump without its GPS flag");
    end
    chan_finish(60000);
    $display("test_chan_gps_track: channel %0d on slot %0d at %0.0f Hz, code lock at %0d, %0d dump and %0d event records",
             channel, slot, doppler, lock, ring_compared[1], ring_compared[3]);
  endtask

  // every replica and several spacings on live channels, then swapped through the shadow set
  task automatic test_chan_replicas();
    int channels[4];
    int pilot[4] = '{REPLICA_CBOC_MINUS, REPLICA_BOC, REPLICA_BPSK, REPLICA_CBOC_PLUS};
    int data[4] = '{REPLICA_CBOC_PLUS, REPLICA_BOC, REPLICA_BPSK, REPLICA_CBOC_MINUS};
    logic [31:0] spacing[4] = '{32'h8000_0ccd, 32'h6000_1000, 32'h4000_2000, 32'h9000_a000};
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    real doppler = real'(urandom_range_int(-4000, 4000));
    logic [31:0] words[10];
    longint start;
    longint applied[4];
    longint index;
    int sat;
    chan_dump_t found;

    chan_bring_up(8);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 46.0, doppler, start, 25.0);
    foreach (channels[k]) channels[k] = 8 * k + urandom_range_int(0, 7);
    chan_loop(0, 1, doppler, words);
    host.set_delays(0, 0);
    foreach (channels[k]) begin
      chan_shadow(channels[k], chan_mode(pilot[k], data[k], pilot_slot, data_slot, 0), spacing[k], 32'd0, words);
      chan_start(channels[k], sat, 0, 0.0, doppler, start + 8 * k);
    end
    host.set_delays(1, 1);

    // one full dump in the first modes, then the next replica and spacing of the list at the next code epoch
    wait_sample(start + 2000 + longint'(EPOCH_SAMPLES) / 2);
    foreach (channels[k]) begin
      int next = (k + 1) % 4;
      channel_write(channels[k], CH_MODE, chan_mode(pilot[next], data[next], pilot_slot, data_slot, 0));
      channel_write(channels[k], CH_SPACING, spacing[next]);
      chan_command(channels[k], CMD_APPLY, index);
      applied[k] = model_next_boundary(channels[k]);
      if (applied[k] < index + 8) fail("testbench: the apply was written too close to a boundary");
    end
    chan_run_until(start + 2000 + longint'(2.0 * EPOCH_SAMPLES) + 3000);

    foreach (channels[k]) begin
      if (chan_dumps_with(channels[k], DUMP_MODE_APPLIED, found) != 1 || found.first != longint'(applied[k])) begin
        fail($sformatf("channel %0d: the mode applied at %0d, expected %0d", channels[k], found.first, applied[k]));
      end
      if (chan_dump_count(channels[k]) < 3) fail($sformatf("channel %0d published %0d dumps", channels[k],
                                                             chan_dump_count(channels[k])));
      expect_register(channel_register(channels[k], CH_SPACING), spacing[(k + 1) % 4], 32'hffff_ffff,
                      "CH_SPACING shadow");
    end
    chan_finish(60000);
    $display("test_chan_replicas: channels %0d %0d %0d %0d, modes applied at %0d %0d %0d %0d, %0d dump records",
             channels[0], channels[1], channels[2], channels[3], applied[0], applied[1], applied[2], applied[3],
             ring_compared[1]);
  endtask

  // an E1 satellite whose 25-period boundary is the fourth boundary after the start, where a threshold of 2
  // puts the jump
  task automatic bj_satellite(input longint start, input real doppler, output int sat, output int pilot_slot,
                              output int data_slot);
    pilot_slot = urandom_range_int(0, 99);
    data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 46.0, doppler, start, 3.0 * real'(E1_CHIPS) + 30.0);
  endtask

  // with lock_on 0 the code lock needs 16 runs, beyond these runs, so only the early test meets the lock gate
  task automatic bj_channel(input int channel, input int sat, input int pilot_slot, input int data_slot, input real offset,
                            input real doppler, input longint start, input int lock_on);
    logic [31:0] words[10];
    chan_loop(0, 1, doppler, words);
    words[7][11:8] = 4'(lock_on);
    chan_shadow(channel, chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 1), SPACING_BJ,
                chan_bj(2, 2, 3, 4), words);
    chan_start(channel, sat, 0, offset, doppler, start);
  endtask

  // the jump of a channel: one request, the JUMPED dump at the 25-period boundary with code count 0
  task automatic bj_expect_jump(input int channel, input int direction, input longint boundary);
    chan_dump_t found;
    int jumped = chan_dumps_with(channel, DUMP_JUMPED | DUMP_PARTIAL, found);
    if (chan_event_count(channel, EVT_BJ_JUMP) != 1) begin
      fail($sformatf("channel %0d made %0d jump requests", channel, chan_event_count(channel, EVT_BJ_JUMP)));
    end
    if (jumped != 1) fail($sformatf("channel %0d has %0d jumped dumps", channel, jumped));
    if (found.first != longint'(boundary)) fail($sformatf("channel %0d jumped at %0d, expected %0d", channel, found.first, boundary));
    if (direction == 1 && found.position[44:40] != 5'd0) fail($sformatf("channel %0d: +0.5 jump dump at code count %0d",
                                                                          channel, found.position[44:40]));
    if (direction == 2 && found.position[44:40] != 5'd24) fail($sformatf("channel %0d: -0.5 jump dump at code count %0d",
                                                                           channel, found.position[44:40]));
  endtask

  task automatic bj_expect_verified(input int channel);
    logic [31:0] status;
    if (chan_event_count(channel, EVT_BJ_PASSED) != 1) fail($sformatf("channel %0d passed %0d verifications", channel,
                                                                       chan_event_count(channel, EVT_BJ_PASSED)));
    host.read32(17'(channel_register(channel, CH_BJ_STATUS)), status);
    if (status[15:0] !== 16'(model_bj_status(channel)) || (status & BJ_VERIFIED) == 0) begin
      fail($sformatf("channel %0d CH_BJ_STATUS %h, model %h", channel, status[15:0], 16'(model_bj_status(channel))));
    end
  endtask

  // code lock only after the verification passed
  task automatic bj_expect_lock(input int channel);
    longint passed = chan_event_index(channel, EVT_BJ_PASSED);
    longint locked = chan_event_index(channel, 'h10);
    logic [31:0] status;
    if (passed < 0 || locked < 0) fail($sformatf("channel %0d: verification at %0d, code lock at %0d", channel, passed, locked));
    if (locked <= passed) fail($sformatf("channel %0d gained code lock at %0d, before its verification at %0d", channel,
                                         locked, passed));
    host.read32(17'(channel_register(channel, CH_BJ_STATUS)), status);
    if (status[15:0] !== 16'(model_bj_status(channel))) begin
      fail($sformatf("channel %0d CH_BJ_STATUS %h, model %h", channel, status[15:0], 16'(model_bj_status(channel))));
    end
  endtask

  // eight channels started half a chip early jump -0.5 chip across the 4,092-chip and 25-period wraps in one sample,
  // so their short partial dumps queue behind the full ones in the loop processor. With lock set the channels
  // reach code lock within the run and must wait for their verification.
  task automatic test_bj_early(input bit lock);
    int channels[8];
    real doppler = real'(urandom_range_int(-3000, 3000));
    longint start;
    longint boundary;
    int sat;
    int pilot_slot;
    int data_slot;
    logic [31:0] overrun;

    chan_bring_up(9);
    start = sample_now() + 3000;
    bj_satellite(start, doppler, sat, pilot_slot, data_slot);
    foreach (channels[k]) channels[k] = 4 * k + urandom_range_int(0, 3);
    host.set_delays(0, 0);
    foreach (channels[k]) bj_channel(channels[k], sat, pilot_slot, data_slot, 0.5, doppler, start, lock ? 4 : 0);
    host.set_delays(1, 1);
    wait_sample(start + 10);
    boundary = model_boundary_after(channels[0], 4);
    chan_run_until(boundary + longint'(4.0 * EPOCH_SAMPLES));

    foreach (channels[k]) begin
      bj_expect_jump(channels[k], 2, boundary);
      if (lock) bj_expect_lock(channels[k]);
      else bj_expect_verified(channels[k]);
    end
    host.read32(17'(ADDR_TRK_OVERRUN), overrun);
    if (overrun !== 32'd0) fail($sformatf("TRK_OVERRUN reads %h with partial dumps queued", overrun));
    expect_register(ADDR_IRQ_STATUS, IRQ_BJ_JUMP, IRQ_BJ_JUMP | IRQ_BJ_VERIFY_FAILED, "IRQ_STATUS after the jumps");
    chan_finish(60000);
    $display("test_bj_early: %0d channels jumped -0.5 chip at %0d, %0d dump and %0d event records compared",
             8, boundary, ring_compared[1], ring_compared[3]);
  endtask

  // a channel started half a chip late jumps +0.5 chip at the 25-period boundary
  task automatic test_bj_late();
    int channel = urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    longint start;
    longint boundary;
    int sat;
    int pilot_slot;
    int data_slot;

    chan_bring_up(8);
    start = sample_now() + 3000;
    bj_satellite(start, doppler, sat, pilot_slot, data_slot);
    bj_channel(channel, sat, pilot_slot, data_slot, -0.5, doppler, start, 0);
    wait_sample(start + 10);
    boundary = model_boundary_after(channel, 4);
    chan_run_until(boundary + longint'(4.0 * EPOCH_SAMPLES));
    bj_expect_jump(channel, 1, boundary);
    bj_expect_verified(channel);
    chan_finish(60000);
    $display("test_bj_late: channel %0d jumped +0.5 chip at %0d, %0d dump and %0d event records compared", channel,
             boundary, ring_compared[1], ring_compared[3]);
  endtask

  // a GPS start with no signal runs out of its 32-decision verification window and fails
  task automatic test_bj_fail();
    int channel = urandom_range_int(0, 31);
    int slot = GPS_BASE + urandom_range_int(0, 31);
    logic [31:0] words[10];
    longint start;
    longint failed;
    longint index;
    logic [31:0] status;

    chan_bring_up(8);
    start = sample_now() + 3000;
    // noise alone can read above 30 dB-Hz for a run of dumps, so the code-lock threshold is put out of reach
    chan_loop(1, 1, 0.0, words);
    words[7][7:0] = 8'd255;
    chan_shadow(channel, chan_mode(REPLICA_BPSK, REPLICA_BPSK, slot, slot, 1), 32'h8000_4000, chan_bj(0, 0, 0, 15),
                words);
    channel_write(channel, CH_START_LO, 32'(start));
    channel_write(channel, CH_START_HI, 32'(start >> 32));
    channel_write(channel, CH_START_FRAC, $urandom);
    channel_write(channel, CH_START_POS, 32'(urandom_range_int(0, 1022)));
    channel_write(channel, CH_CODE_RATE, words[8]);
    channel_write(channel, CH_CARR_RATE, 32'd0);
    chan_command(channel, CMD_START, index);
    chan_run_until(start + longint'(35.0 * GPS_EPOCH_SAMPLES));

    failed = chan_event_index(channel, EVT_BJ_FAILED);
    if (failed < 0 || chan_event_count(channel, EVT_BJ_FAILED) != 1) fail("no single verification-failed event");
    if (model_bj_failures() != 1) fail($sformatf("the model failed %0d verifications", model_bj_failures()));
    host.read32(17'(channel_register(channel, CH_BJ_STATUS)), status);
    if (status[15:0] !== 16'(model_bj_status(channel)) || (status & BJ_FAILED) == 0) begin
      fail($sformatf("CH_BJ_STATUS %h, model %h", status[15:0], model_bj_status(channel)));
    end
    expect_register(ADDR_IRQ_STATUS, IRQ_BJ_VERIFY_FAILED, IRQ_BJ_VERIFY_FAILED | IRQ_BJ_JUMP, "IRQ_STATUS.BJ_VERIFY_FAILED");
    if (chan_event_index(channel, 'h10) >= 0) fail("the unverified channel gained code lock");
    chan_finish(20000);
    $display("test_bj_fail: channel %0d on empty slot %0d failed its verification at %0d, status %h", channel, slot,
             failed, status[15:0]);
  endtask

  // a jump request meets a firmware slew of one code period at its boundary on one channel and a stop on another,
  // which is then restarted while frozen
  task automatic test_bj_meet();
    int slewed = urandom_range_int(0, 15);
    int stopped = urandom_range_int(16, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    longint start;
    longint boundary;
    longint restart;
    longint index;
    int sat;
    int pilot_slot;
    int data_slot;
    chan_dump_t found;
    logic [31:0] status;
    int stopped_dumps;

    chan_bring_up(8);
    start = sample_now() + 3000;
    bj_satellite(start, doppler, sat, pilot_slot, data_slot);
    host.set_delays(0, 0);
    bj_channel(slewed, sat, pilot_slot, data_slot, 0.5, doppler, start, 0);
    bj_channel(stopped, sat, pilot_slot, data_slot, 0.5, doppler, start, 0);
    host.set_delays(1, 1);
    wait_sample(start + 10);
    boundary = model_boundary_after(slewed, 4);

    // both requests are made from the dump that ends one epoch before the jump boundary
    wait_sample(boundary - longint'(EPOCH_SAMPLES) + 200);
    if ((model_bj_status(slewed) & BJ_FROZEN) == 0 || (model_bj_status(stopped) & BJ_FROZEN) == 0) begin
      fail("testbench: the model made no request one epoch before the jump boundary");
    end
    channel_write(slewed, CH_SLEW_FRAC, 32'd0);
    channel_write(slewed, CH_SLEW_CHIPS, 32'(E1_CHIPS));
    chan_command(slewed, CMD_SLEW, index);
    chan_command(stopped, CMD_STOP, index);
    chan_run_until(boundary + 3000);

    if (chan_dumps_with(slewed, DUMP_JUMPED | DUMP_SLEWED | DUMP_PARTIAL, found) != 1 || found.first != longint'(boundary)) begin
      fail($sformatf("channel %0d: no jumped and slewed dump at %0d", slewed, boundary));
    end
    stopped_dumps = chan_dump_count(stopped);
    host.read32(17'(channel_register(stopped, CH_BJ_STATUS)), status);
    if ((status & BJ_FROZEN) == 0 || status[15:0] !== 16'(model_bj_status(stopped))) begin
      fail($sformatf("stopped channel CH_BJ_STATUS %h, model %h", status[15:0], model_bj_status(stopped)));
    end

    // restart while frozen
    restart = sample_now() + 2000;
    chan_start(stopped, sat, 0, 0.0, doppler, restart);
    chan_run_until(boundary + longint'(2.0 * EPOCH_SAMPLES));
    host.read32(17'(channel_register(stopped, CH_BJ_STATUS)), status);
    if ((status & BJ_FROZEN) != 0 || status[15:0] !== 16'(model_bj_status(stopped))) begin
      fail($sformatf("restarted channel CH_BJ_STATUS %h, model %h", status[15:0], model_bj_status(stopped)));
    end
    if (chan_dump_count(stopped) <= stopped_dumps) fail("the restarted channel published no dump");
    chan_finish(60000);
    $display("test_bj_meet: channel %0d jumped and slewed at %0d, channel %0d stopped frozen and restarted at %0d",
             slewed, boundary, stopped, restart);
  endtask

  // symbols of a channel against the front end's E1-B data bits, with one sign throughout and consecutive numbers
  task automatic sync_check_symbols(input int channel, input int sat, output int symbols, output int agree);
    longint next_number = -1;
    symbols = 0;
    agree = 0;
    foreach (chan_records[k]) begin
      if (chan_records[k].kind != REC_SYMBOL || chan_records[k].channel != channel) continue;
      begin
        int count = int'(chan_records[k].words[0][20:16]);
        longint first_number = longint'(chan_records[k].words[2][31:0]);
        if (next_number >= 0 && first_number != next_number) begin
          fail($sformatf("symbol record numbers run from %0d after %0d", first_number, next_number - 1));
        end
        next_number = first_number + count;
        for (int i = 0; i < count; i++) begin
          logic [7:0] value = chan_records[k].words[3 + i / 8][8 * (i % 8) +: 8];
          longint sample = fe_sample_of(longint'(chan_records[k].index)) + longint'((real'(i) + 0.5) * EPOCH_SAMPLES);
          int bit_sign = fe_data_symbol(sat, fe_code_epoch(sat, sample));
          symbols++;
          agree += int'((signed'(value) > 0) == (bit_sign > 0));
        end
      end
    end
  endtask

  // the code count of a channel's last published dump
  function automatic int chan_last_code_count(input int channel, output longint unsigned first);
    int count = -1;
    first = 0;
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel && chan_dumps[k].first >= first) begin
        first = chan_dumps[k].first;
        count = int'(chan_dumps[k].position[44:40]);
      end
    end
    return count;
  endfunction

  // sync with 20 ms sums, then the 100 ms set through the shadow set at the code epoch that starts a secondary
  // period, which is also a measurement latch. Sync alone takes two windows of 25 dumps after phase lock.
  task automatic test_sync_coh();
    int channel = urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-2000, 2000));
    int offset = urandom_range_int(1, 24);
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    logic [31:0] words[10];
    longint start;
    longint synced;
    longint latch;
    longint index;
    longint unsigned last_first;
    int sat;
    int symbols;
    int agree;
    int complete_20 = 0;
    int counts_100 = 0;
    chan_dump_t found;

    chan_bring_up(10);
    ring_setup(0, MEAS_RING, 6);
    reg_write(ADDR_SYNC_CFG, 32'h0000_0104);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 48.0, doppler, start, 40.0);
    chan_loop(0, 1, doppler, words);
    words[0] = (words[0] & ~32'h0f00_000c) | 32'h4 | (32'd1 << 24);
    words[7] = 32'd120 | (32'd1 << 8) | (32'd8 << 12) | (32'd154 << 16) | (32'd1 << 24) | (32'd8 << 28);
    chan_shadow(channel, chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 0), SPACING_BJ,
                32'd0, words);
    chan_start(channel, sat, 0, real'(offset * E1_CHIPS), doppler, start);

    // CH_SYNC_STATUS is read in mid-dump, away from the beats that update it
    do begin
      logic [31:0] status;
      chan_run_until(sample_now() + longint'(10.0 * EPOCH_SAMPLES));
      wait_sample(model_next_boundary(channel) - longint'(EPOCH_SAMPLES / 2.0));
      host.read32(17'(channel_register(channel, CH_SYNC_STATUS)), status);
      if (status[15:0] !== 16'(model_sync_status(channel))) begin
        fail($sformatf("CH_SYNC_STATUS %h, model %h", status[15:0], 16'(model_sync_status(channel))));
      end
      $display("sync_coh: CH_SYNC_STATUS %h at sample %0d", status[15:0], sample_now());
      synced = chan_event_index(channel, EVT_SYNC_GAINED);
    end while (synced < 0 && sample_now() < start + longint'(80.0 * EPOCH_SAMPLES));
    if (synced < 0) begin
      chan_print_dumps(channel);
      fail($sformatf("no secondary-code sync within 80 dumps, CH_SYNC_STATUS %h in the model",
                     16'(model_sync_status(channel))));
    end
    if (model_sync_slews() != 1) fail($sformatf("the model sent %0d sync slews", model_sync_slews()));

    // 20 ms sums until the dump before the secondary-code boundary has started
    do chan_run_until(sample_now() + longint'(EPOCH_SAMPLES / 4.0));
    while (chan_last_code_count(channel, last_first) != 23);
    wait_sample(longint'(last_first) + longint'(EPOCH_SAMPLES) + 200);
    words[0] = (words[0] & ~32'hc) | 32'h8;
    channel_write(channel, CH_LOOP_CTRL, words[0]);
    chan_command(channel, CMD_APPLY, index);
    latch = model_next_boundary(channel);
    meas_apply(PERIOD_10MS);
    meas_start(latch);
    chan_run_until(latch + longint'(6.5 * EPOCH_SAMPLES));
    reg_write(ADDR_MEAS_CTRL, 32'd2);

    if (chan_dumps_with(channel, DUMP_MODE_APPLIED, found) < 1 || found.first != longint'(latch) ||
        found.position[44:40] != 5'd0) begin
      fail($sformatf("the 100 ms set applied at %0d (code count %0d), expected the latch at %0d", found.first,
                     found.position[44:40], latch));
    end
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel != channel || !chan_dumps[k].loop_word[47]) continue;
      if (chan_dumps[k].first < latch && chan_dumps[k].loop_word[45]) complete_20++;
      if (chan_dumps[k].first >= latch && int'(chan_dumps[k].loop_word[44:40]) == int'(chan_dumps[k].position[44:40]) + 1) begin
        counts_100++;
      end
    end
    if (complete_20 < 1 || counts_100 < 6) fail($sformatf("%0d complete 20 ms sums, %0d dumps counted into the 100 ms sum",
                                                          complete_20, counts_100));
    if (chan_event_count(channel, EVT_POLARITY) != 1) fail("no single polarity event");
    sync_check_symbols(channel, sat, symbols, agree);
    if (symbols < 16) fail($sformatf("only %0d symbols", symbols));
    if (agree != symbols) fail($sformatf("%0d of %0d symbols agree with the data bits", agree, symbols));
    ring_drain(0);
    chan_finish(300000);
    $display("test_sync_coh: channel %0d, offset %0d periods, synced at %0d, 100 ms set at the latch %0d, %0d symbols",
             channel, offset, synced, latch, symbols);
  endtask

  // mode registers written and read back, then a random loop set applied on a live channel through the shadow set
  task automatic test_chan_mode_regs();
    int channel = urandom_range_int(0, 31);
    int other = (channel + urandom_range_int(1, 31)) % 32;
    real doppler = real'(urandom_range_int(-3000, 3000));
    logic [31:0] words[10];
    logic [31:0] random_words[10];
    logic [31:0] value;
    longint start;
    longint applied;
    longint index;
    int sat;
    chan_dump_t found;
    int modes[$] = '{CH_MODE, CH_SPACING, CH_BJ};

    chan_bring_up(8);

    // every shadow word of a page, the global shadow set and SYNC_CFG
    for (int word = 0; word < 10; word++) modes.push_back(CH_LOOP_CTRL + 4 * word);
    foreach (modes[k]) begin
      model_write(channel_register(other, modes[k]), $urandom, 4'hf);
      model_read(channel_register(other, modes[k]), 32'hffff_ffff);
    end
    value = $urandom;
    reg_write(ADDR_SYNC_CFG, value);
    expect_register(ADDR_SYNC_CFG, value, 32'hffff_ffff, "SYNC_CFG");
    reg_write(ADDR_SYNC_CFG, 32'd0);
    model_write(ADDR_MEAS_PERIOD, $urandom, 4'hf);
    model_read(ADDR_MEAS_PERIOD, 32'hffff_ffff);
    model_write('h10220, $urandom, 4'hf);
    model_read('h10220, 32'hffff_ffff);
    model_write(ADDR_ACQ_SPAN, $urandom, 4'hf);
    model_read(ADDR_ACQ_SPAN, 32'hffff_ffff);
    model_write(ADDR_ACQ_DWELLS, $urandom, 4'hf);
    model_read(ADDR_ACQ_DWELLS, 32'hffff_ffff);
    model_write(ADDR_ACQ_CAPTURE_DWELLS, $urandom, 4'hf);
    model_read(ADDR_ACQ_CAPTURE_DWELLS, 32'hffff_ffff);
    model_write('h10220, 32'd0, 4'hf);

    // a live channel takes random loop words, orders and coherent length with its override rates
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(10, 60, 45.0, doppler, start, 30.0);
    chan_loop(0, 0, doppler, words);
    chan_shadow(channel, chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, 60, 10, 0), SPACING_BJ, 32'd0, words);
    chan_start(channel, sat, 0, 0.0, doppler, start);
    wait_sample(start + 2000 + longint'(EPOCH_SAMPLES) / 3);
    random_words[0] = ($urandom & 32'h0f_ff_07_6f) | 32'h10;
    for (int word = 1; word < 7; word++) random_words[word] = $urandom & 32'h001f_ffff;
    random_words[7] = $urandom;
    random_words[8] = words[8];
    random_words[9] = words[9];
    for (int word = 0; word < 10; word++) model_write(channel_register(channel, CH_LOOP_CTRL + 4 * word), random_words[word], 4'hf);
    model_write(channel_register(channel, CH_BJ), $urandom, 4'hf);
    chan_command(channel, CMD_APPLY, index);
    applied = model_next_boundary(channel);
    expect_register(channel_register(channel, CH_STATUS), CH_APPLY_PENDING, CH_APPLY_PENDING, "CH_STATUS.APPLY_PENDING");
    chan_run_until(applied + longint'(3.0 * EPOCH_SAMPLES));
    if (chan_dumps_with(channel, DUMP_MODE_APPLIED, found) != 1 || found.first != longint'(applied)) begin
      fail($sformatf("the loop set applied at %0d, expected %0d", found.first, applied));
    end
    expect_register(channel_register(channel, CH_STATUS), 32'd0, CH_APPLY_PENDING, "CH_STATUS.APPLY_PENDING after the apply");
    for (int word = 0; word < 10; word++) model_read(channel_register(channel, CH_LOOP_CTRL + 4 * word), 32'hffff_ffff);
    chan_finish(60000);
    $display("test_chan_mode_regs: page %0d read back, channel %0d took loop control %h at %0d", other, channel,
             random_words[0], applied);
  endtask

  // capture one dwell of a GPS satellite and search its 1,023-chip code with the BPSK replica
  task automatic test_chan_acq_gps();
    int slot = GPS_BASE + urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-40000, 40000)) / 10.0;
    real centre_hz = 500.0 * $floor(doppler / 500.0 + 0.5);
    logic [31:0] centre = 32'(longint'($floor(centre_hz / ACQ_SAMPLE_RATE * TWO_POW_32 + 0.5)));
    int span = 4;
    int profile = FFT_POINTS / 4;
    real phase;
    real truth;
    real found_hz;
    int sat;
    int peak_delay;
    int peak_m;
    longint capture_start;
    longint index;
    logic [31:0] status;
    logic [63:0] record_words[8];

    chan_bring_up(8);
    ring_setup(2, ACQ_RING, 3);
    reg_write(ADDR_ACQ_SPAN, 32'(span));
    reg_write(ADDR_ACQ_DWELLS, 32'd1);
    reg_write(ADDR_MEAS_CTRL, MEAS_APPLY);
    capture_start = sample_now() + 3000;
    sat = add_gps_before_epoch(slot, 50.0, doppler, capture_start, real'(urandom_range_int(10, 1000)));
    phase = fe_code_phase(sat, fe_sample_of(capture_start));
    truth = (1023.0 - phase) / ((CHIP_RATE + doppler / 1540.0) / SAMPLE_RATE) * real'(RESAMPLE_RATE) / TWO_POW_32;

    reg_write(ADDR_ACQ_CAPTURE_LO, 32'(capture_start));
    reg_write(ADDR_ACQ_CAPTURE_HI, 32'(capture_start >> 32));
    reg_write(ADDR_ACQ_CAPTURE_DWELLS, 32'd1);
    command_write(ADDR_ACQ_CMD, ACQ_CAPTURE, index);
    if (capture_start < index + ACQ_LEAD) fail("testbench: the capture was written too late");
    do begin
      repeat (4000) @(posedge clk);
      host.read32(17'(ADDR_ACQ_STATUS), status);
      if ((status & ACQ_CAPTURE_DONE) == 0 && sample_now() > capture_start + DWELL_INPUTS + 2000) fail("the capture never finished");
    end while ((status & ACQ_CAPTURE_DONE) == 0);

    reg_write(ADDR_ACQ_SEARCH, 32'(slot) | 32'h2_0000);
    reg_write(ADDR_ACQ_CENTRE, centre);
    reg_write(ADDR_ACQ_CMD, ACQ_SEARCH);
    acq_record(0, 7200000, record_words);
    peak_delay = int'(record_words[3][15:0]);
    peak_m = int'(signed'(record_words[3][31:16]));
    found_hz = real'(signed'(centre)) * ACQ_SAMPLE_RATE / TWO_POW_32 + ACQ_STEP_HZ * real'(peak_m);
    if (record_words[0][12] !== 1'b1 || record_words[0][9] !== 1'b0 || int'(record_words[0][23:16]) != slot) begin
      fail($sformatf("search record header %h", record_words[0]));
    end
    if (record_words[4][63:32] > 32'd7200000) fail($sformatf("the search took %0d cycles", record_words[4][63:32]));
    if (record_words[5] !== (64'(centre) | (64'(span) << 32) | (64'd1 << 40) | (64'(ACQ_STAGGER_MS) << 48))) begin
      fail($sformatf("search record settings %h, expected span %0d and one dwell", record_words[5], span));
    end
    if (peak_delay >= profile) fail($sformatf("peak delay %0d outside the folded profile of %0d", peak_delay, profile));
    if (delay_error(real'(peak_delay), truth, profile) > 1.0 || found_hz - doppler > ACQ_STEP_HZ ||
        doppler - found_hz > ACQ_STEP_HZ) begin
      fail($sformatf("peak at delay %0d and %0.1f Hz, the signal at %0.2f and %0.1f Hz", peak_delay, found_hz, truth, doppler));
    end
    chan_verdict();
    $display("test_chan_acq_gps: slot %0d at delay %0.2f and %0.1f Hz found at %0d and %0.1f Hz in %0d cycles", slot,
             truth, doppler, peak_delay, found_hz, record_words[4][63:32]);
  endtask

  localparam int CH_START_LATE = 'h100;
  localparam int IRQ_START_LATE = 'h1000;
  localparam int EVT_START_LATE = 'h14;
  localparam int EVT_CODE_LOCK = 'h10;
  localparam int EVT_CODE_UNLOCK = 'h11;
  localparam int EVT_PHASE_LOCK = 'h12;
  localparam int EVT_PHASE_UNLOCK = 'h13;
  localparam int CH_CODE_LOCK = 'h10;
  localparam int CH_PHASE_LOCK = 'h20;
  localparam int DUMP_START = 1 << 10;

  // an E1 channel with its loops closed, started off the signal by a refined acquisition's error in code and
  // Doppler, gains code and phase lock and holds both, with a C/N0 near the front end's
  task automatic test_chan_closed_loop();
    int channel = urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    real doppler_error = real'(urandom_range_int(-20, 20));
    real code_error = real'(urandom_range_int(-30, 30)) / 1000.0;
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    logic [31:0] words[10];
    longint start;
    longint code_lock;
    longint phase_lock;
    longint locked;
    longint fll_left = -1;
    int sat;
    int runs = 0;
    int cn0_sum = 0;
    real cn0_mean;

    chan_bring_up(8);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 45.0, doppler, start, 30.0 + real'(urandom_range_int(0, 200)));
    chan_loop(0, 0, doppler + doppler_error, words);
    chan_shadow(channel, chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 0), SPACING_BJ,
                32'd0, words);
    chan_start(channel, sat, 0, code_error, doppler + doppler_error, start);

    // both locks within 60 dumps, then eight more dumps to show that they hold
    do begin
      chan_run_until(sample_now() + longint'(2.0 * EPOCH_SAMPLES));
      code_lock = chan_event_index(channel, EVT_CODE_LOCK);
      phase_lock = chan_event_index(channel, EVT_PHASE_LOCK);
    end while ((code_lock < 0 || phase_lock < 0) && sample_now() < start + longint'(60.0 * EPOCH_SAMPLES));
    if (code_lock < 0 || phase_lock < 0) begin
      chan_print_dumps(channel);
      fail($sformatf("no lock within 60 dumps: code lock at %0d, phase lock at %0d", code_lock, phase_lock));
    end
    locked = code_lock > phase_lock ? code_lock : phase_lock;
    chan_run_until(locked + longint'(8.0 * EPOCH_SAMPLES));

    if (chan_event_count(channel, EVT_CODE_UNLOCK) != 0 || chan_event_count(channel, EVT_PHASE_UNLOCK) != 0) begin
      fail($sformatf("lock lost: %0d code and %0d phase losses", chan_event_count(channel, EVT_CODE_UNLOCK),
                     chan_event_count(channel, EVT_PHASE_UNLOCK)));
    end
    expect_register(channel_register(channel, CH_STATUS), CH_CODE_LOCK | CH_PHASE_LOCK, CH_CODE_LOCK | CH_PHASE_LOCK,
                    "CH_STATUS lock bits");

    // C/N0 of the full runs from code lock on
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel && fll_left < 0 && chan_dumps[k].loop_word[13:12] != 2'd0) begin
        fll_left = chan_dumps[k].first;
      end
      if (chan_dumps[k].channel != channel || chan_dumps[k].first < longint'(code_lock) || chan_dumps[k].length < 200000) begin
        continue;
      end
      if (chan_dumps[k].loop_word[14] !== 1'b0) fail("a closed-loop dump reports override rates");
      cn0_sum += int'(chan_dumps[k].loop_word[9:0]);
      runs++;
    end
    if (runs < 8) fail($sformatf("only %0d full runs after code lock", runs));
    cn0_mean = real'(cn0_sum) / real'(runs > 0 ? runs : 1) / 16.0;
    if (cn0_mean < 42.0 || cn0_mean > 48.0) begin
      fail($sformatf("mean C/N0 %0.2f dB-Hz after code lock for a 45 dB-Hz signal", cn0_mean));
    end
    chan_finish(60000);
    $display("test_chan_closed_loop: channel %0d at %0.0f Hz, started %0.0f Hz and %0.3f chip off", channel, doppler,
             doppler_error, code_error);
    $display("test_chan_closed_loop: code lock at %0d, FLL left in the dump from %0d, phase lock at %0d", code_lock,
             fll_left, phase_lock);
    $display("test_chan_closed_loop: C/N0 %0.2f dB-Hz over %0d runs, %0d dump records", cn0_mean, runs,
             ring_compared[1]);
  endtask

  // a CH_CMD write whose handshake falls in a planned sample, which the bump-jump and sync models also see
  task automatic chan_command_in_sample(input int channel, input int command, input longint planned);
    write_in_sample(channel_register(channel, CH_CMD), 32'(command), planned);
    model_chan_command(channel, command);
  endtask

  // a locked GPS channel gets a START whose start index is less than START_LEAD after the write: the engine
  // refuses it, the shadow loop fields become active, and the run goes on with its updates
  task automatic test_chan_late_start();
    int channel = urandom_range_int(0, 31);
    int slot = GPS_BASE + urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    int lead = urandom_range_int(-3000, 63);
    logic [31:0] words[10];
    logic [31:0] code_rates[$];
    longint start;
    longint planned;
    longint lock;
    int sat;
    int after = 0;

    chan_bring_up(8);
    start = sample_now() + 3000;
    sat = add_gps_before_epoch(slot, 45.0, doppler, start, 20.0 + real'(urandom_range_int(0, 200)));
    chan_loop(1, 0, doppler, words);
    words[7][11:8] = 4'd2;
    chan_shadow(channel, chan_mode(REPLICA_BPSK, REPLICA_BPSK, slot, slot, 0), 32'h8000_4000, 32'd0, words);
    chan_start(channel, sat, 1, 0.0, doppler, start);

    // run dump by dump until code lock, two runs above the threshold
    do chan_run_until(sample_now() + longint'(GPS_EPOCH_SAMPLES));
    while (chan_event_index(channel, EVT_CODE_LOCK) < 0 && sample_now() < start + longint'(16.0 * GPS_EPOCH_SAMPLES));
    lock = chan_event_index(channel, EVT_CODE_LOCK);
    if (lock < 0) begin
      chan_print_dumps(channel);
      fail("the GPS channel gained no code lock");
    end

    // a smaller DLL gain in the shadow set, a garbage start phase and a start index short of the lead, written
    // clear of the loop run at a boundary, which the model takes at the boundary itself
    if (model_next_boundary(channel) < sample_now() + 2000) wait_sample(model_next_boundary(channel) + 500);
    words[1] = coefficient(3.0 * 2.0 * 8589934592.0 / (2.6667 * SAMPLE_RATE));
    channel_write(channel, CH_LOOP_CTRL + 4, words[1]);
    host.set_delays(0, 0);
    planned = sample_now() + 40;
    channel_write(channel, CH_START_LO, 32'(planned + longint'(lead)));
    channel_write(channel, CH_START_HI, 32'((planned + longint'(lead)) >> 32));
    channel_write(channel, CH_START_FRAC, $urandom);
    channel_write(channel, CH_START_POS, 32'(urandom_range_int(0, 1022)));
    channel_write(channel, CH_CODE_RATE, $urandom);
    chan_command_in_sample(channel, CMD_START, planned);
    host.set_delays(1, 1);
    chan_run_until(model_next_boundary(channel) + longint'(2.0 * GPS_EPOCH_SAMPLES) + 2000);

    // the refusal shows only in its flag, interrupt and event; the run keeps its lock and takes its updates
    expect_register(channel_register(channel, CH_STATUS), CH_RUNNING | CH_START_LATE, CH_RUNNING | CH_START_LATE,
                    "CH_STATUS after the late start");
    expect_register(ADDR_IRQ_STATUS, IRQ_START_LATE, IRQ_START_LATE, "IRQ_STATUS.START_LATE");
    if (chan_event_count(channel, EVT_START_LATE) != 1 || chan_event_index(channel, EVT_START_LATE) != planned) begin
      fail($sformatf("%0d start-late events, the first at %0d, expected one at %0d", chan_event_count(channel,
                     EVT_START_LATE), chan_event_index(channel, EVT_START_LATE), planned));
    end
    if (chan_event_count(channel, EVT_CODE_UNLOCK) != 0) fail("the channel lost code lock after the refused start");
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel != channel || chan_dumps[k].first <= longint'(planned)) continue;
      after++;
      if ((chan_dumps[k].header & 64'(DUMP_START | DUMP_PARTIAL)) != 64'd0) begin
        fail($sformatf("dump at %0d after the refused start has header %h", chan_dumps[k].first, chan_dumps[k].header));
      end
    end
    foreach (dumps_seen[k]) begin
      if (dumps_seen[k].channel == channel && dumps_seen[k].first > longint'(planned) &&
          !(dumps_seen[k].code_rate inside {code_rates})) begin
        code_rates.push_back(dumps_seen[k].code_rate);
      end
    end
    if (after < 2 || code_rates.size() < 2) fail($sformatf("%0d dumps with %0d code rates after the refused start", after,
                                                           code_rates.size()));
    chan_finish(60000);
    $display("test_chan_late_start: channel %0d locked at %0d, START refused at %0d with a lead of %0d, %0d dumps after",
             channel, lock, planned, lead, after);
  endtask

  // the chip, fraction and code count that channels started at a common phase show at a later sample
  function automatic logic [31:0] common_position(input longint start, input int chip, input logic [31:0] fraction,
                                                  input logic [31:0] code_rate, input longint at, output logic [31:0] at_fraction);
    longint unsigned total = (longint'(chip) << 32) + longint'(fraction) + longint'(at - start) * longint'(code_rate);
    longint unsigned chips = total >> 32;
    at_fraction = total[31:0];
    return 32'(chips % GPS_CHIPS) | (32'((chips / GPS_CHIPS) % GPS_PERIODS) << 12);
  endfunction

  // the shadow set and start registers of a GPS channel on the common phase of the background channels, with their
  // override rates, so it shares their boundaries; the command is written separately
  task automatic restart_setup(input int channel, input longint start, input int chip, input logic [31:0] fraction,
                               input logic [31:0] code_rate, input longint at);
    logic [31:0] at_fraction;
    logic [31:0] position = common_position(start, chip, fraction, code_rate, at, at_fraction);
    logic [31:0] loop_words[10];
    chan_loop(1, 1, 0.0, loop_words);
    loop_words[8] = code_rate;
    chan_shadow(channel, chan_mode(REPLICA_BPSK, REPLICA_BPSK, GPS_SLOT0 + channel, GPS_SLOT0 + (channel + 7) % 32, 0),
                32'h8000_4000, 32'd0, loop_words);
    channel_write(channel, CH_START_LO, 32'(at));
    channel_write(channel, CH_START_HI, 32'(at >> 32));
    channel_write(channel, CH_START_FRAC, at_fraction);
    channel_write(channel, CH_START_POS, position);
    channel_write(channel, CH_START_SEC, 32'd0);
    channel_write(channel, CH_START_CARR, $urandom);
    channel_write(channel, CH_CODE_RATE, code_rate);
    channel_write(channel, CH_CARR_RATE, 32'd0);
  endtask

  // the first sample indices of a channel's published dumps, and those of its full dumps recorded as stale, which
  // carry neither OVERRIDE nor loop words although every run here has OVERRIDE set
  task automatic restart_dumps(input int channel, output longint firsts[$], output longint stale[$]);
    logic [63:0] words[16];
    firsts.delete();
    stale.delete();
    for (int k = 0; k < ring_checked[1]; k++) begin
      if (k + (1 << ring_log2[1]) < ring_checked[1]) continue;
      ring_record(1, k, words);
      if (int'(words[0][23:16]) != channel) continue;
      firsts.push_back(longint'(words[1]));
      if (!words[0][9] && !words[0][15]) begin
        stale.push_back(longint'(words[1]));
        for (int w = 11; w < 16; w++) begin
          if (words[w] != 64'd0) fail($sformatf("stale dump of channel %0d at %0d has word %0d %h", channel, words[1], w, words[w]));
        end
      end
    end
  endtask

  // 30 GPS channels and two restarted ones dump in the same sample, so every dump waits its turn in the loop
  // processor while the memory holds its write channels. One channel gets START, then a STOP two samples before the
  // end of its first integration, then START again; the other START, a second START three samples before that
  // end, then a STOP. Every record of every run is compared with the model.
  task automatic test_chan_restarts();
    int first = urandom_range_int(0, 31);
    int second = (first + urandom_range_int(1, 31)) % 32;
    int background = 0;
    logic [31:0] code_rate = 32'(longint'(CHIP_RATE / SAMPLE_RATE * TWO_POW_32 + 0.5)) + 32'(urandom_range_int(-2000, 2000));
    int chip = GPS_CHIPS - urandom_range_int(100, 900);
    logic [31:0] fraction = $urandom;
    longint start;
    longint boundary[5];
    longint firsts[$];
    longint stale[$];
    longint expected[$];

    tracking_bring_up();
    ring_setup(1, DUMP_RING, 8);
    ring_setup(3, EVENT_RING, 6);
    memory.configure(25, 25, 500, 1000);

    // the background channels
    host.set_delays(0, 0);
    start = sample_now() + 1200;
    for (int channel = 0; channel < 32; channel++) begin
      if (channel == first || channel == second) continue;
      start_gps_channel(channel, GPS_SLOT0 + channel, GPS_SLOT0 + (channel + 7) % 32, start, chip, fraction, code_rate,
                        32'h8000_4000);
    end
    wait_sample(start + 1);
    while (background == first || background == second) background++;
    for (int k = 0; k < 5; k++) boundary[k] = model_boundary_after(background, k + 2);
    if (boundary[0] < start) fail("testbench: the background channels do not run");

    // both restarted channels start on the common phase and end their first integration at boundary 0
    restart_setup(first, start, chip, fraction, code_rate, boundary[0] - 20000);
    channel_write(first, CH_CMD, CMD_START);
    restart_setup(second, start, chip, fraction, code_rate, boundary[0] - 19000);
    channel_write(second, CH_CMD, CMD_START);
    wait_sample(boundary[0] - 200);
    if (model_next_boundary(first) != boundary[0] || model_next_boundary(second) != boundary[0]) begin
      fail("testbench: the restarted channels do not share the common boundary");
    end

    // the memory takes nothing while the 32 dumps of boundary 0 are written; a STOP on the first channel and a
    // second START on the other come just before that boundary
    restart_setup(second, start, chip, fraction, code_rate, boundary[0] + 3000);
    memory.configure(0, 0, 500, 1000);
    write_in_sample(channel_register(second, CH_CMD), CMD_START, boundary[0] - 3);
    write_in_sample(channel_register(first, CH_CMD), CMD_STOP, boundary[0] - 2);
    wait_sample(boundary[0] + 500);
    memory.configure(25, 25, 500, 1000);

    // the first channel starts again a few dumps later, and the second is stopped two samples before a boundary
    run_until(boundary[1] + 5000);
    restart_setup(first, start, chip, fraction, code_rate, boundary[1] + 8000);
    channel_write(first, CH_CMD, CMD_START);
    wait_sample(boundary[2] - 300);
    write_in_sample(channel_register(second, CH_CMD), CMD_STOP, boundary[2] - 2);
    run_until(boundary[3] + 4000);
    host.set_delays(1, 1);

    // first channel: START dump at boundary 0, the stopped run's last dump, then the new run from boundary 2
    restart_dumps(first, firsts, stale);
    expected = '{boundary[0] - 20000, boundary[0], boundary[1] + 8000, boundary[2]};
    if (firsts != expected) fail($sformatf("the first channel's dumps start at %p, expected %p", firsts, expected));
    expected = '{boundary[0]};
    if (stale != expected) fail($sformatf("the first channel's stale full dumps start at %p", stale));
    // second channel: the first run's START dump, the second run from its START dump to the stop at boundary 3
    restart_dumps(second, firsts, stale);
    expected = '{boundary[0] - 19000, boundary[0] + 3000, boundary[1], boundary[2]};
    if (firsts != expected) fail($sformatf("the second channel's dumps start at %p, expected %p", firsts, expected));
    expected = '{boundary[1], boundary[2]};
    if (stale != expected) fail($sformatf("the second channel's stale full dumps start at %p", stale));
    if (model_channel_running(first) != 1 || model_channel_running(second) != 0) fail("testbench: model channel states");
    expect_register(channel_register(first, CH_STATUS), CH_RUNNING, CH_RUNNING | CH_START_LATE, "CH_STATUS of the first channel");
    expect_register(channel_register(second, CH_STATUS), 32'd0, CH_RUNNING | CH_START_LATE, "CH_STATUS of the second channel");
    expect_register(ADDR_TRK_OVERRUN, 32'd0, 32'hffff_ffff, "TRK_OVERRUN with 32 dumps in one sample");
    chan_finish(8000);
    $display("test_chan_restarts: channels %0d and %0d restarted around the boundaries %0d, %0d and %0d; %0d dump records",
             first, second, boundary[0], boundary[1], boundary[2], ring_compared[1]);
  endtask

  localparam int CH_START_PENDING = 'h2;
  localparam int CH_MODE_PENDING = 'h8;
  localparam int CH_STATE_BITS = 'h4f;
  localparam int SYNC_STATE_SYNCED = 3;

  // CH_STATUS bits 0 to 3 and APPLY_PENDING as the model holds them
  function automatic logic [31:0] chan_status_model(input int channel);
    return 32'(model_channel_state(channel)) | (model_apply_pending(channel) != 0 ? 32'(CH_APPLY_PENDING) : 32'd0);
  endfunction

  task automatic expect_chan_status(input int channel, input logic [31:0] expected, input string what);
    if ((chan_status_model(channel) & CH_STATE_BITS) != (expected & CH_STATE_BITS)) begin
      fail($sformatf("%s: the model holds CH_STATUS %h, expected %h", what, chan_status_model(channel) & CH_STATE_BITS,
                     expected & CH_STATE_BITS));
    end
    expect_register(channel_register(channel, CH_STATUS), expected, CH_STATE_BITS, what);
  endtask

  // A running GPS channel has a STOP pending whose boundary falls two or three samples after a START's write. The
  // first channel gets an APPLY between the START and the boundary, with a new replica when a sample is free for
  // the shadow write, and the second an APPLY between the STOP and the START and a SLEW between the START and the
  // boundary. The third gets new code slots in its shadow set and an APPLY between the START and a boundary three
  // samples after it, a slot change against the START's mode. The run ends at that boundary, the older MODE is
  // cleared, and the MODE or SLEW written after the START stays pending and takes effect in the START's run, the
  // slot change at the first boundary that ends a full integration.
  task automatic test_chan_stop_mode();
    int channels[3];
    int slot = GPS_BASE + urandom_range_int(0, 31);
    int new_slot = GPS_BASE + (slot - GPS_BASE + urandom_range_int(1, 31)) % 32;
    real doppler = real'(urandom_range_int(-3000, 3000));
    logic [31:0] words[10];
    logic [31:0] mode = chan_mode(REPLICA_BPSK, REPLICA_BPSK, slot, slot, 0);
    logic [31:0] waiting;
    longint start;
    longint boundary[3];
    longint restart[3];
    longint command[3];
    int lead[3];
    int gap[3];
    int sat;

    chan_bring_up(8);
    channels[0] = urandom_range_int(0, 31);
    channels[1] = (channels[0] + urandom_range_int(1, 31)) % 32;
    do channels[2] = (channels[0] + urandom_range_int(1, 31)) % 32;
    while (channels[2] == channels[1]);
    start = sample_now() + 3000;
    sat = add_gps_before_epoch(slot, 45.0, doppler, start, 20.0 + real'(urandom_range_int(0, 200)));
    chan_loop(1, 1, doppler, words);
    foreach (channels[k]) begin
      chan_shadow(channels[k], mode, 32'h8000_4000, 32'd0, words);
      chan_start(channels[k], sat, 1, 0.0, doppler, start);
    end
    wait_sample(start + 1);
    foreach (channels[k]) if (model_channel_running(channels[k]) != 1) fail("testbench: the model channels do not run");

    foreach (channels[k]) begin
      int channel = channels[k];
      longint index;
      lead[k] = k == 2 ? 3 : urandom_range_int(2, 3);
      gap[k] = k == 2 ? 2 : urandom_range_int(1, lead[k] - 1);

      // the START page and slew operands, clear of the loop run of the last boundary
      chan_run_until(model_next_boundary(channel) + 2000);
      boundary[k] = model_next_boundary(channel);
      command[k] = boundary[k] - longint'(lead[k]);
      restart[k] = command[k] + longint'(urandom_range_int(100, 3000));
      chan_start_page(channel, sat, 1, 0.0, doppler, restart[k]);
      if (k == 1) begin
        channel_write(channel, CH_SLEW_FRAC, $urandom);
        channel_write(channel, CH_SLEW_CHIPS, 32'(urandom_range_int(-400, 400)));
      end
      chan_run_until(boundary[k] - 1000);

      // STOP, START and the command after it; a new replica goes into the shadow set between the two when there is
      // a free sample for the write
      host.set_delays(0, 0);
      write_in_sample(channel_register(channel, CH_CMD), CMD_STOP, boundary[k] - 300);
      if (k == 1) chan_command_in_sample(channel, CMD_APPLY, boundary[k] - 200);
      if (model_next_boundary(channel) != boundary[k]) fail("testbench: the STOP does not end the run at the boundary");
      chan_command_in_sample(channel, CMD_START, command[k]);
      if (k == 0) begin
        if (gap[k] > 1) begin
          mode = chan_mode(REPLICA_BOC, REPLICA_BOC, slot, slot, 0);
          channel_write(channel, CH_MODE, mode);
        end
        chan_command_in_sample(channel, CMD_APPLY, command[k] + longint'(gap[k]));
      end else if (k == 1) begin
        chan_command_in_sample(channel, CMD_SLEW, command[k] + longint'(gap[k]));
      end else begin
        channel_write(channel, CH_MODE, chan_mode(REPLICA_BPSK, REPLICA_BPSK, new_slot, new_slot, 0));
        chan_command_in_sample(channel, CMD_APPLY, command[k] + longint'(gap[k]));
      end
      host.set_delays(1, 1);

      // stopped at the boundary, the START waiting with the later command pending
      wait_sample(command[k] + 40);
      waiting = k == 1 ? 32'(CH_START_PENDING | CH_SLEW_PENDING) : 32'(CH_START_PENDING | CH_MODE_PENDING | CH_APPLY_PENDING);
      expect_chan_status(channel, waiting, "CH_STATUS while the START waits");
      chan_run_until(restart[k] + 20);
      // a slew moves the end of the dump that starts at the third boundary by up to 400 chips
      index = model_boundary_after(channel, 3);
      chan_run_until(index + 30000);
      expect_chan_status(channel, CH_RUNNING, "CH_STATUS in the START's run");
    end

    // the old runs end at their boundaries, and the new runs start with the MODE, take the SLEW or change slots at
    // their second boundary
    foreach (channels[k]) begin
      int slewed = 0;
      int applied = 0;
      int starts = 0;
      int run_dumps = 0;
      bit ended = 0;
      foreach (chan_dumps[d]) begin
        if (chan_dumps[d].channel != channels[k]) continue;
        if (chan_dumps[d].first + chan_dumps[d].length == longint'(boundary[k])) ended = 1;
        if (chan_dumps[d].first >= longint'(boundary[k]) && chan_dumps[d].first < longint'(restart[k])) begin
          fail($sformatf("channel %0d dumped at %0d between its stop and its restart", channels[k], chan_dumps[d].first));
        end
        if (chan_dumps[d].first < longint'(restart[k])) continue;
        starts += int'(chan_dumps[d].first == longint'(restart[k]));
        if (chan_dumps[d].first == longint'(restart[k]) && (chan_dumps[d].header & 64'(DUMP_START)) == 64'd0) begin
          fail($sformatf("channel %0d: the dump at its restart %0d has header %h", channels[k], restart[k],
                         chan_dumps[d].header));
        end
        slewed += int'(chan_dumps[d].header[14]);
        applied += int'(chan_dumps[d].header[11]);
        if (chan_dumps[d].header[11] && run_dumps != (k == 2 ? 2 : 0)) begin
          chan_print_dumps(channels[k]);
          fail($sformatf("channel %0d applied a MODE at %0d, dump %0d of its new run", channels[k], chan_dumps[d].first,
                         run_dumps));
        end
        run_dumps++;
      end
      if (!ended) begin
        chan_print_dumps(channels[k]);
        fail($sformatf("channel %0d has no dump ending at its stop boundary %0d", channels[k], boundary[k]));
      end
      if (starts != 1 || applied != (k == 1 ? 0 : 1) || slewed != (k == 1 ? 1 : 0)) begin
        chan_print_dumps(channels[k]);
        fail($sformatf("channel %0d: %0d START dumps, %0d MODE and %0d SLEW applied in the new run", channels[k], starts,
                       applied, slewed));
      end
    end
    chan_finish(8000);
    $display("test_chan_stop_mode: channel %0d MODE %0d samples after a START %0d before its stop boundary %0d, channel %0d SLEW %0d after a START %0d before %0d, channel %0d slot change %0d after a START %0d before %0d",
             channels[0], gap[0], lead[0], boundary[0], channels[1], gap[1], lead[1], boundary[1], channels[2], gap[2],
             lead[2], boundary[2]);
  endtask

  // the start registers of a GPS channel for an exact code phase {N, K, C, F} at a start index
  task automatic replace_page(input int channel, input longint start, input int second, input int code_count,
                              input int chip, input logic [31:0] fraction, input logic [31:0] code_rate);
    channel_write(channel, CH_START_LO, 32'(start));
    channel_write(channel, CH_START_HI, 32'(start >> 32));
    channel_write(channel, CH_START_FRAC, fraction);
    channel_write(channel, CH_START_POS, 32'(chip) | (32'(code_count) << 12));
    channel_write(channel, CH_START_SEC, 32'(second));
    channel_write(channel, CH_START_CARR, $urandom);
    channel_write(channel, CH_CODE_RATE, code_rate);
    channel_write(channel, CH_CARR_RATE, 32'(urandom_range_int(-200000, 200000)));
  endtask

  // START A is written in sample t with its start index at t + 64, a STOP P in sample t + 60 or t + 61 and START B,
  // which replaces A, in sample t + 62, t + 63 (the sample before A's start index) or t + 64 (A's start index). One
  // channel takes each case:
  //   0: B at t + 62, P older than B, so P cancels nothing and A never begins
  //   1: B at t + 63, A replaced before its start index, P older than B
  //   2: B at t + 64, A waiting with P due at its start index, so P cancels A
  //   3: B at t + 64 with P at t + 61: A's run begins at t + 64, P is older than B and ends A's run at its first
  //      crossing, t + 66, before B takes effect at t + 68
  // B's run begins at its own start index with its commanded phase in every case.
  task automatic test_chan_start_replace();
    int channels[4];
    int offsets[4] = '{62, 63, 64, 64};
    int stop_offsets[4] = '{60, 60, 60, 61};
    logic [31:0] code_rate = 32'(longint'(CHIP_RATE / SAMPLE_RATE * TWO_POW_32 + 0.5)) + 32'(urandom_range_int(-3000, 3000));
    logic [31:0] words[10];
    longint base[4];
    longint restart[4];
    int second[4];
    int code_count[4];
    int chip[4];
    logic [31:0] fraction[4];
    longint last = 0;

    chan_bring_up(8);
    channels[0] = urandom_range_int(0, 31);
    for (int k = 1; k < 4; k++) begin
      bit taken;
      do begin
        channels[k] = urandom_range_int(0, 31);
        taken = 0;
        for (int j = 0; j < k; j++) taken |= channels[j] == channels[k];
      end while (taken);
    end
    chan_loop(1, 1, 0.0, words);
    words[8] = code_rate;

    foreach (channels[k]) begin
      int channel = channels[k];
      int slot_a = GPS_BASE + urandom_range_int(0, 31);
      int slot_b = GPS_BASE + (slot_a - GPS_BASE + urandom_range_int(1, 31)) % 32;
      int chip_a = urandom_range_int(0, GPS_CHIPS - 1);
      logic [31:0] fraction_a = $urandom;

      // case 3 starts A two samples before the end of its code period
      if (k == 3) begin
        chip_a = GPS_CHIPS - 1;
        fraction_a = 32'(64'h1_0000_0000 - 64'(code_rate) - 64'(code_rate / 2));
      end
      second[k] = urandom_range_int(0, 65535);
      code_count[k] = urandom_range_int(0, GPS_PERIODS - 1);
      chip[k] = GPS_CHIPS - urandom_range_int(5, 40);
      fraction[k] = $urandom;

      // A's shadow set and start page, then the commands in their planned samples
      chan_shadow(channel, chan_mode(REPLICA_BPSK, REPLICA_BPSK, slot_a, slot_a, 0), 32'h8000_4000, 32'd0, words);
      base[k] = sample_now() + 200;
      restart[k] = base[k] + 64 + longint'(offsets[k]) + longint'(urandom_range_int(0, 100));
      replace_page(channel, base[k] + 64, urandom_range_int(0, 65535), urandom_range_int(0, GPS_PERIODS - 1), chip_a,
                   fraction_a, code_rate);
      host.set_delays(0, 0);
      chan_command_in_sample(channel, CMD_START, base[k]);

      // B's mode and start page while A waits
      channel_write(channel, CH_MODE, chan_mode(REPLICA_BPSK, REPLICA_BPSK, slot_b, slot_b, 0));
      replace_page(channel, restart[k], second[k], code_count[k], chip[k], fraction[k], code_rate);
      wait_sample(base[k] + 20);
      expect_chan_status(channel, CH_START_PENDING, "CH_STATUS while A waits");
      chan_command_in_sample(channel, CMD_STOP, base[k] + longint'(stop_offsets[k]));
      chan_command_in_sample(channel, CMD_START, base[k] + longint'(offsets[k]));

      // A's start index has passed; in case 3 A runs until P ends it at t + 66
      wait_sample(base[k] + 65);
      if (model_channel_running(channel) != (k == 3 ? 1 : 0)) begin
        fail($sformatf("reference model: channel %0d case %0d running %0d in sample %0d", channel, k,
                       model_channel_running(channel), base[k] + 65));
      end
      if (k == 3) wait_sample(base[k] + 67);
      expect_chan_status(channel, CH_START_PENDING, "CH_STATUS after A's start index with B pending");
      host.set_delays(1, 1);
      chan_run_until(restart[k] + 20);
      expect_chan_status(channel, CH_RUNNING, "CH_STATUS in B's run");
      if (model_boundary_after(channel, 2) > last) last = model_boundary_after(channel, 2);
    end

    // B's START dump and a full dump after it on every channel, and nothing of A but case 3's two samples
    chan_run_until(last + 3000);
    foreach (channels[k]) begin
      int starts = 0;
      int after = 0;
      int dumps_of_a = 0;
      foreach (chan_dumps[d]) begin
        if (chan_dumps[d].channel != channels[k] || chan_dumps[d].first < longint'(base[k])) continue;
        if (chan_dumps[d].first < longint'(restart[k])) begin
          dumps_of_a++;
          if (k != 3 || chan_dumps[d].first != longint'(base[k] + 64) || chan_dumps[d].length != 2 ||
              (chan_dumps[d].header & 64'(DUMP_START)) == 64'd0) begin
            chan_print_dumps(channels[k]);
            fail($sformatf("channel %0d case %0d: dump at %0d of %0d samples before B's start index %0d", channels[k],
                           k, chan_dumps[d].first, chan_dumps[d].length, restart[k]));
          end
          continue;
        end
        if (chan_dumps[d].first > longint'(restart[k])) begin
          after++;
          continue;
        end
        starts++;
        if ((chan_dumps[d].header & 64'(DUMP_START)) == 64'd0 || int'(chan_dumps[d].chip[43:32]) != chip[k] ||
            chan_dumps[d].chip[31:0] != fraction[k] || int'(chan_dumps[d].position[44:40]) != code_count[k] ||
            int'(chan_dumps[d].position[63:48]) != second[k]) begin
          fail($sformatf("channel %0d case %0d: B's first dump has header %h, words 2 and 4 %h %h, commanded N %0d K %0d C %0d F %h",
                         channels[k], k, chan_dumps[d].header, chan_dumps[d].position, chan_dumps[d].chip, second[k],
                         code_count[k], chip[k], fraction[k]));
        end
      end
      if (starts != 1 || after < 1 || dumps_of_a != (k == 3 ? 1 : 0)) begin
        chan_print_dumps(channels[k]);
        fail($sformatf("channel %0d case %0d: %0d dumps of A, %0d at B's start index %0d, %0d after", channels[k], k,
                       dumps_of_a, starts, restart[k], after));
      end
    end
    chan_finish(8000);
    $display("test_chan_start_replace: channels %0d, %0d, %0d and %0d, A written at %0d, %0d, %0d and %0d, B started at %0d, %0d, %0d and %0d",
             channels[0], channels[1], channels[2], channels[3], base[0], base[1], base[2], base[3], restart[0],
             restart[1], restart[2], restart[3]);
  endtask

  // a symbol record of a channel that ends just before a symbol number, or -1
  function automatic int sync_record_before(input int channel, input longint number);
    foreach (chan_records[k]) begin
      if (chan_records[k].kind == REC_SYMBOL && chan_records[k].channel == channel &&
          longint'(chan_records[k].words[2][31:0]) + longint'(chan_records[k].words[0][20:16]) == number) begin
        return k;
      end
    end
    return -1;
  endfunction

  // Two channels on one E1 satellite reach secondary-code sync. With symbols in their open records, one is stopped
  // for good and the other started again. The run pulse of each command closes the open record, so the stopped
  // channel's last symbols arrive without a new START, and the restarted channel's before its START dump. The stopped
  // channel keeps its sync state.
  task automatic test_sync_stop_close();
    int channels[2];
    int offsets[2];
    int held[2];
    longint numbers[2];
    longint commands[2];
    real doppler = real'(urandom_range_int(-2000, 2000));
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    logic [31:0] words[10];
    logic [31:0] status;
    longint start;
    longint restart;
    int sat;
    int synced;
    int symbols;
    int agree;
    int found;
    int closed;

    chan_bring_up(10);
    reg_write(ADDR_SYNC_CFG, 32'h0000_0104);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 48.0, doppler, start, 40.0);
    chan_loop(0, 1, doppler, words);
    words[0] = (words[0] & ~32'h0f00_000c) | 32'h4 | (32'd1 << 24);
    words[7] = 32'd120 | (32'd1 << 8) | (32'd8 << 12) | (32'd154 << 16) | (32'd1 << 24) | (32'd8 << 28);
    channels[0] = urandom_range_int(0, 31);
    channels[1] = (channels[0] + urandom_range_int(1, 31)) % 32;
    offsets[0] = urandom_range_int(1, 24);
    offsets[1] = 1 + (offsets[0] - 1 + urandom_range_int(1, 23)) % 24;
    foreach (channels[k]) begin
      chan_shadow(channels[k], chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 0), SPACING_BJ,
                  32'd0, words);
      chan_start(channels[k], sat, 0, real'(offsets[k] * E1_CHIPS), doppler, start);
    end

    do begin
      chan_run_until(sample_now() + longint'(5.0 * EPOCH_SAMPLES));
      synced = 0;
      foreach (channels[k]) synced += int'(chan_event_index(channels[k], EVT_SYNC_GAINED) >= 0);
      $display("sync_stop_close: %0d of 2 channels synced by sample %0d", synced, sample_now());
    end while (synced < 2 && sample_now() < start + longint'(90.0 * EPOCH_SAMPLES));
    if (synced < 2) begin
      foreach (channels[k]) $display("channel %0d: CH_SYNC_STATUS %h in the model", channels[k],
                                     16'(model_sync_status(channels[k])));
      fail($sformatf("only %0d of 2 channels synced within 90 dumps", synced));
    end

    // the commands in mid-dump, each once its channel's open record holds symbols
    repeat (urandom_range_int(1, 3)) chan_run_until(model_next_boundary(channels[0]) + longint'(EPOCH_SAMPLES / 2.0));
    foreach (channels[k]) begin
      while (model_sync_open_symbols(channels[k]) == 0 || model_sync_status(channels[k]) % 8 != SYNC_STATE_SYNCED) begin
        chan_run_until(model_next_boundary(channels[k]) + longint'(EPOCH_SAMPLES / 2.0));
        if (sample_now() > start + longint'(120.0 * EPOCH_SAMPLES)) fail("testbench: no open symbol record to close");
      end
      held[k] = model_sync_open_symbols(channels[k]);
      numbers[k] = model_sync_next_number(channels[k]);
      if (k == 0) begin
        chan_command(channels[k], CMD_STOP, commands[k]);
      end else begin
        restart = sample_now() + 3000;
        chan_start(channels[k], sat, 0, real'(offsets[k] * E1_CHIPS), doppler, restart);
        commands[k] = restart;
      end
      if (model_sync_open_symbols(channels[k]) != 0) fail("reference model: the run pulse left the record open");
    end

    // the stopped channel's record comes soon after the STOP, the restarted channel's before its START dump
    chan_run_until(restart - 200);
    drain_all();
    chan_scan();
    closed = sync_record_before(channels[0], numbers[0]);
    if (closed < 0 || int'(chan_records[closed].words[0][20:16]) != held[0]) begin
      fail($sformatf("channel %0d: no record of its %0d open symbols after the STOP at %0d", channels[0], held[0],
                     commands[0]));
    end
    found = sync_record_before(channels[1], numbers[1]);
    if (found < 0 || int'(chan_records[found].words[0][20:16]) != held[1]) begin
      fail($sformatf("channel %0d: no record of its %0d open symbols before the START dump at %0d", channels[1],
                     held[1], restart));
    end

    // the stopped channel stays synced with nothing more to send
    chan_run_until(sample_now() + longint'(2.0 * EPOCH_SAMPLES));
    host.read32(17'(channel_register(channels[0], CH_SYNC_STATUS)), status);
    if (status[15:0] !== 16'(model_sync_status(channels[0])) || int'(status[2:0]) != SYNC_STATE_SYNCED || !status[3]) begin
      fail($sformatf("channel %0d: CH_SYNC_STATUS %h after the STOP, model %h", channels[0], status[15:0],
                     16'(model_sync_status(channels[0]))));
    end
    if (sync_record_before(channels[0], numbers[0]) != closed) fail("the stopped channel sent its symbols twice");
    foreach (chan_records[k]) begin
      if (chan_records[k].kind == REC_SYMBOL && chan_records[k].channel == channels[0] &&
          longint'(chan_records[k].words[2][31:0]) >= numbers[0]) begin
        fail($sformatf("channel %0d sent symbol %0d after its STOP", channels[0], chan_records[k].words[2][31:0]));
      end
    end
    foreach (channels[k]) begin
      sync_check_symbols(channels[k], sat, symbols, agree);
      if (symbols < held[k] || agree != symbols) fail($sformatf("channel %0d: %0d of %0d symbols agree with the data bits",
                                                                channels[k], agree, symbols));
    end
    chan_finish(300000);
    $display("test_sync_stop_close: channel %0d stopped at %0d with %0d open symbols, channel %0d restarted for %0d with %0d",
             channels[0], commands[0], held[0], channels[1], restart, held[1]);
  endtask

  import "DPI-C" function int model_run_tag_check(input int channel, input longint index);
  import "DPI-C" function int model_run_refusals(input int channel);
  import "DPI-C" function int model_engine_faults();
  import "DPI-C" function string model_engine_fault_reason();

  localparam int CH_RUN_REFUSED = 'h400;
  localparam int IRQ_RUN_REFUSED = 1 << 22;
  localparam int TAG_UNDECIDED = 2;
  localparam int STORM_COMMANDS = 22;
  localparam int TAGS_ACCEPTED = 15;
  localparam longint STORM_LEAD = 4;

  // A carrier rate of the run's own, as commanded and as the override of its loop updates, so that an update of an
  // older run that reached this one would show in the carrier rate of its dumps. The code rate stays the common one,
  // which keeps the boundaries of all 32 channels in one sample.
  task automatic run_tags_carrier(input int channel, input logic [31:0] carrier_rate);
    channel_write(channel, CH_CARR_RATE, carrier_rate);
    channel_write(channel, CH_LOOP_CTRL + 4 * 9, carrier_rate);
  endtask

  // a quarter-chip SLEW that the STOPs of the storm after it clear at the run's last boundary, so that it must not
  // reach the next run
  task automatic run_tags_slew(input int channel, input longint planned);
    channel_write(channel, CH_SLEW_FRAC, 32'h4000_0000);
    channel_write(channel, CH_SLEW_CHIPS, 32'd0);
    write_in_sample(channel_register(channel, CH_CMD), CMD_SLEW, planned);
  endtask

  // reset and alignment without the interrupt watch, because this test enables RUN_REFUSED
  task automatic run_tags_bring_up();
    fe_set_front(2.5, 32, 0.5, 0.3, -0.2, 0);
    model_reset();
    model_regs_reset(ENGINES);
    random_backpressure();
    start_front_end();
    reset_for(urandom_range_int(4, 20));
    wait_aligned();
    load_codes();
    host.set_delays(2, 2);
  endtask

  // CH_STATUS.RUN_REFUSED and START_LATE, IRQ_STATUS.RUN_REFUSED and the irq pin against the model, then cleared
  task automatic run_tags_status(input int channel, input string what);
    int irq_status;
    int irq_enable;
    repeat (100) @(posedge clk);
    model_read(channel_register(channel, CH_STATUS), CH_RUN_REFUSED | CH_START_LATE);
    model_read(ADDR_IRQ_STATUS, IRQ_RUN_REFUSED | IRQ_START_LATE);
    void'(model_reg_read(ADDR_IRQ_STATUS, irq_status));
    void'(model_reg_read(ADDR_IRQ_ENABLE, irq_enable));
    if (irq !== 1'((irq_status & irq_enable) != 0)) begin
      fail($sformatf("%s: irq is %b with IRQ_STATUS %h and IRQ_ENABLE %h in the model", what, irq, irq_status, irq_enable));
    end
    channel_write(channel, CH_STATUS, CH_RUN_REFUSED | CH_START_LATE);
    reg_write(ADDR_IRQ_STATUS, IRQ_RUN_REFUSED | IRQ_START_LATE);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail($sformatf("%s: irq still high after RUN_REFUSED was cleared", what));
  endtask

  // A START or STOP in the first sample from earliest on whose outcome the model decides: a command whose new tag
  // is the tag of a dump that may or may not have left its dm_trk entry is moved past that window.
  task automatic run_tag_command(input int channel, input int command, input longint earliest, output longint index,
                                 output bit refused);
    int refusals_before = model_run_refusals(channel);
    index = earliest;
    while (model_run_tag_check(channel, index) == TAG_UNDECIDED) index++;
    write_in_sample(channel_register(channel, CH_CMD), 32'(command), index);
    model_chan_command(channel, command);
    refused = model_run_refusals(channel) != refusals_before;
  endtask

  // 22 START and STOP commands on a running channel within one integration: 15 STOPs, each replacing the one before
  // and taking a new tag, then STOPs, STARTs and late STARTs in random order, whose new tag is the run's own and
  // which are refused (a late START as late only). The run ends at the boundary after them, and every command must
  // take effect before that boundary.
  task automatic run_tags_storm(input int channel, input longint first, input longint far_start, input longint last,
                                output int refused, output int late);
    longint at = first;
    refused = 0;
    late = 0;
    channel_write(channel, CH_START_LO, 32'(far_start));
    channel_write(channel, CH_START_HI, 32'(far_start >> 32));
    for (int k = 0; k < STORM_COMMANDS; k++) begin
      int choice = k < TAGS_ACCEPTED ? 0 : urandom_range_int(0, 2);
      longint index;
      bit was_refused;
      if (choice == 2) begin
        channel_write(channel, CH_START_LO, 32'(at - 10));
        channel_write(channel, CH_START_HI, 32'((at - 10) >> 32));
      end
      run_tag_command(channel, choice == 0 ? CMD_STOP : CMD_START, at, index, was_refused);
      if (choice == 2) begin
        channel_write(channel, CH_START_LO, 32'(far_start));
        channel_write(channel, CH_START_HI, 32'(far_start >> 32));
        late++;
      end
      if (was_refused != (k >= TAGS_ACCEPTED && choice != 2)) begin
        fail($sformatf("testbench: command %0d (%s) in sample %0d %s by the model", k,
                       choice == 0 ? "STOP" : choice == 1 ? "START" : "late START", index,
                       was_refused ? "refused" : "taken"));
      end
      refused += int'(was_refused);
      if (index + STORM_LEAD > last) begin
        fail($sformatf("testbench: storm command %0d in sample %0d takes effect after the integration's end at %0d", k,
                       index, last));
      end
      at = index + longint'(urandom_range_int(8, 60));
    end
  endtask

  // The 32 channels dump in the same sample at every boundary while one of them gets two storms of START and STOP
  // commands, one in a full integration and one in the integration of a START dump, with the memory stalling at
  // random and held while the 32 dumps of a boundary are written. Each storm takes 15 tags and refuses every later
  // START and STOP, and between and after the storms the channel is started again, each time with a carrier rate
  // of its own. The storms begin once the loop processor has surely read the dumps of the boundary before them,
  // because the model does not time those reads. A SLEW is pending in each stormed run when it ends. Every dump
  // record and event is compared with the model, so no dump, update, slew or feed of an old run reaches a new one. No
  // channel jumps here.
  task automatic test_chan_run_tags();
    int target = urandom_range_int(0, 31);
    int background = (target + 1) % 32;
    logic [31:0] code_rate = 32'(longint'(CHIP_RATE / SAMPLE_RATE * TWO_POW_32 + 0.5)) + 32'(urandom_range_int(-2000, 2000));
    int chip = GPS_CHIPS - urandom_range_int(100, 900);
    logic [31:0] fraction = $urandom;
    longint start;
    longint boundary[6];
    longint restart[2];
    longint index;
    longint firsts[$];
    longint stale[$];
    int refused[2];
    int late[2];
    bit was_refused;

    run_tags_bring_up();
    ring_setup(1, DUMP_RING, 9);
    ring_setup(3, CHAN_EVENT_RING, 8);
    chan_records.delete();
    chan_dumps.delete();
    chan_scanned = 0;
    chan_dumps_scanned = 0;
    reg_write(ADDR_IRQ_ENABLE, IRQ_RUN_REFUSED);
    memory.configure(25, 25, 500, 1000);

    // all 32 channels on one common phase
    host.set_delays(0, 0);
    start = sample_now() + 1300;
    for (int channel = 0; channel < 32; channel++) begin
      start_gps_channel(channel, GPS_SLOT0 + channel, GPS_SLOT0 + (channel + 7) % 32, start, chip, fraction, code_rate,
                        32'h8000_4000);
    end
    wait_sample(start + 1);
    for (int k = 0; k < 6; k++) boundary[k] = model_boundary_after(background, k + 2);
    if (boundary[0] < start || model_boundary_after(target, 2) != boundary[0]) fail("testbench: the channels do not share their boundaries");

    // the 32 dumps of boundary 0 are written while the memory holds its write channels, then storm 1
    wait_sample(boundary[0] - 200);
    memory.configure(0, 0, 500, 1000);
    wait_sample(boundary[0] + 600);
    memory.configure(25, 25, 500, 1000);
    run_tags_slew(target, boundary[0] + 2000);
    run_tags_storm(target, boundary[0] + 2600, boundary[3] + 20000, boundary[1], refused[0], late[0]);
    run_tags_status(target, "after the first storm");

    // once the run's last dump has surely been read, a START on the common phase is taken with the run's old tag
    chan_run_until(boundary[1] + 100);
    if (model_channel_running(target) != 0) fail("testbench: the first storm's STOP did not end the run in the model");
    restart[0] = boundary[1] + 3000;
    restart_setup(target, start, chip, fraction, code_rate, restart[0]);
    run_tags_carrier(target, 32'(urandom_range_int(1000, 200000)));
    run_tag_command(target, CMD_START, restart[0] - 300, index, was_refused);
    if (was_refused || index + 64 > restart[0]) fail("testbench: the restart after the first storm was not taken");

    // storm 2 while the START dump integrates
    wait_sample(restart[0] + 2);
    run_tags_slew(target, restart[0] + 4);
    run_tags_storm(target, restart[0] + 10, boundary[4] + 20000, boundary[2], refused[1], late[1]);
    run_tags_status(target, "after the second storm");

    // the run ends with its START dump at boundary 2, and a last START runs to the end
    chan_run_until(boundary[2] + 100);
    restart[1] = boundary[2] + 3000;
    restart_setup(target, start, chip, fraction, code_rate, restart[1]);
    run_tags_carrier(target, 32'(-urandom_range_int(1000, 200000)));
    run_tag_command(target, CMD_START, restart[1] - 300, index, was_refused);
    if (was_refused || index + 64 > restart[1]) fail("testbench: the last restart was not taken");
    chan_run_until(boundary[4] + 4000);
    host.set_delays(1, 1);

    // the first run's STOP dump at boundary 1 and the second run's START dump at boundary 2 are stale; the third
    // run's START dump at boundary 3 and its full dump after it are not
    restart_dumps(target, firsts, stale);
    if (stale.size() != 1 || stale[0] != boundary[0]) fail($sformatf("the stale full dumps start at %p", stale));
    begin
      int found = 0;
      foreach (chan_dumps[k]) begin
        if (chan_dumps[k].channel == target && chan_dumps[k].first == longint'(boundary[3])) begin
          found++;
          if (chan_dumps[k].header[9] != 1'b0 || chan_dumps[k].header[15] != 1'b1) fail("the last run's first full dump is stale");
        end
      end
      if (found != 1) fail($sformatf("%0d full dumps of the last run start at %0d", found, boundary[3]));
    end
    expect_chan_status(target, CH_RUNNING, "CH_STATUS in the last run");
    run_tags_status(target, "at the end");
    if (refused[0] < STORM_COMMANDS - TAGS_ACCEPTED - late[0] || refused[1] < STORM_COMMANDS - TAGS_ACCEPTED - late[1])
      fail("testbench: too few refusals");
    if (model_engine_faults() != 0) fail($sformatf("reference model: %s", model_engine_fault_reason()));
    expect_register(ADDR_TRK_OVERRUN, 32'd0, 32'hffff_ffff, "TRK_OVERRUN with 32 dumps in one sample");
    chan_finish(8000);
    $display("test_chan_run_tags: channel %0d, storms after %0d and %0d: %0d and %0d refused, %0d and %0d late; %0d dump records, %0d events",
             target, boundary[0], restart[0], refused[0], refused[1], late[0], late[1], ring_compared[1], ring_compared[3]);
  endtask

  // a CH_CMD write whose handshake falls in a planned cycle, which the bump-jump and sync models also see
  task automatic chan_command_in_cycle(input int channel, input int command, input longint planned);
    timed_write_planned(channel_register(channel, CH_CMD), 32'(command), planned);
    model_chan_command(channel, command);
  endtask

  task automatic expect_apply_pending(input int channel, input bit pending, input string what);
    if (model_apply_pending(channel) != int'(pending)) begin
      fail($sformatf("%s: the model holds APPLY_PENDING %0d, expected %0d", what, model_apply_pending(channel), pending));
    end
    expect_register(channel_register(channel, CH_STATUS), chan_status_model(channel), CH_APPLY_PENDING, what);
  endtask

  // the dump of a channel that ends at a sample index, or the one that starts there
  function automatic bit chan_dump_at(input int channel, input longint index, input bit ending, output chan_dump_t found);
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel != channel) continue;
      if ((ending ? chan_dumps[k].first + chan_dumps[k].length : chan_dumps[k].first) == longint'(index)) begin
        found = chan_dumps[k];
        return 1;
      end
    end
    return 0;
  endfunction

  // A GPS channel in slot 7 of its engine gets APPLY 1, which flips OVERRIDE, and then APPLY 2 with its handshake
  // in cycle t0(nb), t0(nb) + 1 or t0(nb) + 2 of APPLY 1's boundary nb, with OVERRIDE as APPLY 1 set it or flipped
  // back. The dump that ends at nb runs with APPLY 1's set, and APPLY 2's set stays pending until the next boundary.
  task automatic test_chan_apply_meet();
    int channel = 8 * urandom_range_int(0, ENGINES - 1) + 7;
    int slot = GPS_BASE + urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    int offsets[6] = '{0, 0, 1, 1, 2, 2};
    bit first[6] = '{1, 0, 0, 1, 1, 0};
    bit second[6] = '{1, 1, 0, 0, 1, 1};
    bit active = 0;
    logic [31:0] words[10];
    longint boundary[6];
    longint next_boundary[6];
    longint start;
    int sat;

    chan_bring_up(8);
    start = sample_now() + 3000;
    sat = add_gps_before_epoch(slot, 45.0, doppler, start, 20.0 + real'(urandom_range_int(0, 200)));
    chan_loop(1, 0, doppler, words);
    chan_shadow(channel, chan_mode(REPLICA_BPSK, REPLICA_BPSK, slot, slot, 0), 32'h8000_4000, 32'd0, words);
    chan_start(channel, sat, 1, 0.0, doppler, start);
    chan_run_until(start + longint'(3.0 * GPS_EPOCH_SAMPLES));
    chan_run_until(model_next_boundary(channel) + 300);

    foreach (offsets[k]) begin
      longint planned;
      longint index;

      // APPLY 1 early in an integration, so that it applies at the boundary that ends it
      if (first[k] == active) fail("testbench: APPLY 1 leaves OVERRIDE as it is");
      words[0][4] = first[k];
      channel_write(channel, CH_LOOP_CTRL, words[0]);
      chan_command(channel, CMD_APPLY, index);
      boundary[k] = model_next_boundary(channel);
      if (boundary[k] < index + 4 || boundary[k] < sample_now() + 2000) begin
        fail($sformatf("testbench: APPLY 1 in sample %0d is too close to the boundary at %0d", index, boundary[k]));
      end
      expect_apply_pending(channel, 1, "CH_STATUS.APPLY_PENDING after APPLY 1");
      if (second[k] != first[k]) begin
        words[0][4] = second[k];
        channel_write(channel, CH_LOOP_CTRL, words[0]);
      end

      // APPLY 2 in its cycle of sample nb
      host.set_delays(0, 0);
      wait_sample(boundary[k] - 20);
      planned = bus_slot0(boundary[k]) + longint'(offsets[k]);
      if (model_fe_index_at(planned) != boundary[k]) fail($sformatf("testbench: cycle %0d is not in sample %0d", planned, boundary[k]));
      chan_command_in_cycle(channel, CMD_APPLY, planned);
      host.set_delays(1, 1);

      // APPLY 2's set pending after nb and active from the next boundary
      wait_sample(boundary[k] + 300);
      expect_apply_pending(channel, 1, "CH_STATUS.APPLY_PENDING after nb");
      next_boundary[k] = model_next_boundary(channel);
      chan_run_until(next_boundary[k] + 300);
      expect_apply_pending(channel, 0, "CH_STATUS.APPLY_PENDING after APPLY 2's boundary");
      active = second[k];
    end
    chan_run_until(model_next_boundary(channel) + 20000);

    // OVERRIDE of the dumps that end at nb and at APPLY 2's boundary, and MODE_APPLIED on those that start there
    foreach (offsets[k]) begin
      chan_dump_t earlier;
      chan_dump_t ending;
      chan_dump_t starting;
      chan_dump_t later;
      chan_dump_t applied;
      if (!chan_dump_at(channel, boundary[k], 1, ending) || !chan_dump_at(channel, ending.first, 1, earlier) ||
          !chan_dump_at(channel, boundary[k], 0, starting) || !chan_dump_at(channel, next_boundary[k], 1, later)) begin
        chan_print_dumps(channel);
        fail($sformatf("case %0d: dumps around %0d and %0d missing", k, boundary[k], next_boundary[k]));
        continue;
      end
      if (earlier.header[15] === first[k] || ending.header[15] !== first[k] || ending.loop_word[53] !== first[k] ||
          ending.header[9] !== 1'b0) begin
        fail($sformatf("case %0d: APPLY 2 in cycle t0 + %0d, OVERRIDE %0d set by APPLY 1 for %0d; dumps ending there and earlier have headers %h and %h",
                       k, offsets[k], first[k], boundary[k], ending.header, earlier.header));
      end
      if (!starting.header[11] || !chan_dump_at(channel, next_boundary[k], 0, applied) || !applied.header[11]) begin
        fail($sformatf("case %0d: no MODE_APPLIED at %0d or %0d", k, boundary[k], next_boundary[k]));
      end
      if (later.header[15] !== second[k]) begin
        fail($sformatf("case %0d: the dump ending at APPLY 2's boundary %0d has header %h, APPLY 2's OVERRIDE %0d", k,
                       next_boundary[k], later.header, second[k]));
      end
    end
    chan_finish(60000);
    $display("test_chan_apply_meet: channel %0d on slot %0d, APPLY 2 at t0 + 0, 1, 2 of boundaries %0d to %0d, %0d dump records",
             channel, slot, boundary[0], boundary[5], ring_compared[1]);
  endtask

  task automatic run_chan_test(input string name);
    case (name)
      "chan_gps_track": test_chan_gps_track();
      "chan_replicas": test_chan_replicas();
      "chan_mode_regs": test_chan_mode_regs();
      "chan_acq_gps": test_chan_acq_gps();
      "bj_top_early": test_bj_early(1);
      "bj_top_queue": test_bj_early(0);
      "bj_top_late": test_bj_late();
      "bj_top_fail": test_bj_fail();
      "bj_top_meet": test_bj_meet();
      "sync_coh": test_sync_coh();
      "chan_closed_loop": test_chan_closed_loop();
      "chan_late_start": test_chan_late_start();
      "chan_restarts": test_chan_restarts();
      "chan_stop_mode": test_chan_stop_mode();
      "chan_start_replace": test_chan_start_replace();
      "chan_run_tags": test_chan_run_tags();
      "sync_stop_close": test_sync_stop_close();
      "chan_apply_meet": test_chan_apply_meet();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

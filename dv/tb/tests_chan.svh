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
    longint fe_sample = fe_sample_of(start);
    real period = gps ? 1023.0 * real'(GPS_PERIODS) : real'(E1_CHIPS * E1_PERIODS);
    real phase = fe_code_phase(sat, fe_sample) + offset;
    real carrier = fe_carrier_phase(sat, fe_sample);
    int chips = gps ? 1023 : E1_CHIPS;
    int periods = gps ? GPS_PERIODS : E1_PERIODS;
    logic [31:0] position;
    logic [31:0] fraction;
    longint index;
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
    if (sample_now() + 70 > start) fail("testbench: channel set-up took longer than its start lead");
    chan_command(channel, CMD_START, index);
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
      if ((chan_dumps[k].header & 64'(DUMP_START | DUMP_PARTIAL)) != 0) begin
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
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

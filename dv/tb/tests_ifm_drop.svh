  // the first start's epoch 0 fills one latch bank and the second start's the other while the memory holds its
  // write channels, so the third start's epoch 0 is dropped with its front-end record. A tone keeps section 1
  // inserted on every sample, so the record of the third start's epoch 1 counts exactly one period of inserted
  // samples only if the counts restarted at the dropped epoch. Each start follows a stop.
  task automatic test_epoch_dropped_record();
    ifm_settings_t settings;
    longint origins[3];
    longint hold_from;
    longint hold_until;
    longint unsigned next_epoch;
    logic [63:0] words[16];
    logic [63:0] flagged_word0 = '0;
    longint flagged_epoch = -1;
    int flagged = 0;
    int drop_records = 0;
    longint inserted_before;
    longint inserted_after;
    bit found;

    ifm_bring_up();
    ring_setup(0, MEAS_RING, 7);
    ring_setup(3, EVENT_RING, 6);
    ifm_active(1, 0, settings);
    ifm_apply(settings);
    fe_tone_config(0, TONE_FREQUENCY, 15.0, 0.0, fe_sample_of(sample_now()));
    fe_pulse_config(5.0, 0.05, 30.0, 0.2, fe_sample_of(sample_now()));
    meas_apply(PERIOD_10MS);

    // the tone is found and RECORD is in force on the bus before the first start
    run_until(sample_now() + 40000);

    // three starts 400 samples apart inside the hold
    hold_from = sample_now() + 100;
    origins[0] = hold_from + 300;
    origins[1] = origins[0] + 400;
    origins[2] = origins[1] + 400;
    hold_until = origins[2] + 3000;
    next_epoch = 64'(origins[2] + PERIOD_10MS);
    model_meas_hold(hold_from, hold_until);
    wait_sample(hold_from);
    memory.configure(0, 0, b_delay_min, b_delay_max);
    meas_start(origins[0]);
    for (int k = 1; k < 3; k++) begin
      wait_sample(origins[k-1] + 100);
      reg_write(ADDR_MEAS_CTRL, 32'd2);
      wait_sample(sample_now() + 8);
      meas_start(origins[k]);
    end
    wait_sample(hold_until);
    memory.configure(aw_ready_percent, w_ready_percent, b_delay_min, b_delay_max);
    run_until(hold_until + 3000);
    if (model_meas_dropped() != 1 || model_meas_epoch() != 0) fail("testbench: the model did not drop epoch 0 of the third start");
    expect_register(ADDR_MEAS_DROPPED, 32'd1, 32'hffff_ffff, "MEAS_DROPPED after the drop");
    model_read(ADDR_MEAS_STATUS, MEAS_EPOCH_DROPPED);

    // epoch 1 of the third start, then no more epochs
    run_until(longint'(next_epoch) + 3000);
    reg_write(ADDR_MEAS_CTRL, 32'd2);
    run_until(sample_now() + 5000);
    ring_drain(3);

    // the dropped epoch left no record of either kind
    if (ring_compared[0] != 3 * (EPOCH_RECORDS + 1)) fail($sformatf("%0d measurement and front-end records compared", ring_compared[0]));
    if (meas_records_at.exists(64'(origins[2])) || front_end_at.exists(64'(origins[2]))) begin
      fail($sformatf("a record of the dropped epoch at %0d was written", origins[2]));
    end
    foreach (origins[k]) begin
      longint unsigned epoch = k < 2 ? 64'(origins[k]) : next_epoch;
      if (!front_end_at.exists(epoch)) fail($sformatf("no front-end record of the epoch at %0d", epoch));
    end
    front_end_verdict(3, EPOCH_RECORDS);

    // EPOCH_DROPPED in exactly one record, the first that dm_time showed after the drop, which with the record
    // port held is a record of the first start's epoch 0 past those that dm_dma's queue took
    for (int k = 0; k < ring_checked[0]; k++) begin
      ring_record(0, k, words);
      if (words[0][9]) begin
        flagged++;
        flagged_word0 = words[0];
        flagged_epoch = longint'(words[1]);
      end
    end
    if (flagged != 1 || model_meas_flag_episodes() != 1) begin
      fail($sformatf("%0d records carry EPOCH_DROPPED, the model flags %0d drops", flagged, model_meas_flag_episodes()));
    end
    if (flagged_epoch != origins[0] || flagged_word0[3:0] != 4'd1 || int'(flagged_word0[23:16]) <= MEAS_QUEUE_RECORDS) begin
      fail($sformatf("EPOCH_DROPPED in the record of type %0d channel %0d at %0d, the first start's epoch 0 is at %0d",
                     flagged_word0[3:0], flagged_word0[23:16], flagged_epoch, origins[0]));
    end
    front_end_record(next_epoch, words, found);
    if (found && words[0][9]) fail("the front-end record after the drop carries EPOCH_DROPPED a second time");

    // the counts restarted at the dropped epoch: section 1 inserted in exactly one period after it, while the
    // second start's record counts the samples from its start
    front_end_record(64'(origins[1]), words, found);
    inserted_before = found ? longint'(words[6][31:0]) : -1;
    if (inserted_before <= 0) fail("section 1 was not inserted before the second start's epoch 0");
    front_end_record(next_epoch, words, found);
    inserted_after = found ? longint'(words[6][31:0]) : -1;
    if (inserted_after != PERIOD_10MS) begin
      fail($sformatf("section 1 inserted in %0d samples in the front-end record after the drop, whose interval is %0d",
                     inserted_after, PERIOD_10MS));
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
    expect_register(ADDR_MEAS_DROPPED, 32'd1, 32'hffff_ffff, "MEAS_DROPPED");
    ifm_expect_settings("dropped epoch");
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(3, sample_now() - 2000);
    time_verdict();
    $display("test_epoch_dropped_record: starts at %0d, %0d and %0d, the third's epoch 0 dropped; EPOCH_DROPPED in the record of channel %0d type %0d at %0d; section 1 inserted in %0d and %0d samples",
             origins[0], origins[1], origins[2], flagged_word0[23:16], flagged_word0[3:0], flagged_epoch,
             inserted_before, inserted_after);
  endtask

  localparam int RESTART_STARTS = 12;

  typedef struct {
    longint origin;
    longint index;
    longint slot;
  } restart_t;

  // MEAS_CTRL.START a number of cycles into a bus sample, taken by the model at its handshake
  task automatic restart_at(input longint index, input int delay, input longint origin, output restart_t restart);
    axil_access_t access;
    longint handshake;
    reg_write(ADDR_MEAS_ORIGIN_LO, 32'(origin));
    reg_write(ADDR_MEAS_ORIGIN_HI, 32'(origin >> 32));
    wait_sample(index);
    repeat (delay) @(posedge clk);
    host.write(17'(ADDR_MEAS_CTRL), 32'(MEAS_START), 4'hf, access, 1'b1);
    if (access.aborted || access.resp != 2'b00) fail("the START write failed");
    handshake = longint'(access.address_cycle > access.data_cycle ? access.address_cycle : access.data_cycle) - 1;
    restart.origin = origin;
    restart.index = model_fe_index_at(handshake);
    restart.slot = handshake - bus_slot0(restart.index);
  endtask

  // Starts while epochs run, written 40 to 19,800 samples after the epoch before with origins 70 to 1,832
  // samples ahead and the handshake in every slot, first with a tone that keeps section 1 inserted on every
  // sample, then with DETECT flapping under EVENTS so that the sent flags are set when each start clears them.
  // epoch_armed is low through each start's check, so each epoch 0 counts from the bus sample after the write.
  // One start is replaced 3 samples before its epoch 0, which is never taken, and a last start follows a stop.
  // Every epoch 0 comes 20,000 samples or more after the one two before it, because the model times a latch
  // bank's drain only that coarsely.
  task automatic test_epoch_restart_record();
    // samples after the epoch before, samples ahead of the write, cycles into the bus sample
    int after[RESTART_STARTS] = '{0, 100, 19700, 40, 19000, 0, 100, 19800, 150, 19500, 60, 0};
    int ahead[RESTART_STARTS] = '{2000, 300, 70, 1200, 5000, 200, 1832, 300, 70, 400, 1832, 19000};
    int delays[RESTART_STARTS] = '{0, 0, 3, 5, 1, 7, 2, 4, 6, 1, 3, 5};
    restart_t starts[RESTART_STARTS];
    ifm_settings_t steady;
    ifm_settings_t flapping;
    longint unsigned taken[$];
    longint previous;
    logic [63:0] words[16];
    bit found;
    bit slots_seen[8];
    int inserted;
    int events_after[RESTART_STARTS];
    int shift = urandom_range_int(0, 7);

    ifm_bring_up(0);
    host.set_delays(0, 0);
    ring_setup(0, MEAS_RING, 9);
    ring_setup(3, EVENT_RING, 6);
    ifm_active(1, 1, steady);
    ifm_apply(steady);
    flapping = steady;
    flapping[5] = notch_b(64, 1024);
    flapping[4] = {8'd0, steady[4][23:0]};
    fe_tone_config(0, TONE_FREQUENCY, 15.0, 0.0, fe_sample_of(sample_now()));
    fe_pulse_config(5.0, 0.05, 30.0, 0.2, fe_sample_of(sample_now()));
    meas_apply(PERIOD_10MS);

    // the tone is found and RECORD is in force on the bus before the first start
    run_until(sample_now() + 40000);

    previous = sample_now();
    for (int k = 0; k < RESTART_STARTS; k++) begin
      longint at = previous + after[k];

      // start 5 replaces start 4 three samples before start 4's epoch 0
      if (k == 5) at = starts[4].origin - 3;
      if (k == RESTART_STARTS - 1) begin
        run_until(starts[k-1].origin + 3000);
        reg_write(ADDR_MEAS_CTRL, 32'd2);
        at = sample_now() + 100;
      end
      if (at > sample_now() + 5000) run_until(at - 2000);
      restart_at(at, delays[k] + shift, at + ahead[k], starts[k]);
      if (starts[k].origin < starts[k].index + 64) fail($sformatf("testbench: start %0d is late", k));
      slots_seen[starts[k].slot] = 1;
      if (k != 4) begin
        taken.push_back(64'(starts[k].origin));
        previous = starts[k].origin;
      end

      // DETECT flaps from start 6's epoch 0, which is far enough ahead to be its apply point, and stops at start 10's
      if (k == 6) ifm_apply(flapping);
      if (k == 10) ifm_apply(steady);
    end
    run_until(starts[RESTART_STARTS-1].origin + 3000);
    reg_write(ADDR_MEAS_CTRL, 32'd2);
    run_until(sample_now() + 5000);
    ring_drain(3);

    // every epoch 0 but the replaced one wrote its channel records and its front-end record
    if (ring_compared[0] != taken.size() * (EPOCH_RECORDS + 1)) begin
      fail($sformatf("%0d measurement and front-end records compared, %0d epochs", ring_compared[0], taken.size()));
    end
    front_end_verdict(taken.size(), EPOCH_RECORDS);
    foreach (taken[k]) if (!front_end_at.exists(taken[k])) fail($sformatf("no front-end record of the epoch at %0d", taken[k]));
    if (meas_records_at.exists(64'(starts[4].origin)) || front_end_at.exists(64'(starts[4].origin))) begin
      fail($sformatf("a record of the replaced start's epoch 0 at %0d was written", starts[4].origin));
    end
    foreach (slots_seen[s]) if (!slots_seen[s]) fail($sformatf("no START handshake in slot %0d", s));

    // with section 1 inserted on every sample, each epoch 0 counts from the bus sample after its write
    for (int k = 0; k < RESTART_STARTS; k++) begin
      if (k == 4 || (k >= 6 && k < RESTART_STARTS - 1)) continue;
      front_end_record(64'(starts[k].origin), words, found);
      inserted = found ? int'(words[6][31:0]) : -1;
      if (inserted != starts[k].origin - starts[k].index - 1) begin
        fail($sformatf("start %0d written in sample %0d slot %0d: section 1 inserted in %0d samples before its epoch 0 at %0d, expected %0d",
                       k, starts[k].index, starts[k].slot, inserted, starts[k].origin,
                       starts[k].origin - starts[k].index - 1));
      end
    end

    // the restarts under flapping DETECT are each followed by an event
    foreach (events_after[k]) events_after[k] = 0;
    for (int k = 7; k < 11; k++) begin
      foreach (ifm_events_seen[e]) begin
        if (ifm_events_seen[e].index > starts[k].index && ifm_events_seen[e].index < starts[k].origin) events_after[k]++;
      end
      if (events_after[k] == 0) fail($sformatf("no mitigation event between start %0d at %0d and its epoch 0", k, starts[k].index));
    end

    ifm_expect_settings("epoch restart");
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(3, sample_now() - 2000);
    time_verdict();
    $display("test_epoch_restart_record: %0d starts, %0d epochs 0 with records, %0d mitigation events; events between restarts 7 to 10 and their epochs 0: %0d %0d %0d %0d",
             RESTART_STARTS, taken.size(), ifm_events_seen.size(), events_after[7], events_after[8], events_after[9],
             events_after[10]);
    foreach (starts[k]) $display("  start %0d: sample %0d slot %0d, origin %0d", k, starts[k].index, starts[k].slot, starts[k].origin);
  endtask

  // the first start's epoch 0 fills one latch bank and the second start's the other while the memory holds its
  // write channels, so the third start's epoch 0 is dropped with its front-end record. A tone keeps section 1
  // inserted on every sample, so the record of the third start's epoch 1 counts exactly one period of inserted
  // samples only if the counts restarted at the dropped epoch. Each start follows a stop, because the model does
  // not hold the counts at 0 in the cycles of a restart's check, in which epoch_armed is low.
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

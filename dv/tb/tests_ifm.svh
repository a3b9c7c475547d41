  // mitigation registers
  localparam int ADDR_IFM_MODE = 'h10100;
  localparam int ADDR_IFM_BLANK = 'h10104;
  localparam int ADDR_IFM_BLANK_WINDOW = 'h10108;
  localparam int ADDR_IFM_OVERLOAD = 'h1010C;
  localparam int ADDR_IFM_NOTCH_A = 'h10110;
  localparam int ADDR_IFM_NOTCH_B = 'h10114;
  localparam int ADDR_IFM_GAIN = 'h10120;
  localparam int ADDR_IFM_GAIN_TARGET = 'h10124;
  localparam int ADDR_IFM_GAIN_HYST = 'h10128;
  localparam int ADDR_IFM_CTRL = 'h10130;
  localparam int ADDR_IFM_STATUS = 'h10140;
  localparam int ADDR_IFM_GAIN_NOW = 'h10144;
  localparam int ADDR_IFM_FREQ = 'h10148;
  localparam int ADDR_IFM_RATIO = 'h1014C;
  localparam int ADDR_IFM_BLANKED = 'h10150;
  localparam int ADDR_IFM_SATURATED = 'h10154;
  localparam int ADDR_IFM_EVENTS_LOST = 'h10158;
  localparam int ADDR_IFM_LAST = 'h1017C;
  localparam int IFM_SETTINGS = 9;
  localparam int IFM_APPLY = 1;
  localparam int IFM_PENDING = 1 << 8;
  localparam int IFM_BLANK_DIRECT = 1;
  localparam int IFM_BLANK_RELATIVE = 2;
  localparam int IFM_BLANK_OFF_ALT = 3;
  localparam int IFM_NOTCH_SECTION1 = 1;
  localparam int IFM_NOTCH_SECTION2 = 2;
  localparam int IFM_NOTCH_AUTO = 3;
  localparam int IFM_GAIN_MANUAL = 1;
  localparam int IFM_GAIN_AUTO = 2;
  localparam int IFM_GAIN_UNITY_ALT = 3;
  localparam int IFM_RECORD = 1 << 6;
  localparam int IFM_EVENTS = 1 << 7;
  localparam int IFM_LATENCY = 1032;
  localparam int IFM_GAIN_UNITY = 256;
  localparam int IRQ_IFM = 1 << 21;
  localparam int EVT_TONE_DETECTED = 'h50;
  localparam int EVT_TONE_CLEARED = 'h51;
  localparam int EVT_OVERLOAD_START = 'h52;
  localparam int EVT_OVERLOAD_END = 'h53;
  localparam int FE_RECORD_TYPE = 6;
  localparam real TONE_FREQUENCY = 1.023e6;

  int ifm_addresses[IFM_SETTINGS] = '{
      ADDR_IFM_MODE,
      ADDR_IFM_BLANK,
      ADDR_IFM_BLANK_WINDOW,
      ADDR_IFM_OVERLOAD,
      ADDR_IFM_NOTCH_A,
      ADDR_IFM_NOTCH_B,
      ADDR_IFM_GAIN,
      ADDR_IFM_GAIN_TARGET,
      ADDR_IFM_GAIN_HYST
  };

  // addresses of the block that hold no register
  int ifm_unused[] = '{'h10118, 'h1011C, 'h1012C, 'h10134, 'h1015C, 'h10160, ADDR_IFM_LAST};

  // the shadow set in register order
  typedef logic [31:0] ifm_settings_t[IFM_SETTINGS];

  function automatic void ifm_reset_values(output ifm_settings_t settings);
    settings = '{32'h0, 32'hC780_0180, 32'h0010_0008, 32'h0004_5060, 32'h370F_67A8, 32'h0028_0050, 32'h0C0C_0100, 32'h100, 32'h20};
  endfunction

  function automatic logic [31:0] ifm_mode(input int blank, input int notch, input int gain, input bit record,
                                           input bit events);
    return 32'(blank) | (32'(notch) << 2) | (32'(gain) << 4) | (32'(record) << 6) | (32'(events) << 7);
  endfunction

  // notch detect and clear levels
  function automatic logic [31:0] notch_b(input int set_level, input int clear_level);
    return {16'(clear_level), 16'(set_level)};
  endfunction

  // every stage on: the blanker relative to its mean, both sections automatic and the gain automatic
  function automatic void ifm_active(input bit record, input bit events, output ifm_settings_t settings);
    ifm_reset_values(settings);
    settings[0] = ifm_mode(IFM_BLANK_RELATIVE, IFM_NOTCH_AUTO, IFM_GAIN_AUTO, record, events);
    // a relative threshold of 10 to 14 times the mean, so pulses are hot and a tone's samples are not
    settings[1] = 32'(urandom_range_int(150, 250)) | (32'(urandom_range_int(160, 224)) << 20) | (32'd10 << 28);
    settings[2] = 32'(urandom_range_int(2, 12)) | (32'(urandom_range_int(4, 40)) << 16);
    settings[3] = 32'h0004_2040;
    settings[4] = {8'(urandom_range_int(20, 55)), 24'h0F_67A8};
    settings[5] = notch_b(170, 85);
    settings[6] = 32'h0C00_0100 | (32'd4 << 16);
    settings[7] = 32'd1024;
    settings[8] = 32'd128;
  endfunction

  // the shadow registers, then APPLY, each write taken by the model with its bus sample
  task automatic ifm_write_settings(input ifm_settings_t settings);
    foreach (settings[k]) reg_write(ifm_addresses[k], settings[k]);
  endtask

  task automatic ifm_apply(input ifm_settings_t settings);
    ifm_write_settings(settings);
    reg_write(ADDR_IFM_CTRL, IFM_APPLY);
  endtask

  // the live registers of the block against the model; the sections adapt on every bus sample, so their
  // frequency and ratio are read only where no sample reaches them
  task automatic ifm_expect_settings(input string what);
    foreach (ifm_addresses[k]) model_read(ifm_addresses[k], 32'hffff_ffff);
    model_read(ADDR_IFM_CTRL, 32'hffff_ffff);
    if (failures != 0) $display("%s: mitigation settings differ", what);
  endtask

  task automatic ifm_expect_live(input string what, input bit sections_still);
    model_read(ADDR_IFM_STATUS, 32'hffff_ffff);
    model_read(ADDR_IFM_GAIN_NOW, 32'hffff_ffff);
    if (sections_still) begin
      model_read(ADDR_IFM_FREQ, 32'hffff_ffff);
      model_read(ADDR_IFM_RATIO, 32'hffff_ffff);
    end
    model_read(ADDR_IFM_BLANKED, 32'hffff_ffff);
    model_read(ADDR_IFM_SATURATED, 32'hffff_ffff);
    model_read(ADDR_IFM_EVENTS_LOST, 32'hffff_ffff);
    if (failures != 0) $display("%s: mitigation state differs", what);
  endtask

  function automatic void ifm_clear_seen();
    meas_records_at.delete();
    front_end_at.delete();
    front_end_epochs.delete();
    ifm_events_seen.delete();
    front_end_order_errors = 0;
  endfunction

  // every front-end record published after all channel records of its epoch, and at least a number of them
  function automatic void front_end_verdict(input int minimum, input int channel_records);
    if (front_end_order_errors != 0) fail($sformatf("%0d measurement records follow their front-end record",
                                                    front_end_order_errors));
    if (front_end_epochs.size() < minimum) begin
      fail($sformatf("%0d front-end records published, expected at least %0d", front_end_epochs.size(), minimum));
    end
    foreach (front_end_epochs[k]) begin
      longint unsigned epoch = front_end_epochs[k];
      int seen = meas_records_at.exists(epoch) ? meas_records_at[epoch] : 0;
      if (channel_records >= 0 && seen != channel_records) begin
        fail($sformatf("the front-end record of epoch %0d follows %0d channel records, expected %0d", epoch, seen,
                       channel_records));
      end
    end
  endfunction

  // at most one event of each kind and section between two epoch samples
  function automatic int ifm_events_per_interval(input longint unsigned epochs[$]);
    int most = 0;
    for (int k = 0; k + 1 < epochs.size(); k++) begin
      int count[int];
      foreach (ifm_events_seen[e]) begin
        if (ifm_events_seen[e].index >= epochs[k] && ifm_events_seen[e].index < epochs[k+1]) begin
          int key = 256 * ifm_events_seen[e].code + ifm_events_seen[e].channel;
          if (!count.exists(key)) count[key] = 0;
          count[key]++;
          if (count[key] > most) most = count[key];
          if (count[key] > 1) begin
            fail($sformatf("event %h of channel %0d sent %0d times between the epochs at %0d and %0d",
                           ifm_events_seen[e].code, ifm_events_seen[e].channel, count[key], epochs[k], epochs[k+1]));
          end
        end
      end
    end
    return most;
  endfunction

  function automatic int ifm_events_of(input int code);
    int count = 0;
    foreach (ifm_events_seen[e]) count += int'(ifm_events_seen[e].code == code);
    return count;
  endfunction

  // the slot 0 cycle of a bus sample
  function automatic longint bus_slot0(input longint index);
    return model_fe_bus_input_cycle(index) + 3;
  endfunction

  // the record of a ring at an index as it stands in memory
  task automatic front_end_record(input longint unsigned epoch, output logic [63:0] words[16], output bit found);
    found = 0;
    for (int k = ring_checked[0] - 1; k >= 0 && k >= ring_checked[0] - (1 << ring_log2[0]); k--) begin
      ring_record(0, k, words);
      if (words[0][3:0] == 4'(FE_RECORD_TYPE) && words[1] == 64'(epoch)) begin
        found = 1;
        return;
      end
    end
  endtask

  // the record test enables IRQ_STATUS.IFM, so it goes without the watch for an unexpected interrupt
  task automatic ifm_bring_up(input bit irq_watch = 1);
    fe_set_front(2.5, 32, 0.5, 0.3, -0.2, 0);
    if (irq_watch) begin
      bring_up(urandom_range_int(4, 20));
    end else begin
      model_reset();
      model_regs_reset(ENGINES);
      random_backpressure();
      start_front_end();
      reset_for(urandom_range_int(4, 20));
    end
    wait_aligned();
    load_codes();
    host.set_delays(1, 1);
    ifm_clear_seen();
  endtask

  // mitigation in bypass: every stage explicitly off with random thresholds, no records or events. The model runs
  // on its own delay line of the DC-removed samples and checks the mitigation model against it in every sample,
  // so the dumps, measurement records and acquisition capture are release 1.0's values L samples later.
  task automatic test_ifm_top_bypass();
    ifm_settings_t settings;
    int channels[4];
    int sats[4];
    real dopplers[4];
    longint start;
    longint epoch0;

    ifm_bring_up();
    model_fe_plain_bus(1);
    ring_setup(0, MEAS_RING, 7);
    ring_setup(1, DUMP_RING, 6);
    ring_setup(3, EVENT_RING, 4);

    ifm_active(0, 0, settings);
    settings[0] = ifm_mode(chance(50) ? 0 : IFM_BLANK_OFF_ALT, 0, chance(50) ? 0 : IFM_GAIN_UNITY_ALT, 0, 0);
    settings[6] = {settings[6][31:12], 12'(urandom_range_int(1, 4095))};
    ifm_apply(settings);
    fe_pulse_config(real'(urandom_range_int(2, 10)), 0.05, 30.0, 0.2, fe_sample_of(sample_now()));
    fe_tone_config(0, TONE_FREQUENCY, 15.0, 0.0, fe_sample_of(sample_now()));

    start = sample_now() + 3000;
    for (int k = 0; k < 4; k++) begin
      channels[k] = 8 * k + urandom_range_int(0, 7);
      dopplers[k] = real'(urandom_range_int(-4000, 4000));
      sats[k] = add_e1_before_epoch(10 + k, 60 + k, real'(urandom_range_int(42, 48)), dopplers[k], start + 16 * k,
                                    10.0 + 9.0 * k + real'(urandom_range_int(0, 8)));
    end
    for (int k = 0; k < 4; k++) start_on_truth(channels[k], sats[k], 60 + k, 10 + k, dopplers[k], start + 16 * k, 0);
    meas_apply(PERIOD_10MS);
    epoch0 = start + 30000 + longint'(urandom_range_int(0, 1000));
    meas_start(epoch0);
    run_until(epoch0 + 3000);
    ifm_expect_settings("bypass");
    ifm_expect_live("bypass", 0);
    reg_write(ADDR_MEAS_CTRL, 32'd2);
    run_until(start + 2 * 225000 + 20000);

    if (ring_compared[0] != EPOCH_RECORDS) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    if (ring_compared[1] < 8) fail($sformatf("only %0d correlator-dump records compared", ring_compared[1]));
    if (front_end_epochs.size() != 0 || ifm_events_seen.size() != 0) fail("a record of the mitigation in bypass");
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(1, sample_now() - 4000);
    replay_check(4);
    $display("test_ifm_top_bypass: mode %h, %0d measurement, %0d dump and %0d event records", settings[0],
             ring_compared[0], ring_compared[1], ring_compared[3]);
  endtask

  // four channels tracking through a tone and pulses with every stage on and epochs 10 ms apart; every record,
  // front-end records and mitigation events included, against the model
  task automatic test_ifm_top_active();
    ifm_settings_t settings;
    int channels[4];
    int sats[4];
    real dopplers[4];
    longint start;
    longint epoch0;
    longint unsigned epochs[$];
    real tone_hz = real'(urandom_range_int(-20000, 20000)) * 1000.0;

    ifm_bring_up();
    ring_setup(0, MEAS_RING, 7);
    ring_setup(1, DUMP_RING, 6);
    ring_setup(3, EVENT_RING, 6);
    ifm_active(1, 1, settings);
    ifm_apply(settings);

    start = sample_now() + 3000;
    fe_pulse_config(real'(urandom_range_int(1, 20)), 0.01 * real'(urandom_range_int(1, 8)),
                    real'(urandom_range_int(20, 40)), 0.3, fe_sample_of(start));
    fe_tone_config(0, tone_hz, real'(urandom_range_int(10, 20)), 0.0, fe_sample_of(start + 10000));
    fe_tone_config(1, TONE_FREQUENCY, 15.0, 100000.0, fe_sample_of(start + 200000));
    for (int k = 0; k < 4; k++) begin
      channels[k] = 8 * k + urandom_range_int(0, 7);
      dopplers[k] = real'(urandom_range_int(-4000, 4000));
      sats[k] = add_e1_before_epoch(10 + k, 60 + k, real'(urandom_range_int(42, 48)), dopplers[k], start + 16 * k,
                                    10.0 + 9.0 * k + real'(urandom_range_int(0, 8)));
    end
    for (int k = 0; k < 4; k++) start_on_truth(channels[k], sats[k], 60 + k, 10 + k, dopplers[k], start + 16 * k, 0);
    meas_apply(PERIOD_10MS);
    epoch0 = start + 20000 + longint'(urandom_range_int(0, 1000));
    meas_start(epoch0);
    for (int k = 0; k < 3; k++) epochs.push_back(64'(epoch0 + k * PERIOD_10MS));
    run_until(epoch0 + 2 * PERIOD_10MS + 5000);
    reg_write(ADDR_MEAS_CTRL, 32'd2);
    run_until(sample_now() + 20000);
    ifm_expect_settings("active");

    if (ring_compared[0] != 3 * (EPOCH_RECORDS + 1)) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    front_end_verdict(3, EPOCH_RECORDS);
    void'(ifm_events_per_interval(epochs));
    if (ifm_events_of(EVT_TONE_DETECTED) == 0) fail("no tone detected");
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(1, sample_now() - 4000);
    expect_all_published(3, sample_now() - 4000);
    $display("test_ifm_top_active: tone at %0.0f Hz, %0d measurement, %0d dump, %0d event records, %0d mitigation events",
             tone_hz, ring_compared[0], ring_compared[1], ring_compared[3], ifm_events_seen.size());
  endtask

  // the front-end record's fields against the model, tone and overload events with their limit of one of each
  // kind per section and epoch, and IRQ_STATUS.IFM. The tone is found with the blanker off, since a strong tone
  // makes samples hot. A clear level above the detect level makes DETECT flap from sample to sample, so far more
  // transitions are counted than events sent. Heavy pulses then overload the blanker, and SET = 0 ends the
  // overload.
  task automatic test_ifm_top_record();
    ifm_settings_t settings;
    longint epoch0;
    longint detect_by;
    longint unsigned epochs[$];
    int most;
    logic [63:0] words[16];
    bit found;

    ifm_bring_up(0);
    ring_setup(0, MEAS_RING, 7);
    ring_setup(3, EVENT_RING, 6);
    reg_write(ADDR_IRQ_ENABLE, IRQ_IFM);
    ifm_active(1, 1, settings);
    settings[0] = ifm_mode(0, IFM_NOTCH_AUTO, IFM_GAIN_AUTO, 1, 1);
    settings[1] = 32'hCA00_0000 | 32'd300;
    settings[3] = 32'h0002_1020;
    ifm_apply(settings);
    fe_tone_config(0, TONE_FREQUENCY, 15.0, 0.0, fe_sample_of(sample_now() + 2000));

    // the tone is found before the epochs start
    detect_by = sample_now() + 120000;
    while (ifm_events_of(EVT_TONE_DETECTED) == 0 && sample_now() < detect_by) run_until(sample_now() + 4000);
    if (ifm_events_of(EVT_TONE_DETECTED) == 0) fail("no tone-detected event within 120,000 samples of the onset");
    expect_register(ADDR_IRQ_STATUS, IRQ_IFM, IRQ_IFM, "IRQ_STATUS.IFM after the tone");
    if (irq !== 1'b1) fail("irq is low with IRQ_STATUS.IFM set and enabled");
    reg_write(ADDR_IRQ_STATUS, IRQ_IFM);
    meas_apply(PERIOD_10MS);
    epoch0 = sample_now() + IFM_LATENCY + 3000;
    meas_start(epoch0);
    for (int k = 0; k < 4; k++) epochs.push_back(64'(epoch0 + k * PERIOD_10MS));

    // DETECT flaps from epoch 0 to epoch 1
    settings[5] = notch_b(64, 1024);
    settings[4] = {8'd0, settings[4][23:0]};
    ifm_apply(settings);
    run_until(epoch0 + PERIOD_10MS + 2000);

    // pulses of 10 us at 40% overload the blanker for an epoch, and SET = 0 ends it
    settings[0] = ifm_mode(IFM_BLANK_DIRECT, IFM_NOTCH_AUTO, IFM_GAIN_AUTO, 1, 1);
    settings[5] = notch_b(170, 85);
    ifm_apply(settings);
    fe_pulse_config(10.0, 0.4, 35.0, 0.0, fe_sample_of(sample_now()));
    run_until(epoch0 + 2 * PERIOD_10MS + 2000);
    settings[3] = 32'h0002_1000;
    ifm_apply(settings);
    run_until(epoch0 + 3 * PERIOD_10MS + 2000);
    reg_write(ADDR_MEAS_CTRL, 32'd2);
    run_until(sample_now() + 20000);
    model_read(ADDR_IRQ_STATUS, IRQ_IFM);
    ifm_expect_settings("record");

    front_end_verdict(4, EPOCH_RECORDS);
    most = ifm_events_per_interval(epochs);
    front_end_record(64'(epoch0 + PERIOD_10MS), words, found);
    if (!found) fail("the front-end record of epoch 1 is not in the ring");
    if (found && words[4][47:32] < 16'd2) fail($sformatf("section 1 counted %0d detections while flapping", words[4][47:32]));
    if (ifm_events_of(EVT_TONE_DETECTED) == 0) fail("no tone-detected event");
    if (ifm_events_of(EVT_TONE_CLEARED) == 0) fail("no tone-cleared event");
    if (ifm_events_of(EVT_OVERLOAD_START) == 0) fail("no overload-started event");
    if (ifm_events_of(EVT_OVERLOAD_END) == 0) fail("no overload-ended event");
    expect_all_published(0, sample_now() - 2000);
    expect_all_published(3, sample_now() - 4000);
    $display("test_ifm_top_record: %0d front-end records, %0d mitigation events, at most %0d of a kind per epoch",
             front_end_epochs.size(), ifm_events_seen.size(), most);
  endtask

  // wait until an epoch's records are all allocated or dropped and every allocated one is answered
  task automatic wait_records_settled(input int allocated_before, input int drops_before, input int records);
    logic [31:0] alloc;
    logic [31:0] prod;
    logic [31:0] drops;
    int waited = 0;
    do begin
      repeat (200) @(posedge clk);
      ring_read(0, RING_ALLOC, alloc);
      ring_read(0, RING_PROD, prod);
      ring_read(0, RING_DROPS, drops);
      if (++waited > 400) begin
        fail($sformatf("the epoch's records never settled: %0d allocated, %0d dropped and %0d published since the start, %0d expected",
                       int'(alloc) - allocated_before, int'(drops) - drops_before, prod, records));
        break;
      end
    end while (!((int'(alloc) - allocated_before) + (int'(drops) - drops_before) == records && prod == alloc));
  endtask

  // a 32-slot measurement ring at epochs with the front-end record: the channel records fill it and the front-end
  // record is dropped, then only some slots are free, then a 64-slot ring takes them all
  task automatic test_ifm_top_ring_full();
    ifm_settings_t settings;
    longint epochs[3];
    logic [31:0] status;
    int freed = urandom_range_int(1, 31);
    int records = EPOCH_RECORDS + 1;

    ifm_bring_up();
    ring_setup(0, MEAS_RING, 5);
    ifm_active(1, 0, settings);
    ifm_apply(settings);
    fe_pulse_config(5.0, 0.05, 30.0, 0.2, fe_sample_of(sample_now()));

    // RECORD acts at the bus, so it is in force once the set has come through the unit
    run_until(sample_now() + IFM_LATENCY + 200);

    // the channel records take all 32 slots
    epoch_now(epochs[0]);
    wait_records_settled(0, 0, records);
    ring_drops_expected[0] = 1;
    for (int k = 0; k < EPOCH_RECORDS; k++) check_record(0, k);
    ring_checked[0] = EPOCH_RECORDS;
    ring_expect(0, RING_DROPS, 32'd1, "RING_DROPS after the first epoch");
    if (front_end_at.exists(64'(epochs[0]))) fail("the front-end record of a full ring was written");

    // firmware hands back only some of the slots
    ring_write(0, RING_CONS, 32'(freed));
    epoch_now(epochs[1]);
    wait_records_settled(EPOCH_RECORDS, 1, records);
    ring_drops_expected[0] = 1 + records - freed;
    ring_drop_flag[0] = 1;
    for (int k = 0; k < freed; k++) check_record(0, EPOCH_RECORDS + k);
    ring_checked[0] = EPOCH_RECORDS + freed;
    ring_expect(0, RING_PROD, 32'(EPOCH_RECORDS + freed), "RING_PROD after the second epoch");
    ring_expect(0, RING_DROPS, 32'(ring_drops_expected[0]), "RING_DROPS after the second epoch");
    if (front_end_at.exists(64'(epochs[1]))) fail("the front-end record of a full ring was written");

    // every slot handed back and the ring grown to 64 slots: all records, the first with DROP, and the front-end
    // record last
    ring_write(0, RING_CONS, 32'(EPOCH_RECORDS + freed));
    ring_write(0, RING_CTRL, 32'd0);
    do ring_read(0, RING_STATUS, status); while (status !== 32'h2);
    ring_log2[0] = 6;
    ring_write(0, RING_SIZE, 32'd6);
    ring_write(0, RING_CTRL, 32'd1);
    ring_drop_flag[0] = 1;
    epoch_now(epochs[2]);
    wait_records_settled(EPOCH_RECORDS + freed, ring_drops_expected[0], records);
    ring_drain(0);
    if (ring_compared[0] != EPOCH_RECORDS + freed + records) fail($sformatf("%0d records compared", ring_compared[0]));
    if (!front_end_at.exists(64'(epochs[2]))) fail("the front-end record of the third epoch was not written");
    front_end_verdict(1, -1);
    $display("test_ifm_top_ring_full: epochs at %0d, %0d and %0d, %0d slots freed, %0d records dropped", epochs[0],
             epochs[1], epochs[2], freed, ring_drops_expected[0]);
  endtask

  // steered PPS commands whose edges lie K - 1, K and K + 1 cycles after the arming handshake on the capture
  // timeline, with the time formed from the bus index and slot of the handshake plus L samples, and time marks
  // in every slot, while the mitigation works on a tone and pulses
  task automatic test_ifm_top_pps_leads();
    ifm_settings_t settings;
    longint planned;
    longint bus_index;
    longint slot;
    logic [95:0] commanded;
    logic [31:0] status;
    logic [31:0] qerr;
    longint stamp;
    int error;
    int slots[8] = '{0, 1, 2, 3, 4, 5, 6, 7};

    pps_bring_up();
    ifm_clear_seen();
    ifm_active(0, 0, settings);
    ifm_apply(settings);
    fe_pulse_config(5.0, 0.05, 30.0, 0.2, fe_sample_of(sample_now()));
    fe_tone_config(0, TONE_FREQUENCY, 15.0, 0.0, fe_sample_of(sample_now()));
    pps_reg_write(ADDR_IRQ_ENABLE, IRQ_PPS_BITS);
    pps_mode_apply(PPS_STEERED);
    repeat (20) @(posedge clk);

    for (int round = 0; round < 3; round++) begin
      for (int lead = PPS_LEAD - 1; lead <= PPS_LEAD + 1; lead++) begin
        planned = arming_cycle_after(longint'(cycle) + 40 + longint'(urandom_range_int(0, 7)));
        bus_index = model_fe_index_at(planned);
        slot = planned - bus_slot0(bus_index);
        if (slot < 0 || slot > 7) fail($sformatf("testbench: slot %0d of bus sample %0d", slot, bus_index));
        error = random_error();
        commanded = ((96'(bus_index + IFM_LATENCY) << 3) + 96'(slot + 2 + lead)) << 29;
        commanded = commanded + {{64{error[31]}}, error};
        if (commanded != time_at_edge(planned + longint'(lead), error)) fail("testbench: bus and capture times disagree");
        pps_command(commanded, planned);
        wait_cycle(planned + longint'(lead) + 40);
        pps_expect_status($sformatf("after a lead of %0d cycles from the capture timeline", lead));
        host.read32(17'(ADDR_PPS_STATUS), status);
        host.read32(17'(ADDR_PPS_QERR), qerr);
        if (lead < PPS_LEAD && status[9:8] != 2'b10) fail($sformatf("PPS_STATUS %h after a lead of %0d cycles", status, lead));
        if (lead >= PPS_LEAD && (status[9:8] != 2'b01 || qerr != 32'(error))) begin
          fail($sformatf("PPS_STATUS %h and PPS_QERR %h after a lead of %0d cycles, error %h", status, qerr, lead, error));
        end
        pps_clear_status();
      end
    end

    // time marks in every slot against their true times
    pps_mode_apply(PPS_TIME_MARK);
    repeat (10) @(posedge clk);
    slots.shuffle();
    foreach (slots[k]) begin
      mark_in_slot(slots[k], longint'(cycle) + longint'(urandom_range_int(30, 200)), urandom_range_int(2, 5), stamp);
      repeat (12) @(posedge clk);
      pps_expect_status($sformatf("after a mark in slot %0d", slots[k]));
      pps_clear_status();
    end
    repeat (400) @(posedge clk);
    pps_drain();
    if (marks_bounded < 8) fail($sformatf("only %0d time-mark stamps checked against their marks", marks_bounded));
    pps_verdict("test_ifm_top_pps_leads", 2000);
  endtask

  // APPLY writes around the first epoch of a start: a set that is pending in slot 7 of bus sample E - L - 1
  // reaches epoch E, a later one waits and is taken at once when the epochs stop. The manual gain of each set
  // is read back from the front-end record of E. Each start comes after the set before it has left the unit.
  task automatic test_ifm_top_apply();
    ifm_settings_t settings;
    int distances[$] = '{3, 2, 1, 1, 0, -1, -40};
    int gain_before;
    int gain_after;
    int reaches;
    longint origin;
    longint applied;
    int slot;
    logic [63:0] words[16];
    bit found;

    ifm_bring_up();
    ring_setup(0, MEAS_RING, 7);
    meas_apply(PERIOD_10MS);
    ifm_reset_values(settings);
    settings[0] = ifm_mode(0, 0, IFM_GAIN_MANUAL, 1, 0);
    gain_before = urandom_range_int(200, 300);
    settings[6] = {settings[6][31:12], 12'(gain_before)};
    ifm_apply(settings);
    distances.shuffle();

    // a set taken at once is in flight for L samples, and none may be in flight at an epoch's apply point
    run_until(sample_now() + IFM_LATENCY + 200);

    foreach (distances[k]) begin
      origin = sample_now() + IFM_LATENCY + 300 + longint'(urandom_range_int(0, 200));
      meas_start(origin);
      do gain_after = urandom_range_int(64, 1024); while (gain_after == gain_before);
      settings[6] = {settings[6][31:12], 12'(gain_after)};
      ifm_write_settings(settings);

      // slots 0 to 3 only in sample E - L - 1: the model takes a write's sample, not its cycle
      applied = origin - IFM_LATENCY - distances[k];
      slot = distances[k] == 1 ? urandom_range_int(0, 3) : urandom_range_int(0, 7);
      reaches = int'(distances[k] >= 1);
      host.set_delays(0, 0);
      wait_sample(applied - 20);
      timed_write_planned(ADDR_IFM_CTRL, IFM_APPLY, bus_slot0(applied) + longint'(slot));
      host.set_delays(1, 1);
      // PENDING right after the APPLY, except where the set may be taken during the read
      if (distances[k] != 1) model_read(ADDR_IFM_CTRL, 32'hffff_ffff);
      run_until(origin + 200);
      reg_write(ADDR_MEAS_CTRL, 32'd2);
      run_until(sample_now() + IFM_LATENCY + 200);
      ifm_expect_settings($sformatf("after an APPLY %0d samples before E - L", distances[k]));
      model_read(ADDR_IFM_GAIN_NOW, 32'hffff_ffff);

      front_end_record(64'(origin), words, found);
      if (!found) begin
        fail($sformatf("no front-end record at epoch %0d", origin));
      end else if (int'(words[7][11:0]) != (reaches ? gain_after : gain_before)) begin
        fail($sformatf("APPLY in slot %0d of bus sample E - L - %0d: epoch %0d made with gain %0d, expected %0d", slot,
                       distances[k], origin, words[7][11:0], reaches ? gain_after : gain_before));
      end
      gain_before = gain_after;
    end
    front_end_verdict(distances.size(), EPOCH_RECORDS);
    expect_all_published(0, sample_now() - 2000);
    $display("test_ifm_top_apply: %0d starts, APPLY at distances %p from E - L", distances.size(), distances);
  endtask

  // a reset in the middle of register traffic with every stage on and epochs running, an access in the first
  // cycle after it, the reset values of the block, and the records of an epoch after it
  task automatic test_ifm_top_reset();
    ifm_settings_t settings;
    ifm_settings_t reset_settings;
    longint epoch;

    ifm_bring_up();
    ring_setup(0, MEAS_RING, 6);
    ring_setup(3, EVENT_RING, 5);
    ifm_active(1, 1, settings);
    ifm_apply(settings);
    fe_pulse_config(5.0, 0.05, 30.0, 0.2, fe_sample_of(sample_now()));
    fe_tone_config(0, TONE_FREQUENCY, 15.0, 0.0, fe_sample_of(sample_now()));
    meas_apply(PERIOD_10MS);
    epoch = sample_now() + IFM_LATENCY + 500;
    meas_start(epoch);
    run_until(epoch + 3000 + longint'(urandom_range_int(0, 3000)));

    fork
      begin
        /* verilator lint_off UNUSEDSIGNAL */
        axil_access_t ignored;
        /* verilator lint_on UNUSEDSIGNAL */
        host.set_delays(2, 2);
        host.write(17'(ADDR_IFM_BLANK_WINDOW), $urandom, 4'hf, ignored);
        host.write(17'(ADDR_IFM_CTRL), IFM_APPLY, 4'hf, ignored);
      end
      begin
        repeat (urandom_range_int(0, 6)) @(posedge clk);
        reset_for(urandom_range_int(2, 10));
      end
    join
    model_reset();
    model_regs_reset(ENGINES);
    model_fe_release(release_edge);
    memory.clear();
    ifm_clear_seen();

    // the first access after reset, then every register of the block at its reset value
    host.set_delays(0, 0);
    model_read(ADDR_IFM_MODE, 32'hffff_ffff);
    ifm_reset_values(reset_settings);
    foreach (reset_settings[k]) expect_register(ifm_addresses[k], reset_settings[k], 32'hffff_ffff, "after reset");
    ifm_expect_settings("after reset");
    ifm_expect_live("after reset", 1);
    expect_register(ADDR_IRQ_STATUS, 32'd0, IRQ_IFM, "IRQ_STATUS.IFM after reset");

    // the block runs again from its reset state
    wait_aligned();
    host.set_delays(1, 1);
    ring_setup(0, MEAS_RING, 6);
    ring_setup(3, EVENT_RING, 5);
    ifm_active(1, 1, settings);
    ifm_apply(settings);
    epoch = sample_now() + IFM_LATENCY + 500;
    meas_start(epoch);
    run_until(epoch + 2000);
    reg_write(ADDR_MEAS_CTRL, 32'd2);
    run_until(sample_now() + 5000);
    ifm_expect_settings("after the restart");
    if (ring_compared[0] != EPOCH_RECORDS + 1) fail($sformatf("%0d measurement records after reset", ring_compared[0]));
    front_end_verdict(1, EPOCH_RECORDS);
    expect_all_published(0, sample_now() - 2000);
    foreach (ifm_unused[k]) begin
      model_read(ifm_unused[k], 32'hffff_ffff);
      model_write(ifm_unused[k], $urandom, 4'hf);
    end
    $display("test_ifm_top_reset: epoch %0d after reset, %0d event records", epoch, ring_compared[3]);
  endtask

`ifndef TB_COVERAGE_SUBSET
  // C/N0 of a channel's full dumps that start in a range of samples, in dB-Hz, and how many there were
  function automatic real chan_cn0_between(input int channel, input longint first, input longint last, output int runs);
    int sum = 0;
    runs = 0;
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel != channel || chan_dumps[k].length < 200000) continue;
      if (chan_dumps[k].first < longint'(first) || chan_dumps[k].first >= longint'(last)) continue;
      sum += int'(chan_dumps[k].loop_word[9:0]);
      runs++;
    end
    return real'(sum) / real'(runs > 0 ? runs : 1) / 16.0;
  endfunction

  function automatic void print_lock(input int channel, input string what, input longint onset);
    int runs_before;
    int runs_after;
    real cn0_before = chan_cn0_between(channel, onset - longint'(6.0 * EPOCH_SAMPLES), onset, runs_before);
    real cn0_after = chan_cn0_between(channel, onset, onset + longint'(12.0 * EPOCH_SAMPLES), runs_after);
    $display("ifm_lock_tone: %s at %0d: C/N0 %0.2f dB-Hz over %0d runs before, %0.2f dB-Hz over %0d runs after; %0d code and %0d phase losses",
             what, onset, cn0_before, runs_before, cn0_after, runs_after, chan_event_count(channel, EVT_CODE_UNLOCK),
             chan_event_count(channel, EVT_PHASE_UNLOCK));
  endfunction

  // An E1 channel at 45 dB-Hz with its loops closed keeps code and phase lock through the onset of a +15 dB tone
  // at 1.023 MHz with the notch automatic. The notch is then turned off with the tone still present, and the
  // channel must lose lock. The test passes only when both happen.
  task automatic test_ifm_lock_tone();
    ifm_settings_t settings;
    int channel = urandom_range_int(0, 31);
    real doppler = real'(urandom_range_int(-3000, 3000));
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    logic [31:0] words[10];
    longint start;
    longint locked;
    longint onset;
    longint notch_off;
    int sat;
    int losses_with_notch;
    bit lost;

    chan_bring_up(8);
    ifm_clear_seen();
    ifm_active(0, 0, settings);
    settings[0] = ifm_mode(0, IFM_NOTCH_AUTO, IFM_GAIN_AUTO, 0, 0);
    ifm_apply(settings);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 45.0, doppler, start, 30.0 + real'(urandom_range_int(0, 200)));
    chan_loop(0, 0, doppler, words);
    chan_shadow(channel, chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 0), SPACING_BJ,
                32'd0, words);
    chan_start(channel, sat, 0, 0.0, doppler, start);

    // both locks, then eight dumps
    do chan_run_until(sample_now() + longint'(2.0 * EPOCH_SAMPLES));
    while ((chan_event_index(channel, EVT_CODE_LOCK) < 0 || chan_event_index(channel, EVT_PHASE_LOCK) < 0) &&
           sample_now() < start + longint'(60.0 * EPOCH_SAMPLES));
    if (chan_event_index(channel, EVT_CODE_LOCK) < 0 || chan_event_index(channel, EVT_PHASE_LOCK) < 0) begin
      fail("no code and phase lock within 60 dumps before the tone");
    end
    locked = sample_now();
    chan_run_until(locked + longint'(8.0 * EPOCH_SAMPLES));

    // the tone's onset with the notch automatic: lock holds for 20 dumps
    onset = sample_now() + 1000;
    fe_tone_config(0, TONE_FREQUENCY, 15.0, 0.0, fe_sample_of(onset));
    chan_run_until(onset + longint'(20.0 * EPOCH_SAMPLES));
    losses_with_notch = chan_event_count(channel, EVT_CODE_UNLOCK) + chan_event_count(channel, EVT_PHASE_UNLOCK);
    print_lock(channel, "tone onset with the notch automatic", onset);
    expect_register(channel_register(channel, CH_STATUS), CH_CODE_LOCK | CH_PHASE_LOCK, CH_CODE_LOCK | CH_PHASE_LOCK,
                    "CH_STATUS lock bits with the notch automatic");
    if (losses_with_notch != 0) fail($sformatf("%0d lock losses through the onset with the notch automatic", losses_with_notch));

    // the notch off with the tone present: lock is lost within 20 dumps
    settings[0] = ifm_mode(0, 0, IFM_GAIN_AUTO, 0, 0);
    ifm_apply(settings);
    notch_off = sample_now();
    lost = 0;
    do begin
      chan_run_until(sample_now() + longint'(2.0 * EPOCH_SAMPLES));
      lost = chan_event_count(channel, EVT_CODE_UNLOCK) + chan_event_count(channel, EVT_PHASE_UNLOCK) > losses_with_notch;
    end while (!lost && sample_now() < notch_off + longint'(20.0 * EPOCH_SAMPLES));
    print_lock(channel, "notch turned off with the tone present", notch_off);
    if (!lost) fail("lock held with the notch off and a +15 dB tone");
    chan_finish(60000);
  endtask

  // sync slew requests as dm_regs sees them: the sample and cycle of each arrival, its channel, the handshakes,
  // and the latest feed beat of every channel
  longint slew_arrival_sample[$];
  longint slew_arrival_cycle[$];
  int slew_arrival_channel[$];
  longint slew_taken_sample[$];
  int slew_taken_channel[$];
  longint feed_cycle[32];

  // A request is examined in the cycle after the eight of its sample, so one that rises in cycle t is first
  // examined for the sample that cycle t - 9 lies in, plus one.
  task automatic watch_sync_slews();
    foreach (feed_cycle[k]) feed_cycle[k] = -1;
    // a gate netlist has none of these nets, and its tests never slew
`ifndef TB_NETLIST
    fork
      forever begin
        bit valid_before = 0;
        bit ready_before = 0;
        forever begin
          @(negedge clk);
          if (dut.feed_valid) feed_cycle[dut.feed_channel] = longint'(cycle);
          if (dut.sync_slew_valid && (!valid_before || ready_before)) begin
            longint arrival = model_fe_index_at(longint'(cycle) - 9) + 1;
            slew_arrival_sample.push_back(arrival);
            slew_arrival_cycle.push_back(longint'(cycle));
            slew_arrival_channel.push_back(int'(dut.sync_slew_channel));
            model_sync_slew_arrival(arrival);
          end
          if (dut.sync_slew_valid && dut.sync_slew_ready) begin
            slew_taken_sample.push_back(model_fe_index_at(longint'(cycle) - 9));
            slew_taken_channel.push_back(int'(dut.sync_slew_channel));
          end
          valid_before = dut.sync_slew_valid;
          ready_before = dut.sync_slew_ready;
        end
      end
    join_none
`endif
  endtask

  function automatic int first_arrival_at(input int channel);
    foreach (slew_arrival_channel[k]) if (slew_arrival_channel[k] == channel) return k;
    return -1;
  endfunction

  function automatic longint first_taken(input int channel);
    foreach (slew_taken_channel[k]) if (slew_taken_channel[k] == channel) return slew_taken_sample[k];
    return -1;
  endfunction

  function automatic int handshakes_of(input int channel);
    int count = 0;
    foreach (slew_taken_channel[k]) count += int'(slew_taken_channel[k] == channel);
    return count;
  endfunction

  // first samples of a channel's slewed dumps from an index on
  function automatic void slewed_dumps_from(input int channel, input longint index, output longint firsts[$]);
    firsts.delete();
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel && longint'(chan_dumps[k].first) >= index &&
          (chan_dumps[k].header & 64'(DUMP_SLEWED)) != 0) begin
        firsts.push_back(longint'(chan_dumps[k].first));
      end
    end
  endfunction

  function automatic longint dump_after(input int channel, input longint boundary);
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel && longint'(chan_dumps[k].first) > boundary) begin
        return longint'(chan_dumps[k].first);
      end
    end
    return -1;
  endfunction

  // The request rises this many cycles after the feed beat that loads it in the block as built. The test places
  // its firmware SLEW from it and then fails unless the request arrived in the sample it planned for.
  localparam longint SLEW_RISE_CYCLES = 11;

  // An idle slave takes a write presented at the next falling edge, so a write started at the falling edge of
  // cycle t has the sample index of cycle t + 1. The sample before a request's first examination can begin a
  // cycle after its feed beat, which leaves no time for the margin of write_in_sample.
  task automatic chan_command_at_once(input int channel, input int command, input longint planned);
    longint index;
    while (model_fe_index_at(longint'(cycle) + 1) < planned) @(negedge clk);
    if (model_fe_index_at(longint'(cycle) + 1) != planned) fail($sformatf("testbench: sample %0d passed", planned));
    command_write(channel_register(channel, CH_CMD), 32'(command), index);
    model_chan_command(channel, command);
    if (index != planned) fail($sformatf("testbench: the write landed in sample %0d, planned %0d", index, planned));
  endtask

  localparam int ORDERS = 3;
  localparam int ORDER_SYNC_FIRST = 2;

  // Design review row I1 at the sync slew. A firmware SLEW of a channel is written in the sample before its sync
  // request is first examined, in that sample, or in the sample after it. Before and in the same sample the
  // request waits until the SLEW has applied and is sent at that boundary, so both slews apply one boundary
  // apart. After it the request is sent at once and the SLEW replaces it in the engine. The firmware SLEW moves
  // nothing, so every check dump misses its code count and the channel returns to SEARCH.
  task automatic test_ifm_top_slew_sync();
    localparam int USED = 4;
    string order_name[ORDERS] = '{"SLEW first", "same sample", "sync first"};
    int order_offset[ORDERS] = '{-1, 0, 1};
    int channels[USED];
    int sats[USED];
    int order_of[USED];
    longint beat_seen[USED];
    int channel_of[ORDERS];
    longint beat[ORDERS];
    longint planned[ORDERS];
    longint written[ORDERS];
    longint applied[ORDERS];
    longint arrival[ORDERS];
    longint rise[ORDERS];
    longint taken[ORDERS];
    longint index;
    longint limit;
    longint next_drain;
    longint settled;
    int placed = 0;
    int arrived = 0;
    int handshakes;

    chan_bring_up(10);
    host.set_delays(0, 0);
    reg_write(ADDR_SYNC_CFG, 32'h0000_0104);
    model_sync_slew_arrival(0);
    watch_sync_slews();

    // four channels a quarter of an epoch apart, each started a whole number of code periods off
    foreach (channels[k]) begin
      bit repeated;
      do begin
        channels[k] = urandom_range_int(0, 31);
        repeated = 0;
        for (int j = 0; j < k; j++) repeated |= channels[j] == channels[k];
      end while (repeated);
    end
    index = sample_now() + 8000;
    foreach (channels[k]) begin
      real doppler = real'(urandom_range_int(-2000, 2000));
      int pilot_slot = urandom_range_int(0, 99);
      int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
      logic [31:0] words[10];
      sats[k] = add_e1_before_epoch(data_slot, pilot_slot, 48.0, doppler, index, 40.0 + 1023.0 * real'(k));
      chan_loop(0, 0, doppler, words);
      chan_shadow(channels[k], chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 0), SPACING_BJ,
                  32'd0, words);
      channel_write(channels[k], CH_SLEW_FRAC, 32'd0);
      channel_write(channels[k], CH_SLEW_CHIPS, 32'd0);
      chan_start(channels[k], sats[k], 0, real'(urandom_range_int(1, 24) * E1_CHIPS), doppler, index);
      order_of[k] = -1;
      beat_seen[k] = -1;
    end
    foreach (channel_of[order]) begin
      channel_of[order] = -1;
      arrival[order] = -1;
    end

    // at the feed beat that loads a request, the firmware SLEW goes into the sample of the first order that can
    // still be reached
    limit = index + longint'(85.0 * EPOCH_SAMPLES);
    next_drain = sample_now() + 20000;
    while (arrived < ORDERS && sample_now() < limit) begin
      foreach (channels[k]) begin
        int channel = channels[k];
        if (feed_cycle[channel] != beat_seen[k]) begin
          beat_seen[k] = feed_cycle[channel];
          if (order_of[k] < 0 && model_sync_request_unseen() == channel) begin
            longint first = model_fe_index_at(feed_cycle[channel] + SLEW_RISE_CYCLES - 9) + 1;
            for (int order = 0; order < ORDERS && order_of[k] < 0; order++) begin
              longint sample = first + longint'(order_offset[order]);
              if (channel_of[order] < 0 && model_fe_index_at(longint'(cycle) + 1) <= sample) begin
                order_of[k] = order;
                channel_of[order] = channel;
                beat[order] = feed_cycle[channel];
                planned[order] = first;
                written[order] = sample;
                chan_command_at_once(channel, CMD_SLEW, written[order]);
                applied[order] = model_next_boundary(channel);
                placed++;
              end
            end
          end
        end
        if (order_of[k] >= 0 && first_arrival_at(channel) >= 0 && arrival[order_of[k]] < 0) begin
          arrival[order_of[k]] = slew_arrival_sample[first_arrival_at(channel)];
          rise[order_of[k]] = slew_arrival_cycle[first_arrival_at(channel)];
          arrived++;
        end
      end
      @(negedge clk);

      // ring reads stay clear of the beats
      if (sample_now() >= next_drain) begin
        bit near = 0;
        foreach (channels[k]) begin
          longint boundary = model_next_boundary(channels[k]);
          near |= boundary >= sample_now() && boundary < sample_now() + 3000;
        end
        if (!near) begin
          drain_all();
          next_drain = sample_now() + 20000;
        end
      end
    end
    if (arrived < ORDERS) begin
      foreach (channels[k]) chan_print_dumps(channels[k]);
      fail($sformatf("%0d of %0d orders placed and %0d requests arrived within 85 dumps", placed, ORDERS, arrived));
    end

    // the slews of every order apply, and the check dumps after them are fed
    settled = 0;
    foreach (applied[order]) if (applied[order] > settled) settled = applied[order];
    chan_run_until(settled + longint'(2.5 * EPOCH_SAMPLES));

    handshakes = slew_taken_sample.size();
    if (handshakes != model_sync_slews()) begin
      fail($sformatf("%0d sync slew handshakes, model %0d", handshakes, model_sync_slews()));
    end
    for (int order = 0; order < ORDERS; order++) begin
      int channel = channel_of[order];
      longint firsts[$];
      longint expected[$];
      taken[order] = first_taken(channel);
      $display("ifm_top_slew_sync: %s on channel %0d, feed beat in cycle %0d, request rose in cycle %0d",
               order_name[order], channel, beat[order], rise[order]);
      $display("ifm_top_slew_sync: %s on channel %0d, request planned for %0d, arrived %0d",
               order_name[order], channel, planned[order], arrival[order]);
      $display("ifm_top_slew_sync: %s on channel %0d, firmware SLEW in %0d, due at %0d, request taken %0d",
               order_name[order], channel, written[order], applied[order], taken[order]);
      chan_print_dumps(channel);

      // the case itself
      if (arrival[order] != planned[order]) begin
        fail($sformatf("%s: the request of channel %0d arrived for sample %0d, the SLEW was placed for %0d%s",
                       order_name[order], channel, arrival[order], planned[order], ", so the order was not reached"));
      end
      if (written[order] - arrival[order] != longint'(order_offset[order])) begin
        fail($sformatf("%s: channel %0d SLEW in %0d, request in %0d", order_name[order], channel, written[order],
                       arrival[order]));
      end
      if (applied[order] < written[order] + 64) begin
        fail($sformatf("testbench: the SLEW of channel %0d in %0d is due at %0d", channel, written[order],
                       applied[order]));
      end

      // one handshake: at once when the SLEW comes after, else at the boundary where the SLEW applied
      if (handshakes_of(channel) != 1) fail($sformatf("%s: %0d handshakes for channel %0d", order_name[order],
                                                      handshakes_of(channel), channel));
      if (order == ORDER_SYNC_FIRST ? taken[order] != arrival[order] :
          taken[order] != applied[order] && taken[order] != applied[order] + 1) begin
        fail($sformatf("%s: channel %0d request arrived %0d, firmware SLEW in %0d due at %0d, taken in %0d",
                       order_name[order], channel, arrival[order], written[order], applied[order], taken[order]));
      end

      // slewed dumps: the firmware SLEW at its boundary, and the sync slew at the next one unless it was replaced
      expected.push_back(applied[order]);
      if (order != ORDER_SYNC_FIRST) expected.push_back(dump_after(channel, applied[order]));
      slewed_dumps_from(channel, arrival[order], firsts);
      if (firsts != expected) fail($sformatf("%s: slewed dumps of channel %0d from %0d start at %p, expected %p",
                                             order_name[order], channel, arrival[order], firsts, expected));
    end

    for (int order = 0; order < ORDERS; order++) begin
      int channel = channel_of[order];
      logic [31:0] status;
      wait_sample(model_next_boundary(channel) - longint'(EPOCH_SAMPLES / 2.0));
      host.read32(17'(channel_register(channel, CH_SYNC_STATUS)), status);
      if (status[15:0] !== 16'(model_sync_status(channel))) begin
        fail($sformatf("channel %0d CH_SYNC_STATUS %h, model %h", channel, status[15:0],
                       16'(model_sync_status(channel))));
      end
      if (model_sync_status(channel) % 8 != 0 || chan_event_index(channel, EVT_SYNC_GAINED) >= 0) begin
        fail($sformatf("channel %0d gained sync, or the model is not in SEARCH (%h)", channel,
                       16'(model_sync_status(channel))));
      end
    end
    chan_finish(300000);
    for (int order = 0; order < ORDERS; order++) begin
      $display("test_ifm_top_slew_sync: %s on channel %0d, request %0d, firmware SLEW %0d, taken %0d, SLEW due %0d",
               order_name[order], channel_of[order], arrival[order], written[order], taken[order], applied[order]);
    end
    $display("test_ifm_top_slew_sync: %0d handshakes", handshakes);
  endtask
`endif

  task automatic run_ifm_test(input string name);
    case (name)
      "ifm_top_bypass": test_ifm_top_bypass();
      "ifm_top_active": test_ifm_top_active();
      "ifm_top_record": test_ifm_top_record();
      "ifm_top_ring_full": test_ifm_top_ring_full();
      "ifm_top_pps_leads": test_ifm_top_pps_leads();
      "ifm_top_apply": test_ifm_top_apply();
      "ifm_top_reset": test_ifm_top_reset();
`ifndef TB_COVERAGE_SUBSET
      "ifm_lock_tone": test_ifm_lock_tone();
      "ifm_top_slew_sync": test_ifm_top_slew_sync();
`endif
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

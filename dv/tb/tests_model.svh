  import "DPI-C" function int model_status_read_ok(input int address, input int data, input longint index);

  localparam int IRQ_UNIT_BITS = 'h1c_0000;
  localparam int MODEL_SATELLITES = 12;
  localparam int MODEL_GPS_SATELLITES = 2;

  // every read of CH_BJ_STATUS, CH_SYNC_STATUS and IRQ_STATUS against the model, at the sample of its address
  // handshake, in every test
  typedef struct {
    logic [16:0] address;
    longint index;
  } status_read_t;

  status_read_t status_reads[$];
  int status_reads_compared;
  int status_reads_irq;

  always @(posedge clk) begin
    status_read_t read;
    int verdict;
    if (!rst_n) begin
      status_reads.delete();
    end else begin
      if (s_axil_rvalid && s_axil_rready && status_reads.size() != 0) begin
        read = status_reads.pop_front();
        verdict = model_status_read_ok(int'(read.address), int'(s_axil_rdata), read.index);
        if (verdict == 0) begin
          fail($sformatf("read of %h at sample %0d gave %h, which the model never held within UPDATE_LEAD",
                         read.address, read.index, s_axil_rdata));
        end
        if (verdict == 1) status_reads_compared++;
        if (verdict == 1 && int'(read.address) == ADDR_IRQ_STATUS) status_reads_irq++;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        read.address = s_axil_araddr;
        read.index = model_fe_index_at(longint'(cycle));
        status_reads.push_back(read);
      end
    end
  end

  // reads of the unit status words of some channels and of IRQ_STATUS, at random and just after the boundaries
  // of one channel, where the feed beat of the dump may not have come yet
  bit status_reader_on;

  task automatic status_reader(input int channels[$], input int paced_channel);
    longint paced = -1;
    logic [31:0] ignored;
    while (status_reader_on) begin
      longint boundary = model_next_boundary(paced_channel);
      if (boundary > 0 && boundary != paced && boundary < sample_now() + 3000) begin
        paced = boundary;
        wait_sample(boundary + longint'(urandom_range_int(0, 40)));
      end else begin
        repeat (urandom_range_int(2000, 20000)) @(posedge clk);
      end
      if (!status_reader_on) break;
      host.read32(17'(channel_register(channels[urandom_range_int(0, channels.size() - 1)], CH_BJ_STATUS)), ignored);
      host.read32(17'(channel_register(channels[urandom_range_int(0, channels.size() - 1)], CH_SYNC_STATUS)), ignored);
      host.read32(17'(ADDR_IRQ_STATUS), ignored);
    end
  endtask

  // four bump-jump channels started half a chip early that request a -0.5 chip jump on their first full dump, with
  // the status words and IRQ_STATUS read all along, right after boundaries among them, and a clear of BJ_JUMP once
  // it has settled
  task automatic test_model_status();
    int channels[4];
    int order[32];
    int reads[$];
    real doppler = real'(urandom_range_int(-3000, 3000));
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    logic [31:0] words[10];
    longint start;
    longint jump_boundary[4];
    longint last_boundary = 0;
    logic [31:0] status;
    int sat;
    chan_dump_t found;

    chan_bring_up(9);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 46.0, doppler, start, 30.0);
    foreach (order[k]) order[k] = k;
    for (int k = 31; k > 0; k--) begin
      int other = urandom_range_int(0, k);
      int kept = order[k];
      order[k] = order[other];
      order[other] = kept;
    end
    host.set_delays(0, 0);
    foreach (channels[k]) begin
      channels[k] = order[k];
      chan_loop(0, 1, doppler, words);
      chan_shadow(channels[k], chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 1), SPACING_BJ,
                  chan_bj(1, 1, 0, 0), words);
      chan_start(channels[k], sat, 0, 0.5, doppler, start);
      reads.push_back(channels[k]);
    end
    host.set_delays(1, 1);

    status_reads_compared = 0;
    status_reads_irq = 0;
    status_reader_on = 1;
    fork
      status_reader(reads, channels[0]);
    join_none

    // the request from the first full dump leaves with its update, which applies where the third dump ends
    wait_sample(start + 10);
    foreach (channels[k]) begin
      jump_boundary[k] = model_boundary_after(channels[k], 3);
      if (jump_boundary[k] > last_boundary) last_boundary = jump_boundary[k];
    end
    chan_run_until(last_boundary + 20000);
    reg_write(ADDR_IRQ_STATUS, IRQ_BJ_JUMP);
    expect_register(ADDR_IRQ_STATUS, 32'd0, IRQ_BJ_JUMP, "IRQ_STATUS.BJ_JUMP after its clear");
    chan_run_until(last_boundary + 60000);
    status_reader_on = 0;
    repeat (3000) @(posedge clk);

    foreach (channels[k]) begin
      if (chan_event_count(channels[k], EVT_BJ_JUMP) != 1) begin
        fail($sformatf("channel %0d made %0d jump requests", channels[k], chan_event_count(channels[k], EVT_BJ_JUMP)));
      end
      if (chan_dumps_with(channels[k], DUMP_JUMPED | DUMP_PARTIAL, found) != 1 ||
          found.first != longint'(jump_boundary[k])) begin
        chan_print_dumps(channels[k]);
        fail($sformatf("channel %0d: no single jumped dump at %0d", channels[k], jump_boundary[k]));
      end
      // the jump has shown, so the freeze is over with one request of -0.5 chip
      host.read32(17'(channel_register(channels[k], CH_BJ_STATUS)), status);
      if (status[15:0] !== 16'(model_bj_status(channels[k])) || status[15:0] !== 16'h0120) begin
        fail($sformatf("channel %0d CH_BJ_STATUS %h, model %h, expected 0120", channels[k], status[15:0],
                       16'(model_bj_status(channels[k]))));
      end
    end
    expect_register(ADDR_IRQ_STATUS, 32'd0, IRQ_UNIT_BITS, "IRQ_STATUS bits 18 to 20 at the end");
    if (status_reads_compared < 150 || status_reads_irq < 50) begin
      fail($sformatf("only %0d status reads compared, %0d of IRQ_STATUS", status_reads_compared, status_reads_irq));
    end
    chan_finish(60000);
    $display("test_model_status: channels %0d %0d %0d %0d jumped at %0d to %0d, %0d status reads compared (%0d of IRQ_STATUS)",
             channels[0], channels[1], channels[2], channels[3], jump_boundary[0], last_boundary, status_reads_compared,
             status_reads_irq);
  endtask

  // twelve satellites, ten E1 and two GPS, each on a channel of its own across the four engines, with closed
  // loops and a measurement epoch: every dump and measurement record against the model, the latched code phases
  // replayed from the dumps
  task automatic test_model_twelve();
    int sats[MODEL_SATELLITES];
    real dopplers[MODEL_SATELLITES];
    int channels[MODEL_SATELLITES];
    logic [31:0] words[10];
    longint start;
    longint epoch0;
    int gps_dumps = 0;
    int e1_dumps = 0;

    chan_bring_up(8);
    ring_setup(0, MEAS_RING, 7);
    start = sample_now() + 6000;
    for (int k = 0; k < MODEL_SATELLITES; k++) begin
      dopplers[k] = real'(urandom_range_int(-4000, 4000));
      if (k < MODEL_SATELLITES - MODEL_GPS_SATELLITES) begin
        sats[k] = add_e1_before_epoch(10 + k, 60 + k, real'(urandom_range_int(40, 48)), dopplers[k], start,
                                      5.0 + real'(urandom_range_int(0, 3000)));
      end else begin
        sats[k] = add_gps_before_epoch(GPS_BASE + k, real'(urandom_range_int(42, 48)), dopplers[k], start,
                                       5.0 + real'(urandom_range_int(0, 900)));
      end
    end

    // three channels on each engine
    foreach (channels[k]) channels[k] = 8 * (k % 4) + 2 * (k / 4) + urandom_range_int(0, 1);
    host.set_delays(0, 0);
    foreach (channels[k]) begin
      int s = k;
      bit gps = s >= MODEL_SATELLITES - MODEL_GPS_SATELLITES;
      int pilot = gps ? GPS_BASE + s : 60 + s;
      int data = gps ? GPS_BASE + s : 10 + s;
      chan_loop(gps, 0, dopplers[s], words);
      chan_shadow(channels[k], chan_mode(gps ? REPLICA_BPSK : REPLICA_CBOC_MINUS, gps ? REPLICA_BPSK : REPLICA_CBOC_PLUS,
                                         pilot, data, 0), gps ? 32'h8000_4000 : SPACING_BJ, 32'd0, words);
      chan_start(channels[k], sats[s], gps, 0.0, dopplers[s], start);
    end
    host.set_delays(1, 1);
    wait_sample(start + 1);
    foreach (channels[k]) begin
        if (model_channel_running(channels[k]) != 1) fail($sformatf("model channel %0d is not running", channels[k]));
    end

    // the epoch in the START integrations, then on past the first full E1 dumps and their loop runs
    meas_apply(PERIOD_10MS);
    epoch0 = start + 20000 + longint'(urandom_range_int(0, 20000));
    meas_start(epoch0);
    wait_sample(epoch0 + 2);
    reg_write(ADDR_MEAS_CTRL, 32'd2);
    chan_run_until(start + longint'(1.8 * EPOCH_SAMPLES) + 20000);

    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].header[30]) gps_dumps++;
      else e1_dumps++;
    end
    foreach (channels[k]) begin
      if (chan_dump_count(channels[k]) < (k >= MODEL_SATELLITES - MODEL_GPS_SATELLITES ? 6 : 2)) begin
        fail($sformatf("channel %0d published %0d dumps", channels[k], chan_dump_count(channels[k])));
      end
    end
    if (model_meas_epoch() != 0) fail($sformatf("the model took %0d epochs", model_meas_epoch() + 1));
    if (ring_compared[0] != EPOCH_RECORDS) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    expect_all_published(0, sample_now() - 2000);
    replay_check(MODEL_SATELLITES);
    chan_finish(60000);
    $display("test_model_twelve: %0d E1 and %0d GPS dumps, %0d measurement records, epochs from %0d",
             e1_dumps, gps_dumps, ring_compared[0], epoch0);
  endtask

  // indices in chan_dumps of one channel's published dumps, in order
  function automatic void model_channel_dumps(input int channel, output int found[$]);
    found.delete();
    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].channel == channel) found.push_back(k);
    end
  endfunction

  // Four channels on one E1 satellite, each with its own code-count offset, reach secondary-code sync. Each
  // then takes BJ_ENABLE through the shadow set with a PASS count that puts its verification pass on the beat
  // of the dump that closes one of its symbol records, so dm_bj and dm_sync both make a record from that beat.
  // The memory takes no write for six dumps around the earliest of those beats. Every record is compared with
  // the model, which predicts neither a drop at dm_sync's queue nor one at dm_dma's.
  task automatic test_model_sync_stall();
    int channels[4];
    int order[32];
    int reads[$];
    int offsets[4];
    longint target[4];
    bit applied[4];
    real doppler = real'(urandom_range_int(-2000, 2000));
    int pilot_slot = urandom_range_int(0, 99);
    int data_slot = (pilot_slot + urandom_range_int(1, 99)) % 100;
    logic [31:0] words[10];
    logic [31:0] status;
    longint start;
    longint stall_from;
    longint stall_to;
    longint index;
    int sat;
    int synced;
    int symbols;
    int agree;
    int left;
    int met = 0;

    chan_bring_up(10);
    reg_write(ADDR_SYNC_CFG, 32'h0000_0104);
    start = sample_now() + 3000;
    sat = add_e1_before_epoch(data_slot, pilot_slot, 48.0, doppler, start, 40.0);
    foreach (order[k]) order[k] = k;
    for (int k = 31; k > 0; k--) begin
      int other = urandom_range_int(0, k);
      int kept = order[k];
      order[k] = order[other];
      order[other] = kept;
    end
    chan_loop(0, 1, doppler, words);
    words[0] = (words[0] & ~32'h0f00_000c) | 32'h4 | (32'd1 << 24);
    words[7] = 32'd120 | (32'd1 << 8) | (32'd8 << 12) | (32'd154 << 16) | (32'd1 << 24) | (32'd8 << 28);
    host.set_delays(0, 0);
    foreach (channels[k]) begin
      channels[k] = order[k];
      offsets[k] = 1 + (order[4 + k] % 24);
      chan_shadow(channels[k], chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 0), SPACING_BJ,
                  32'd0, words);
      chan_start(channels[k], sat, 0, real'(offsets[k] * E1_CHIPS), doppler, start);
      reads.push_back(channels[k]);
      applied[k] = 0;
    end
    host.set_delays(1, 1);
    status_reads_compared = 0;
    status_reads_irq = 0;
    status_reader_on = 1;
    fork
      status_reader(reads, channels[0]);
    join_none

    // sync on every channel
    do begin
      chan_run_until(sample_now() + longint'(10.0 * EPOCH_SAMPLES));
      synced = 0;
      foreach (channels[k]) synced += int'(chan_event_index(channels[k], EVT_SYNC_GAINED) >= 0);
      $display("model_sync_stall: %0d of 4 channels synced by sample %0d", synced, sample_now());
    end while (synced < 4 && sample_now() < start + longint'(110.0 * EPOCH_SAMPLES));
    if (synced < 4) begin
      foreach (channels[k]) $display("channel %0d: CH_SYNC_STATUS %h in the model", channels[k],
                                     16'(model_sync_status(channels[k])));
      fail($sformatf("only %0d of 4 channels synced within 110 dumps", synced));
    end

    // BJ_ENABLE in mid-dump, once every finished dump is published. The dump that ends at the apply boundary is
    // the first decision, and the MODE_APPLIED dump after it clears the run, so PASS p >= 2 passes on the p-th
    // dump after the apply boundary. Symbols start with the dump after the one that gained sync, and a record
    // closes with every sixteenth.
    do begin
      int dumps[$];
      int gained;
      int last;
      wait_sample(model_next_boundary(channels[0]) + 40000);
      drain_all();
      chan_scan();
      foreach (channels[k]) begin
        if (applied[k]) continue;
        model_channel_dumps(channels[k], dumps);
        last = dumps.size() - 1;
        gained = -1;
        foreach (chan_records[r]) begin
          if (chan_records[r].kind != 4 || chan_records[r].channel != channels[k] || chan_records[r].code != EVT_SYNC_GAINED) continue;
          foreach (dumps[d]) if (chan_dumps[dumps[d]].first == chan_records[r].index) gained = d;
        end
        if (gained < 0) fail($sformatf("channel %0d: no published dump at its sync", channels[k]));
        if (longint'(chan_dumps[dumps[last]].first + chan_dumps[dumps[last]].length) + longint'(EPOCH_SAMPLES) + 100 <
            model_next_boundary(channels[k])) begin
          fail($sformatf("channel %0d: a finished dump is not yet published", channels[k]));
        end
        for (int close = gained + 16; close <= last + 17; close += 16) begin
          int pass = close - last - 1;
          if (pass >= 2 && pass <= 16) begin
            target[k] = longint'(model_boundary_after(channels[k], pass + 1));
            channel_write(channels[k], CH_MODE, chan_mode(REPLICA_CBOC_MINUS, REPLICA_CBOC_PLUS, pilot_slot, data_slot, 1));
            channel_write(channels[k], CH_BJ, chan_bj(31, pass, 3, 4));
            chan_command(channels[k], CMD_APPLY, index);
            applied[k] = 1;
            $display("channel %0d: sync at dump %0d, BJ_ENABLE with PASS %0d after dump %0d, for the close ending at %0d",
                     channels[k], gained, pass, last, target[k]);
            break;
          end
        end
      end
      left = 0;
      foreach (applied[k]) left += int'(!applied[k]);
    end while (left != 0);

    // the memory stalls from a dump before the earliest close to a dump after it, short of filling the dump queue
    stall_from = target[0];
    foreach (target[k]) if (target[k] < stall_from) stall_from = target[k];
    stall_from -= longint'(1.5 * EPOCH_SAMPLES);
    stall_to = stall_from + longint'(6.0 * EPOCH_SAMPLES);
    wait_sample(stall_from);
    memory.configure(0, 0, b_delay_min, b_delay_max);
    chan_run_until(stall_to);
    memory.configure(aw_ready_percent, w_ready_percent, b_delay_min, b_delay_max);
    foreach (target[k]) if (target[k] > stall_to) stall_to = target[k];
    chan_run_until(stall_to + longint'(2.0 * EPOCH_SAMPLES));
    status_reader_on = 0;
    repeat (3000) @(posedge clk);

    // both units' records of each close beat, the symbols continuous and right, nothing lost
    foreach (channels[k]) begin
      longint passed = -1;
      foreach (chan_records[r]) begin
        if (chan_records[r].kind == 4 && chan_records[r].channel == channels[k] && chan_records[r].code == EVT_BJ_PASSED) begin
          passed = longint'(chan_records[r].index);
        end
      end
      foreach (chan_records[r]) begin
        if (chan_records[r].kind == REC_SYMBOL && chan_records[r].channel == channels[k] &&
            int'(chan_records[r].words[0][20:16]) == 16 && passed == target[k]) begin
          int dumps[$];
          model_channel_dumps(channels[k], dumps);
          foreach (dumps[d]) begin
            if (chan_dumps[dumps[d]].first == longint'(chan_records[r].index) && d + 15 < dumps.size() &&
                longint'(chan_dumps[dumps[d + 15]].first + chan_dumps[dumps[d + 15]].length) == passed) begin
              met++;
            end
          end
        end
      end
      sync_check_symbols(channels[k], sat, symbols, agree);
      if (symbols < 16 || agree != symbols) fail($sformatf("channel %0d: %0d of %0d symbols agree with the data bits",
                                                            channels[k], agree, symbols));
      host.read32(17'(channel_register(channels[k], CH_SYNC_STATUS)), status);
      if (status[7] !== 1'b0) fail($sformatf("channel %0d: CH_SYNC_STATUS %h has LOST", channels[k], status[15:0]));
    end
    if (met != 4) fail($sformatf("%0d of 4 channels made a pass and a closing symbol record from one beat", met));
    expect_register(ADDR_IRQ_STATUS, 32'h10_0000, IRQ_UNIT_BITS, "IRQ_STATUS bits 18 to 20 after sync without jumps");
    for (int ring = 1; ring < RINGS; ring += 2) ring_expect(ring, RING_DROPS, 32'd0, "RING_DROPS after the stall");
    if (status_reads_irq < 100) fail($sformatf("only %0d IRQ_STATUS reads compared", status_reads_irq));
    chan_finish(60000);
    $display("test_model_sync_stall: channels %0d %0d %0d %0d synced, memory stalled from %0d for six dumps, %0d reads",
             channels[0], channels[1], channels[2], channels[3], stall_from, status_reads_compared);
  endtask

  task automatic run_model_test(input string name);
    case (name)
      "model_status": test_model_status();
      "model_twelve": test_model_twelve();
      "model_sync_stall": test_model_sync_stall();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

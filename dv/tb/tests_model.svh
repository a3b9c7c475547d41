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

  // four bump-jump channels started half a chip early that request a -0.5 chip jump on their first full dump and
  // pass their verification on the first decision after it, with the status words and IRQ_STATUS read all along and a clear
  // of BJ_JUMP once it has settled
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
    chan_run_until(last_boundary + longint'(EPOCH_SAMPLES) + 20000);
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
      bj_expect_verified(channels[k]);
    end
    expect_register(ADDR_IRQ_STATUS, 32'd0, IRQ_UNIT_BITS, "IRQ_STATUS bits 18 to 20 at the end");
    if (status_reads_compared < 200 || status_reads_irq < 60) begin
      fail($sformatf("only %0d status reads compared, %0d of IRQ_STATUS", status_reads_compared, status_reads_irq));
    end
    chan_finish(60000);
    $display("test_model_status: channels %0d %0d %0d %0d jumped at %0d to %0d, %0d status reads compared (%0d of IRQ_STATUS)",
             channels[0], channels[1], channels[2], channels[3], jump_boundary[0], last_boundary, status_reads_compared,
             status_reads_irq);
  endtask

  // twelve satellites, ten E1 and two GPS, each on a channel of its own across the four engines, with closed
  // loops and two measurement epochs 10 ms apart: every dump and measurement record against the model, the
  // latched code phases replayed from the dumps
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

    // the first epoch in the START integrations, the second after the first full E1 dumps and their loop runs
    meas_apply(PERIOD_10MS);
    epoch0 = start + 20000 + longint'(urandom_range_int(0, 20000));
    meas_start(epoch0);
    chan_run_until(epoch0 + longint'(PERIOD_10MS) + 2000);
    reg_write(ADDR_MEAS_CTRL, 32'd2);

    foreach (chan_dumps[k]) begin
      if (chan_dumps[k].header[30]) gps_dumps++;
      else e1_dumps++;
    end
    foreach (channels[k]) begin
      if (chan_dump_count(channels[k]) < (k >= MODEL_SATELLITES - MODEL_GPS_SATELLITES ? 9 : 2)) begin
        fail($sformatf("channel %0d published %0d dumps", channels[k], chan_dump_count(channels[k])));
      end
    end
    if (model_meas_epoch() != 1) fail($sformatf("the model took %0d epochs", model_meas_epoch() + 1));
    if (ring_compared[0] != 2 * EPOCH_RECORDS) fail($sformatf("%0d measurement records compared", ring_compared[0]));
    expect_all_published(0, sample_now() - 2000);
    replay_check(MODEL_SATELLITES);
    chan_finish(60000);
    $display("test_model_twelve: %0d E1 and %0d GPS dumps, %0d measurement records, epochs from %0d",
             e1_dumps, gps_dumps, ring_compared[0], epoch0);
  endtask

  task automatic run_model_test(input string name);
    case (name)
      "model_status": test_model_status();
      "model_twelve": test_model_twelve();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

`include "dm_defs.vh"
`include "dm_ifm_defs.vh"

module tb_ifm;

  localparam int LATENCY = `DM_IFM_LATENCY;
  localparam int CFG_W = `DM_IFM_CFG_W;
  localparam int STATUS_W = `DM_IFM_STATUS_W;
  localparam int CFG_WORDS = (CFG_W + 31) / 32;
  localparam int STATUS_WORDS = (STATUS_W + 31) / 32;
  localparam longint MAX_CYCLES = 64'd40000000;

  // stimulus
  import "DPI-C" function void ifms_reset(input longint seed);
  import "DPI-C" function int ifms_random(
    input int low,
    input int high
  );
  import "DPI-C" function void ifms_noise(
    input real sigma,
    input int  dc_i,
    input int  dc_q
  );
  import "DPI-C" function void ifms_range(
    input int low,
    input int high
  );
  import "DPI-C" function void ifms_tone(
    input int  tone,
    input real amplitude,
    input real frequency,
    input real rate,
    input real phase
  );
  import "DPI-C" function void ifms_tone_enable(
    input int tone,
    input int enabled
  );
  import "DPI-C" function void ifms_pulses(
    input real amplitude,
    input int  width,
    input int  period
  );
  import "DPI-C" function void ifms_next(
    output int sample_i,
    output int sample_q
  );
  import "DPI-C" function int ifms_header_items();
  import "DPI-C" function int ifms_header(input int item);

  // reference model
  import "DPI-C" function void ifmm_reset();
  import "DPI-C" function void ifmm_realign();
  import "DPI-C" function void ifmm_fe_window(
    input int window_event,
    input int window
  );
  import "DPI-C" function void ifmm_fe_state(
    input int agc_gain,
    input int agc_count,
    input int dc_i,
    input int dc_q
  );
  import "DPI-C" function void ifmm_epoch(
    input longint epoch_index,
    input int     epoch_armed
  );
  import "DPI-C" function void ifmm_pending_word(
    input int word,
    input int value
  );
  import "DPI-C" function void ifmm_pending_valid(input int valid);
  import "DPI-C" function int ifmm_step(
    input longint index,
    input int     sample_i,
    input int     sample_q,
    input int     restart,
    input int     latch
  );
  import "DPI-C" function int ifmm_out_valid();
  import "DPI-C" function int ifmm_out_i();
  import "DPI-C" function int ifmm_out_q();
  import "DPI-C" function longint ifmm_out_index();
  import "DPI-C" function int ifmm_exclude();
  import "DPI-C" function int ifmm_cfg_taken();
  import "DPI-C" function int ifmm_irq_pulses();
  import "DPI-C" function int ifmm_status_word(input int word);
  import "DPI-C" function int ifmm_event_count();
  import "DPI-C" function longint ifmm_event_word(
    input int event_number,
    input int word
  );
  import "DPI-C" function void ifmm_event_pop();
  import "DPI-C" function void ifmm_event_leave();
  import "DPI-C" function int ifmm_record_count();
  import "DPI-C" function int ifmm_record_flags(input int record);
  import "DPI-C" function longint ifmm_record_word(
    input int record,
    input int word
  );
  import "DPI-C" function void ifmm_record_pop();
  import "DPI-C" function longint ifmm_probe(input int what);
  import "DPI-C" function int ifmm_cfg_width();
  import "DPI-C" function int ifmm_pending_get(input int word);
  import "DPI-C" function void ifmm_use_registers(input int on);
  import "DPI-C" function int ifmm_reg_write(
    input int     address,
    input int     data,
    input int     strb,
    input longint bus_index
  );
  import "DPI-C" function int ifmm_reg_read(
    input  int address,
    output int data
  );
  import "DPI-C" function int ifmm_status_width();

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  logic                fe_sample_valid;
  logic [         5:0] fe_sample_i;
  logic [         5:0] fe_sample_q;
  logic [        63:0] fe_sample_index;
  logic [         2:0] fe_slot;
  logic                fe_realign;
  wire                 fe_exclude;
  logic                fe_agc_window_event;
  logic [         4:0] fe_agc_window;
  logic [         5:0] fe_agc_gain;
  logic [        21:0] fe_agc_count;
  logic [         5:0] fe_dc_i;
  logic [         5:0] fe_dc_q;
  logic [   CFG_W-1:0] cfg_pending;
  logic                cfg_pending_valid;
  wire                 cfg_taken;
  logic [        63:0] epoch_index;
  logic                epoch_armed;
  logic [         1:0] notch_restart;
  wire                 sample_valid;
  wire  [         5:0] sample_i;
  wire  [         5:0] sample_q;
  wire  [        63:0] sample_index;
  wire  [         2:0] slot;
  logic                latch_epoch;
  wire  [         6:0] rec_flags;
  wire  [       383:0] rec_words;
  wire                 m_evt_valid;
  logic                m_evt_ready;
  wire  [        63:0] m_evt_data;
  wire                 m_evt_last;
  wire                 irq_event;
  wire  [STATUS_W-1:0] status;

  dm_ifm dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_sample_valid    (fe_sample_valid),
      .fe_sample_i        (fe_sample_i),
      .fe_sample_q        (fe_sample_q),
      .fe_sample_index    (fe_sample_index),
      .fe_slot            (fe_slot),
      .fe_realign         (fe_realign),
      .fe_exclude         (fe_exclude),
      .fe_agc_window_event(fe_agc_window_event),
      .fe_agc_window      (fe_agc_window),
      .fe_agc_gain        (fe_agc_gain),
      .fe_agc_count       (fe_agc_count),
      .fe_dc_i            (fe_dc_i),
      .fe_dc_q            (fe_dc_q),
      .cfg_pending        (cfg_pending),
      .cfg_pending_valid  (cfg_pending_valid),
      .cfg_taken          (cfg_taken),
      .epoch_index        (epoch_index),
      .epoch_armed        (epoch_armed),
      .notch_restart      (notch_restart),
      .sample_valid       (sample_valid),
      .sample_i           (sample_i),
      .sample_q           (sample_q),
      .sample_index       (sample_index),
      .slot               (slot),
      .latch_epoch        (latch_epoch),
      .rec_flags          (rec_flags),
      .rec_words          (rec_words),
      .m_evt_valid        (m_evt_valid),
      .m_evt_ready        (m_evt_ready),
      .m_evt_data         (m_evt_data),
      .m_evt_last         (m_evt_last),
      .irq_event          (irq_event),
      .status             (status)
  );

  always #1 clk = ~clk;

  localparam int SLOTS = 8;
  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_STALL = 2;

  typedef struct {
    int blank_mode;
    int notch_mode;
    int gain_mode;
    int record;
    int events;
    int threshold;
    int mult;
    int mean_shift;
    int pre;
    int post;
    int ovl_set;
    int ovl_clear;
    int ovl_hold;
    int gain_manual;
    int gain_threshold;
    int gain_window;
    int gain_target;
    int gain_hyst;
    int pole;
    int pole_acq;
    int avg;
    int step_acq;
    int step_trk;
    int notch_hold;
    int notch_set;
    int notch_clear;
    int notch_spare;
  } settings_t;

  typedef struct {
    bit valid;
    int sample_i;
    int sample_q;
    longint index;
  } bus_t;

  string test;
  int seed;
  bit debug = 1'b0;
  longint cycle = 0;
  longint max_cycles = 20000000;
  int errors = 0;
  int checks = 0;

  // activity
  longint samples_in = 0;
  longint bus_samples = 0;
  int events_seen = 0;
  int records_seen = 0;
  int taken_seen = 0;
  int realigns = 0;
  int resets = 0;
  int restarts = 0;
  int blanked_seen = 0;
  int detect_seen = 0;
  int overload_seen = 0;
  int saturated_seen = 0;
  int lost_seen = 0;
  int left_out_seen = 0;
  int codes_seen[4][3];
  int record_fields_seen[16];

  // dm_fe stand-in
  bit in_reset = 1'b1;
  bit flowing = 1'b0;
  int idle_left = 0;
  int fe_slot_now = 0;
  longint next_index = 0;
  longint first_index = 0;
  longint since_align = 0;
  int agc_samples = 0;
  int agc_window_setting = 4;
  bit window_now = 1'b0;
  int sample_now_i = 0;
  int sample_now_q = 0;
  longint index_now = 0;
  longint spike_at = -1;
  int spike_value = 25;
  int gap_low = 16;
  int gap_high = 40;
  int latch_gain = 0;
  int latch_count = 0;
  int latch_dc_i = 0;
  int latch_dc_q = 0;

  // dm_regs stand-in
  logic [CFG_W-1:0] pending_vector;
  bit pending_now = 1'b0;
  bit lower_pending = 1'b0;
  settings_t current;

  // dm_time stand-in, bus timeline
  bit running = 1'b0;
  longint next_epoch = 0;
  longint epoch_period = 3000;
  bit latch_now = 1'b0;
  bit start_request = 1'b0;
  longint start_lead = 0;
  bit stop_request = 1'b0;

  // restart and realign requests
  int restart_request = 0;
  int restart_bits = 0;
  int restart_slot = -1;
  bit realign_request = 1'b0;
  int realign_slot = 0;

  // realign at a set taken at a step, offset 0 being the cycle of the take
  int take_realign_offset = -1;
  longint take_realign_cycle = -1;
  int take_realign_hits[9];
  bit new_set_check = 1'b0;
  int new_set_events = 0;
  int new_set_source = 0;
  longint new_set_samples = 0;
  int blanked_at_step_realign = 0;

  // bus values of the spike sample, as the unit shows them
  bit spike_shown = 1'b0;
  int spike_bus_i = 0;
  int spike_bus_q = 0;

  // bypass: the bus against the bench's own delay line of the input, without the model
  bit plain_check = 1'b0;
  bus_t plain_line[$];
  longint plain_compared = 0;

  // expectations
  bus_t expected_bus;
  bit bus_started = 1'b0;
  bit exclude_expected = 1'b0;
  bit exclude_pending = 1'b0;
  bit exclude_seen[SLOTS];
  longint taken_cycle = -1;
  longint irq_expected = 0;
  longint irq_observed = 0;
  bit status_ready = 1'b0;
  logic [STATUS_W-1:0] status_expected;
  bit status_bus_valid = 1'b0;
  bit record_ready = 1'b0;
  logic [6:0] record_flags_expected;
  logic [383:0] record_words_expected;

  // values of the current period, kept for the model step at slot 7
  bit window_period;
  int agc_window_period;
  longint index_period;
  int sample_period_i;
  int sample_period_q;
  int restart_period;
  bit latch_period;

  // event port
  int ready_mode = READY_RANDOM;
  int ready_percent = 70;
  int stall_left = 0;
  int beat = 0;
  logic [63:0] beats[8];
  bit previous_valid = 1'b0;
  bit previous_ready = 1'b0;
  logic [63:0] previous_data;
  bit previous_last = 1'b0;
  int idle_with_events = 0;

  task automatic error(string text);
    errors++;
    if (errors <= 30) $display("tb_ifm: FAIL cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_value(string name, longint seen, longint wanted);
    checks++;
    if (seen != wanted) error($sformatf("%s seen %0d wanted %0d", name, seen, wanted));
  endtask

  function automatic longint signed6(logic [5:0] value);
    return longint'($signed(value));
  endfunction

  // settings
  function automatic settings_t reset_settings();
    settings_t s;
    s.blank_mode = 0;
    s.notch_mode = 0;
    s.gain_mode = 0;
    s.record = 0;
    s.events = 0;
    s.threshold = 512;
    s.mult = 160;
    s.mean_shift = 12;
    s.pre = 0;
    s.post = 0;
    s.ovl_set = 64;
    s.ovl_clear = 32;
    s.ovl_hold = 4;
    s.gain_manual = 256;
    s.gain_threshold = 12;
    s.gain_window = 12;
    s.gain_target = 256;
    s.gain_hyst = 32;
    s.pole = 8;
    s.pole_acq = 3;
    s.avg = 10;
    s.step_acq = 7;
    s.step_trk = 15;
    s.notch_hold = 55;
    s.notch_set = 170;
    s.notch_clear = 85;
    s.notch_spare = 0;
    return s;
  endfunction

  function automatic logic [CFG_W-1:0] encode(settings_t s);
    logic [CFG_W-1:0] v;
    logic [31:0] notch_a;
    logic [31:0] notch_b;
    v = '0;
    v[`DM_IFM_CFG_BLANK_MODE] = 2'(s.blank_mode);
    v[`DM_IFM_CFG_NOTCH_MODE] = 2'(s.notch_mode);
    v[`DM_IFM_CFG_GAIN_MODE] = 2'(s.gain_mode);
    v[`DM_IFM_CFG_RECORD] = 1'(s.record);
    v[`DM_IFM_CFG_EVENTS] = 1'(s.events);
    v[`DM_IFM_CFG_THRESHOLD] = 12'(s.threshold);
    v[`DM_IFM_CFG_MULT] = 8'(s.mult);
    v[`DM_IFM_CFG_MEAN_SHIFT] = 4'(s.mean_shift);
    v[`DM_IFM_CFG_PRE] = 10'(s.pre);
    v[`DM_IFM_CFG_POST] = 10'(s.post);
    v[`DM_IFM_CFG_OVL_SET] = 8'(s.ovl_set);
    v[`DM_IFM_CFG_OVL_CLEAR] = 8'(s.ovl_clear);
    v[`DM_IFM_CFG_OVL_HOLD] = 8'(s.ovl_hold);
    v[`DM_IFM_CFG_GAIN_MANUAL] = 12'(s.gain_manual);
    v[`DM_IFM_CFG_GAIN_THRESHOLD] = 6'(s.gain_threshold);
    v[`DM_IFM_CFG_GAIN_WINDOW] = 5'(s.gain_window);
    v[`DM_IFM_CFG_GAIN_TARGET] = 22'(s.gain_target);
    v[`DM_IFM_CFG_GAIN_HYST] = 22'(s.gain_hyst);
    // unused bits of the notch words carry the spare pattern, which both sides ignore
    notch_a = {8'(s.notch_hold), 3'(s.notch_spare), 5'(s.step_trk), 3'(s.pole_acq), 5'(s.step_acq),
               4'(s.avg), 4'(s.pole)};
    notch_b = {16'(s.notch_clear), 16'(s.notch_set)};
    v[`DM_IFM_CFG_NOTCH] = {notch_b, notch_a};
    return v;
  endfunction

  function automatic int pick(int low, int high);
    return ifms_random(low, high);
  endfunction

  function automatic settings_t random_settings();
    settings_t s;
    int w;
    s = reset_settings();
    s.blank_mode = pick(0, 3);
    s.notch_mode = pick(0, 3);
    s.gain_mode = pick(0, 3);
    s.record = pick(0, 5) != 0;
    s.events = pick(0, 5) != 0;
    s.threshold = pick(0, 3) == 0 ? pick(0, 4095) : pick(150, 1400);
    s.mult = pick(16, 255);
    s.mean_shift = pick(0, 15);
    s.pre = pick(0, 5) == 0 ? pick(0, 1023) : pick(0, 40);
    s.post = pick(0, 5) == 0 ? pick(0, 1023) : pick(0, 40);
    s.ovl_set = pick(0, 6) == 0 ? 0 : pick(1, 255);
    s.ovl_clear = pick(0, 255);
    s.ovl_hold = pick(0, 6);
    s.gain_manual = pick(0, 4) == 0 ? pick(0, 4095) : pick(128, 1024);
    s.gain_threshold = pick(0, 40);
    w = pick(0, 6) == 0 ? pick(0, 31) : pick(4, 9);
    s.gain_window = w;
    w = w < 4 ? 4 : (w > 20 ? 20 : w);
    s.gain_target = pick(0, 2 << w);
    s.gain_hyst = pick(0, 8) == 0 ? pick(0, 4194303) : pick(0, 1 << (w - 2));
    s.pole = pick(0, 15);
    s.pole_acq = pick(0, 7);
    s.avg = pick(0, 15);
    s.step_acq = pick(0, 31);
    s.step_trk = pick(0, 31);
    s.notch_hold = pick(0, 3) == 0 ? pick(0, 255) : pick(0, 2);
    s.notch_set = pick(0, 6) == 0 ? pick(-32768, 32767) : pick(-50, 600);
    s.notch_clear = pick(0, 6) == 0 ? pick(-32768, 32767) : pick(-100, s.notch_set);
    s.notch_spare = pick(0, 63);
    return s;
  endfunction

  // settings that keep the notch close to its recommended use
  function automatic settings_t tame_settings();
    settings_t s;
    s = random_settings();
    s.pole = pick(6, 10);
    s.pole_acq = pick(2, 4);
    s.avg = pick(8, 11);
    s.step_acq = pick(6, 9);
    s.step_trk = pick(12, 16);
    s.notch_hold = pick(0, 2);
    s.notch_set = pick(100, 250);
    s.notch_clear = pick(40, s.notch_set);
    return s;
  endfunction

  bit apply_request = 1'b0;
  settings_t apply_next;
  bit stepped = 1'b0;

  task automatic apply_settings(settings_t s);
    apply_next = s;
    apply_request = 1'b1;
  endtask

  // in the drive phase of a cycle; a set written in the first period before the
  // model's first step would be taken at once by the model only, so it waits
  task automatic apply_pending();
    if (!apply_request || (flowing && !stepped) || (!flowing && idle_left < 3)) return;
    if (lower_pending || cfg_taken || cycle == taken_cycle) return;
    apply_request = 1'b0;
    current = apply_next;
    if (debug) $display("tb_ifm: cycle %0d apply %p", cycle, apply_next);
    pending_vector = encode(apply_next);
    pending_now = 1'b1;
    for (int w = 0; w < CFG_WORDS; w++) ifmm_pending_word(w, int'(pending_vector[32*w+:32]));
    ifmm_pending_valid(1);
    if (ifmm_cfg_taken() != 0) taken_cycle = cycle + 1;
  endtask

  // stimulus of one capture sample
  task automatic next_sample();
    ifms_next(sample_now_i, sample_now_q);
    if (next_index == spike_at) begin
      sample_now_i = spike_value;
      sample_now_q = -spike_value;
    end
    index_now = next_index;
    next_index++;
    window_now = agc_samples >= (1 << (agc_window_setting < 4 ? 4 :
                                       (agc_window_setting > 20 ? 20 : agc_window_setting))) - 1;
    agc_samples = window_now ? 0 : agc_samples + 1;
    samples_in++;
  endtask

  task automatic clear_expectations();
    plain_line.delete();
    bus_started = 1'b0;
    expected_bus = '{default: 0};
    exclude_expected = 1'b0;
    exclude_pending = 1'b0;
    status_ready = 1'b0;
    agc_samples = 0;
  endtask

  // event port: checks of the cycle's beat and the ready of the cycle
  task automatic event_port();
    bit accept;
    if (previous_valid && !previous_ready) begin
      if (!m_evt_valid) error("m_evt_valid fell before its beat was accepted");
      else if (m_evt_data !== previous_data || m_evt_last !== previous_last)
        error("m_evt_data changed before its beat was accepted");
    end
    if (previous_valid && previous_ready && beat != 0 && !m_evt_valid)
      error($sformatf("beat %0d not shown in the cycle after beat %0d", beat, beat - 1));
    if (m_evt_valid) begin
      if (m_evt_last !== (beat == 7)) error($sformatf("m_evt_last %0b on beat %0d", m_evt_last, beat));
      if (beat == 7 && previous_ready && previous_valid) ifmm_event_leave();
      idle_with_events = 0;
    end else if (ifmm_event_count() > 0) begin
      idle_with_events++;
      if (idle_with_events == 24) error("an expected event record was not sent");
    end

    case (ready_mode)
      READY_ALWAYS: accept = 1'b1;
      READY_STALL: begin
        if (stall_left > 0) stall_left--;
        else if (pick(0, 400) == 0) stall_left = pick(100, 4000);
        accept = stall_left == 0 && pick(0, 99) < ready_percent;
      end
      default: accept = pick(0, 99) < ready_percent;
    endcase
    // the unit queues event kind k of a bus sample in slot k + 1 of its period, so
    // beat 7 may first show in slot 0 only, where the order of leave and queue is known
    if (m_evt_valid && beat == 6 && flowing && fe_slot_now != 7) accept = 1'b0;
    m_evt_ready = accept;

    if (debug && (m_evt_valid || ifmm_probe(7) != 0))
      $display("tb_ifm: cycle %0d slot %0d evt valid %0d beat %0d ready %0d fill %0d listed %0d", cycle, fe_slot_now,
               m_evt_valid, beat, accept, ifmm_probe(7), ifmm_event_count());
    if (m_evt_valid && accept) begin
      beats[beat] = m_evt_data;
      beat++;
      if (beat == 8) begin
        beat = 0;
        check_event();
      end
    end
    previous_valid = m_evt_valid;
    previous_ready = accept;
    previous_data  = m_evt_data;
    previous_last  = m_evt_last;
  endtask

  task automatic check_event();
    if (ifmm_event_count() == 0) begin
      error($sformatf("unexpected event record code 0x%02x", beats[0][23:16]));
      return;
    end
    events_seen++;
    if (beats[0][9]) lost_seen++;
    if (beats[3][15:0] != 0) left_out_seen++;
    if (beats[0][23:16] >= 8'h50 && beats[0][23:16] <= 8'h53 && beats[0][31:24] <= 8'd2)
      codes_seen[beats[0][17:16]][beats[0][25:24]]++;
    for (int w = 0; w < 8; w++) begin
      longint want;
      want = ifmm_event_word(0, w);
      checks++;
      if (beats[w] !== want)
        error($sformatf("event code 0x%02x word %0d 0x%016x, expected 0x%016x", want[23:16], w, beats[w], want));
    end
    ifmm_event_pop();
  endtask

  // one capture period has ended its slot 7: step the model and compare

  task automatic model_step();
    logic [STATUS_W-1:0] status_words;
    stepped = 1'b1;
    if (debug)
      $display("tb_ifm: cycle %0d step index %0d in %0d,%0d model %0d %0d,%0d idx %0d unit %0d %0d,%0d idx %0d",
               cycle, index_period, sample_period_i, sample_period_q, expected_bus.valid,
               expected_bus.sample_i, expected_bus.sample_q, expected_bus.index, sample_valid,
               signed6(sample_i), signed6(sample_q), sample_index);
    if (debug)
      $display("tb_ifm:   model s1 %0d rho %0d s2 theta %0d D %0d rho %0d c %0d pin %0d pout %0d | dut freq1 %0d ratio1 %0d freq2 %0d ratio2 %0d det2 %0d",
               ifmm_probe(3) >> 16, ifmm_probe(12), ifmm_probe(4) >> 16, ifmm_probe(6), ifmm_probe(13), ifmm_probe(15), ifmm_probe(17), ifmm_probe(18),
               status[`DM_IFM_STATUS_FREQ1], $signed(status[`DM_IFM_STATUS_RATIO1]),
               status[`DM_IFM_STATUS_FREQ2], $signed(status[`DM_IFM_STATUS_RATIO2]), status[`DM_IFM_STATUS_DETECT2]);
    if (debug)
      $display("tb_ifm:   bus blanked %0d ovl %0d count %0d armed %0d", ifmm_probe(24), ifmm_probe(25), ifmm_probe(26), epoch_armed);
    ifmm_fe_window(int'(window_period), agc_window_period);
    ifmm_fe_state(latch_gain, latch_count, latch_dc_i, latch_dc_q);
    ifmm_epoch(longint'(epoch_index), int'(epoch_armed));
    void'(ifmm_step(index_period, sample_period_i, sample_period_q, restart_period, int'(latch_period)));
    irq_expected += ifmm_irq_pulses();
    expect_value("irq_event pulses", irq_observed, irq_expected);
    if (ifmm_cfg_taken() != 0) taken_cycle = cycle + 1;
    if (ifmm_cfg_taken() != 0 && take_realign_offset > 0) take_realign_cycle = cycle + take_realign_offset;

    // exclusion of the next sample, shown from slot 5
    for (int s = 5; s < 8; s++)
      expect_value($sformatf("fe_exclude slot %0d", s), exclude_seen[s], ifmm_exclude());
    exclude_expected = ifmm_exclude() != 0;
    exclude_pending = 1'b1;

    // front-end record of this period's latch
    if (latch_period) begin
      if (ifmm_record_count() == 0) error("no record in the model at the latch");
      else begin
        logic [383:0] words;
        for (int w = 2; w < 8; w++) words[64*(w-2)+:64] = ifmm_record_word(0, w);
        record_flags_expected = 7'(ifmm_record_flags(0));
        record_words_expected = words;
        // fields that held a non-zero count: overload starts, ends, blanked, windows,
        // detections and clears of both sections, inserts of both, saturations
        if (words[55:48] != 0) record_fields_seen[0]++;
        if (words[63:56] != 0) record_fields_seen[1]++;
        if (words[95:64] != 0) record_fields_seen[2]++;
        if (words[127:96] != 0) record_fields_seen[3]++;
        if (words[175:160] != 0) record_fields_seen[4]++;
        if (words[191:176] != 0) record_fields_seen[5]++;
        if (words[239:224] != 0) record_fields_seen[6]++;
        if (words[255:240] != 0) record_fields_seen[7]++;
        if (words[287:256] != 0) record_fields_seen[8]++;
        if (words[319:288] != 0) record_fields_seen[9]++;
        if (words[383:352] != 0) record_fields_seen[10]++;
        if (words[55:48] == 8'hff) record_fields_seen[11]++;
        record_ready = 1'b1;
        records_seen++;
        ifmm_record_pop();
      end
    end
    if (record_ready) begin
      checks++;
      if (rec_flags !== record_flags_expected)
        error($sformatf("rec_flags 0x%02x, expected 0x%02x", rec_flags, record_flags_expected));
      for (int w = 2; w < 8; w++) begin
        checks++;
        if (rec_words[64*(w-2)+:64] !== record_words_expected[64*(w-2)+:64])
          error($sformatf("record word %0d 0x%016x, expected 0x%016x", w, rec_words[64*(w-2)+:64],
                          record_words_expected[64*(w-2)+:64]));
      end
    end

    for (int w = 0; w < STATUS_WORDS; w++) status_words[32*w+:32] = 32'(ifmm_status_word(w));
    status_expected = status_words;
    status_bus_valid = ifmm_probe(20) != 0;
    status_ready = 1'b1;
    if (status_words[`DM_IFM_STATUS_OVERLOAD]) overload_seen++;
    if (status_words[`DM_IFM_STATUS_DETECT1] || status_words[`DM_IFM_STATUS_DETECT2]) detect_seen++;
  endtask

  task automatic status_field(string name, logic [STATUS_W-1:0] seen, int low, int width);
    longint got, want;
    got = longint'((seen >> low) & ((longint'(1) << width) - 1));
    want = longint'((status_expected >> low) & ((longint'(1) << width) - 1));
    expect_value({"status ", name}, got, want);
  endtask

  task automatic check_status();
    logic [STATUS_W-1:0] seen;
    if (!status_ready) return;
    seen = status;
    status_field("OVERLOAD", seen, 0, 1);
    if (status_bus_valid) begin
      status_field("DETECT1", seen, 1, 1);
      status_field("INSERT1", seen, 2, 1);
      status_field("DETECT2", seen, 3, 1);
      status_field("INSERT2", seen, 4, 1);
      status_field("SOURCE", seen, 5, 2);
      status_field("RECORD", seen, 7, 1);
      status_field("EVENTS", seen, 8, 1);
      status_field("GAIN", seen, 10, 12);
    end
    status_field("IN_FLIGHT", seen, 9, 1);
    status_field("FREQ1", seen, 22, 16);
    status_field("FREQ2", seen, 38, 16);
    status_field("RATIO1", seen, 54, 16);
    status_field("RATIO2", seen, 70, 16);
    status_field("BLANKED", seen, 86, 32);
    status_field("SATURATED", seen, 118, 32);
    status_field("LOST", seen, 150, 16);
    if (new_set_check && status_bus_valid) begin
      expect_value("EVENTS of the set taken at the realign", seen[`DM_IFM_STATUS_EVENTS], new_set_events);
      expect_value("SOURCE of the set taken at the realign", seen[`DM_IFM_STATUS_SOURCE], new_set_source);
      new_set_samples++;
    end
  endtask

  // with every stage off, bus sample n is input sample n in the slot 0 cycle of input sample n + L
  task automatic check_plain();
    bus_t oldest;
    if (fe_exclude !== 1'b0) error("fe_exclude high with the blanker off");
    if (!flowing || fe_slot_now != 0) return;
    plain_line.push_back('{1'b1, sample_now_i, sample_now_q, index_now});
    if (plain_line.size() <= LATENCY) begin
      expect_value("sample_valid within L samples of an alignment", sample_valid, 0);
      return;
    end
    oldest = plain_line.pop_front();
    expect_value("bypass sample_valid", sample_valid, 1);
    expect_value("bypass sample_index", sample_index, oldest.index);
    expect_value("bypass sample_i", signed6(sample_i), oldest.sample_i);
    expect_value("bypass sample_q", signed6(sample_q), oldest.sample_q);
    plain_compared++;
  endtask

  task automatic check_bus();
    bit want_valid;
    want_valid = bus_started && fe_slot_now == 0 && flowing && expected_bus.valid;
    expect_value("sample_valid", sample_valid, want_valid);
    if (!bus_started) begin
      expect_value("slot before the first bus sample", slot, 0);
      expect_value("sample_index before the first bus sample", sample_index, 0);
      expect_value("sample_i before the first bus sample", signed6(sample_i), 0);
      expect_value("sample_q before the first bus sample", signed6(sample_q), 0);
      return;
    end
    expect_value("slot", slot, fe_slot_now);
    expect_value("sample_index", sample_index, expected_bus.index);
    expect_value("sample_i", signed6(sample_i), expected_bus.sample_i);
    expect_value("sample_q", signed6(sample_q), expected_bus.sample_q);
  endtask

  // dm_time stand-in, at slot 0 of a period
  task automatic epoch_period_start();
    longint shown;
    latch_now = 1'b0;
    if (!expected_bus.valid) return;
    shown = expected_bus.index;
    if (debug && ((start_request && !running) || stop_request))
      $display("tb_ifm: cycle %0d epochs start %0d stop %0d at bus %0d lead %0d", cycle, start_request,
               stop_request, shown, start_lead);
    if (stop_request) begin
      running = 1'b0;
      stop_request = 1'b0;
    end
    if (start_request && !running) begin
      running = 1'b1;
      next_epoch = shown + start_lead;
      start_request = 1'b0;
    end
    if (running && shown == next_epoch) begin
      if (debug) $display("tb_ifm: cycle %0d latch at bus %0d", cycle, shown);
      latch_now = 1'b1;
      next_epoch = next_epoch + epoch_period;
    end
  endtask

  // one cycle, at the falling edge: outputs of the cycle, then the inputs of the cycle
  task automatic tick();
    @(negedge clk);
    cycle++;
    if (cycle > max_cycles) begin
      error("cycle watchdog");
      finish_test();
    end
    if (in_reset) begin
      m_evt_ready = 1'b1;
      return;
    end
    if (irq_event) irq_observed++;
    if (debug && irq_event) $display("tb_ifm: cycle %0d irq_event in slot %0d", cycle, fe_slot_now + 1);

    // dm_regs lowers the pending level in the cycle after cfg_taken
    if (lower_pending) begin
      lower_pending = 1'b0;
      pending_now = 1'b0;
      ifmm_pending_valid(0);
    end
    expect_value("cfg_taken", cfg_taken, cycle == taken_cycle);
    if (cfg_taken) begin
      if (debug) $display("tb_ifm: cycle %0d cfg_taken", cycle);
      lower_pending = 1'b1;
      taken_seen++;
    end

    // capture timeline of this cycle
    if (flowing) fe_slot_now = (fe_slot_now + 1) % SLOTS;
    else if (idle_left > 0) idle_left--;
    else begin
      flowing = 1'b1;
      fe_slot_now = 0;
    end

    // realign in a slot of 0 to 6
    if (realign_request && flowing && fe_slot_now == realign_slot) begin
      realign_request = 1'b0;
      fe_realign = 1'b1;
    end else if (flowing && cycle == take_realign_cycle) begin
      fe_realign = 1'b1;
    end else begin
      fe_realign = 1'b0;
    end

    if (flowing && fe_slot_now == 0) begin
      next_sample();
      window_period = window_now;
      agc_window_period = agc_window_setting;
      index_period = index_now;
      sample_period_i = sample_now_i;
      sample_period_q = sample_now_q;
      latch_gain = int'(fe_agc_gain);
      latch_count = int'(fe_agc_count);
      latch_dc_i = int'(fe_dc_i);
      latch_dc_q = int'(fe_dc_q);
      if (exclude_pending) exclude_pending = 1'b0;
      // bus of this period
      expected_bus.valid = ifmm_probe(20) != 0;
      expected_bus.sample_i = int'(ifmm_probe(21));
      expected_bus.sample_q = int'(ifmm_probe(22));
      expected_bus.index = ifmm_probe(23);
      if (expected_bus.valid) begin
        bus_started = 1'b1;
        bus_samples++;
      end
      epoch_period_start();
      latch_period = latch_now;
      restart_period = 0;
      restart_slot = -1;
      if (restart_request != 0) begin
        restart_bits = restart_request;
        restart_request = 0;
        restart_slot = pick(0, 6);
        restarts++;
        if (debug) $display("tb_ifm: cycle %0d restart %0d in slot %0d", cycle, restart_bits, restart_slot);
      end
    end

    // outputs of this cycle
    if (sample_valid && spike_at >= 0 && sample_index == 64'(spike_at)) begin
      spike_shown = 1'b1;
      spike_bus_i = int'(signed6(sample_i));
      spike_bus_q = int'(signed6(sample_q));
    end
    check_bus();
    if (plain_check) check_plain();
    if (flowing && fe_slot_now >= 5) exclude_seen[fe_slot_now] = fe_exclude;
    else expect_value("fe_exclude", fe_exclude, flowing ? exclude_expected : 0);
    if (flowing && fe_slot_now == 0) check_status();
    event_port();

    // inputs of this cycle
    fe_sample_valid = flowing && fe_slot_now == 0;
    fe_slot = flowing ? 3'(fe_slot_now) : 3'd0;
    fe_sample_index = flowing ? index_now : 64'd0;
    if (flowing) begin
      fe_sample_i = 6'(sample_now_i);
      fe_sample_q = 6'(sample_now_q);
    end
    fe_agc_window_event = flowing && fe_slot_now == 0 && window_now;
    fe_agc_window = 5'(agc_window_setting);
    if (flowing && fe_slot_now != 0 && pick(0, 300) == 0) begin
      fe_agc_gain  = 6'(pick(0, 63));
      fe_agc_count = 22'(pick(0, 4194303));
      fe_dc_i      = 6'(pick(-16, 14));
      fe_dc_q      = 6'(pick(-16, 14));
    end
    if (!pending_now || flowing) apply_pending();
    // without samples since the alignment, a pending set is taken in any cycle
    if (!flowing && pending_now && !lower_pending && taken_cycle < cycle) begin
      ifmm_pending_valid(1);
      if (ifmm_cfg_taken() != 0) taken_cycle = cycle + 1;
    end
    cfg_pending = pending_vector;
    cfg_pending_valid = pending_now;
    epoch_armed = running;
    epoch_index = next_epoch;
    latch_epoch = flowing && latch_period;
    notch_restart = (flowing && fe_slot_now == restart_slot) ? 2'(restart_bits) : 2'd0;
    if (flowing && fe_slot_now == restart_slot) restart_period = restart_bits;

    // realign in the cycle in which the model will take the pending set at the step
    if (take_realign_offset == 0 && flowing && fe_slot_now == 7 && pending_now && !lower_pending && !cfg_taken &&
        ifmm_probe(8) == 0 && (!running || next_epoch == index_period + 1))
      fe_realign = 1'b1;

    // a realign in slot 7 comes with the step of the period, which takes a pending set
    if (fe_realign && flowing && fe_slot_now == 7) begin
      if (ifmm_probe(24) != 0) blanked_at_step_realign++;
      model_step();
    end
    if (fe_realign && take_realign_offset >= 0 &&
        (take_realign_offset == 0 ? ifmm_cfg_taken() != 0 : cycle == take_realign_cycle)) begin
      take_realign_hits[take_realign_offset]++;
      if (debug) $display("tb_ifm: cycle %0d realign %0d cycles after a take", cycle, take_realign_offset);
      take_realign_offset = -1;
      take_realign_cycle = -1;
      new_set_check = 1'b1;
      new_set_events = current.events;
      new_set_source = current.notch_mode;
    end
    if (fe_realign) begin
      ifmm_realign();
      irq_expected += ifmm_irq_pulses();
      realigns++;
      flowing = 1'b0;
      idle_left = pick(gap_low, gap_high);
      next_index = first_index;
      clear_expectations();
      stepped = 1'b0;
      if (debug) $display("tb_ifm: cycle %0d realign in slot %0d, gap %0d, pending %0d", cycle, fe_slot_now, idle_left, pending_now);
      return;
    end
    if (flowing && fe_slot_now == 7) model_step();
  endtask

  task automatic run(longint cycles);
    repeat (cycles) tick();
  endtask

  task automatic run_samples(longint samples);
    longint target;
    target = samples_in + samples;
    while (samples_in < target) tick();
  endtask

  task automatic reset_dut(int cycles, bit keep_pending);
    rst_n = 1'b0;
    in_reset = 1'b1;
    flowing = 1'b0;
    fe_sample_valid = 1'b0;
    fe_slot = 3'd0;
    fe_sample_index = 64'd0;
    fe_realign = 1'b0;
    fe_agc_window_event = 1'b0;
    notch_restart = 2'd0;
    latch_epoch = 1'b0;
    epoch_armed = 1'b0;
    run(cycles);
    ifmm_reset();
    resets++;
    running = 1'b0;
    latch_period = 1'b0;
    start_request = 1'b0;
    stop_request = 1'b0;
    restart_request = 0;
    realign_request = 1'b0;
    apply_request = 1'b0;
    stepped = 1'b0;
    beat = 0;
    previous_valid = 1'b0;
    previous_ready = 1'b0;
    idle_with_events = 0;
    record_ready = 1'b0;
    irq_expected = 0;
    irq_observed = 0;
    taken_cycle = -1;
    lower_pending = 1'b0;
    next_index = first_index;
    clear_expectations();
    // the edge after this cycle is the first one out of reset
    rst_n = 1'b1;
    in_reset = 1'b0;
    idle_left = pick(gap_low, gap_high);
    if (debug) $display("tb_ifm: cycle %0d out of reset, pending %0d", cycle, pending_now);
    if (keep_pending && pending_now) begin
      for (int w = 0; w < CFG_WORDS; w++) ifmm_pending_word(w, int'(pending_vector[32*w+:32]));
      ifmm_pending_valid(1);
      if (ifmm_cfg_taken() != 0) taken_cycle = cycle + 1;
      cfg_pending_valid = 1'b1;
    end else begin
      pending_now = 1'b0;
      cfg_pending_valid = 1'b0;
    end
  endtask

  task automatic apply_and_wait(settings_t s);
    apply_settings(s);
    while (apply_request || pending_now) tick();
  endtask

  task automatic start_epochs(longint period, longint lead);
    epoch_period = period;
    start_lead = lead;
    start_request = 1'b1;
  endtask

  task automatic stop_epochs();
    stop_request = 1'b1;
  endtask

  task automatic realign_now();
    realign_request = 1'b1;
    realign_slot = pick(0, 6);
    while (realign_request) tick();
  endtask

  task automatic drain();
    ready_mode = READY_ALWAYS;
    run(400);
    if (ifmm_event_count() != 0) error($sformatf("%0d event records never sent", ifmm_event_count()));
    expect_value("irq_event pulses at the end", irq_observed, irq_expected);
  endtask

  task automatic finish_test();
    $display("tb_ifm: %s seed %0d: %0d cycles, %0d checks, %0d samples in, %0d on the bus", test, seed,
             cycle, checks, samples_in, bus_samples);
    $display("tb_ifm: %0d events, %0d lost flags, %0d records, %0d sets taken, %0d restarts, %0d realigns, %0d resets",
             events_seen, lost_seen, records_seen, taken_seen, restarts, realigns, resets);
    $display("tb_ifm: %0d events with transitions left out, codes 0x50 %0d %0d, 0x51 %0d %0d, 0x52 %0d, 0x53 %0d",
             left_out_seen, codes_seen[0][1], codes_seen[0][2], codes_seen[1][1], codes_seen[1][2],
             codes_seen[2][0], codes_seen[3][0]);
    $display("tb_ifm: records with counts: %0d %0d overload, %0d %0d blanking, %0d %0d %0d %0d tones, %0d %0d inserted, %0d saturated",
             record_fields_seen[0], record_fields_seen[1], record_fields_seen[2], record_fields_seen[3],
             record_fields_seen[4], record_fields_seen[5], record_fields_seen[6], record_fields_seen[7],
             record_fields_seen[8], record_fields_seen[9], record_fields_seen[10]);
    $display("tb_ifm: %0d periods with overload, %0d with a detection, errors %0d", overload_seen, detect_seen,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("tb_ifm failed");
    $finish;
  endtask

  task automatic require(bit condition, string text);
    if (!condition) error($sformatf("too little activity: %s", text));
  endtask

  // stimulus helpers
  task automatic noise_only(real sigma);
    for (int t = 0; t < 4; t++) ifms_tone_enable(t, 0);
    ifms_pulses(0.0, 0, 0);
    ifms_noise(sigma, 0, 0);
  endtask

  function automatic real frequency();
    return real'(pick(-450000, 450000)) / 1.0e6;
  endfunction

  function automatic settings_t notch_settings(int notch_mode);
    settings_t s;
    s = reset_settings();
    s.notch_mode = notch_mode;
    s.record = 1;
    s.events = 1;
    s.notch_hold = 1;
    s.pole_acq = 3;
    s.step_acq = 7;
    return s;
  endfunction

  // scenarios
  task automatic test_bypass();
    // the index runs across the carry into its upper half
    first_index = 64'h00000000_ffffff00;
    next_index = first_index;
    ifms_range(-32, 31);
    ifms_noise(9.0, 1, -2);
    ifms_tone(0, 12.0, 0.137, 0.0, 0.0);
    ifms_pulses(40.0, 20, 700);
    plain_check = 1'b1;
    run_samples(3000);
    ready_mode = READY_RANDOM;
    start_epochs(1500, 200);
    run_samples(5000);
    stop_epochs();
    run_samples(200);
    realign_now();
    run_samples(2500);
    drain();
    require(events_seen == 0, "no events with every stage off");
    require(bus_samples > 8000, "bus samples");
    $display("tb_ifm: %0d bus samples equal to the input L samples before", plain_compared);
    require(plain_compared > 8000, "bus samples against the input");
  endtask

  task automatic test_random();
    for (int round = 0; round < 24; round++) begin
      settings_t s;
      s = pick(0, 2) == 0 ? random_settings() : tame_settings();
      if (pick(0, 3) == 0) noise_only(real'(pick(20, 80)) / 10.0);
      if (pick(0, 2) == 0) ifms_tone(pick(0, 1), real'(pick(0, 200)) / 10.0, frequency(), 0.0, 0.0);
      if (pick(0, 3) == 0) ifms_tone_enable(pick(0, 1), 0);
      if (pick(0, 2) == 0) ifms_pulses(real'(pick(50, 300)) / 10.0, pick(1, 60), pick(100, 2000));
      ready_percent = pick(5, 100);
      ready_mode = pick(0, 4) == 0 ? READY_STALL : READY_RANDOM;
      if (pick(0, 3) == 0) agc_window_setting = pick(0, 12);
      if (pick(0, 4) == 0) ifms_range(-32, 31);
      else ifms_range(-30, 30);
      if (!running && pick(0, 1) == 0) start_epochs(pick(1100, 4000), pick(2, 2500));
      if (running && pick(0, 4) == 0) stop_epochs();
      apply_settings(s);
      for (int part = 0; part < 4; part++) begin
        run_samples(pick(200, 900));
        if (pick(0, 3) == 0) restart_request = pick(1, 3);
        if (pick(0, 2) == 0) apply_settings(pick(0, 1) ? tame_settings() : random_settings());
      end
      if (pick(0, 9) == 0) begin
        stop_epochs();
        run_samples(2);
        realign_now();
      end
    end
    drain();
    require(records_seen > 5 && events_seen > 5 && taken_seen > 20, "records, events or sets");
    require(detect_seen > 0 && overload_seen > 0, "detections or overloads");
  endtask

  // every ordered pair of values of a two-bit field, as a de Bruijn sequence
  localparam int PAIRS[17] = '{0, 0, 1, 0, 2, 0, 3, 1, 1, 2, 1, 3, 2, 2, 3, 3, 0};
  bit mode_pair[3][4][4];

  task automatic mode_set(int blank_mode, int notch_mode, int gain_mode, int samples);
    settings_t s;
    s = tame_settings();
    mode_pair[0][current.blank_mode][blank_mode] = 1'b1;
    mode_pair[1][current.notch_mode][notch_mode] = 1'b1;
    mode_pair[2][current.gain_mode][gain_mode] = 1'b1;
    s.blank_mode = blank_mode;
    s.notch_mode = notch_mode;
    s.gain_mode = gain_mode;
    s.threshold = pick(300, 900);
    s.gain_window = pick(4, 6);
    s.gain_target = pick(2, 20);
    s.gain_hyst = pick(0, 3);
    s.record = 1;
    s.events = 1;
    apply_and_wait(s);
    run_samples(samples);
  endtask

  task automatic test_modes();
    int order[64];
    int pairs_seen;
    for (int c = 0; c < 64; c++) order[c] = c;
    for (int c = 63; c > 0; c--) begin
      int j, t;
      j = pick(0, c);
      t = order[c];
      order[c] = order[j];
      order[j] = t;
    end
    ifms_noise(5.0, 0, 0);
    ifms_tone(0, 10.0, 0.21, 0.0, 0.0);
    ifms_tone(1, 6.0, -0.33, 0.0, 0.0);
    ifms_pulses(25.0, 12, 900);
    ready_mode = READY_RANDOM;
    // every combination, the first half changed at epochs and the second at once
    start_epochs(1100 + pick(0, 200), 1500);
    for (int c = 0; c < 64; c++) begin
      if (c == 32) begin
        stop_epochs();
        run_samples(2);
      end
      mode_set(order[c] & 3, (order[c] >> 2) & 3, (order[c] >> 4) & 3, c < 32 ? 1200 : 500);
    end
    // every change of each field, the other two fields at random
    start_epochs(1100 + pick(0, 200), 1500);
    for (int f = 0; f < 3; f++)
      for (int c = 0; c < 17; c++)
        mode_set(f == 0 ? PAIRS[c] : pick(0, 3), f == 1 ? PAIRS[c] : pick(0, 3), f == 2 ? PAIRS[c] : pick(0, 3), 600);
    drain();
    pairs_seen = 0;
    foreach (mode_pair[f, a, b]) pairs_seen += mode_pair[f][a][b];
    require(pairs_seen == 48, $sformatf("mode changes, %0d of 48 ordered pairs", pairs_seen));
    require(taken_seen >= 115 && records_seen > 20, "sets taken or records");
  endtask

  task automatic test_gaps();
    settings_t s;
    ifms_noise(4.0, 0, 0);
    ifms_tone(0, 9.0, 0.0731, 0.0, 0.0);
    ifms_pulses(28.0, 20, 400);
    ready_mode = READY_RANDOM;
    start_epochs(2000, 1500);
    for (int round = 0; round < 6; round++) begin
      s = notch_settings(round < 3 ? 3 : 2);
      s.blank_mode = round % 2 == 0 ? 1 : 2;
      s.threshold = 500;
      s.mult = 128;
      s.pre = pick(0, 30);
      s.post = pick(0, 60);
      s.ovl_set = 0;
      s.gain_mode = pick(0, 2);
      s.gain_window = 6;
      s.gain_target = 10;
      s.gain_hyst = 2;
      apply_settings(s);
      run_samples(6000);
    end
    drain();
    require(detect_seen > 0, "a detection under blanking");
  endtask

  task automatic test_tones();
    settings_t s;
    int together[2];
    ifms_noise(4.0, 0, 0);
    ready_mode = READY_RANDOM;
    start_epochs(2500, 1500);
    s = notch_settings(3);
    apply_settings(s);
    // two tones starting together
    ifms_tone(0, 12.0, 0.19, 0.0, 0.0);
    ifms_tone(1, 10.0, -0.27, 0.0, 0.0);
    run_samples(20000);
    ifms_tone_enable(0, 0);
    ifms_tone_enable(1, 0);
    run_samples(8000);
    together = '{codes_seen[0][1], codes_seen[0][2]};
    // and apart, the second drifting
    ifms_tone(0, 12.0, -0.05, 0.0, 0.0);
    run_samples(8000);
    ifms_tone(1, 9.0, 0.31, 2.0e-7, 0.0);
    run_samples(14000);
    ifms_tone_enable(0, 0);
    run_samples(6000);
    drain();
    $display("tb_ifm: detections of sections 1 and 2: %0d and %0d with the tones together, %0d and %0d apart",
             together[0], together[1], codes_seen[0][1] - together[0], codes_seen[0][2] - together[1]);
    // section 2 works on section 1's output, so each phase needs a detection in both sections
    require(together[0] > 0 && together[1] > 0, "detections of both sections with the tones starting together");
    require(codes_seen[0][1] > together[0] && codes_seen[0][2] > together[1],
            "detections of both sections with the tones starting apart");
  endtask

  task automatic test_restart();
    settings_t s;
    ifms_noise(4.0, 0, 0);
    ifms_tone(0, 11.0, 0.11, 0.0, 0.0);
    ifms_tone(1, 8.0, -0.4, 0.0, 0.0);
    ifms_pulses(26.0, 5, 300);
    s = notch_settings(3);
    s.blank_mode = 1;
    s.threshold = 600;
    s.pre = 3;
    s.post = 4;
    apply_settings(s);
    start_epochs(1800, 1500);
    for (int r = 0; r < 40; r++) begin
      run_samples(pick(1, 1500));
      restart_request = pick(1, 3);
    end
    run_samples(3000);
    drain();
    require(restarts >= 38, "restarts");
  endtask

  task automatic test_realign();
    settings_t s;
    ifms_noise(4.0, 0, 0);
    ifms_tone(0, 12.0, 0.3, 0.0, 0.0);
    ifms_pulses(30.0, 8, 500);
    for (int r = 0; r < 14; r++) begin
      s = tame_settings();
      s.events = 1;
      s.pole = 8;
      s.pole_acq = 3;
      s.avg = 10;
      s.step_acq = 7;
      s.step_trk = 15;
      s.notch_set = 170;
      s.notch_clear = 85;
      apply_settings(s);
      gap_low = 0;
      gap_high = r % 3 == 0 ? 0 : 30;
      run_samples(r % 2 == 0 ? pick(20, 1000) : pick(2500, 5000));
      if (r % 4 == 1) begin
        reset_dut(pick(1, 4), 1'b1);
        restart_request = pick(0, 3);
      end else begin
        if (pick(0, 1) == 0) apply_settings(tame_settings());
        realign_now();
      end
      // a set and a restart right at the first sample after it
      if (pick(0, 1) == 0) apply_settings(tame_settings());
      if (pick(0, 1) == 0) restart_request = pick(1, 3);
      if (pick(0, 1) == 0) start_epochs(pick(1100, 2000), pick(2, 1500));
    end

    // long enough for the notch warm-up at AVG 11 and a detection after it
    run_samples(20000);
    drain();
    require(realigns >= 9 && resets >= 4 && records_seen > 0 && detect_seen > 0, "realigns, resets, records or detections");
  endtask

  task automatic test_full();
    settings_t s;
    ifms_noise(4.0, 0, 0);
    ifms_tone(0, 4.0, 0.2, 0.0, 0.0);
    ifms_pulses(30.0, 6, 60);
    s = notch_settings(3);
    s.blank_mode = 1;
    s.threshold = 400;
    s.pre = 2;
    s.post = 2;
    s.ovl_set = 20;
    s.ovl_clear = 10;
    s.ovl_hold = 0;
    s.notch_hold = 0;
    s.notch_set = 25;
    s.notch_clear = 20;
    agc_window_setting = 4;
    apply_settings(s);
    ready_mode = READY_STALL;
    ready_percent = 50;
    run_samples(25000);
    // epochs limit the events to one per kind
    start_epochs(1100, 1500);
    run_samples(25000);
    // an overload that starts and ends every 64 samples saturates the count of starts
    stop_epochs();
    run_samples(2);
    ifms_pulses(30.0, 6, 64);
    start_epochs(20000, 1500);
    run_samples(43000);
    drain();
    require(lost_seen > 0 && events_seen > 50, "lost records under a stall");
    require(record_fields_seen[11] > 0, "a saturated count of overload starts");
  endtask

  // detection and overload exactly at their thresholds, found by a run of the model alone
  longint found_peak;
  int found_value;

  int tone_stop = -1;

  task automatic model_prerun(settings_t s, int samples, bit want_ratio);
    logic [CFG_W-1:0] v;
    int i, q;
    longint window;
    ifmm_reset();
    v = encode(s);
    for (int w = 0; w < CFG_WORDS; w++) ifmm_pending_word(w, int'(v[32*w+:32]));
    ifmm_pending_valid(1);
    ifmm_pending_valid(0);
    found_value = -100000;
    window = 0;
    for (int n = 0; n < samples; n++) begin
      bit closes;
      ifms_next(i, q);
      closes = window >= 15;
      window = closes ? 0 : window + 1;
      ifmm_fe_window(int'(closes), 4);
      if (n == tone_stop) ifms_tone_enable(0, 0);
      void'(ifmm_step(n, i, q, 0, 0));
      if (want_ratio && ifmm_probe(12) > found_value) begin
        found_value = int'(ifmm_probe(12));
        found_peak = n;
      end
      if (!want_ratio && closes && ifmm_probe(14) > found_value) begin
        found_value = int'(ifmm_probe(14));
        found_peak = n;
      end
    end
  endtask

  task automatic test_thresholds();
    settings_t s;
    // detection: SET equal to the largest ratio of the run
    s = notch_settings(1);
    s.notch_set = 32767;
    s.notch_clear = -32768;
    ifms_reset(seed);
    ifms_noise(4.0, 0, 0);
    ifms_tone(0, 6.0, 0.17, 0.0, 0.0);
    tone_stop = 4500;
    model_prerun(s, 6000, 1);
    tone_stop = -1;
    $display("tb_ifm: largest ratio %0d at sample %0d", found_value, found_peak);
    s.notch_set = found_value;
    s.notch_clear = found_value - 1;
    ifms_reset(seed);
    ifms_noise(4.0, 0, 0);
    ifms_tone(0, 6.0, 0.17, 0.0, 0.0);
    reset_dut(3, 1'b0);
    apply_settings(s);
    agc_window_setting = 4;
    run_samples(4500);
    ifms_tone_enable(0, 0);
    run_samples(1500 + LATENCY + 10);
    require(detect_seen > 0, "the detection at its threshold");

    // overload: SET so that the fullest window just reaches it, then one below
    for (int pass = 0; pass < 2; pass++) begin
      s = reset_settings();
      s.blank_mode = 1;
      s.threshold = 300;
      s.pre = 1;
      s.post = 1;
      s.ovl_set = 255;
      s.ovl_clear = 0;
      s.events = 1;
      ifms_reset(seed + 1);
      ifms_noise(4.0, 0, 0);
      ifms_pulses(30.0, 1, 37);
      model_prerun(s, 4000, 0);
      // B x 256 > SET x 16 starts overload: B x 16 = SET is the largest SET that does
      s.ovl_set = found_value * 16 - pass;
      $display("tb_ifm: fullest window %0d blanked, SET %0d", found_value, s.ovl_set);
      if (s.ovl_set > 255 || s.ovl_set < 1) error("fullest window out of the SET range");
      ifms_reset(seed + 1);
      ifms_noise(4.0, 0, 0);
      ifms_pulses(30.0, 1, 37);
      reset_dut(3, 1'b0);
      overload_seen = 0;
      apply_settings(s);
      run_samples(4000 + LATENCY + 10);
      if (pass == 0) require(overload_seen == 0, "no overload at exactly SET");
      else require(overload_seen > 0, "overload one above SET");
    end
    drain();
  endtask

  // a hot sample closer to the alignment than PRE still blanks itself and its post-window
  task automatic test_blank_start();
    settings_t s;
    ifms_noise(3.0, 0, 0);
    s = reset_settings();
    s.blank_mode = 1;
    s.threshold = 400;
    s.pre = 50;
    s.post = 5;
    s.record = 1;
    s.ovl_set = 0;
    apply_settings(s);
    for (int r = 0; r < 4; r++) begin
      spike_at = 10 + 12 * r;
      run_samples(LATENCY + 200);
      if (r % 2 == 0) realign_now();
      else reset_dut(2, 1'b1);
    end
    run_samples(LATENCY + 200);
    drain();
    require(realigns >= 2 && resets >= 2, "realigns and resets");
  endtask

  // PRE raised from 0 to 100 at an epoch E with a hot sample at E + 40. With the blanker on, its hot flag is never
  // read at the blank stage and the sample reaches the bus unchanged; raised while the blanker is off, the same
  // sample and its window are blanked (ifm.rst, Blanking)
  task automatic test_pre_raise();
    settings_t s;
    ifms_noise(3.0, 0, 0);
    ready_mode = READY_RANDOM;
    for (int round = 0; round < 4; round++) begin
      bit blanker_off = round % 2 == 1;
      longint epoch;
      s = reset_settings();
      s.blank_mode = blanker_off ? 0 : 1;
      s.threshold = 1000;
      s.pre = 0;
      s.post = 5;
      s.ovl_set = 0;
      s.record = 1;
      apply_and_wait(s);
      run_samples(LATENCY + 100);
      start_epochs(3000, LATENCY + pick(300, 900));
      run_samples(2);
      epoch = next_epoch;
      spike_shown = 1'b0;
      if (!blanker_off) spike_at = epoch + 40;
      s.pre = 100;
      apply_settings(s);
      run_samples(LATENCY + pick(300, 900) + 100);
      // the blanker on at the next epoch, and the spike once that set has reached the input
      if (blanker_off) begin
        s.blank_mode = 1;
        apply_and_wait(s);
        spike_at = next_index + 40;
      end
      while (!spike_shown) tick();
      $display("tb_ifm: round %0d, PRE raised %s at epoch %0d: spike at %0d shown as %0d,%0d", round,
               blanker_off ? "with the blanker off" : "with the blanker on", epoch, spike_at, spike_bus_i, spike_bus_q);
      if (blanker_off) begin
        expect_value("spike raised with the blanker off, bus I", spike_bus_i, 0);
        expect_value("spike raised with the blanker off, bus Q", spike_bus_q, 0);
      end else begin
        expect_value("spike behind a raised PRE, bus I", spike_bus_i, spike_value);
        expect_value("spike behind a raised PRE, bus Q", spike_bus_q, -spike_value);
      end
      stop_epochs();
      run_samples(LATENCY + 200);
      spike_at = -1;
    end
    drain();
  endtask

  // every bus sample of an interval is made with one setting, section 2 included
  task automatic test_section2_cfg();
    settings_t s;
    ifms_noise(4.0, 0, 0);
    ifms_tone(0, 10.0, 0.13, 0.0, 0.0);
    ifms_tone(1, 8.0, -0.21, 0.0, 0.0);
    start_epochs(1500, 1500);
    for (int r = 0; r < 8; r++) begin
      s = notch_settings(2);
      s.pole = r % 2 == 0 ? 6 : 10;
      s.pole_acq = r % 2 == 0 ? 2 : 4;
      s.step_acq = r % 2 == 0 ? 6 : 8;
      s.step_trk = r % 2 == 0 ? 12 : 16;
      s.avg = r % 2 == 0 ? 8 : 11;
      apply_and_wait(s);
      run_samples(200);
    end
    run_samples(3000);
    drain();
    require(taken_seen >= 8 && records_seen >= 6, "sets taken at epochs");
  endtask

  // automatic gain with TARGET + HYST of 2^22 or more and TARGET - HYST below 0
  localparam int WIDE_BOUNDS = 6;
  localparam int WIDE_TARGET[WIDE_BOUNDS] = '{500000, 'h3fffff, 'h3fffff, 0, 100, 'h200000};
  localparam int WIDE_HYST[WIDE_BOUNDS] = '{4000000, 'h3fffff, 1, 'h3fffff, 'h3ffff0, 'h200000};

  task automatic test_gain_bounds();
    settings_t s;
    longint level_windows, up_windows;
    ifms_noise(2.0, 0, 0);
    ready_mode = READY_RANDOM;
    for (int round = 0; round < 2 * WIDE_BOUNDS; round++) begin
      // ordinary bounds first, so the gain leaves its limits
      s = reset_settings();
      s.gain_mode = 2;
      s.gain_window = 4;
      s.gain_threshold = 3;
      s.gain_target = round % 2 == 0 ? 0 : 32;
      s.gain_hyst = 0;
      s.events = pick(0, 1);
      apply_and_wait(s);
      run_samples(pick(150, 600));
      s.gain_target = WIDE_TARGET[round % WIDE_BOUNDS];
      s.gain_hyst = WIDE_HYST[round % WIDE_BOUNDS];
      if (round >= WIDE_BOUNDS) start_epochs(pick(1100, 1600), pick(2, 1500));
      apply_and_wait(s);
      run_samples(LATENCY + pick(800, 1500));
      if (running) begin
        stop_epochs();
        run_samples(2);
      end
    end
    drain();
    level_windows = ifmm_probe(28);
    up_windows = ifmm_probe(29);
    $display("tb_ifm: wide gain bounds: %0d windows held, %0d stepped up, %0d stepped down", level_windows, up_windows,
             ifmm_probe(27));
    require(level_windows >= 300, "windows with wide bounds and the count inside them");
    require(up_windows >= 40, "windows with wide bounds and the count below TARGET - HYST");
  endtask

  // a set that changes PRE, NOTCH_MODE, EVENTS and the gain, taken at a step with a realign at or after the
  // take; in every third round a set taken without a realign runs its flight to the end first
  task automatic test_realign_take();
    settings_t s;
    longint waited;
    int missed;
    int flights_ended;
    ifms_noise(4.0, 0, 0);
    ifms_pulses(30.0, 6, 150);
    ready_mode = READY_RANDOM;
    missed = 0;
    flights_ended = 0;
    for (int round = 0; round < 36; round++) begin
      int offset;
      offset = round % 9;
      s = reset_settings();
      s.blank_mode = 1;
      s.threshold = 500;
      s.post = 2;
      s.ovl_set = 0;
      s.record = 1;
      s.pre = round % 2 == 0 ? pick(30, 60) : pick(0, 4);
      s.notch_mode = round % 2 == 0 ? 2 : (round % 4 == 1 ? 1 : 0);
      s.events = round % 2;
      s.gain_mode = round % 2 == 0 ? 1 : 0;
      s.gain_manual = pick(128, 1024);
      gap_low = 0;
      gap_high = round % 3 == 0 ? 0 : 30;
      if (round >= 18 && !running) start_epochs(pick(1100, 1600), pick(2, 1500));
      run_samples(LATENCY + pick(20, 400));

      // plain take
      if (round % 3 == 2) begin
        settings_t plain;
        plain = s;
        plain.gain_mode = 1;
        plain.gain_manual = pick(128, 1024);
        plain.events = 1 - s.events;
        new_set_check = 1'b0;
        apply_and_wait(plain);
        run_samples(LATENCY + pick(20, 100));
        if (ifmm_probe(8) == 0) flights_ended++;
      end

      new_set_check = 1'b0;
      take_realign_offset = offset;
      apply_settings(s);
      waited = 0;
      while (take_realign_offset >= 0 && waited < 200000) begin
        tick();
        waited++;
      end
      if (take_realign_offset >= 0) begin
        missed++;
        take_realign_offset = -1;
        take_realign_cycle = -1;
      end
    end
    run_samples(LATENCY + 200);
    drain();
    $display("tb_ifm: realigns at a take, by cycles after it: %p; %0d bus samples checked after them, %0d missed",
             take_realign_hits, new_set_samples, missed);
    $display("tb_ifm: %0d realigns at a step with a blanked sample on the bus", blanked_at_step_realign);
    for (int d = 0; d < 9; d++) require(take_realign_hits[d] >= 3, $sformatf("realigns %0d cycles after a take", d));
    require(new_set_samples >= 5000, "bus samples after a realign at a take");
    require(flights_ended == 12, "flights run to the end between realigns at a take");
  endtask

  // HOLD lowered to 1 while a clear run is already past 1,024 samples
  task automatic test_hold_lowered();
    settings_t s;
    int lowered;
    lowered = 0;
    ifms_noise(4.0, 0, 0);
    ready_mode = READY_RANDOM;
    for (int round = 0; round < 3; round++) begin
      longint waited;
      int run_before;
      bit fallen;
      s = notch_settings(round == 1 ? 3 : 1);
      s.notch_hold = 255;
      apply_and_wait(s);
      ifms_tone(0, 12.0, round == 2 ? -0.23 : 0.19, 0.0, 0.0);
      waited = 0;
      while (ifmm_probe(5) == 0 && waited < 40000) begin
        run_samples(100);
        waited += 100;
      end
      require(ifmm_probe(5) != 0, "a detection in section 1");
      ifms_tone_enable(0, 0);

      // a clear run past the new hold of 1,024
      waited = 0;
      while ((ifmm_probe(5) == 0 || ifmm_probe(16) <= 1024 + round * 300) && waited < 40000) begin
        run_samples(1);
        waited++;
      end
      s.notch_hold = 1;
      apply_settings(s);

      // the model clears DETECT with the run still past 1,024 when the set reaches the section
      fallen = 1'b0;
      run_before = 0;
      for (int n = 0; n < LATENCY + 3000 && !fallen; n++) begin
        run_before = int'(ifmm_probe(16));
        run_samples(1);
        fallen = ifmm_probe(5) == 0;
      end
      $display("tb_ifm: round %0d, DETECT fell %0d with a run of %0d", round, fallen, run_before);
      if (fallen && run_before > 1024) lowered++;
      run_samples(LATENCY + 500);
      apply_and_wait(notch_settings(1));
      run_samples(200);
    end
    drain();
    require(lowered == 3, $sformatf("DETECT cleared by a lowered HOLD in %0d of 3 rounds", lowered));
  endtask

  // the model's register map, which the top-level model uses, against the settings
  // encoding of this bench and the reset values of the register table
  function automatic int reg_mask(int address);
    case (address)
      'h10100: return 'h000000ff;
      'h10104: return 'hfff00fff;
      'h10108: return 'h03ff03ff;
      'h1010c: return 'h00ffffff;
      'h10110: return 'hff1fffff;
      'h10114: return 'hffffffff;
      'h10120: return 'h1f3f0fff;
      'h10124, 'h10128: return 'h003fffff;
      default: return 0;
    endcase
  endfunction

  function automatic int reg_reset(int address);
    case (address)
      'h10104: return 'hc7800180;
      'h10108: return 'h00100008;
      'h1010c: return 'h00045060;
      'h10110: return 'h370f67a8;
      'h10114: return 'h00280050;
      'h10120: return 'h0c0c0100;
      'h10124: return 'h00000100;
      'h10128: return 'h00000020;
      'h10144: return 'h00000100;
      default: return 0;
    endcase
  endfunction

  task automatic write_settings(settings_t s);
    int words[9];
    int addresses[9] = '{'h10100, 'h10104, 'h10108, 'h1010c, 'h10110, 'h10114, 'h10120, 'h10124, 'h10128};
    words[0] = s.blank_mode | (s.notch_mode << 2) | (s.gain_mode << 4) | (s.record << 6) | (s.events << 7);
    words[1] = s.threshold | (s.mult << 20) | (s.mean_shift << 28);
    words[2] = s.pre | (s.post << 16);
    words[3] = s.ovl_set | (s.ovl_clear << 8) | (s.ovl_hold << 16);
    words[4] = s.pole | (s.avg << 4) | (s.step_acq << 8) | (s.pole_acq << 13) | (s.step_trk << 16) |
               (s.notch_hold << 24);
    words[5] = (s.notch_set & 'hffff) | (s.notch_clear << 16);
    words[6] = s.gain_manual | (s.gain_threshold << 16) | (s.gain_window << 24);
    words[7] = s.gain_target;
    words[8] = s.gain_hyst;
    for (int r = 0; r < 9; r++) begin
      int data;
      // a write in two halves, with junk in the bytes not written
      expect_value("register write response", ifmm_reg_write(addresses[r], words[r] | 'h0000ffff, 'hc, 0), 0);
      expect_value("register write response", ifmm_reg_write(addresses[r], words[r] | 'hffff0000, 'h3, 0), 0);
      void'(ifmm_reg_read(addresses[r], data));
      expect_value($sformatf("register 0x%05x read back", addresses[r]), data, words[r] & reg_mask(addresses[r]));
    end
  endtask

  // sw/dm_regs.h against the register table: addresses, the fields of the settings registers, the mode values,
  // IFM_CTRL, IFM_STATUS and the read-only words, in the order of ifms_header
  localparam int SETTINGS_ADDRESSES[9] = '{'h10100, 'h10104, 'h10108, 'h1010c, 'h10110, 'h10114, 'h10120, 'h10124,
                                          'h10128};
  localparam int HEADER_ADDRESSES[19] = '{'h10100, 'h10100, 'h10104, 'h10108, 'h1010c, 'h10110, 'h10114, 'h10120,
                                         'h10124, 'h10128, 'h10130, 'h10140, 'h10144, 'h10148, 'h1014c, 'h10150,
                                         'h10154, 'h10158, 1 << 21};
  localparam int HEADER_SHIFTS[22] = '{0, 2, 4, 0, 20, 28, 0, 16, 0, 8, 16, 0, 4, 8, 13, 16, 24, 0, 16, 0, 16, 24};
  localparam int HEADER_VALUES[15] = '{0, 1, 2, 0, 1, 2, 3, 0, 1, 2, 256, 1, 2, 4, 'h100};
  localparam int HEADER_STATUS[20] = '{1, 2, 4, 8, 16, 'h300, 8, 1 << 16, 1 << 17, 1 << 24, 'hfff, 'hffff, 0,
                                      'hffff0000, 16, 'hffff, 0, 'hffff0000, 16, 'hffff};

  task automatic check_header();
    int expected[$];
    foreach (HEADER_ADDRESSES[k]) expected.push_back(HEADER_ADDRESSES[k]);
    foreach (SETTINGS_ADDRESSES[k]) expected.push_back(reg_mask(SETTINGS_ADDRESSES[k]));
    foreach (HEADER_SHIFTS[k]) expected.push_back(HEADER_SHIFTS[k]);
    foreach (HEADER_VALUES[k]) expected.push_back(HEADER_VALUES[k]);
    foreach (HEADER_STATUS[k]) expected.push_back(HEADER_STATUS[k]);
    expect_value("items of the register header", ifms_header_items(), expected.size());
    foreach (expected[k]) expect_value($sformatf("register header item %0d", k), ifms_header(k), expected[k]);
  endtask

  task automatic test_registers();
    int data;
    settings_t s;
    logic [CFG_W-1:0] want;
    check_header();
    ifmm_use_registers(1);
    ifmm_reset();
    for (int address = 'h10100; address < 'h10180; address += 4) begin
      expect_value($sformatf("read response 0x%05x", address), ifmm_reg_read(address, data), 0);
      expect_value($sformatf("reset value 0x%05x", address), data, reg_reset(address));
    end
    expect_value("write outside the block", ifmm_reg_write('h10180, 1, 'hf, 0), 1);
    expect_value("read outside the block", ifmm_reg_read('h100fc, data), 1);
    for (int r = 0; r < 200; r++) begin
      s = r == 0 ? reset_settings() : random_settings();
      s.notch_spare = 0;
      write_settings(s);
      // the first sample makes the next APPLY wait for the apply rule
      if (r == 1) void'(ifmm_step(0, 0, 0, 0, 0));
      void'(ifmm_reg_write('h10130, 1, 'h1, 0));
      want = encode(s);
      for (int w = 0; w < CFG_WORDS; w++)
        expect_value($sformatf("pending set word %0d", w), longint'({32'd0, ifmm_pending_get(w)}), want[32*w+:32]);
      void'(ifmm_reg_read('h10130, data));
      expect_value("IFM_CTRL PENDING", data, r == 0 ? 0 : 'h100);
    end
    ifmm_use_registers(0);
    ifmm_reset();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000000;
    debug = $test$plusargs("debug");
    if (ifmm_cfg_width() != CFG_W || ifmm_status_width() != STATUS_W) begin
      $display("tb_ifm: FAIL model widths %0d, %0d against %0d, %0d", ifmm_cfg_width(), ifmm_status_width(),
               CFG_W, STATUS_W);
      errors++;
      finish_test();
    end
    ifms_reset(seed);
    void'(ifms_random(0, 1));
    current = reset_settings();
    pending_vector = encode(current);
    fe_sample_i = 6'd0;
    fe_sample_q = 6'd0;
    fe_agc_gain = 6'd32;
    fe_agc_count = 22'd0;
    fe_dc_i = 6'd0;
    fe_dc_q = 6'd0;
    fe_agc_window = 5'd4;
    m_evt_ready = 1'b1;
    cfg_pending = pending_vector;
    cfg_pending_valid = 1'b0;
    epoch_index = 64'd0;
    ifms_noise(5.0, 0, 0);
    agc_window_setting = pick(4, 8);
    reset_dut(4, 1'b0);
    case (test)
      "bypass": test_bypass();
      "random": test_random();
      "modes": test_modes();
      "gaps": test_gaps();
      "tones": test_tones();
      "restart": test_restart();
      "realign": test_realign();
      "full": test_full();
      "thresholds": test_thresholds();
      "blank_start": test_blank_start();
      "section2_cfg": test_section2_cfg();
      "registers": test_registers();
      "gain_bounds": test_gain_bounds();
      "realign_take": test_realign_take();
      "hold_lowered": test_hold_lowered();
      "pre_raise": test_pre_raise();
      default: error($sformatf("unknown test %s", test));
    endcase
    finish_test();
  end
endmodule

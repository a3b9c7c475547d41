`include "dm_defs.vh"
`include "dm_ifm_defs.vh"

// testbench models keep their state in variables updated in program order
/* verilator lint_off BLKSEQ */
module tb_ifm_fig;

  import "DPI-C" function int fe_init(input longint seed);
  import "DPI-C" function int fe_load_codes(input string path);
  import "DPI-C" function int fe_load_secondary(input string path);
  import "DPI-C" function int fe_add_e1(
    input int data_slot,
    input int pilot_slot,
    input int secondary_index,
    input real cn0_dbhz,
    input real code_phase,
    input real doppler,
    input real doppler_rate,
    input real carrier_phase
  );
  import "DPI-C" function void fe_tone_config(
    input int tone,
    input real freq_hz,
    input real jn_db,
    input real drift_hz_per_s,
    input longint onset_sample
  );
  import "DPI-C" function void fe_pulse_config(
    input real width_us,
    input real duty,
    input real power_db,
    input real jitter,
    input longint onset_sample
  );
  import "DPI-C" function int fig_open(input string prefix, input int satellite, input string settings);
  import "DPI-C" function void fig_note(input string name, input real value);
  import "DPI-C" function void fig_drive(input int agc_word, output int sample_i, output int sample_q);
  import "DPI-C" function void fig_input(input longint n, input int fe_i, input int fe_q, input int flags);
  import "DPI-C" function void fig_bus(
    input longint n,
    input int value_i,
    input int value_q,
    input int flags,
    input int gain,
    input int freq,
    input int freq2
  );
  import "DPI-C" function longint fig_bus_count();
  import "DPI-C" function int fig_close();
  import "DPI-C" function int fig_measure(input string arguments);
  import "DPI-C" function string fig_missed();

  localparam real SAMPLE_RATE = 56.25e6;
  localparam int SAMPLE_CYCLES = 8;
  localparam int DRIVE_PHASE = 3;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic [                  3:0] fe_i = 4'd0;
  logic [                  3:0] fe_q = 4'd0;
  logic [                  5:0] fe_agc_gain;
  logic [    `DM_IFM_CFG_W-1:0] cfg_pending = `DM_IFM_CFG_RESET;
  logic                         cfg_pending_valid = 1'b0;
  logic                         cfg_taken;
  logic                         fe_sample_valid;
  logic [                  5:0] fe_sample_i;
  logic [                  5:0] fe_sample_q;
  logic [                 63:0] fe_sample_index;
  logic                         fe_exclude;
  logic                         fe_agc_window_event;
  logic                         sample_valid;
  logic [                  5:0] sample_i;
  logic [                  5:0] sample_q;
  logic [                 63:0] sample_index;
  logic [ `DM_IFM_STATUS_W-1:0] status;

  ifm_fig_dut dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fe_i               (fe_i),
      .fe_q               (fe_q),
      .fe_agc_gain        (fe_agc_gain),
      .cfg_pending        (cfg_pending),
      .cfg_pending_valid  (cfg_pending_valid),
      .cfg_taken          (cfg_taken),
      .fe_sample_valid    (fe_sample_valid),
      .fe_sample_i        (fe_sample_i),
      .fe_sample_q        (fe_sample_q),
      .fe_sample_index    (fe_sample_index),
      .fe_exclude         (fe_exclude),
      .fe_agc_window_event(fe_agc_window_event),
      .sample_valid       (sample_valid),
      .sample_i           (sample_i),
      .sample_q           (sample_q),
      .sample_index       (sample_index),
      .status             (status)
  );

  always #1 clk = ~clk;

  longint cycle = 0;
  longint max_cycles;
  bit driving = 0;
  bit recording = 0;
  int errors = 0;

  // scene
  longint seed;
  string test;
  real run_ms;
  real onset_ms;
  real tone_freq[2];
  real tone_jn[2];
  real tone_drift;
  real pulse_width;
  real pulse_duty;
  real pulse_power;
  real pulse_jitter;
  real cn0;
  string cases_dir;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $error("TEST FAILED: no end after %0d cycles", max_cycles);
      $finish;
    end
  end

  // front end, one sample every eight cycles with the gain word of dm_fe
  always @(posedge clk) begin
    if (driving && (cycle % SAMPLE_CYCLES) == DRIVE_PHASE) begin
      int value_i;
      int value_q;
      fig_drive(int'(fe_agc_gain), value_i, value_q);
      fe_i <= 4'(value_i);
      fe_q <= 4'(value_q);
    end
  end

  // both sample buses into the run's files
  always @(posedge clk) begin
    if (recording && fe_sample_valid)
      fig_input(longint'(fe_sample_index), int'($signed(fe_sample_i)), int'($signed(fe_sample_q)),
                (int'(fe_exclude) << 1) | (int'(fe_agc_window_event) << 7));
    if (recording && sample_valid)
      fig_bus(longint'(sample_index), int'($signed(sample_i)), int'($signed(sample_q)),
              int'(status[4:0]) | (int'(status[`DM_IFM_STATUS_SOURCE]) << 5),
              int'(status[`DM_IFM_STATUS_GAIN]), int'($signed(status[`DM_IFM_STATUS_FREQ1])),
              int'($signed(status[`DM_IFM_STATUS_FREQ2])));
  end

  // recommended settings are the reset values, with the stages turned on
  function automatic logic [`DM_IFM_CFG_W-1:0] recommended();
    logic [`DM_IFM_CFG_W-1:0] cfg = `DM_IFM_CFG_RESET;
    cfg[`DM_IFM_CFG_BLANK_MODE] = `DM_IFM_BLANK_DIRECT;
    cfg[`DM_IFM_CFG_NOTCH_MODE] = `DM_IFM_NOTCH_AUTO;
    cfg[`DM_IFM_CFG_GAIN_MODE] = `DM_IFM_GAIN_AUTO_MODE;
    return cfg;
  endfunction

  function automatic longint samples_of(input real ms);
    return longint'(ms * 1e-3 * SAMPLE_RATE);
  endfunction

  // one run from reset: scene, settings, samples into files named by prefix
  task automatic run(input string prefix, input logic [`DM_IFM_CFG_W-1:0] cfg, input bit with_signal,
                     input bit with_tones, input bit with_pulses);
    int satellite = -1;
    longint onset = samples_of(onset_ms);
    longint wanted = samples_of(run_ms);
    @(posedge clk);
    driving = 0;
    recording = 0;
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);

    void'(fe_init(seed));
    if (with_signal) begin
      satellite = fe_add_e1(7, 57, 2, cn0, 1000.5, 1234.5, 0.0, 0.3);
      if (satellite < 0) fail("the E1 satellite was not added");
    end
    if (with_tones) begin
      for (int k = 0; k < 2; k++)
        fe_tone_config(k, tone_freq[k], tone_jn[k], k == 0 ? tone_drift : 0.0, onset);
    end
    if (with_pulses) fe_pulse_config(pulse_width, pulse_duty, pulse_power, pulse_jitter, onset);
    if (fig_open(prefix, satellite, $sformatf("%0h", cfg)) != 0) fail("the run's files were not opened");
    fig_note("onset", real'(onset));
    fig_note("seconds", run_ms * 1e-3);
    fig_note("drift", with_tones ? tone_drift : 0.0);

    // the same drive phase from reset in every scene keeps the capture offset
    cfg_pending <= cfg;
    while ((cycle % SAMPLE_CYCLES) != 0) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    cfg_pending_valid <= 1'b1;
    @(posedge clk);
    while (!cfg_taken) @(posedge clk);
    cfg_pending_valid <= 1'b0;

    driving = 1;
    recording = 1;
    while (fig_bus_count() < wanted) @(posedge clk);
    recording = 0;
    driving = 0;
    if (fig_close() != 0) fail($sformatf("run %s wrote bad files", prefix));
    $display("run %s: %0d samples, %0d cycles so far", prefix, wanted, cycle);
  endtask

  task automatic fail(input string message);
    $error("TEST FAILED: %s", message);
    $finish;
  endtask

  // the failure line of a miss names only the missed figure keys, for dv/run_tests.py
  task automatic judge(input string arguments);
    int verdict = fig_measure(arguments);
    if (verdict == 0) $display("TEST PASSED");
    else if (verdict == 1) $error("TEST FAILED: figures missed: %s", fig_missed());
    else $error("TEST FAILED: the figures could not be measured");
  endtask

  function automatic real real_arg(input string name, input real fallback);
    real value;
    if ($value$plusargs({name, "=%f"}, value)) return value;
    return fallback;
  endfunction

  initial begin
    logic [`DM_IFM_CFG_W-1:0] cfg;
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200_000_000;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    run_ms = real_arg("ms", 10.0);
    onset_ms = real_arg("onset_ms", 1.0);
    tone_freq[0] = real_arg("freq", 1.023e6);
    tone_jn[0] = real_arg("jn", -300.0);
    tone_freq[1] = real_arg("freq2", 0.0);
    tone_jn[1] = real_arg("jn2", -300.0);
    tone_drift = real_arg("drift", 0.0);
    pulse_width = real_arg("width", 10.0);
    pulse_duty = real_arg("duty", 0.0);
    pulse_power = real_arg("pulse_db", 30.0);
    pulse_jitter = real_arg("jitter", 0.0);
    cn0 = real_arg("cn0", 45.0);
    if (fe_load_codes({cases_dir, "/standin_codes.hex"}) < 0) fail("stand-in codes not loaded");
    if (fe_load_secondary({cases_dir, "/standin_secondary.hex"}) < 0) fail("secondary codes not loaded");

    cfg = recommended();
    case (test)
      "tone": begin
        run("tone", cfg, 0, 1, 0);
        judge("measure --figure tone --runs tone --clean");
      end
      "snr": begin
        run("clean", cfg, 1, 0, 0);
        run("tone", cfg, 1, 1, 0);
        judge("measure --figure snr --runs clean,tone --clean");
      end
      "forced": begin
        cfg[`DM_IFM_CFG_NOTCH_MODE] = `DM_IFM_NOTCH_BLANKER;
        run("bypass", cfg, 1, 0, 0);
        cfg[`DM_IFM_CFG_NOTCH_MODE] = `DM_IFM_NOTCH_SECTION1;
        run("forced", cfg, 1, 0, 0);
        judge("measure --figure forced --runs bypass,forced --clean");
      end
      "pulse": begin
        run("clean", cfg, 1, 0, 0);
        run("pulse", cfg, 1, 0, 1);
        judge("measure --figure pulse --runs clean,pulse --clean");
      end
      "combined": begin
        run("clean", cfg, 1, 0, 0);
        run("tone", cfg, 1, 1, 0);
        run("pulse", cfg, 1, 0, 1);
        run("both", cfg, 1, 1, 1);
        judge("measure --figure combined --runs clean,tone,pulse,both --clean");
      end
      "selftest": begin
        judge("selftest --trials 4 --codes 1024 --model");
      end
      default: fail($sformatf("unknown test '%s'", test));
    endcase
    $finish;
  end

endmodule

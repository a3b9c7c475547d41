package dm_tb_pkg;

  // front end
  import "DPI-C" function int fe_init(input longint seed);
  import "DPI-C" function int fe_load_codes(input string path);
  import "DPI-C" function int fe_load_secondary(input string path);
  import "DPI-C" function int fe_code_word(input int index);
  import "DPI-C" function int fe_secondary_code(input int index);
  import "DPI-C" function void fe_set_front(
    input real sigma,
    input int agc_nominal,
    input real agc_step_db,
    input real dc_i,
    input real dc_q,
    input int quant_floor
  );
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
  import "DPI-C" function int fe_add_gps(
    input int slot,
    input real cn0_dbhz,
    input real code_phase,
    input real doppler,
    input real doppler_rate,
    input real carrier_phase
  );
  import "DPI-C" function void fe_set_data_seed(input int sat, input longint seed);
  import "DPI-C" function void fe_set_enable(input int sat, input int enable);
  import "DPI-C" function void fe_next_sample(input int agc_word, output int sample_i, output int sample_q);
  import "DPI-C" function longint fe_sample_count();
  import "DPI-C" function real fe_code_phase(input int sat, input longint sample);
  import "DPI-C" function longint fe_code_epoch(input int sat, input longint sample);
  import "DPI-C" function real fe_carrier_phase(input int sat, input longint sample);
  import "DPI-C" function real fe_doppler(input int sat, input longint sample);
  import "DPI-C" function int fe_data_symbol(input int sat, input longint epoch);
  import "DPI-C" function int fe_satellites();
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
  import "DPI-C" function int fe_tone_value(
    input int tone,
    input longint sample,
    output real value_i,
    output real value_q
  );
  import "DPI-C" function int fe_pulse_active(input longint sample);

  // reference model
  import "DPI-C" function void model_reset();
  import "DPI-C" function void model_code_write(input int word, input int value);
  import "DPI-C" function void model_regs_reset(input int build_engines);
  import "DPI-C" function int model_reg_count();
  import "DPI-C" function int model_reg_info(
    input int index,
    output int address,
    output int reset,
    output int rw_mask,
    output int w1c_mask
  );
  import "DPI-C" function int model_reg_write(input int address, input int data, input int strb);
  import "DPI-C" function int model_reg_read(input int address, output int data);
  import "DPI-C" function void model_code_window_preset(input int word, input int value);
  import "DPI-C" function int model_reg_write_at(input int address, input int data, input int strb,
                                                 input longint index);
  import "DPI-C" function int model_expected_count(input int ring);
  import "DPI-C" function longint model_expected_word(input int ring, input int record, input int word);
  import "DPI-C" function int model_find_record(input int ring, input longint word0, input longint word1);
  import "DPI-C" function void model_mark_matched(input int ring, input int record);
  import "DPI-C" function int model_unmatched(input int ring);
  import "DPI-C" function int model_expected_matched(input int ring, input int record);
  import "DPI-C" function int model_unmatched_before(input int ring, input longint index);
  import "DPI-C" function void model_trk_config(input int channel, input int word, input int value);
  import "DPI-C" function void model_fe_release(input longint edge0);
  import "DPI-C" function void model_fe_edge(input longint edge_number, input int value, input int latch_now);
  import "DPI-C" function longint model_fe_index_at(input longint cycle);
  import "DPI-C" function longint model_fe_input_cycle(input longint n);
  import "DPI-C" function longint model_fe_capture_index_at(input longint cycle);
  import "DPI-C" function longint model_fe_bus_input_cycle(input longint n);
  import "DPI-C" function int model_fe_faults();
  import "DPI-C" function void model_fe_plain_bus(input int on);
  import "DPI-C" function string model_fe_fault_reason();
  import "DPI-C" function int model_fe_aligned();
  import "DPI-C" function int model_word_ok(input int ring, input int record, input int word, input longint value);
  import "DPI-C" function longint model_next_boundary(input int channel);
  import "DPI-C" function longint model_boundary_after(input int channel, input int count);
  import "DPI-C" function int model_channel_running(input int channel);
  import "DPI-C" function int model_meas_running();
  import "DPI-C" function int model_meas_epoch();
  import "DPI-C" function int model_meas_dropped();
  import "DPI-C" function int model_meas_period();
  import "DPI-C" function int model_expected_words(input int ring, input int record);
  import "DPI-C" function void model_fe_config(input int dc_enable, input int dc_freeze, input int dc_shift,
                                               input int agc_window, input int agc_threshold, input int agc_target,
                                               input int agc_hysteresis, input int gain_min, input int gain_max);
  import "DPI-C" function int model_fe_gain(input longint cycle);
  import "DPI-C" function int model_fe_dc(input int component, input longint cycle);

  typedef struct {
    bit write;
    logic [16:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    bit aborted;
    bit to_model;
    longint unsigned address_cycle;
    longint unsigned data_cycle;
    longint unsigned response_cycle;
  } axil_access_t;

  longint unsigned cycle;
  int unsigned failures;
  bit finished;

  function automatic void fail(input string reason);
    failures++;
    if (!finished) begin
      finished = 1;
      $error("TEST FAILED: %s", reason);
      $finish;
    end
  endfunction

  function automatic void pass();
    if (!finished && failures == 0) begin
      finished = 1;
      $display("TEST PASSED");
    end
  endfunction

  function automatic int plusarg_int(input string name, input int default_value);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic string plusarg_string(input string name, input string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  function automatic int urandom_range_int(input int low, input int high);
    return low + int'($urandom_range(high - low, 0));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

endpackage

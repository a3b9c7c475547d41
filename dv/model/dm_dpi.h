#ifndef DM_DPI_H
#define DM_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

/* front end */
int fe_init(long long seed);
int fe_load_codes(const char *path);
int fe_load_secondary(const char *path);
int fe_code_word(int index);
int fe_secondary_code(int index);
void fe_set_front(double sigma, int agc_nominal, double agc_step_db, double dc_i, double dc_q,
                  int quant_floor);
int fe_add_e1(int data_slot, int pilot_slot, int secondary_index, double cn0_dbhz, double code_phase,
              double doppler, double doppler_rate, double carrier_phase);
int fe_add_gps(int slot, double cn0_dbhz, double code_phase, double doppler, double doppler_rate,
               double carrier_phase);
void fe_set_data_seed(int sat, long long seed);
void fe_set_enable(int sat, int enable);
void fe_next_sample(int agc_word, int *sample_i, int *sample_q);
void fe_next_analog(int agc_word, double *sample_i, double *sample_q);
long long fe_sample_count(void);
double fe_code_phase(int sat, long long sample);
long long fe_code_epoch(int sat, long long sample);
double fe_carrier_phase(int sat, long long sample);
double fe_doppler(int sat, long long sample);
int fe_data_symbol(int sat, long long epoch);
int fe_satellites(void);
double fe_amplitude(int sat);
double fe_noise_sigma(void);
/* interferers, added before the gain and the quantizer; fe_init clears them */
void fe_tone_config(int tone, double freq_hz, double jn_db, double drift_hz_per_s, long long onset_sample);
void fe_pulse_config(double width_us, double duty, double power_db, double jitter, long long onset_sample);
int fe_tone_value(int tone, long long sample, double *value_i, double *value_q);
int fe_pulse_active(long long sample);
int fe_e1_parts(int sat, long long sample, long long *chip_count);

int fe_check(long long seed);

/* reference model */
void model_reset(void);
void model_code_write(int word, int value);
void model_sample(long long index, int sample_i, int sample_q, int latch_now);
void model_engine_command(int op, int channel, long long index, long long start_index, int fraction, int chip,
                          int code_count, int second, int carr_phase, int code_rate, int carr_rate, long long mode,
                          long long slew);
void model_trk_config(int channel, int word, int value);
int model_trk_status(int channel);
int model_expected_count(int ring);
int model_expected_words(int ring, int record);
long long model_expected_word(int ring, int record, int word);
int model_find_record(int ring, long long word0, long long word1);
void model_mark_matched(int ring, int record);
int model_unmatched(int ring);
int model_expected_matched(int ring, int record);
int model_latch_count(void);
int model_unmatched_before(int ring, long long index);
void model_fe_reset(void);
void model_fe_release(long long edge0);
void model_fe_edge(long long edge, int value, int latch_now);
long long model_fe_index_at(long long cycle);
long long model_fe_input_cycle(long long n);
long long model_fe_capture_index_at(long long cycle);
long long model_fe_bus_input_cycle(long long n);
int model_fe_aligned(void);
void model_fe_config(int dc_enable, int dc_freeze, int dc_shift, int agc_window, int agc_threshold, int agc_target,
                     int agc_hysteresis, int gain_min, int gain_max);
int model_fe_gain(long long cycle);
int model_fe_dc(int component, long long cycle);
int model_fe_faults(void);
void model_fe_plain_bus(int on);
const char *model_fe_fault_reason(void);
int model_check(long long seed);
void model_regs_reset(int build_engines);
int model_reg_count(void);
int model_reg_info(int index, int *address, int *reset, int *rw_mask, int *w1c_mask);
int model_reg_write(int address, int data, int strb);
int model_reg_read(int address, int *data);
int model_reg_write_at(int address, int data, int strb, long long index);
int model_status_read_ok(int address, int data, long long index);
void model_code_window_preset(int word, int value);
int model_word_ok(int ring, int record, int word, long long value);
long long model_next_boundary(int channel);
long long model_boundary_after(int channel, int count);
int model_channel_running(int channel);
int model_channel_state(int channel);
int model_apply_pending(int channel);
int model_meas_running(void);
int model_meas_epoch(void);
int model_meas_dropped(void);
int model_meas_period(void);
int model_reg_write_cycle(int address, int data, int strb, long long index, long long handshake);
int model_pps_level(long long cycle);
int model_tm_mark(long long edge);
int model_pps_quiet(long long first, long long last);
int model_pps_fired(void);
int model_pps_rises(void);
int model_pps_skipped(void);
int model_pps_mode(long long cycle);
long long model_pps_origin(void);
int model_pps_report(void);
int model_pps_searches(void);
int model_pps_reports_ended(void);
int model_run_tag_check(int channel, long long index);
int model_run_refusals(int channel);
int model_engine_faults(void);
const char *model_engine_fault_reason(void);
void model_meas_hold(long long from, long long until);
int model_meas_flag_episodes(void);
int model_time_faults(void);
const char *model_time_fault_reason(void);
int model_evt_lost(int source);
void model_chan_command(int channel, int command);
int model_bj_status(int channel);
int model_bj_failures(void);
int model_sync_status(int channel);
int model_sync_slews(void);
void model_sync_slew_arrival(long long index);
int model_sync_request_unseen(void);
int model_sync_open_symbols(int channel);
long long model_sync_next_number(int channel);
int model_chan_faults(void);
const char *model_chan_fault_reason(void);

#ifdef __cplusplus
}
#endif

#endif

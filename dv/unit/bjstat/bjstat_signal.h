#ifndef BJSTAT_SIGNAL_H
#define BJSTAT_SIGNAL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define BJS_FS 56.25e6
#define BJS_CHIP_RATE 1.023e6
#define BJS_CARRIER_RATIO 1540.0
#define BJS_CODE_LENGTH 4092u
#define BJS_SEC_PERIOD 25u
#define BJS_UPDATE_LEAD 16384u
#define BJS_TAPS 5

/* engine dump flags */
#define BJS_FLAG_PARTIAL 0x01
#define BJS_FLAG_START 0x02
#define BJS_FLAG_MODE_APPLIED 0x04
#define BJS_FLAG_LATE_UPDATE 0x08
#define BJS_FLAG_JUMPED 0x10
#define BJS_FLAG_SLEWED 0x20

#define BJS_JUMP_NONE 0
#define BJS_JUMP_LATE 1
#define BJS_JUMP_EARLY 2

enum { BJS_PULSE_SIGNAL_MINUS, BJS_PULSE_SIGNAL_PLUS, BJS_PULSE_REPLICA_MINUS, BJS_PULSE_REPLICA_PLUS };

typedef struct {
  uint64_t state;
  int spare_valid;
  double spare;
} bjs_rng_t;

typedef struct {
  int channel;
  int32_t sums[12];
  uint64_t first_index;
  uint32_t length;
  uint64_t code_phase;
  uint32_t epoch;
  uint32_t second;
  uint32_t jumps;
  uint32_t slews;
  uint32_t code_rate;
  uint32_t carr_rate;
  uint32_t flags;
} bjs_dump_t;

typedef struct {
  uint32_t code_rate;
  uint32_t carr_rate;
  int jump;
  uint64_t not_before;
} bjs_update_t;

typedef struct {
  int channel;
  double cn0_dbhz;
  double noise_sigma;
  int signal_on;
  uint32_t early_spacing;
  uint32_t very_early_spacing;
  uint32_t sec_code;
  int polarity;

  /* truth: code error is signal minus replica phase in chips */
  double code_error;
  double carr_error;
  double carr_freq;
  double carr_freq_rate;

  /* replica nco */
  uint64_t phase;
  uint32_t epoch;
  uint32_t second;
  uint32_t jumps;
  uint64_t index;
  uint32_t code_rate;
  uint32_t carr_rate;
  uint32_t next_flags;
  int update_pending;
  bjs_update_t update;
  int jump_pending;

  /* last dump */
  double mid_code_error;
  double mid_freq_error;
  int applied_jump;
  int late_updates;

  double offsets[BJS_TAPS];
  double cholesky[BJS_TAPS][BJS_TAPS];
  bjs_rng_t rng;
} bjs_channel_t;

void bjs_rng_seed(bjs_rng_t *rng, uint64_t seed);
uint64_t bjs_rng_next(bjs_rng_t *rng);
double bjs_rng_uniform(bjs_rng_t *rng);
double bjs_rng_gauss(bjs_rng_t *rng);

double bjs_pulse_correlation(int signal, int replica, double tau);
double bjs_pilot_correlation(double tau);
double bjs_pilot_replica_correlation(double tau);
double bjs_data_correlation(double tau);
double bjs_discriminator_gain(double spacing);
double bjs_replica_rms(void);

void bjs_setup(bjs_channel_t *channel, uint64_t seed);
void bjs_start(bjs_channel_t *channel, uint64_t start_index, uint32_t epoch, uint32_t second, uint64_t start_phase,
               uint32_t code_rate, uint32_t carr_rate, bjs_dump_t *dump);
void bjs_next(bjs_channel_t *channel, bjs_dump_t *dump);
void bjs_update(bjs_channel_t *channel, const bjs_update_t *update);
double bjs_signal_amplitude(const bjs_channel_t *channel);
double bjs_noise_deviation(const bjs_channel_t *channel, uint32_t length);

#ifdef __cplusplus
}
#endif

#endif

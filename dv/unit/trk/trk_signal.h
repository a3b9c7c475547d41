#ifndef TRK_SIGNAL_H
#define TRK_SIGNAL_H

#include <stdint.h>

#include "../../model/trk_loop.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SIGNAL_FS 56.25e6
#define SIGNAL_CHIP_RATE 1.023e6
#define SIGNAL_CARRIER_RATIO 1540.0

enum { REPLICA_BPSK, REPLICA_BOC11, REPLICA_CBOC_PLUS, REPLICA_CBOC_MINUS };
enum { WAVEFORM_BPSK, WAVEFORM_CBOC_PLUS, WAVEFORM_CBOC_MINUS };

typedef struct {
  uint64_t state;
  int spare_valid;
  double spare;
} signal_rng_t;

typedef struct {
  int channel;
  int gps;
  int pilot_replica;
  int data_replica;
  int pilot_waveform;
  int data_waveform;
  uint32_t early_spacing;
  uint32_t very_early_spacing;
  double cn0_dbhz;
  int signal_on;
  double noise_sigma;
  int polarity;
  uint32_t sec_code;

  double code_error;
  double carr_error;
  double carr_freq;
  double carr_freq_rate;
  double last_code_error;
  double last_freq_error;

  uint64_t code_phase;
  uint32_t code_length;
  uint32_t sec_period;
  uint32_t epoch;
  uint32_t second;
  uint64_t index;
  uint64_t last_boundary;
  uint32_t code_rate;
  uint32_t carr_rate;
  int pending;
  trk_update_t update;
  int late_updates;
  uint32_t next_flags;
  int symbol;

  double offsets[5];
  double cholesky[5][5];
  signal_rng_t rng;
} signal_channel_t;

void signal_rng_seed(signal_rng_t *rng, uint64_t seed);
uint64_t signal_rng_next(signal_rng_t *rng);
double signal_rng_uniform(signal_rng_t *rng);
double signal_rng_gauss(signal_rng_t *rng);

double signal_correlation(int replica, int waveform, double tau);
double signal_autocorrelation(int replica, double tau);
double signal_slope(int replica, int waveform, double tau);
double signal_nominal_code_rate(int gps);

void signal_setup(signal_channel_t *channel, uint64_t seed);
void signal_start(signal_channel_t *channel, uint64_t start_index, uint64_t start_phase, uint32_t code_rate,
                  uint32_t carr_rate, trk_dump_t *dump);
void signal_next(signal_channel_t *channel, trk_dump_t *dump);
void signal_update(signal_channel_t *channel, const trk_update_t *update);

#ifdef __cplusplus
}
#endif

#endif

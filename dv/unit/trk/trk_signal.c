#include "trk_signal.h"

#include <math.h>
#include <string.h>

#include "../../tests/cases/trk_acf.h"

#define TWO_PI 6.283185307179586
#define TWO_POW_32 4294967296.0

/* random numbers */

void signal_rng_seed(signal_rng_t *rng, uint64_t seed) {
  rng->state = seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull;
  rng->spare_valid = 0;
  for (int i = 0; i < 4; i++) signal_rng_next(rng);
}

uint64_t signal_rng_next(signal_rng_t *rng) {
  uint64_t z = (rng->state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double signal_rng_uniform(signal_rng_t *rng) { return ((signal_rng_next(rng) >> 11) + 0.5) / 9007199254740992.0; }

double signal_rng_gauss(signal_rng_t *rng) {
  double radius;
  double angle;
  if (rng->spare_valid) {
    rng->spare_valid = 0;
    return rng->spare;
  }
  radius = sqrt(-2.0 * log(signal_rng_uniform(rng)));
  angle = TWO_PI * signal_rng_uniform(rng);
  rng->spare = radius * sin(angle);
  rng->spare_valid = 1;
  return radius * cos(angle);
}

/* correlation tables */

static double table_lookup(const double *table, double tau) {
  double position = fabs(tau) * (TRK_ACF_POINTS - 1);
  int index = (int)floor(position);
  if (index >= TRK_ACF_POINTS - 1) return 0.0;
  return table[index] + (position - index) * (table[index + 1] - table[index]);
}

double signal_correlation(int replica, int waveform, double tau) {
  return table_lookup(trk_acf_cross[replica][waveform], tau);
}

double signal_autocorrelation(int replica, double tau) { return table_lookup(trk_acf_auto[replica], tau); }

double signal_slope(int replica, int waveform, double tau) {
  double position = fabs(tau) * (TRK_ACF_POINTS - 1);
  int index = (int)floor(position + 1e-9);
  const double *table = trk_acf_cross[replica][waveform];
  if (index >= TRK_ACF_POINTS - 1) return 0.0;
  return (table[index + 1] - table[index]) * (TRK_ACF_POINTS - 1);
}

double signal_nominal_code_rate(int gps) {
  (void)gps;
  return SIGNAL_CHIP_RATE / SIGNAL_FS;
}

static double replica_rms(int replica) {
  return (replica == REPLICA_CBOC_PLUS || replica == REPLICA_CBOC_MINUS) ? sqrt(10.0) : 4.0;
}

/* channel */

void signal_setup(signal_channel_t *channel, uint64_t seed) {
  double covariance[5][5];
  double early = channel->early_spacing / 65536.0;
  double very_early = channel->very_early_spacing / 65536.0;

  channel->offsets[0] = very_early;
  channel->offsets[1] = early;
  channel->offsets[2] = 0.0;
  channel->offsets[3] = -early;
  channel->offsets[4] = -very_early;
  channel->code_length = channel->gps ? 1023 : 4092;
  channel->sec_period = channel->gps ? 20 : 25;

  for (int i = 0; i < 5; i++)
    for (int j = 0; j < 5; j++)
      covariance[i][j] = signal_autocorrelation(channel->pilot_replica, channel->offsets[i] - channel->offsets[j]);

  memset(channel->cholesky, 0, sizeof(channel->cholesky));
  for (int i = 0; i < 5; i++) {
    for (int j = 0; j <= i; j++) {
      double sum = covariance[i][j];
      for (int k = 0; k < j; k++) sum -= channel->cholesky[i][k] * channel->cholesky[j][k];
      if (i == j)
        channel->cholesky[i][i] = sqrt(sum > 1e-12 ? sum : 1e-12);
      else
        channel->cholesky[i][j] = sum / channel->cholesky[j][j];
    }
  }

  signal_rng_seed(&channel->rng, seed);
  channel->symbol = 1;
}

static int32_t to_sum(double value) {
  double rounded = floor(value + 0.5);
  if (rounded > 2147483647.0) return 2147483647;
  if (rounded < -2147483648.0) return (int32_t)0x80000000u;
  return (int32_t)rounded;
}

static double dirichlet(double frequency, uint32_t length) {
  double denominator = sin(M_PI * frequency);
  if (fabs(denominator) < 1e-15) return 1.0;
  return sin(M_PI * frequency * length) / (length * denominator);
}

static void make_dump(signal_channel_t *channel, uint32_t length, uint32_t flags, trk_dump_t *dump) {
  double code_rate = channel->code_rate / TWO_POW_32;
  double carr_rate = (int32_t)channel->carr_rate / TWO_POW_32;
  double true_code_rate = signal_nominal_code_rate(channel->gps) + channel->carr_freq / SIGNAL_CARRIER_RATIO;
  double middle = (length - 1) / 2.0;
  double code_error = channel->code_error + (true_code_rate - code_rate) * middle;
  double freq_error = channel->carr_freq - carr_rate;
  double phase = channel->carr_error + freq_error * middle + 0.5 * channel->carr_freq_rate * middle * middle;
  double loss = dirichlet(freq_error, length);
  double share = channel->gps ? 1.0 : 0.5;
  double amplitude = channel->signal_on
                         ? channel->noise_sigma * sqrt(2.0 * share * pow(10.0, channel->cn0_dbhz / 10.0) / SIGNAL_FS)
                         : 0.0;
  double pilot_gain = 31.0 * replica_rms(channel->pilot_replica);
  double data_gain = 31.0 * replica_rms(channel->data_replica);
  double pilot_noise = channel->noise_sigma * pilot_gain * sqrt((double)length);
  double data_noise = channel->noise_sigma * data_gain * sqrt((double)length);
  double rotation_i = cos(TWO_PI * phase);
  double rotation_q = sin(TWO_PI * phase);
  double pilot_sign;
  double white_i[5];
  double white_q[5];
  double data_value;

  if (channel->gps) {
    if (channel->epoch == 0) channel->symbol = (signal_rng_next(&channel->rng) & 1) ? -1 : 1;
    pilot_sign = channel->symbol;
  } else {
    pilot_sign = ((((channel->sec_code >> channel->epoch) & 1) ^ (channel->polarity & 1)) != 0) ? -1.0 : 1.0;
    channel->symbol = (signal_rng_next(&channel->rng) & 1) ? -1 : 1;
  }

  memset(dump, 0, sizeof(*dump));
  dump->channel = channel->channel;
  dump->first_index = channel->index;
  dump->length = length;
  dump->code_phase = channel->code_phase;
  dump->epoch = channel->epoch;
  dump->second = channel->second;
  dump->code_rate = channel->code_rate;
  dump->carr_rate = channel->carr_rate;
  dump->flags = flags | (channel->gps ? TRK_FLAG_GPS : 0);

  for (int k = 0; k < 5; k++) {
    white_i[k] = signal_rng_gauss(&channel->rng);
    white_q[k] = signal_rng_gauss(&channel->rng);
  }
  for (int k = 0; k < 5; k++) {
    double value = amplitude * length * pilot_gain * loss * pilot_sign *
                   signal_correlation(channel->pilot_replica, channel->pilot_waveform, code_error - channel->offsets[k]);
    double noise_i = 0.0;
    double noise_q = 0.0;
    for (int j = 0; j <= k; j++) {
      noise_i += channel->cholesky[k][j] * white_i[j];
      noise_q += channel->cholesky[k][j] * white_q[j];
    }
    dump->sums[2 * k] = to_sum(value * rotation_i + pilot_noise * noise_i);
    dump->sums[2 * k + 1] = to_sum(value * rotation_q + pilot_noise * noise_q);
  }

  data_value = channel->gps ? 0.0
                            : amplitude * length * data_gain * loss * channel->symbol *
                                  signal_correlation(channel->data_replica, channel->data_waveform, code_error);
  dump->sums[10] = to_sum(data_value * rotation_i + data_noise * signal_rng_gauss(&channel->rng));
  dump->sums[11] = to_sum(data_value * rotation_q + data_noise * signal_rng_gauss(&channel->rng));

  channel->last_code_error = code_error;
  channel->last_freq_error = freq_error * SIGNAL_FS;

  channel->code_error += (true_code_rate - code_rate) * length;
  channel->carr_error += freq_error * length + 0.5 * channel->carr_freq_rate * (double)length * length;
  channel->carr_error -= floor(channel->carr_error);
  channel->carr_freq += channel->carr_freq_rate * length;

  channel->code_phase = channel->code_phase + (uint64_t)length * channel->code_rate -
                        ((uint64_t)channel->code_length << 32);
  channel->last_boundary = channel->index;
  channel->index += length;
  channel->epoch++;
  if (channel->epoch == channel->sec_period) {
    channel->epoch = 0;
    channel->second = (channel->second + 1) & 0xffff;
  }
}

static uint32_t samples_to_boundary(const signal_channel_t *channel) {
  uint64_t remaining = ((uint64_t)channel->code_length << 32) - channel->code_phase;
  return (uint32_t)((remaining + channel->code_rate - 1) / channel->code_rate);
}

/* the pending update is taken at the boundary that ends each dump, before the next update can arrive */
static void boundary(signal_channel_t *channel) {
  channel->next_flags = 0;
  if (channel->pending && channel->index >= channel->update.not_before) {
    if (channel->last_boundary >= channel->update.not_before) {
      channel->next_flags |= TRK_FLAG_LATE_UPDATE;
      channel->late_updates++;
    }
    channel->code_rate = channel->update.code_rate;
    channel->carr_rate = channel->update.carr_rate;
    channel->pending = 0;
  }
}

void signal_start(signal_channel_t *channel, uint64_t start_index, uint64_t start_phase, uint32_t code_rate,
                  uint32_t carr_rate, trk_dump_t *dump) {
  channel->index = start_index;
  channel->last_boundary = start_index;
  channel->code_phase = start_phase;
  channel->code_rate = code_rate;
  channel->carr_rate = carr_rate;
  channel->epoch = 0;
  channel->second = 0;
  channel->pending = 0;
  make_dump(channel, samples_to_boundary(channel), TRK_FLAG_PARTIAL | TRK_FLAG_START, dump);
  boundary(channel);
}

void signal_next(signal_channel_t *channel, trk_dump_t *dump) {
  make_dump(channel, samples_to_boundary(channel), channel->next_flags, dump);
  boundary(channel);
}

void signal_update(signal_channel_t *channel, const trk_update_t *update) {
  channel->update = *update;
  channel->pending = 1;
}

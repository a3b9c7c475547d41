#include "bjstat_signal.h"

#include <math.h>
#include <string.h>

#define TWO_PI 6.283185307179586
#define TWO_POW_31 2147483648.0
#define TWO_POW_32 4294967296.0
#define SEGMENTS 12
#define CODE_SPAN ((uint64_t)BJS_CODE_LENGTH << 32)
#define HALF_CHIP (1ull << 31)

/* random numbers */

void bjs_rng_seed(bjs_rng_t *rng, uint64_t seed) {
  rng->state = seed * 0xd1342543de82ef95ull + 0x2545f4914f6cdd1dull;
  rng->spare_valid = 0;
  for (int i = 0; i < 4; i++) bjs_rng_next(rng);
}

uint64_t bjs_rng_next(bjs_rng_t *rng) {
  uint64_t z = (rng->state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double bjs_rng_uniform(bjs_rng_t *rng) { return ((bjs_rng_next(rng) >> 11) + 0.5) / 9007199254740992.0; }

double bjs_rng_gauss(bjs_rng_t *rng) {
  double radius;
  double angle;
  if (rng->spare_valid) {
    rng->spare_valid = 0;
    return rng->spare;
  }
  radius = sqrt(-2.0 * log(bjs_rng_uniform(rng)));
  angle = TWO_PI * bjs_rng_uniform(rng);
  rng->spare = radius * sin(angle);
  rng->spare_valid = 1;
  return radius * cos(angle);
}

/* chip pulses */

/* every pulse is constant on twelfths of a chip: BOC(1,1) changes sign at the
   half chip and BOC(6,1) on every twelfth */
static void pulse(int kind, double level[SEGMENTS]) {
  double a = sqrt(10.0 / 11.0);
  double b = sqrt(1.0 / 11.0);
  for (int i = 0; i < SEGMENTS; i++) {
    double boc11 = i < SEGMENTS / 2 ? 1.0 : -1.0;
    double boc61 = (i & 1) ? -1.0 : 1.0;
    switch (kind) {
      case BJS_PULSE_SIGNAL_MINUS: level[i] = a * boc11 - b * boc61; break;
      case BJS_PULSE_SIGNAL_PLUS: level[i] = a * boc11 + b * boc61; break;
      case BJS_PULSE_REPLICA_MINUS: level[i] = 3 * boc11 - boc61; break;
      default: level[i] = 3 * boc11 + boc61; break;
    }
  }
}

/* integral of signal(u) replica(u - tau) over u, both pulses zero outside one
   chip, normalized by their energies; random codes leave no other term */
double bjs_pulse_correlation(int signal, int replica, double tau) {
  double s[SEGMENTS];
  double r[SEGMENTS];
  double sum = 0.0;
  double energy_s = 0.0;
  double energy_r = 0.0;
  const double width = 1.0 / SEGMENTS;

  pulse(signal, s);
  pulse(replica, r);
  for (int i = 0; i < SEGMENTS; i++) {
    energy_s += s[i] * s[i] * width;
    energy_r += r[i] * r[i] * width;
    for (int j = 0; j < SEGMENTS; j++) {
      double low = fmax(i * width, j * width + tau);
      double high = fmin((i + 1) * width, (j + 1) * width + tau);
      if (high > low) sum += s[i] * r[j] * (high - low);
    }
  }
  return sum / sqrt(energy_s * energy_r);
}

double bjs_pilot_correlation(double tau) {
  return bjs_pulse_correlation(BJS_PULSE_SIGNAL_MINUS, BJS_PULSE_REPLICA_MINUS, tau);
}

double bjs_pilot_replica_correlation(double tau) {
  return bjs_pulse_correlation(BJS_PULSE_REPLICA_MINUS, BJS_PULSE_REPLICA_MINUS, tau);
}

double bjs_data_correlation(double tau) {
  return bjs_pulse_correlation(BJS_PULSE_SIGNAL_PLUS, BJS_PULSE_REPLICA_PLUS, tau);
}

/* gain per chip of the normalized early-minus-late power at early-late spacing d */
double bjs_discriminator_gain(double spacing) {
  double half = spacing / 2;
  double step = 1e-6;
  double slope = (bjs_pilot_correlation(half + step) - bjs_pilot_correlation(half - step)) / (2 * step);
  return 2 * fabs(slope) / bjs_pilot_correlation(half);
}

double bjs_replica_rms(void) { return sqrt(10.0); }

/* channel */

void bjs_setup(bjs_channel_t *channel, uint64_t seed) {
  double covariance[BJS_TAPS][BJS_TAPS];
  double early = channel->early_spacing / 65536.0;
  double very_early = channel->very_early_spacing / 65536.0;

  channel->offsets[0] = very_early;
  channel->offsets[1] = early;
  channel->offsets[2] = 0.0;
  channel->offsets[3] = -early;
  channel->offsets[4] = -very_early;

  for (int i = 0; i < BJS_TAPS; i++)
    for (int j = 0; j < BJS_TAPS; j++)
      covariance[i][j] = bjs_pilot_replica_correlation(channel->offsets[i] - channel->offsets[j]);

  memset(channel->cholesky, 0, sizeof(channel->cholesky));
  for (int i = 0; i < BJS_TAPS; i++)
    for (int j = 0; j <= i; j++) {
      double sum = covariance[i][j];
      for (int k = 0; k < j; k++) sum -= channel->cholesky[i][k] * channel->cholesky[j][k];
      if (i == j)
        channel->cholesky[i][i] = sqrt(sum > 1e-12 ? sum : 1e-12);
      else
        channel->cholesky[i][j] = sum / channel->cholesky[j][j];
    }

  bjs_rng_seed(&channel->rng, seed);
}

double bjs_signal_amplitude(const bjs_channel_t *channel) {
  /* pilot and data each carry half of the E1 power */
  if (!channel->signal_on) return 0.0;
  return channel->noise_sigma * sqrt(2.0 * 0.5 * pow(10.0, channel->cn0_dbhz / 10.0) / BJS_FS);
}

double bjs_noise_deviation(const bjs_channel_t *channel, uint32_t length) {
  return channel->noise_sigma * 31.0 * bjs_replica_rms() * sqrt((double)length);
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

static uint32_t samples_to_boundary(const bjs_channel_t *channel) {
  uint64_t remaining = CODE_SPAN - channel->phase;
  return (uint32_t)((remaining + channel->code_rate - 1) / channel->code_rate);
}

static void make_dump(bjs_channel_t *channel, bjs_dump_t *dump) {
  uint32_t length = samples_to_boundary(channel);
  double code_rate = channel->code_rate / TWO_POW_32;
  double carr_rate = (int32_t)channel->carr_rate / TWO_POW_32;
  double true_code_rate = BJS_CHIP_RATE / BJS_FS + channel->carr_freq / BJS_CARRIER_RATIO;
  double middle = (length - 1) / 2.0;
  double code_error = channel->code_error + (true_code_rate - code_rate) * middle;
  double freq_error = channel->carr_freq - carr_rate;
  double phase = channel->carr_error + freq_error * middle + 0.5 * channel->carr_freq_rate * middle * middle;
  double amplitude = bjs_signal_amplitude(channel) * length * 31.0 * bjs_replica_rms() * dirichlet(freq_error, length);
  double noise = bjs_noise_deviation(channel, length);
  double rotation_i = cos(TWO_PI * phase);
  double rotation_q = sin(TWO_PI * phase);
  double pilot_sign = (((channel->sec_code >> channel->epoch) & 1) ^ (uint32_t)(channel->polarity & 1)) ? -1.0 : 1.0;
  double symbol = (bjs_rng_next(&channel->rng) & 1) ? -1.0 : 1.0;
  double white_i[BJS_TAPS];
  double white_q[BJS_TAPS];
  double data;

  memset(dump, 0, sizeof(*dump));
  dump->channel = channel->channel;
  dump->first_index = channel->index;
  dump->length = length;
  dump->code_phase = channel->phase;
  dump->epoch = channel->epoch;
  dump->second = channel->second;
  dump->jumps = channel->jumps & 0xff;
  dump->code_rate = channel->code_rate;
  dump->carr_rate = channel->carr_rate;
  dump->flags = channel->next_flags;

  for (int k = 0; k < BJS_TAPS; k++) {
    white_i[k] = bjs_rng_gauss(&channel->rng);
    white_q[k] = bjs_rng_gauss(&channel->rng);
  }
  for (int k = 0; k < BJS_TAPS; k++) {
    double value = amplitude * pilot_sign * bjs_pilot_correlation(code_error - channel->offsets[k]);
    double noise_i = 0.0;
    double noise_q = 0.0;
    for (int j = 0; j <= k; j++) {
      noise_i += channel->cholesky[k][j] * white_i[j];
      noise_q += channel->cholesky[k][j] * white_q[j];
    }
    dump->sums[2 * k] = to_sum(value * rotation_i + noise * noise_i);
    dump->sums[2 * k + 1] = to_sum(value * rotation_q + noise * noise_q);
  }
  data = amplitude * symbol * bjs_data_correlation(code_error);
  dump->sums[10] = to_sum(data * rotation_i + noise * bjs_rng_gauss(&channel->rng));
  dump->sums[11] = to_sum(data * rotation_q + noise * bjs_rng_gauss(&channel->rng));

  channel->mid_code_error = code_error;
  channel->mid_freq_error = freq_error * BJS_FS;

  /* advance truth and replica to the boundary */
  channel->code_error += (true_code_rate - code_rate) * length;
  channel->carr_error += freq_error * length + 0.5 * channel->carr_freq_rate * (double)length * length;
  channel->carr_error -= floor(channel->carr_error);
  channel->carr_freq += channel->carr_freq_rate * length;
  channel->phase = channel->phase + (uint64_t)length * channel->code_rate - CODE_SPAN;
  channel->index += length;
  if (++channel->epoch == BJS_SEC_PERIOD) {
    channel->epoch = 0;
    channel->second = (channel->second + 1) & 0xffff;
  }
}

/* mode, then a due update, then moves when the ending integration was full */
static void boundary(bjs_channel_t *channel, const bjs_dump_t *ended) {
  channel->next_flags = 0;
  channel->applied_jump = BJS_JUMP_NONE;
  if (channel->update_pending && channel->index >= channel->update.not_before) {
    if (ended->first_index >= channel->update.not_before) {
      channel->next_flags |= BJS_FLAG_LATE_UPDATE;
      channel->late_updates++;
    }
    channel->code_rate = channel->update.code_rate;
    channel->carr_rate = channel->update.carr_rate;
    if (channel->update.jump != BJS_JUMP_NONE) channel->jump_pending = channel->update.jump;
    channel->update_pending = 0;
  }
  if (!(ended->flags & BJS_FLAG_PARTIAL) && channel->jump_pending != BJS_JUMP_NONE) {
    if (channel->jump_pending == BJS_JUMP_LATE) {
      channel->phase += HALF_CHIP;
      if (channel->phase >= CODE_SPAN) {
        channel->phase -= CODE_SPAN;
        if (++channel->epoch == BJS_SEC_PERIOD) {
          channel->epoch = 0;
          channel->second = (channel->second + 1) & 0xffff;
        }
      }
      channel->code_error -= 0.5;
    } else {
      if (channel->phase < HALF_CHIP) {
        channel->phase += CODE_SPAN;
        if (channel->epoch-- == 0) {
          channel->epoch = BJS_SEC_PERIOD - 1;
          channel->second = (channel->second - 1) & 0xffff;
        }
      }
      channel->phase -= HALF_CHIP;
      channel->code_error += 0.5;
    }
    channel->applied_jump = channel->jump_pending;
    channel->jump_pending = BJS_JUMP_NONE;
    channel->jumps = (channel->jumps + 1) & 0xff;
    channel->next_flags |= BJS_FLAG_JUMPED | BJS_FLAG_PARTIAL;
  }
}

void bjs_start(bjs_channel_t *channel, uint64_t start_index, uint32_t epoch, uint32_t second, uint64_t start_phase,
               uint32_t code_rate, uint32_t carr_rate, bjs_dump_t *dump) {
  uint32_t chip = (uint32_t)(start_phase >> 32);
  channel->index = start_index;
  channel->phase = ((uint64_t)(chip % BJS_CODE_LENGTH) << 32) | (start_phase & 0xffffffffull);
  channel->code_rate = code_rate;
  channel->carr_rate = carr_rate;
  channel->epoch = epoch % BJS_SEC_PERIOD;
  channel->second = second & 0xffff;
  channel->jumps = 0;
  channel->update_pending = 0;
  channel->jump_pending = BJS_JUMP_NONE;
  channel->late_updates = 0;
  channel->next_flags = BJS_FLAG_START | BJS_FLAG_PARTIAL;
  make_dump(channel, dump);
  boundary(channel, dump);
}

void bjs_next(bjs_channel_t *channel, bjs_dump_t *dump) {
  make_dump(channel, dump);
  boundary(channel, dump);
}

void bjs_update(bjs_channel_t *channel, const bjs_update_t *update) {
  channel->update = *update;
  channel->update_pending = 1;
}

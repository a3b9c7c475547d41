#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_dpi.h"

#define SAMPLE_RATE 56.25e6
#define CHIP_RATE 1.023e6
#define CARRIER_PER_CHIP 1540.0
#define E1_CHIPS 4092
#define GPS_CHIPS 1023
#define GPS_PERIODS_PER_BIT 20
#define SECONDARY_CHIPS 25
#define E1_SLOTS 100
#define GPS_SLOTS 32
#define E1_SLOT_WORDS 128
#define GPS_SLOT_WORDS 32
#define GPS_WORD_BASE (E1_SLOTS * E1_SLOT_WORDS)
#define CODE_WORDS (GPS_WORD_BASE + GPS_SLOTS * GPS_SLOT_WORDS)
#define MAX_SATELLITES 12
#define MAX_SECONDARY 16
#define TONES 2
#define TONE_OFF_DB -200.0
#define TWO_PI 6.283185307179586476925286766559

typedef struct {
  int gps;
  int enable;
  int data_slot;
  int pilot_slot;
  int secondary;
  double amplitude;
  double code_phase;
  double doppler;
  double doppler_rate;
  double carrier_phase;
  uint64_t data_seed;
} satellite_t;

typedef struct {
  int enable;
  double freq_hz;
  double jn_db;
  double drift_hz_per_s;
  long long onset;
  double phase;
} tone_t;

typedef struct {
  int enable;
  double width;
  double period;
  double power_db;
  double jitter;
  long long onset;
} pulse_t;

typedef struct {
  uint32_t code[CODE_WORDS];
  int codes_loaded;
  uint32_t secondary[MAX_SECONDARY];
  int secondary_count;
  satellite_t sat[MAX_SATELLITES];
  int count;
  double sigma;
  int agc_nominal;
  double agc_step_db;
  double dc_i;
  double dc_q;
  int quant_floor;
  uint64_t rng[4];
  long long sample;
  double spare;
  int have_spare;
  uint64_t seed;
  tone_t tone[TONES];
  pulse_t pulse;
} front_end_t;

static front_end_t fe;

static const double alpha = 0.95346258924559231;
static const double beta = 0.30151134457776363;

static uint64_t splitmix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t next_random(void) {
  uint64_t *s = fe.rng;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double uniform(void) { return ((double)(next_random() >> 11) + 0.5) * (1.0 / 9007199254740992.0); }

static double gaussian(void) {
  double radius;
  double angle;
  if (fe.have_spare) {
    fe.have_spare = 0;
    return fe.spare;
  }
  radius = sqrt(-2.0 * log(uniform()));
  angle = TWO_PI * uniform();
  fe.spare = radius * sin(angle);
  fe.have_spare = 1;
  return radius * cos(angle);
}

static long long floor_div(long long a, long long b) {
  long long q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

static int word_base(int slot) {
  if (slot < E1_SLOTS) return slot * E1_SLOT_WORDS;
  return GPS_WORD_BASE + (slot - E1_SLOTS) * GPS_SLOT_WORDS;
}

/* logic 0 is +1 and logic 1 is -1 */
static int chip_sign(int slot, int chip) {
  uint32_t word = fe.code[word_base(slot) + (chip >> 5)];
  return ((word >> (chip & 31)) & 1) ? -1 : 1;
}

static int valid_slot(int slot, int gps) {
  if (gps) return slot >= E1_SLOTS && slot < E1_SLOTS + GPS_SLOTS;
  return slot >= 0 && slot < E1_SLOTS;
}

/* loaded codes are kept, so a test can restart the scene without reloading */
int fe_init(long long seed) {
  int i;
  memset(fe.sat, 0, sizeof(fe.sat));
  fe.count = 0;
  fe.sample = 0;
  fe.have_spare = 0;
  fe.dc_i = 0.0;
  fe.dc_q = 0.0;
  fe.quant_floor = 0;
  fe.sigma = 2.5;
  fe.agc_nominal = 32;
  fe.agc_step_db = 0.5;
  fe.seed = (uint64_t)seed;
  memset(fe.tone, 0, sizeof(fe.tone));
  memset(&fe.pulse, 0, sizeof(fe.pulse));
  for (i = 0; i < 4; i++) fe.rng[i] = splitmix64((uint64_t)seed + 0x1234567ULL * (uint64_t)(i + 1));
  return 0;
}

static FILE *open_hex(const char *path) {
  FILE *file = fopen(path, "r");
  if (!file) fprintf(stderr, "front end: cannot open %s\n", path);
  return file;
}

static int read_hex(FILE *file, uint32_t *out, int capacity) {
  char line[256];
  int count = 0;
  while (fgets(line, sizeof(line), file)) {
    char *text = line;
    char *end;
    unsigned long value;
    while (*text == ' ' || *text == '\t') text++;
    if (text[0] == '/' || text[0] == '\n' || text[0] == '\r' || text[0] == 0) continue;
    value = strtoul(text, &end, 16);
    if (end == text) return -1;
    if (count >= capacity) return -1;
    out[count++] = (uint32_t)value;
  }
  return count;
}

int fe_load_codes(const char *path) {
  FILE *file = open_hex(path);
  int count;
  if (!file) return -1;
  count = read_hex(file, fe.code, CODE_WORDS);
  fclose(file);
  if (count != CODE_WORDS) {
    fprintf(stderr, "front end: %s holds %d words, %d expected\n", path, count, CODE_WORDS);
    return -1;
  }
  fe.codes_loaded = 1;
  return count;
}

int fe_load_secondary(const char *path) {
  FILE *file = open_hex(path);
  int count;
  if (!file) return -1;
  count = read_hex(file, fe.secondary, MAX_SECONDARY);
  fclose(file);
  if (count <= 0) {
    fprintf(stderr, "front end: %s holds no secondary code\n", path);
    return -1;
  }
  fe.secondary_count = count;
  return count;
}

int fe_code_word(int index) {
  if (index < 0 || index >= CODE_WORDS) return 0;
  return (int)fe.code[index];
}

int fe_secondary_code(int index) {
  if (index < 0 || index >= fe.secondary_count) return 0;
  return (int)fe.secondary[index];
}

void fe_set_front(double sigma, int agc_nominal, double agc_step_db, double dc_i, double dc_q,
                  int quant_floor) {
  fe.sigma = sigma;
  fe.agc_nominal = agc_nominal;
  fe.agc_step_db = agc_step_db;
  fe.dc_i = dc_i;
  fe.dc_q = dc_q;
  fe.quant_floor = quant_floor;
}

/* C/N0 of the whole signal against the noise density of both components */
static double amplitude_for(double cn0_dbhz) {
  double n0 = 2.0 * fe.sigma * fe.sigma / SAMPLE_RATE;
  return sqrt(n0 * pow(10.0, cn0_dbhz / 10.0));
}

static int add_satellite(const satellite_t *sat) {
  int id = fe.count;
  if (id >= MAX_SATELLITES) {
    fprintf(stderr, "front end: more than %d satellites\n", MAX_SATELLITES);
    return -1;
  }
  fe.sat[id] = *sat;
  fe.sat[id].enable = 1;
  fe.sat[id].data_seed = splitmix64(next_random());
  fe.count++;
  return id;
}

int fe_add_e1(int data_slot, int pilot_slot, int secondary_index, double cn0_dbhz, double code_phase,
              double doppler, double doppler_rate, double carrier_phase) {
  satellite_t sat;
  if (!valid_slot(data_slot, 0) || !valid_slot(pilot_slot, 0) || secondary_index < 0 ||
      secondary_index >= fe.secondary_count) {
    fprintf(stderr, "front end: bad E1 satellite (slots %d %d, secondary %d)\n", data_slot, pilot_slot,
            secondary_index);
    return -1;
  }
  memset(&sat, 0, sizeof(sat));
  sat.data_slot = data_slot;
  sat.pilot_slot = pilot_slot;
  sat.secondary = secondary_index;
  sat.amplitude = amplitude_for(cn0_dbhz);
  sat.code_phase = code_phase;
  sat.doppler = doppler;
  sat.doppler_rate = doppler_rate;
  sat.carrier_phase = carrier_phase;
  return add_satellite(&sat);
}

int fe_add_gps(int slot, double cn0_dbhz, double code_phase, double doppler, double doppler_rate,
               double carrier_phase) {
  satellite_t sat;
  if (!valid_slot(slot, 1)) {
    fprintf(stderr, "front end: bad GPS slot %d\n", slot);
    return -1;
  }
  memset(&sat, 0, sizeof(sat));
  sat.gps = 1;
  sat.data_slot = slot;
  sat.pilot_slot = slot;
  sat.amplitude = amplitude_for(cn0_dbhz);
  sat.code_phase = code_phase;
  sat.doppler = doppler;
  sat.doppler_rate = doppler_rate;
  sat.carrier_phase = carrier_phase;
  return add_satellite(&sat);
}

void fe_set_data_seed(int sat, long long seed) {
  if (sat >= 0 && sat < fe.count) fe.sat[sat].data_seed = (uint64_t)seed;
}

void fe_set_enable(int sat, int enable) {
  if (sat >= 0 && sat < fe.count) fe.sat[sat].enable = enable;
}

static double seconds(long long sample) { return (double)sample / SAMPLE_RATE; }

static double absolute_code_phase(const satellite_t *sat, long long sample) {
  double t = seconds(sample);
  double carrier_cycles = sat->doppler * t + 0.5 * sat->doppler_rate * t * t;
  return sat->code_phase + CHIP_RATE * t + carrier_cycles / CARRIER_PER_CHIP;
}

static double absolute_carrier_phase(const satellite_t *sat, long long sample) {
  double t = seconds(sample);
  return sat->carrier_phase + sat->doppler * t + 0.5 * sat->doppler_rate * t * t;
}

static int symbol_sign(const satellite_t *sat, long long symbol) {
  return (splitmix64(sat->data_seed ^ ((uint64_t)symbol * 0xd1b54a32d192ed03ULL)) & 1) ? -1 : 1;
}

/* unit-power baseband value before the carrier */
static double satellite_value(const satellite_t *sat, long long sample) {
  double phase = absolute_code_phase(sat, sample);
  double whole = floor(phase);
  double fraction = phase - whole;
  long long chips = (long long)whole;

  if (sat->gps) {
    long long period = floor_div(chips, GPS_CHIPS);
    int chip = (int)(chips - period * GPS_CHIPS);
    return (double)(symbol_sign(sat, floor_div(period, GPS_PERIODS_PER_BIT)) * chip_sign(sat->data_slot, chip));
  } else {
    long long period = floor_div(chips, E1_CHIPS);
    int chip = (int)(chips - period * E1_CHIPS);
    int secondary_chip = (int)(period - floor_div(period, SECONDARY_CHIPS) * SECONDARY_CHIPS);
    int secondary = ((fe.secondary[sat->secondary] >> secondary_chip) & 1) ? -1 : 1;
    int boc11 = fraction < 0.5 ? 1 : -1;
    int boc61 = ((int)(fraction * 12.0) & 1) ? -1 : 1;
    double data = symbol_sign(sat, period) * chip_sign(sat->data_slot, chip);
    double pilot = secondary * chip_sign(sat->pilot_slot, chip);
    double cboc_plus = alpha * boc11 + beta * boc61;
    double cboc_minus = alpha * boc11 - beta * boc61;
    return (data * cboc_plus - pilot * cboc_minus) * 0.70710678118654752440;
  }
}

/*
 * Interferers draw nothing from the noise generator: their phases come from
 * hashes of the seed, so the noise and signal of a scene stay the same with
 * or without them.
 */
static double hashed_uniform(uint64_t key) {
  return ((double)(splitmix64(fe.seed ^ key) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double relative_amplitude(double db) { return fe.sigma * sqrt(2.0 * pow(10.0, db / 10.0)); }

void fe_tone_config(int tone, double freq_hz, double jn_db, double drift_hz_per_s, long long onset_sample) {
  tone_t *entry;
  if (tone < 0 || tone >= TONES) {
    fprintf(stderr, "front end: bad tone %d\n", tone);
    return;
  }
  entry = &fe.tone[tone];
  entry->enable = jn_db >= TONE_OFF_DB;
  entry->freq_hz = freq_hz;
  entry->jn_db = jn_db;
  entry->drift_hz_per_s = drift_hz_per_s;
  entry->onset = onset_sample;
  entry->phase = hashed_uniform(0x746f6e6530ULL + (uint64_t)tone);
}

void fe_pulse_config(double width_us, double duty, double power_db, double jitter, long long onset_sample) {
  fe.pulse.enable = duty > 0.0 && width_us > 0.0;
  if (!fe.pulse.enable) return;
  if (duty > 1.0 || jitter < 0.0 || jitter > 1.0 - duty) {
    fprintf(stderr, "front end: bad pulses (duty %g, jitter %g)\n", duty, jitter);
    fe.pulse.enable = 0;
    return;
  }
  fe.pulse.width = width_us * 1e-6 * SAMPLE_RATE;
  fe.pulse.period = fe.pulse.width / duty;
  fe.pulse.power_db = power_db;
  fe.pulse.jitter = jitter;
  fe.pulse.onset = onset_sample;
}

/* cycles of the tone's phase at a sample, its frequency measured from the onset */
static double tone_cycles(const tone_t *tone, long long sample) {
  double t = (double)(sample - tone->onset) / SAMPLE_RATE;
  return tone->phase + tone->freq_hz * t + 0.5 * tone->drift_hz_per_s * t * t;
}

int fe_tone_value(int tone, long long sample, double *value_i, double *value_q) {
  const tone_t *entry;
  double angle;
  *value_i = 0.0;
  *value_q = 0.0;
  if (tone < 0 || tone >= TONES) return 0;
  entry = &fe.tone[tone];
  if (!entry->enable || sample < entry->onset) return 0;
  angle = TWO_PI * tone_cycles(entry, sample);
  *value_i = cos(angle);
  *value_q = sin(angle);
  return 1;
}

/*
 * Pulse k starts jitter x period x u(k) after onset + k x period, u uniform in
 * [0, 1), and covers the samples s with start <= s < start + width.
 */
static double pulse_start(long long k) {
  return (double)fe.pulse.onset + fe.pulse.period * ((double)k + fe.pulse.jitter * hashed_uniform(0x70756c7365ULL ^
                                                                                                   ((uint64_t)k << 20)));
}

static long long pulse_number(long long sample) {
  double start;
  long long k;
  if (!fe.pulse.enable || sample < fe.pulse.onset) return -1;
  k = (long long)floor((double)(sample - fe.pulse.onset) / fe.pulse.period);
  for (; k >= 0 && pulse_start(k) > (double)sample; k--) {
  }
  if (k < 0) return -1;
  start = pulse_start(k);
  return (double)sample < start + fe.pulse.width ? k : -1;
}

int fe_pulse_active(long long sample) { return pulse_number(sample) >= 0; }

/* each pulse is a carrier burst of its own frequency (within 10 MHz) and phase */
static void add_pulse(long long sample, double *real, double *imag) {
  long long k = pulse_number(sample);
  double amplitude;
  double freq;
  double angle;
  if (k < 0) return;
  amplitude = relative_amplitude(fe.pulse.power_db);
  freq = 20e6 * (hashed_uniform(0x6672657100ULL ^ ((uint64_t)k << 20)) - 0.5);
  angle = TWO_PI * (hashed_uniform(0x7068617300ULL ^ ((uint64_t)k << 20)) +
                    freq * (double)(sample - fe.pulse.onset) / SAMPLE_RATE);
  *real += amplitude * cos(angle);
  *imag += amplitude * sin(angle);
}

static void add_tones(long long sample, double *real, double *imag) {
  int k;
  for (k = 0; k < TONES; k++) {
    double value_i;
    double value_q;
    double amplitude;
    if (!fe_tone_value(k, sample, &value_i, &value_q)) continue;
    amplitude = relative_amplitude(fe.tone[k].jn_db);
    *real += amplitude * value_i;
    *imag += amplitude * value_q;
  }
}

void fe_next_analog(int agc_word, double *sample_i, double *sample_q) {
  double gain = pow(10.0, (agc_word - fe.agc_nominal) * fe.agc_step_db / 20.0);
  double real = fe.sigma * gaussian();
  double imag = fe.sigma * gaussian();
  int k;

  for (k = 0; k < fe.count; k++) {
    const satellite_t *sat = &fe.sat[k];
    double value;
    double angle;
    if (!sat->enable) continue;
    value = sat->amplitude * satellite_value(sat, fe.sample);
    angle = TWO_PI * absolute_carrier_phase(sat, fe.sample);
    real += value * cos(angle);
    imag += value * sin(angle);
  }
  add_tones(fe.sample, &real, &imag);
  add_pulse(fe.sample, &real, &imag);

  *sample_i = gain * real + fe.dc_i;
  *sample_q = gain * imag + fe.dc_q;
  fe.sample++;
}

static int quantize(double x) {
  double level = fe.quant_floor ? floor(x) : floor(x + 0.5);
  if (level > 7.0) return 7;
  if (level < -8.0) return -8;
  return (int)level;
}

void fe_next_sample(int agc_word, int *sample_i, int *sample_q) {
  double real;
  double imag;
  fe_next_analog(agc_word, &real, &imag);
  *sample_i = quantize(real);
  *sample_q = quantize(imag);
}

long long fe_sample_count(void) { return fe.sample; }

double fe_code_phase(int sat, long long sample) {
  double phase;
  double period;
  if (sat < 0 || sat >= fe.count) return -1.0;
  phase = absolute_code_phase(&fe.sat[sat], sample);
  period = fe.sat[sat].gps ? (double)GPS_CHIPS : (double)(E1_CHIPS * SECONDARY_CHIPS);
  return phase - period * floor(phase / period);
}

long long fe_code_epoch(int sat, long long sample) {
  long long chips;
  if (sat < 0 || sat >= fe.count) return 0;
  chips = (long long)floor(absolute_code_phase(&fe.sat[sat], sample));
  return floor_div(chips, fe.sat[sat].gps ? GPS_CHIPS : E1_CHIPS);
}

double fe_carrier_phase(int sat, long long sample) {
  if (sat < 0 || sat >= fe.count) return 0.0;
  return absolute_carrier_phase(&fe.sat[sat], sample);
}

double fe_doppler(int sat, long long sample) {
  if (sat < 0 || sat >= fe.count) return 0.0;
  return fe.sat[sat].doppler + fe.sat[sat].doppler_rate * seconds(sample);
}

int fe_data_symbol(int sat, long long epoch) {
  if (sat < 0 || sat >= fe.count) return 0;
  return symbol_sign(&fe.sat[sat], epoch);
}

int fe_satellites(void) { return fe.count; }

double fe_amplitude(int sat) {
  if (sat < 0 || sat >= fe.count) return 0.0;
  return fe.sat[sat].amplitude;
}

double fe_noise_sigma(void) { return fe.sigma; }

/*
 * Parts of an E1 satellite's value at a sample, for correlators outside the
 * design: bit 0 BOC(1,1) negative, bit 1 BOC(6,1) negative, bit 2 data chip
 * times symbol negative, bit 3 pilot chip times secondary chip negative. The
 * chip count is the whole chips since code phase 0. -1 for a bad or GPS
 * satellite.
 */
int fe_e1_parts(int sat, long long sample, long long *chip_count) {
  const satellite_t *entry;
  double phase;
  double whole;
  double fraction;
  long long chips;
  long long period;
  int chip;
  int secondary_chip;
  int parts = 0;
  if (sat < 0 || sat >= fe.count || fe.sat[sat].gps) return -1;
  entry = &fe.sat[sat];
  phase = absolute_code_phase(entry, sample);
  whole = floor(phase);
  fraction = phase - whole;
  chips = (long long)whole;
  period = floor_div(chips, E1_CHIPS);
  chip = (int)(chips - period * E1_CHIPS);
  secondary_chip = (int)(period - floor_div(period, SECONDARY_CHIPS) * SECONDARY_CHIPS);
  if (fraction >= 0.5) parts |= 1;
  if ((int)(fraction * 12.0) & 1) parts |= 2;
  if (symbol_sign(entry, period) * chip_sign(entry->data_slot, chip) < 0) parts |= 4;
  if ((((fe.secondary[entry->secondary] >> secondary_chip) & 1) ? -1 : 1) * chip_sign(entry->pilot_slot, chip) < 0)
    parts |= 8;
  *chip_count = chips;
  return parts;
}

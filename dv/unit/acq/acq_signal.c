#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SAMPLE_RATE 56.25e6
#define RESAMPLED_RATE 4.096e6
#define CHIP_RATE 1.023e6
#define CARRIER_RATIO 1540.0
#define MEMORY_WORDS 13824
#define DWELL_STAGGER 337500
#define ALPHA 0.95346258924559235 /* sqrt(10/11) */
#define BETA 0.30151134457776363  /* sqrt(1/11) */

enum { DATA_RANDOM, DATA_ALTERNATE, DATA_CONSTANT, DATA_EPOCH };

typedef struct {
  uint64_t seed;
  int on;
  int gps;
  int slot_data;
  int slot_pilot;
  int length;
  double amplitude;
  double sigma;
  double doppler;
  double chips_per_sample;
  double cycles_per_sample;
  double code_phase;
  double carrier_phase;
  int64_t origin;
  uint32_t secondary;
  int secondary_offset;
  int data_mode;
} signal_t;

static uint32_t memory[MEMORY_WORDS];
static signal_t signal_state;

static uint64_t splitmix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static double uniform(uint64_t x) { return ((double)(splitmix(x) >> 11) + 1.0) * 0x1.0p-53; }

static int word_base(int slot) { return slot < 100 ? 128 * slot : 12800 + 32 * (slot - 100); }

static int chip_sign(int slot, int chip) {
  uint32_t word = memory[word_base(slot) + (chip >> 5)];
  return ((word >> (chip & 31)) & 1) ? -1 : 1;
}

/* code memory */
void acq_memory_fill(int seed) {
  uint64_t key = splitmix((uint64_t)(uint32_t)seed ^ 0x6d656d6f7279ULL);
  for (int address = 0; address < MEMORY_WORDS; address++) {
    memory[address] = (uint32_t)(splitmix(key + (uint64_t)address) >> 16);
  }
}

int acq_memory_word(int address) {
  if (address < 0 || address >= MEMORY_WORDS) return 0;
  return (int)memory[address];
}

/* signal */
void acq_signal_setup(int seed, int on, int gps, int slot_data, int slot_pilot, double cn0_dbhz,
                      double doppler_hz, double code_phase, double carrier_phase, long long origin,
                      int secondary, int data_mode) {
  signal_t *s = &signal_state;
  memset(s, 0, sizeof(*s));
  s->seed = splitmix((uint64_t)(uint32_t)seed * 0x2545f4914f6cdd1dULL + (uint64_t)origin);
  s->on = on;
  s->gps = gps;
  s->slot_data = slot_data;
  s->slot_pilot = slot_pilot;
  s->length = gps ? 1023 : 4092;
  /* 2.5 input steps rms, the level at the AGC's reset setting */
  s->sigma = 2.5;
  /* C/N0 is that of the whole signal: C = A^2, N0 = 2 sigma^2 / fs */
  s->amplitude = s->sigma * sqrt(2.0 * pow(10.0, cn0_dbhz / 10.0) / SAMPLE_RATE);
  s->doppler = doppler_hz;
  s->chips_per_sample = CHIP_RATE * (1.0 + doppler_hz / (CHIP_RATE * CARRIER_RATIO)) / SAMPLE_RATE;
  s->cycles_per_sample = doppler_hz / SAMPLE_RATE;
  s->code_phase = fmod(code_phase, s->length);
  if (s->code_phase < 0) s->code_phase += s->length;
  s->carrier_phase = carrier_phase;
  s->origin = origin;
  s->secondary = (uint32_t)secondary & 0x1ffffff;
  /* an alternating pattern starts at secondary chip 0 so that its run is where the test puts it */
  s->secondary_offset = data_mode == DATA_ALTERNATE || data_mode == DATA_EPOCH
                            ? 0
                            : (int)(splitmix(s->seed ^ 0x5ec0ULL) % 25);
  s->data_mode = data_mode;
}

static int data_symbol(const signal_t *s, int64_t symbol) {
  switch (s->data_mode) {
    case DATA_ALTERNATE:
    case DATA_EPOCH:
      return (symbol & 1) ? -1 : 1;
    case DATA_CONSTANT:
      return 1;
    default:
      return (splitmix(s->seed ^ 0xda7aULL ^ ((uint64_t)symbol << 8)) & 1) ? -1 : 1;
  }
}

static double waveform(const signal_t *s, int64_t index) {
  double elapsed = (double)(index - s->origin);
  double phase = s->code_phase + elapsed * s->chips_per_sample;
  double whole = floor(phase);
  double fraction = phase - whole;
  int64_t epoch = (int64_t)floor(phase / s->length);
  int chip = (int)(whole - (double)epoch * s->length);

  /* DATA_EPOCH changes the sign at every epoch, also on a 1,023-chip code */
  if (s->gps) {
    int64_t symbol = s->data_mode == DATA_EPOCH ? epoch : (epoch >= 0 ? epoch / 20 : (epoch - 19) / 20);
    return data_symbol(s, symbol) * chip_sign(s->slot_data, chip);
  }

  /* boc(1,1) positive in the first half chip, boc(6,1) in the first twelfth */
  double boc11 = fraction < 0.5 ? 1.0 : -1.0;
  double boc61 = ((int)floor(fraction * 12.0) & 1) ? -1.0 : 1.0;
  int position = (int)(((epoch + s->secondary_offset) % 25 + 25) % 25);
  int secondary = ((s->secondary >> position) & 1) ? -1 : 1;
  double data = data_symbol(s, epoch) * chip_sign(s->slot_data, chip) * (ALPHA * boc11 + BETA * boc61);
  double pilot = secondary * chip_sign(s->slot_pilot, chip) * (ALPHA * boc11 - BETA * boc61);
  return (data - pilot) * M_SQRT1_2;
}

static int quantize(double value) {
  double level = floor(value);
  if (level < -8.0) level = -8.0;
  if (level > 7.0) level = 7.0;
  /* the front end's dc estimate settles at -1, so the bus carries 2x + 1 */
  return 2 * (int)level + 1;
}

void acq_signal_sample(long long index, int *sample_i, int *sample_q) {
  const signal_t *s = &signal_state;
  uint64_t key = s->seed ^ ((uint64_t)index * 0x9e3779b97f4a7c15ULL);
  double radius = s->sigma * sqrt(-2.0 * log(uniform(key)));
  double angle = 2.0 * M_PI * uniform(key ^ 0xa5a5a5a5a5a5a5a5ULL);
  double noise_i = radius * cos(angle);
  double noise_q = radius * sin(angle);
  double value_i = noise_i;
  double value_q = noise_q;

  if (s->on) {
    double carrier = s->carrier_phase + (double)(index - s->origin) * s->cycles_per_sample;
    double theta = 2.0 * M_PI * (carrier - floor(carrier));
    double amplitude = s->amplitude * waveform(s, index);
    value_i += amplitude * cos(theta);
    value_q += amplitude * sin(theta);
  }
  *sample_i = quantize(value_i);
  *sample_q = quantize(value_q);
}

/* delay of the code's first chip after the given sample, in resampled samples */
double acq_signal_delay(long long start) {
  const signal_t *s = &signal_state;
  double phase = s->code_phase + (double)(start - s->origin) * s->chips_per_sample;
  double chips = s->length - fmod(phase, s->length);
  if (chips >= s->length) chips -= s->length;
  return chips / (s->chips_per_sample * SAMPLE_RATE) * RESAMPLED_RATE;
}

/* floating-point map of the captured snapshot through dv/scripts/acq_map.py */
static int write_case(const char *directory, long long start, int dwells, int points) {
  char path[4096];
  int inputs = points == 16384 ? 225000 : 56250;

  snprintf(path, sizeof(path), "%s/samples.bin", directory);
  FILE *file = fopen(path, "wb");
  if (!file) return -1;
  for (int dwell = 0; dwell < dwells; dwell++) {
    for (int j = 0; j < inputs; j++) {
      int sample_i, sample_q;
      acq_signal_sample(start + (long long)DWELL_STAGGER * dwell + j, &sample_i, &sample_q);
      signed char pair[2] = {(signed char)sample_i, (signed char)sample_q};
      fwrite(pair, 1, 2, file);
    }
  }
  if (fclose(file) != 0) return -1;

  snprintf(path, sizeof(path), "%s/memory.hex", directory);
  file = fopen(path, "w");
  if (!file) return -1;
  for (int address = 0; address < MEMORY_WORDS; address++) fprintf(file, "%08x\n", memory[address]);
  return fclose(file) == 0 ? 0 : -1;
}

static void remove_case(const char *directory) {
  char path[4096];
  snprintf(path, sizeof(path), "%s/samples.bin", directory);
  unlink(path);
  snprintf(path, sizeof(path), "%s/memory.hex", directory);
  unlink(path);
  rmdir(directory);
}

int acq_map_run(const char *script, long long start, int points, int dwells, int slot_a, int slot_b,
                int two_codes, int bpsk, int flip, int centre, int span, int probe_delay0, int probe_m0,
                int probe_delay1, int probe_m1, double *peak, int *peak_delay, int *peak_m,
                double *second, int *second_delay, int *second_m, double *mean, double *probe0,
                double *probe1, double *direct0, double *direct1) {
  const char *temp = getenv("TMPDIR");
  char directory[4096];
  char command[8192];
  char line[512];
  int found = 0;
  int unparsed = 0;

  snprintf(directory, sizeof(directory), "%s/acqmap.XXXXXX", temp && *temp ? temp : P_tmpdir);
  if (!mkdtemp(directory)) {
    fprintf(stderr, "acq_map: no temporary directory\n");
    return -1;
  }
  if (write_case(directory, start, dwells, points) != 0) {
    fprintf(stderr, "acq_map: could not write the case\n");
    remove_case(directory);
    return -1;
  }

  snprintf(command, sizeof(command),
           "python3 %s --samples %s/samples.bin --memory %s/memory.hex --points %d --dwells %d "
           "--slot-a %d --slot-b %d --two-codes %d --bpsk %d --flip %d --centre %d --span %d "
           "--probe %d,%d --probe %d,%d",
           script, directory, directory, points, dwells, slot_a, slot_b, two_codes, bpsk, flip, centre,
           span, probe_delay0, probe_m0, probe_delay1, probe_m1);
  FILE *pipe = popen(command, "r");
  if (!pipe) {
    remove_case(directory);
    return -1;
  }
  int probes = 0;
  int directs = 0;
  while (fgets(line, sizeof(line), pipe)) {
    double value;
    int delay, m;
    if (sscanf(line, "peak %lf %d %d", &value, &delay, &m) == 3) {
      *peak = value;
      *peak_delay = delay;
      *peak_m = m;
      found |= 1;
    } else if (sscanf(line, "second %lf %d %d", &value, &delay, &m) == 3) {
      *second = value;
      *second_delay = delay;
      *second_m = m;
      found |= 2;
    } else if (sscanf(line, "mean %lf", &value) == 1) {
      *mean = value;
      found |= 4;
    } else if (sscanf(line, "probe %d %d %lf", &delay, &m, &value) == 3) {
      if (probes == 0) *probe0 = value;
      if (probes == 1) *probe1 = value;
      probes++;
    } else if (sscanf(line, "clipped %d", &delay) == 1) {
      fprintf(stderr, "acq_map: %d transform outputs clip, so no direct correlation is compared\n", delay);
    } else if (sscanf(line, "direct %d %d %lf", &delay, &m, &value) == 3) {
      if (directs == 0) *direct0 = value;
      if (directs == 1) *direct1 = value;
      directs++;
    } else {
      fprintf(stderr, "acq_map: unparsed line: %s", line);
      unparsed++;
    }
  }
  int status = pclose(pipe);
  remove_case(directory);
  if (status != 0 || found != 7 || probes != 2 || directs != 2 || unparsed != 0) {
    fprintf(stderr, "acq_map: script status %d, fields %d, probes %d, direct values %d\n", status, found,
            probes, directs);
    return -1;
  }
  return 0;
}

#ifdef __cplusplus
}
#endif

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <unistd.h>

#ifdef __cplusplus
extern "C" {
#endif

#define MEMORY_WORDS 13824
#define MAX_INPUTS (4 * 225000)

extern int fe_code_word(int index);

static signed char samples[2 * MAX_INPUTS];
static int sample_count;

/* snapshot input samples as the engine takes them */
void acq_map_clear(void) { sample_count = 0; }

void acq_map_sample(int sample_i, int sample_q) {
  if (sample_count >= MAX_INPUTS) return;
  samples[2 * sample_count] = (signed char)sample_i;
  samples[2 * sample_count + 1] = (signed char)sample_q;
  sample_count++;
}

int acq_map_count(void) { return sample_count; }

static int write_case(const char *directory) {
  char path[4200];

  snprintf(path, sizeof(path), "%s/samples.bin", directory);
  FILE *file = fopen(path, "wb");
  if (!file) return -1;
  fwrite(samples, 2, (size_t)sample_count, file);
  if (fclose(file) != 0) return -1;

  snprintf(path, sizeof(path), "%s/memory.hex", directory);
  file = fopen(path, "w");
  if (!file) return -1;
  for (int address = 0; address < MEMORY_WORDS; address++) {
    fprintf(file, "%08x\n", (unsigned)fe_code_word(address));
  }
  return fclose(file) == 0 ? 0 : -1;
}

static void remove_case(const char *directory) {
  char path[4200];
  snprintf(path, sizeof(path), "%s/samples.bin", directory);
  unlink(path);
  snprintf(path, sizeof(path), "%s/memory.hex", directory);
  unlink(path);
  rmdir(directory);
}

/* floating-point map of the recorded snapshot through dv/scripts/acq_map.py,
   with the direct correlation at the two probed cells */
int acq_map_check(const char *script, int points, int dwells, int slot_a, int slot_b, int two_codes,
                  int bpsk, int flip, int centre, int span, int probe_delay0, int probe_m0,
                  int probe_delay1, int probe_m1, double *peak, int *peak_delay, int *peak_m,
                  double *second, int *second_delay, int *second_m, double *mean, double *probe0,
                  double *probe1, double *direct0, double *direct1) {
  const char *temp = getenv("TMPDIR");
  char directory[4096];
  char command[9000];
  char line[512];
  int found = 0, probes = 0, directs = 0, unparsed = 0;
  int inputs = points == 16384 ? 225000 : 56250;

  if (sample_count != dwells * inputs) {
    fprintf(stderr, "acq_map: %d samples recorded, %d expected\n", sample_count, dwells * inputs);
    return -1;
  }
  snprintf(directory, sizeof(directory), "%s/acqmap.XXXXXX", temp && *temp ? temp : P_tmpdir);
  if (!mkdtemp(directory)) return -1;
  if (write_case(directory) != 0) {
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
  if (status != 0 || found != 7 || probes != 2 || directs != 2 || unparsed != 0) {
    fprintf(stderr, "acq_map: script status %d, fields %d, probes %d, direct values %d, case kept in %s\n",
            status, found, probes, directs, directory);
    return -1;
  }
  remove_case(directory);
  return 0;
}

#ifdef __cplusplus
}
#endif

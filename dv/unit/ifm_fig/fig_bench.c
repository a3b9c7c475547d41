#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>

#include "../../model/dm_dpi.h"

#define HISTORY 8192
#define MATCH_SAMPLES 64
#define NOTES 16
#define TWO_PI 6.283185307179586476925286766559

/* record layouts read by dv/scripts/ifm_float.py */
typedef struct {
  signed char raw_i;
  signed char raw_q;
  signed char fe_i;
  signed char fe_q;
  unsigned char gain;
  unsigned char flags;
  unsigned char parts;
  unsigned char window;
} input_record_t;

typedef struct {
  signed char value_i;
  signed char value_q;
  unsigned char flags;
  unsigned char pad;
  unsigned short gain;
  short freq;
  short freq2;
} bus_record_t;

typedef struct {
  char name[32];
  double value;
} note_t;

static struct {
  FILE *input;
  FILE *bus;
  FILE *carrier;
  FILE *chips;
  FILE *tone[2];
  char prefix[128];
  char settings[128];
  int satellite;
  int open;
  long long generated;
  signed char history_i[HISTORY];
  signed char history_q[HISTORY];
  unsigned char history_gain[HISTORY];
  long long offset;
  int offset_known;
  int pending;
  input_record_t waiting[MATCH_SAMPLES];
  long long inputs;
  long long buses;
  int errors;
  note_t notes[NOTES];
  int note_count;
} fig;

static FILE *open_output(const char *suffix) {
  char path[256];
  FILE *file;
  snprintf(path, sizeof(path), "%s_%s.bin", fig.prefix, suffix);
  file = fopen(path, "wb");
  if (!file) {
    fprintf(stderr, "fig: cannot write %s\n", path);
    fig.errors++;
  }
  return file;
}

int fig_open(const char *prefix, int satellite, const char *settings) {
  int tone;
  memset(&fig, 0, sizeof(fig));
  snprintf(fig.prefix, sizeof(fig.prefix), "%s", prefix);
  snprintf(fig.settings, sizeof(fig.settings), "%s", settings);
  fig.satellite = satellite;
  fig.input = open_output("input");
  fig.bus = open_output("bus");
  if (satellite >= 0) {
    fig.carrier = open_output("carrier");
    fig.chips = open_output("chips");
  }
  for (tone = 0; tone < 2; tone++) {
    double value_i;
    double value_q;
    if (fe_tone_value(tone, 1LL << 40, &value_i, &value_q)) {
      char suffix[8];
      snprintf(suffix, sizeof(suffix), "tone%d", tone);
      fig.tone[tone] = open_output(suffix);
    }
  }
  fig.open = 1;
  return fig.errors;
}

void fig_note(const char *name, double value) {
  if (fig.note_count >= NOTES) {
    fprintf(stderr, "fig: more than %d notes\n", NOTES);
    fig.errors++;
    return;
  }
  snprintf(fig.notes[fig.note_count].name, sizeof(fig.notes[0].name), "%s", name);
  fig.notes[fig.note_count].value = value;
  fig.note_count++;
}

void fig_drive(int agc_word, int *sample_i, int *sample_q) {
  int slot = (int)(fig.generated % HISTORY);
  fe_next_sample(agc_word, sample_i, sample_q);
  fig.history_i[slot] = (signed char)*sample_i;
  fig.history_q[slot] = (signed char)*sample_q;
  fig.history_gain[slot] = (unsigned char)agc_word;
  fig.generated++;
}

static int in_history(long long sample) { return sample < fig.generated && sample >= fig.generated - HISTORY; }

static void write_input(long long n, input_record_t record) {
  long long sample = n + fig.offset;
  int slot = (int)(sample % HISTORY);
  int tone;
  if (!in_history(sample)) {
    fprintf(stderr, "fig: generator sample %lld of capture %lld is not held\n", sample, n);
    fig.errors++;
    return;
  }
  record.raw_i = fig.history_i[slot];
  record.raw_q = fig.history_q[slot];
  record.gain = fig.history_gain[slot];
  if (fe_pulse_active(sample)) record.flags |= 1;
  if (fig.satellite >= 0) {
    long long chip;
    float carrier[2];
    double angle = TWO_PI * fe_carrier_phase(fig.satellite, sample);
    int parts = fe_e1_parts(fig.satellite, sample, &chip);
    if (parts < 0) {
      fig.errors++;
      parts = 0;
    }
    record.parts = (unsigned char)parts;
    carrier[0] = (float)cos(angle);
    carrier[1] = (float)sin(angle);
    if (fig.carrier) fwrite(carrier, sizeof(carrier), 1, fig.carrier);
    if (fig.chips) fwrite(&chip, sizeof(chip), 1, fig.chips);
  }
  for (tone = 0; tone < 2; tone++) {
    double value_i;
    double value_q;
    float value[2];
    if (!fig.tone[tone]) continue;
    fe_tone_value(tone, sample, &value_i, &value_q);
    value[0] = (float)value_i;
    value[1] = (float)value_q;
    fwrite(value, sizeof(value), 1, fig.tone[tone]);
  }
  if (fig.input) fwrite(&record, sizeof(record), 1, fig.input);
  fig.inputs++;
}

/*
 * The generator runs ahead of the capture by a fixed number of samples. While
 * the DC estimate is still 0, y(n) = 2 x(n + offset), so the offset is found
 * from the first samples and must be unique.
 */
static void find_offset(void) {
  long long offset;
  long long found = -1;
  int matches = 0;
  for (offset = 0; offset + MATCH_SAMPLES <= fig.generated; offset++) {
    int k;
    int good = 1;
    for (k = 0; k < MATCH_SAMPLES && good; k++) {
      long long sample = offset + k;
      int slot = (int)(sample % HISTORY);
      if (!in_history(sample)) good = 0;
      else if (fig.waiting[k].fe_i != 2 * fig.history_i[slot] || fig.waiting[k].fe_q != 2 * fig.history_q[slot])
        good = 0;
    }
    if (good) {
      found = offset;
      matches++;
    }
  }
  if (matches != 1) {
    fprintf(stderr, "fig: %d generator offsets match the first %d captured samples\n", matches, MATCH_SAMPLES);
    fig.errors++;
    return;
  }
  fig.offset = found;
  fig.offset_known = 1;
}

/* flags: bit 1 fe_exclude, bit 7 AGC window closed with this sample */
void fig_input(long long n, int fe_i, int fe_q, int flags) {
  input_record_t record;
  memset(&record, 0, sizeof(record));
  record.fe_i = (signed char)fe_i;
  record.fe_q = (signed char)fe_q;
  record.flags = (unsigned char)(flags & 0x7e);
  record.window = (unsigned char)((flags >> 7) & 1);
  if (n != fig.inputs + fig.pending) {
    fprintf(stderr, "fig: capture sample %lld where %lld was due\n", n, fig.inputs + fig.pending);
    fig.errors++;
  }
  if (!fig.offset_known) {
    int k;
    fig.waiting[fig.pending++] = record;
    if (fig.pending < MATCH_SAMPLES) return;
    find_offset();
    if (!fig.offset_known) return;
    for (k = 0; k < MATCH_SAMPLES; k++) write_input(k, fig.waiting[k]);
    fig.pending = 0;
    return;
  }
  write_input(n, record);
}

/* flags: bits 0 to 4 as IFM_STATUS [4:0], bits 5 and 6 the source */
void fig_bus(long long n, int value_i, int value_q, int flags, int gain, int freq, int freq2) {
  bus_record_t record;
  if (n != fig.buses) {
    fprintf(stderr, "fig: bus sample %lld where %lld was due\n", n, fig.buses);
    fig.errors++;
  }
  record.value_i = (signed char)value_i;
  record.value_q = (signed char)value_q;
  record.flags = (unsigned char)flags;
  record.pad = 0;
  record.gain = (unsigned short)gain;
  record.freq = (short)freq;
  record.freq2 = (short)freq2;
  if (fig.bus) fwrite(&record, sizeof(record), 1, fig.bus);
  fig.buses++;
}

long long fig_bus_count(void) { return fig.buses; }

long long fig_offset(void) { return fig.offset_known ? fig.offset : -1; }

int fig_close(void) {
  char path[256];
  FILE *info;
  int k;
  FILE **files[] = {&fig.input, &fig.bus, &fig.carrier, &fig.chips, &fig.tone[0], &fig.tone[1]};
  for (k = 0; k < (int)(sizeof(files) / sizeof(files[0])); k++) {
    if (*files[k] && fclose(*files[k]) != 0) fig.errors++;
    *files[k] = NULL;
  }
  if (!fig.offset_known) {
    fprintf(stderr, "fig: %s ended before the generator offset was found\n", fig.prefix);
    fig.errors++;
  }
  snprintf(path, sizeof(path), "%s_info.json", fig.prefix);
  info = fopen(path, "w");
  if (!info) {
    fprintf(stderr, "fig: cannot write %s\n", path);
    return fig.errors + 1;
  }
  fprintf(info, "{\"offset\": %lld, \"inputs\": %lld, \"buses\": %lld, \"satellite\": %d, \"settings\": \"%s\"",
          fig.offset, fig.inputs, fig.buses, fig.satellite, fig.settings);
  for (k = 0; k < fig.note_count; k++) fprintf(info, ", \"%s\": %.17g", fig.notes[k].name, fig.notes[k].value);
  fprintf(info, "}\n");
  if (fclose(info) != 0) fig.errors++;
  fig.open = 0;
  return fig.errors;
}

static char missed[256];

/*
 * Runs the figure script with the given command and arguments, in this run
 * folder, and echoes its lines. 0 when it ends with RESULT PASS, 1 with RESULT FAIL
 * and the keys of the missed figures (fig_missed), 2 when it gives neither (a
 * crash or a missing file).
 */
int fig_measure(const char *arguments) {
  char command[1024];
  char line[1024];
  FILE *pipe;
  int verdict = 2;
  int status;
  missed[0] = '\0';
  snprintf(command, sizeof(command),
           "OMP_NUM_THREADS=1 OPENBLAS_NUM_THREADS=1 MKL_NUM_THREADS=1 python3 dv/scripts/ifm_float.py %s 2>&1",
           arguments);
  pipe = popen(command, "r");
  if (!pipe) {
    fprintf(stderr, "fig: cannot run the figure script\n");
    return 2;
  }
  while (fgets(line, sizeof(line), pipe)) {
    fputs(line, stdout);
    if (strncmp(line, "RESULT PASS", 11) == 0) verdict = 0;
    else if (strncmp(line, "RESULT FAIL ", 12) == 0) {
      verdict = 1;
      snprintf(missed, sizeof(missed), "%s", line + 12);
      missed[strcspn(missed, "\r\n")] = '\0';
    }
  }
  fflush(stdout);
  status = pclose(pipe);
  if (status != 0 && verdict == 0) verdict = 2;
  if (verdict == 1 && (missed[0] == '\0' || !WIFEXITED(status) || WEXITSTATUS(status) != 1)) verdict = 2;
  return verdict;
}

const char *fig_missed(void) { return missed; }

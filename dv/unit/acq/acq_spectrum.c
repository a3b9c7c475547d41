#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define RATE 312749975ULL
#define LIMIT 32767
#define DIAGONAL 23170
#define CORDIC_STEPS 18
#define CORDIC_GAIN_START 159183
#define MAX_POINTS 16384

extern int acq_memory_word(int address);

/* atan(2^-k) in 2^-24 turn */
static const int32_t arctangent[CORDIC_STEPS] = {2097152, 1238021, 654136, 332050, 166669, 83416,
                                                 41718,   20860,   10430,  5215,   2608,   1304,
                                                 652,     326,     163,    81,     41,     20};

static int32_t spectrum_re[MAX_POINTS];
static int32_t spectrum_im[MAX_POINTS];
static int32_t turned_re[MAX_POINTS];
static int32_t turned_im[MAX_POINTS];

static int32_t clip(int64_t value) {
  if (value > LIMIT) return LIMIT;
  if (value < -LIMIT) return -LIMIT;
  return (int32_t)value;
}

/* v / 2 rounded half to even */
static int32_t halve_even(int32_t value) {
  int32_t floor_half = value >> 1;
  if ((value & 1) && (floor_half & 1)) floor_half++;
  return floor_half;
}

static int32_t round_product(int64_t value) { return clip((value + (1 << 14)) >> 15); }

static int32_t clip_octant(int32_t value) {
  int32_t rounded = (value + 4) >> 3;
  if (rounded < 0) return 0;
  return rounded > LIMIT ? LIMIT : rounded;
}

/* first-octant entry of a stage of the given span */
static void octant_entry(int span, int entry, int from_ram, int32_t *cosine, int32_t *sine) {
  if (from_ram) {
    int32_t x = CORDIC_GAIN_START;
    int32_t y = 0;
    int32_t z = (int32_t)(((int64_t)entry << 24) / span);
    for (int k = 0; k < CORDIC_STEPS; k++) {
      int32_t x_shifted = x >> k;
      int32_t y_shifted = y >> k;
      if (z >= 0) {
        x -= y_shifted;
        y += x_shifted;
        z -= arctangent[k];
      } else {
        x += y_shifted;
        y -= x_shifted;
        z += arctangent[k];
      }
    }
    *cosine = clip_octant(x);
    *sine = clip_octant(y);
  } else {
    double angle = 2.0 * M_PI * entry / span;
    *cosine = (int32_t)lround(32767.0 * cos(angle));
    *sine = (int32_t)lround(32767.0 * sin(angle));
  }
}

/* cos and sin of 2 pi e / span from the first octant by symmetry */
static void twiddle(int span, int exponent, int from_ram, int32_t *cosine, int32_t *sine) {
  int eighth = span / 8;
  int octant = exponent / eighth;
  int rest = exponent % eighth;
  int32_t c, s;

  if (octant % 2 == 1 && rest == 0) {
    c = DIAGONAL;
    s = DIAGONAL;
  } else if (octant % 2 == 1) {
    octant_entry(span, eighth - rest, from_ram, &c, &s);
  } else {
    octant_entry(span, rest, from_ram, &c, &s);
  }
  switch (octant) {
    case 0: *cosine = c; *sine = s; break;
    case 1: *cosine = s; *sine = c; break;
    case 2: *cosine = -s; *sine = c; break;
    case 3: *cosine = -c; *sine = s; break;
    case 4: *cosine = -c; *sine = -s; break;
    case 5: *cosine = -s; *sine = -c; break;
    case 6: *cosine = s; *sine = -c; break;
    default: *cosine = c; *sine = -s; break;
  }
}

/* replica r(n): the input-rate code summed over each output's inputs */
static void replica(int slot, int bpsk, int points, int32_t *value) {
  int inputs = points == 16384 ? 225000 : 56250;
  int length = slot < 100 ? 4092 : 1023;
  int base = slot < 100 ? 128 * slot : 12800 + 32 * (slot - 100);

  memset(value, 0, sizeof(int32_t) * (size_t)points);
  for (int64_t j = 0; j < inputs; j++) {
    int64_t n = (int64_t)(((uint64_t)j * RATE) >> 32);
    int64_t half = 341 * j / 9375;
    int chip = (int)((half / 2) % length);
    uint32_t word = (uint32_t)acq_memory_word(base + (chip >> 5));
    int sign = ((word >> (chip & 31)) & 1) ? -1 : 1;
    if (!bpsk && (half & 1)) sign = -sign;
    value[n] += sign;
  }
}

/* v / 2^k rounded half away from zero */
static int32_t round_away(int64_t value, int shift) {
  int64_t half = (int64_t)1 << (shift - 1);
  return (int32_t)(value >= 0 ? (value + half) >> shift : (value + half - 1) >> shift);
}

/* quarter-wave prerotation table, 2047 sin((i + 0.5) pi / 512) */
static int32_t sine_table(int entry) { return (int32_t)lround(2047.0 * sin((entry + 0.5) * M_PI / 512.0)); }

/* cosine and sine of the prerotation angle of ten phase bits */
static void rotation(int phase, int32_t *cosine, int32_t *sine) {
  int quadrant = (phase >> 8) & 3;
  int entry = phase & 255;
  switch (quadrant) {
    case 0: *cosine = sine_table(255 - entry); *sine = sine_table(entry); break;
    case 1: *cosine = -sine_table(entry); *sine = sine_table(255 - entry); break;
    case 2: *cosine = -sine_table(255 - entry); *sine = -sine_table(entry); break;
    default: *cosine = sine_table(entry); *sine = -sine_table(255 - entry); break;
  }
}

/* forward transform in output order, one stage pair at a time */
static void transform(int points, int32_t *re, int32_t *im) {
  static int32_t upper_re[MAX_POINTS / 2], upper_im[MAX_POINTS / 2];
  static int32_t lower_re[MAX_POINTS / 2], lower_im[MAX_POINTS / 2];
  static const int factor[4] = {0, 2, 1, 3};
  int pairs = 0;
  while ((1 << (2 * pairs)) < points) pairs++;

  for (int pair = 0; pair < pairs; pair++) {
    int span = points >> (2 * pair);
    int half = span / 2;
    int quarter = span / 4;
    int from_ram = pair < 2;
    for (int block = 0; block < points; block += span) {
      int32_t *x_re = re + block;
      int32_t *x_im = im + block;
      for (int n = 0; n < half; n++) {
        upper_re[n] = clip((int64_t)x_re[n] + x_re[n + half]);
        upper_im[n] = clip((int64_t)x_im[n] + x_im[n + half]);
        lower_re[n] = clip((int64_t)x_re[n] - x_re[n + half]);
        lower_im[n] = clip((int64_t)x_im[n] - x_im[n + half]);
      }
      for (int n = quarter; n < half; n++) {
        int32_t swap = lower_re[n];
        lower_re[n] = lower_im[n];
        lower_im[n] = -swap;
      }
      for (int part = 0; part < 4; part++) {
        int32_t *source_re = part < 2 ? upper_re : lower_re;
        int32_t *source_im = part < 2 ? upper_im : lower_im;
        int difference = part % 2;
        for (int n = 0; n < quarter; n++) {
          int32_t a_re = source_re[n], b_re = source_re[n + quarter];
          int32_t a_im = source_im[n], b_im = source_im[n + quarter];
          int32_t out_re = halve_even(difference ? a_re - b_re : a_re + b_re);
          int32_t out_im = halve_even(difference ? a_im - b_im : a_im + b_im);
          if (pair < pairs - 1) {
            int32_t c, s;
            twiddle(span, n * factor[part], from_ram, &c, &s);
            int64_t product_re = (int64_t)out_re * c + (int64_t)out_im * s;
            int64_t product_im = (int64_t)out_im * c - (int64_t)out_re * s;
            out_re = round_product(product_re);
            out_im = round_product(product_im);
          }
          x_re[part * quarter + n] = out_re;
          x_im[part * quarter + n] = out_im;
        }
      }
    }
  }
}

/* transform outputs of the code frame of a slot in both lanes, in output
   order: lane 0 from 256 r(n), lane 1 from r(n) turned by half a bin */
int acq_spectrum_build(int slot, int bpsk, int points) {
  int shift = 0;
  if (points != 4096 && points != 16384) return -1;
  if (slot < 0 || slot > 131) return -1;
  while ((1 << (shift + 9)) < points) shift++;
  replica(slot, bpsk, points, spectrum_re);
  for (int n = 0; n < points; n++) {
    int32_t cosine, sine;
    int32_t value = spectrum_re[n];
    rotation(n >> shift, &cosine, &sine);
    turned_re[n] = round_away((int64_t)value * cosine, 3);
    turned_im[n] = round_away(-(int64_t)value * sine, 3);
    spectrum_re[n] = 256 * value;
    spectrum_im[n] = 0;
  }
  transform(points, spectrum_re, spectrum_im);
  transform(points, turned_re, turned_im);
  return 0;
}

int acq_spectrum_re(int position) { return spectrum_re[position]; }

int acq_spectrum_im(int position) { return spectrum_im[position]; }

int acq_spectrum_turned_re(int position) { return turned_re[position]; }

int acq_spectrum_turned_im(int position) { return turned_im[position]; }

#ifdef __cplusplus
}
#endif

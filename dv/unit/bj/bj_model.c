#include <stdint.h>
#include <string.h>

#include "bj_model.h"

#define CHANNELS 32
#define TIMEOUT_DUMPS 8
#define WINDOW_MAX 8191

#define FLAG_PARTIAL 0x01
#define FLAG_START 0x02
#define FLAG_MODE_APPLIED 0x04
#define FLAG_JUMPED 0x10
#define FLAG_SLEWED 0x20

#define REPLICA_BPSK 0

#define EVT_JUMP 0x30
#define EVT_VERIFIED 0x31
#define EVT_FAILED 0x32

struct bj_channel {
    int early;
    int late;
    int frozen;
    int age;
    int req_jumps;
    int passed;
    int failed;
    int run;
    int window;
    int requests;
    int dir;
    int timeout;
};

static struct bj_channel channels[CHANNELS];
static int channel_count = CHANNELS;
static uint64_t event_words[8];

static void start_state(struct bj_channel *ch)
{
    memset(ch, 0, sizeof(*ch));
}

void bjm_reset(int nch)
{
    channel_count = nch;
    for (int c = 0; c < CHANNELS; c++)
        start_state(&channels[c]);
}

static int status_word(const struct bj_channel *ch)
{
    return (ch->passed & 1) | (ch->failed & 1) << 1 | (ch->frozen & 1) << 2 |
           (ch->timeout & 1) << 3 | (ch->dir & 3) << 4 | (ch->requests & 0xff) << 8;
}

int bjm_status(int channel)
{
    if (channel >= channel_count)
        return 0;
    return status_word(&channels[channel]);
}

int bjm_passed(int channel)
{
    if (channel >= channel_count)
        return 0;
    return channels[channel].passed;
}

long long bjm_event_word(int word)
{
    return (long long)event_words[word & 7];
}

/* block scaling of the six pilot values and the three powers */
static void powers(const int32_t values[6], uint32_t *ve2, uint32_t *p2, uint32_t *vl2, int *shift)
{
    uint32_t any = 0;
    for (int k = 0; k < 6; k++) {
        uint32_t x = (uint32_t)values[k];
        uint32_t sign = (x >> 31) ? 0xffffffffu : 0;
        any |= (x ^ sign) & 0x7fffffffu;
    }
    int p = 0;
    for (int bit = 0; bit < 31; bit++)
        if (any >> bit & 1)
            p = bit;
    int s = p > 14 ? p - 14 : 0;
    int64_t n[6];
    for (int k = 0; k < 6; k++) {
        int64_t v = values[k];
        /* arithmetic shift, floor */
        n[k] = v >= 0 ? v >> s : -((-v + ((1LL << s) - 1)) >> s);
    }
    *ve2 = (uint32_t)(n[0] * n[0] + n[1] * n[1]);
    *p2 = (uint32_t)(n[2] * n[2] + n[3] * n[3]);
    *vl2 = (uint32_t)(n[4] * n[4] + n[5] * n[5]);
    *shift = s;
}

int bjm_feed(int channel, int flags, const int *sums, long long first_index, int length,
             int jumps, int slews, int cfg, int enable, int replica, int trk_word)
{
    int result = 0;
    memset(event_words, 0, sizeof(event_words));
    if (channel < 0 || channel >= channel_count)
        return 0;
    struct bj_channel *ch = &channels[channel];

    int32_t values[6] = {sums[0], sums[1], sums[4], sums[5], sums[8], sums[9]};
    uint32_t ve2, p2, vl2;
    int shift;
    powers(values, &ve2, &p2, &vl2, &shift);

    int threshold = cfg & 0x1f;
    if (threshold == 0)
        threshold = 32;
    int pass_length = cfg >> 5 & 0xf;
    if (pass_length == 0)
        pass_length = 16;
    int window_limit = 32 << (cfg >> 9 & 7);
    int cn0_floor = 320 + 32 * (cfg >> 12 & 0xf);
    int cn0 = trk_word & 0x3ff;

    /* 1. start */
    if (flags & FLAG_START)
        start_state(ch);
    int frozen_on_arrival = ch->frozen;

    /* 2. jump seen or timed out */
    if (ch->frozen) {
        if ((jumps & 0xff) != ch->req_jumps) {
            ch->frozen = 0;
            ch->early = ch->late = ch->run = 0;
        } else if (ch->age + 1 == TIMEOUT_DUMPS) {
            ch->frozen = 0;
            ch->timeout = 1;
            ch->age = 0;
            ch->early = ch->late = ch->run = 0;
        } else {
            ch->age++;
        }
    } else if (flags & FLAG_JUMPED) {
        ch->early = ch->late = ch->run = 0;
    }

    /* 3. mode change and slew */
    if (flags & (FLAG_MODE_APPLIED | FLAG_SLEWED))
        ch->early = ch->late = ch->run = 0;

    /* 4. decision */
    if (frozen_on_arrival || (flags & FLAG_PARTIAL))
        return 0;
    if (!enable) {
        ch->early = ch->late = ch->run = 0;
        return 0;
    }

    int early_new = 0, late_new = 0, request = 0, request_dir = 0;
    if (replica != REPLICA_BPSK) {
        int early_win = ve2 > p2 && ve2 > vl2;
        int late_win = vl2 > p2 && vl2 > ve2;
        int early_down = ch->early > 0 ? ch->early - 1 : 0;
        int late_down = ch->late > 0 ? ch->late - 1 : 0;
        early_new = early_win ? ch->early + 1 : (early_down < threshold - 1 ? early_down : threshold - 1);
        late_new = late_win ? ch->late + 1 : (late_down < threshold - 1 ? late_down : threshold - 1);
        if (early_win && early_new >= threshold) {
            request = 1;
            request_dir = 1;
        }
        if (late_win && late_new >= threshold) {
            request = 1;
            request_dir = 2;
        }
    }
    ch->early = early_new;
    ch->late = late_new;

    int pass = 0, fail = 0;
    if (!ch->passed && !ch->failed) {
        if (ch->window < WINDOW_MAX)
            ch->window++;
        int qualify = p2 > ve2 && p2 > vl2 && cn0 >= cn0_floor;
        ch->run = qualify ? ch->run + 1 : 0;
        if (ch->run >= pass_length) {
            pass = 1;
            ch->passed = 1;
        } else if (ch->window >= window_limit && !request) {
            fail = 1;
            ch->failed = 1;
        }
    }

    if (request) {
        ch->frozen = 1;
        ch->req_jumps = jumps & 0xff;
        ch->age = 0;
        ch->early = ch->late = ch->run = 0;
        ch->requests = (ch->requests + 1) & 0xff;
        ch->dir = request_dir;
    }

    if (request || pass || fail) {
        int code = request ? EVT_JUMP : pass ? EVT_VERIFIED : EVT_FAILED;
        uint64_t status = (uint64_t)status_word(ch);
        event_words[0] = 4u | (uint64_t)code << 16 | (uint64_t)channel << 24;
        event_words[1] = (uint64_t)first_index + (uint64_t)(length & 0x3ffff);
        event_words[2] = (uint64_t)(request ? request_dir : 0) | (uint64_t)(jumps & 0xff) << 8 |
                         (uint64_t)(slews & 0xff) << 16 | (uint64_t)(early_new & 0x3f) << 24 |
                         (uint64_t)(late_new & 0x3f) << 32 | status << 48;
        event_words[3] = (uint64_t)ve2 | (uint64_t)p2 << 32;
        event_words[4] = (uint64_t)vl2 | (uint64_t)shift << 32 | (uint64_t)(trk_word & 0xffff) << 48;
        event_words[5] = (uint64_t)(cfg & 0xffff) | (uint64_t)(replica & 3) << 16 |
                         (uint64_t)(ch->run & 0x1f) << 20 | (uint64_t)(ch->window & 0x1fff) << 32 |
                         (uint64_t)(length & 0x3ffff) << 46;
        result |= BJM_EVENT;
    }
    if (request)
        result |= BJM_REQUEST | request_dir << BJM_DIR_SHIFT;
    if (fail)
        result |= BJM_FAIL;
    return result;
}

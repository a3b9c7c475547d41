#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CHANNELS 32
#define FULL_LENGTH 225000
#define HALF_CHIP_SAMPLES 27500
#define MAX_LOG 64

#define FLAG_PARTIAL 0x01
#define FLAG_START 0x02
#define FLAG_MODE_APPLIED 0x04
#define FLAG_LATE_UPDATE 0x08
#define FLAG_JUMPED 0x10
#define FLAG_SLEWED 0x20
#define FLAG_GPS 0x40

#define JUMP_LATE 1
#define JUMP_EARLY 2

#define REPLICA_BPSK 0
#define REPLICA_CBOC_MINUS 3

#define ST_VERIFIED 0x01
#define ST_FAILED 0x02
#define ST_FROZEN 0x04
#define ST_TIMEOUT 0x08

enum test_id {
    T_RANDOM,
    T_R3,
    T_MEET,
    T_BPSK,
    T_RESTART,
    T_VERIFY,
    T_TIMEOUT,
    T_RESET,
    T_STALL,
};

/* one channel as the engine and the loop processor present it */
struct emu {
    int active;
    int running;
    int start_pending;
    int stop_rounds;
    int delta;
    int signal;
    double amp;
    double sigma;
    int cn0;
    int replica;
    int cfg;
    int enable;
    int jumps;
    int slews;
    uint64_t index;
    int prev_full;
    int eng_pending;
    int eng_wait;
    int drop_requests;
    int late_requests;
    int first_full;
    /* scripted behaviour */
    int slew_with_jump;
    int slew_before_jump;
    int slewed_first_full;
    int stop_after_request;
    int restart_after_request;
    int mode_with_jump;
    int disable_in_freeze;
    int pending_slew_partial;
    int pending_mode_cfg;
    int pending_mode_enable;
    int pending_mode;
    int resume_delta;
    int resume_signal;
    int beats;
    int beats_since_request;
    int full_beats;
    /* what the unit did */
    int requests;
    int request_dirs[MAX_LOG];
    int request_beats[MAX_LOG];
    int status;
    int verified;
    int frozen_seen;
    int events[MAX_LOG];
    int event_count;
    int stop_status;
};

static struct emu chans[CHANNELS];
static enum test_id test;
static int nch;
static uint64_t rng_state;
static char reason[512];
static int failed;
static int beat_count;
static int beat_limit;
static int round_order[CHANNELS];
static int round_size;
static int round_pos;
static int round_number;
static int reset_plan[8];
static int resets_planned;
static int resets_done;
static int after_reset;
static int stall_left;
static int lost_seen;
static int garbage_beats;
static int resets_after_loss;

static uint64_t next_random(void)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
}

static int uniform(int n)
{
    return (int)(next_random() % (uint64_t)n);
}

static double unit_random(void)
{
    return (double)(next_random() >> 11) / 9007199254740992.0;
}

static double gaussian(void)
{
    double u = unit_random();
    double v = unit_random();
    if (u < 1e-300)
        u = 1e-300;
    return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

static void fail(const char *text, int channel)
{
    if (!failed)
        snprintf(reason, sizeof(reason), "channel %d: %s", channel, text);
    failed = 1;
}

static int make_cfg(int threshold, int pass, int window, int cn0_min)
{
    return (threshold & 0x1f) | (pass & 0xf) << 5 | (window & 7) << 9 | (cn0_min & 0xf) << 12;
}

/* normalized autocorrelation, offset in chips */
static double correlation(int replica, double tau)
{
    double a = fabs(tau);
    if (replica == REPLICA_BPSK)
        return a < 1.0 ? 1.0 - a : 0.0;
    if (a <= 0.5)
        return 1.0 - 3.0 * a;
    if (a <= 1.0)
        return a - 1.0;
    return 0.0;
}

static int32_t clamp32(double x)
{
    if (x > 2147483647.0)
        return 2147483647;
    if (x < -2147483648.0)
        return (int32_t)0x80000000u;
    return (int32_t)llround(x);
}

static void setup_channel(struct emu *ch, int delta, int signal, int replica, int cfg, int enable)
{
    ch->active = 1;
    ch->running = 1;
    ch->start_pending = 1;
    ch->delta = delta;
    ch->signal = signal;
    ch->amp = 4194304.0;
    ch->sigma = ch->amp * 0.02;
    ch->cn0 = signal ? 720 : 352;
    ch->replica = replica;
    ch->cfg = cfg;
    ch->enable = enable;
}

static void plan_random_channel(struct emu *ch)
{
    int kind = uniform(10);
    ch->delta = kind < 4 ? 0 : kind < 6 ? -1 : kind < 8 ? 1 : uniform(5) - 2;
    ch->signal = uniform(8) != 0;
    ch->replica = uniform(4);
    ch->enable = uniform(6) != 0;
    ch->cfg = (int)(next_random() & 0xffff);
    if (uniform(2))
        ch->cfg = make_cfg(1 + uniform(6), uniform(6), uniform(3), uniform(10));
    int scale = uniform(12);
    ch->amp = scale == 0 ? 0.0 : scale == 1 ? 2147483647.0 : pow(2.0, 4 + uniform(27));
    ch->sigma = ch->amp * (ch->signal ? 0.05 + 0.2 * unit_random() : 1.0) + (uniform(3) ? 1.0 : 0.0);
    ch->cn0 = ch->signal ? 500 + uniform(300) : 250 + uniform(200);
    ch->drop_requests = uniform(8) == 0;
    ch->late_requests = uniform(6) == 0;
}

int bjb_init(const char *name, int seed, int channels)
{
    memset(chans, 0, sizeof(chans));
    nch = channels;
    rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed * 0x100000001b3ull);
    for (int k = 0; k < 8; k++)
        next_random();
    failed = 0;
    reason[0] = 0;
    beat_count = 0;
    round_size = round_pos = round_number = 0;
    resets_planned = resets_done = after_reset = 0;
    stall_left = 0;
    lost_seen = 0;
    garbage_beats = 0;
    resets_after_loss = 0;
    for (int c = 0; c < CHANNELS; c++)
        chans[c].index = 1000000ull * (uint64_t)(c + 1) + (uint64_t)uniform(100000);

    int base = make_cfg(1, 4, 3, 5);
    if (!strcmp(name, "random") || !strcmp(name, "stall") || !strcmp(name, "reset")) {
        test = !strcmp(name, "random") ? T_RANDOM : !strcmp(name, "stall") ? T_STALL : T_RESET;
        for (int c = 0; c < nch; c++) {
            setup_channel(&chans[c], 0, 1, REPLICA_CBOC_MINUS, base, 1);
            plan_random_channel(&chans[c]);
            if (test == T_STALL || (test == T_RESET && c % 2 == 0)) {
                /* a request every nine dumps per channel, so stalls fill the FIFO */
                struct emu *ch = &chans[c];
                ch->delta = uniform(2) ? 1 : -1;
                ch->signal = 1;
                ch->replica = 1 + uniform(3);
                ch->enable = 1;
                ch->cfg = make_cfg(1, 1 + uniform(4), 3, 5);
                ch->amp = 4194304.0;
                ch->sigma = ch->amp * 0.02;
                ch->drop_requests = 1;
            }
        }
        beat_limit = test == T_RANDOM ? 8000 : test == T_STALL ? 1500 : 1800;
        if (test == T_RESET) {
            resets_planned = 3;
            for (int k = 0; k < resets_planned; k++)
                reset_plan[k] = 300 + 500 * k + uniform(200);
        }
    } else if (!strcmp(name, "r3")) {
        test = T_R3;
        setup_channel(&chans[0], -1, 1, REPLICA_CBOC_MINUS, make_cfg(1, 4, 3, 5), 1);
        setup_channel(&chans[1], 1, 1, REPLICA_CBOC_MINUS, make_cfg(1, 4, 3, 5), 1);
        setup_channel(&chans[2], -1, 1, 1, make_cfg(3, 4, 3, 5), 1);
        setup_channel(&chans[3], 1, 1, 2, make_cfg(3, 4, 3, 5), 1);
        beat_limit = 4 * 30;
    } else if (!strcmp(name, "meet")) {
        test = T_MEET;
        for (int c = 0; c < 6; c++)
            setup_channel(&chans[c], -1, 1, REPLICA_CBOC_MINUS, make_cfg(2, 4, 3, 5), 1);
        chans[0].slew_with_jump = 1;
        chans[1].slew_before_jump = 1;
        chans[2].slewed_first_full = 1;
        chans[2].cfg = make_cfg(1, 4, 3, 5);
        chans[3].stop_after_request = 1;
        chans[3].cfg = make_cfg(1, 4, 3, 5);
        chans[3].resume_delta = 1;
        chans[3].resume_signal = 1;
        chans[4].mode_with_jump = 1;
        chans[5].disable_in_freeze = 1;
        chans[5].cfg = make_cfg(1, 4, 3, 5);
        beat_limit = 6 * 40;
    } else if (!strcmp(name, "bpsk")) {
        test = T_BPSK;
        setup_channel(&chans[0], -1, 1, REPLICA_BPSK, make_cfg(1, 4, 3, 5), 1);
        setup_channel(&chans[1], 0, 1, REPLICA_BPSK, make_cfg(1, 4, 3, 5), 1);
        setup_channel(&chans[2], 1, 1, REPLICA_BPSK, make_cfg(1, 4, 3, 5), 1);
        beat_limit = 3 * 30;
    } else if (!strcmp(name, "restart")) {
        test = T_RESTART;
        setup_channel(&chans[0], -1, 1, REPLICA_CBOC_MINUS, make_cfg(1, 4, 3, 5), 1);
        chans[0].drop_requests = 1;
        chans[0].restart_after_request = 2;
        chans[0].resume_delta = 1;
        chans[0].resume_signal = 1;
        setup_channel(&chans[1], -1, 1, 1, make_cfg(1, 4, 3, 5), 1);
        chans[1].restart_after_request = 1;
        chans[1].resume_delta = 0;
        chans[1].resume_signal = 1;
        beat_limit = 2 * 30;
    } else if (!strcmp(name, "verify")) {
        test = T_VERIFY;
        setup_channel(&chans[0], 0, 1, REPLICA_CBOC_MINUS, make_cfg(4, 4, 3, 5), 1);
        setup_channel(&chans[1], -1, 1, REPLICA_CBOC_MINUS, make_cfg(2, 4, 3, 5), 1);
        setup_channel(&chans[2], 0, 0, REPLICA_CBOC_MINUS, make_cfg(0, 8, 0, 5), 1);
        chans[2].sigma = chans[2].amp;
        setup_channel(&chans[3], 0, 1, REPLICA_CBOC_MINUS, make_cfg(4, 4, 0, 5), 0);
        setup_channel(&chans[4], 0, 1, 1, make_cfg(4, 4, 0, 5), 1);
        chans[4].cn0 = 400;
        beat_limit = 5 * 45;
    } else if (!strcmp(name, "timeout")) {
        test = T_TIMEOUT;
        setup_channel(&chans[0], -1, 1, REPLICA_CBOC_MINUS, make_cfg(1, 4, 3, 5), 1);
        chans[0].drop_requests = 1;
        setup_channel(&chans[1], 1, 1, REPLICA_CBOC_MINUS, make_cfg(1, 4, 3, 5), 1);
        chans[1].late_requests = 1;
        beat_limit = 2 * 30;
    } else {
        snprintf(reason, sizeof(reason), "unknown test %s", name);
        return 1;
    }
    return 0;
}

void bjb_cfg(int channel, int *cfg, int *enable, int *replica)
{
    *cfg = chans[channel].cfg & 0xffff;
    *enable = chans[channel].enable;
    *replica = chans[channel].replica;
}

int bjb_gap(void)
{
    int pick = uniform(10);
    return pick < 3 ? 16 : pick < 8 ? 16 + uniform(16) : 32 + uniform(64);
}

int bjb_ready(void)
{
    /* the record port stalls up to each planned reset, so events are lost
       just before it */
    if (test == T_RESET && resets_done < resets_planned && beat_count >= reset_plan[resets_done] - 250)
        return 0;
    if (test == T_STALL) {
        if (stall_left > 0) {
            stall_left--;
            return 0;
        }
        if (uniform(400) == 0)
            stall_left = 2000 + uniform(4000);
    }
    if (stall_left > 0) {
        stall_left--;
        return 0;
    }
    if (test != T_R3 && uniform(20) == 0)
        stall_left = uniform(8);
    return uniform(4) != 0;
}

/* number of reset cycles to apply before the next beat, 0 for none */
int bjb_reset_due(void)
{
    if (resets_done < resets_planned && beat_count >= reset_plan[resets_done]) {
        resets_done++;
        after_reset = 2;
        return 1 + uniform(4);
    }
    return 0;
}

/* records expected but not received when a reset begins; more than the FIFO
   and the writer hold means that events were lost right before the reset */
void bjb_reset_seen(int outstanding)
{
    if (outstanding > 9)
        resets_after_loss++;
}

void bjb_request(int channel, int dir)
{
    struct emu *ch = &chans[channel];
    if (ch->requests < MAX_LOG) {
        ch->request_dirs[ch->requests] = dir;
        ch->request_beats[ch->requests] = ch->beats;
    }
    ch->requests++;
    ch->beats_since_request = 0;
    if (dir != JUMP_LATE && dir != JUMP_EARLY)
        fail("request with no direction", channel);
    if (!ch->running || ch->start_pending)
        return;
    if (ch->drop_requests > 0) {
        if (test != T_RANDOM && test != T_STALL && test != T_RESET)
            ch->drop_requests--;
        return;
    }
    ch->eng_pending = dir;
    ch->eng_wait = ch->late_requests ? 2 : 1;
    if (ch->slew_before_jump)
        ch->pending_slew_partial = 1;
    if (ch->disable_in_freeze) {
        ch->pending_mode = 1;
        ch->pending_mode_cfg = ch->cfg;
        ch->pending_mode_enable = 0;
    }
}

void bjb_observe(int channel, int status, int verified)
{
    struct emu *ch = &chans[channel];
    ch->status = status;
    ch->verified = verified;
    if (status & ST_FROZEN)
        ch->frozen_seen = 1;
}

void bjb_event(int code, int channel, int lost)
{
    if (channel < CHANNELS) {
        struct emu *ch = &chans[channel];
        if (ch->event_count < MAX_LOG)
            ch->events[ch->event_count] = code;
        ch->event_count++;
    }
    lost_seen = lost;
}

static void sums_for(const struct emu *ch, int *sums)
{
    static const double offsets[6] = {0.5, 0.2, 0.0, -0.2, -0.5, 0.0};
    double phase = 2.0 * M_PI * unit_random();
    for (int tap = 0; tap < 6; tap++) {
        double r = 0.0;
        if (ch->signal && tap < 5)
            r = correlation(ch->replica, 0.5 * ch->delta + offsets[tap]);
        if (ch->signal && tap == 5)
            r = 1.0;
        double i = ch->amp * r * cos(phase) + ch->sigma * gaussian();
        double q = ch->amp * r * sin(phase) + ch->sigma * gaussian();
        sums[2 * tap] = clamp32(i);
        sums[2 * tap + 1] = clamp32(q);
    }
}

static void restart(struct emu *ch, int delta, int signal)
{
    ch->running = 1;
    ch->start_pending = 1;
    ch->delta = delta;
    ch->signal = signal;
    ch->eng_pending = 0;
}

static int pick_channel(void)
{
    for (int tries = 0; tries < 4 * CHANNELS; tries++) {
        if (round_pos >= round_size) {
            round_size = 0;
            for (int c = 0; c < CHANNELS; c++)
                if (chans[c].active)
                    round_order[round_size++] = c;
            for (int k = round_size - 1; k > 0; k--) {
                int j = uniform(k + 1);
                int t = round_order[k];
                round_order[k] = round_order[j];
                round_order[j] = t;
            }
            round_pos = 0;
            round_number++;
            for (int c = 0; c < CHANNELS; c++) {
                struct emu *ch = &chans[c];
                if (ch->active && !ch->running && ch->stop_rounds > 0 && --ch->stop_rounds == 0)
                    restart(ch, ch->resume_delta, ch->resume_signal);
            }
        }
        int c = round_order[round_pos++];
        if (chans[c].running)
            return c;
    }
    return -1;
}

static void random_events(struct emu *ch, int c)
{
    int roll = uniform(1000);
    if (roll < 6) {
        restart(ch, 0, 1);
        plan_random_channel(ch);
    } else if (roll < 10) {
        ch->running = 0;
        ch->eng_pending = 0;
        ch->stop_rounds = 1 + uniform(3);
        ch->resume_delta = uniform(3) - 1;
        ch->resume_signal = uniform(6) != 0;
    } else if (roll < 30) {
        ch->cfg = uniform(2) ? (int)(next_random() & 0xffff) : make_cfg(1 + uniform(4), uniform(5), uniform(2), uniform(8));
        if (uniform(2))
            ch->enable = uniform(5) != 0;
        if (uniform(3) == 0)
            ch->replica = uniform(4);
        ch->pending_mode = uniform(2);
        ch->pending_mode_cfg = ch->cfg;
        ch->pending_mode_enable = ch->enable;
    } else if (roll < 50) {
        ch->delta = uniform(5) - 2;
    }
    (void)c;
}

/* the next dump of some channel; returns 0 when the test's stimulus is done */
int bjb_beat(int *channel, int *flags, int *sums, long long *first_index, int *length, int *jumps,
             int *slews, int *trk_word)
{
    if (beat_count >= beat_limit)
        return 0;

    /* a beat for a channel that the smaller build does not have */
    if (nch < CHANNELS && !after_reset && uniform(30) == 0) {
        *channel = nch + uniform(CHANNELS - nch);
        *flags = uniform(2) ? 0 : FLAG_START | FLAG_PARTIAL;
        for (int k = 0; k < 12; k++)
            sums[k] = (int)next_random();
        *first_index = (long long)next_random();
        *length = uniform(262144);
        *jumps = uniform(256);
        *slews = uniform(256);
        *trk_word = uniform(65536);
        garbage_beats++;
        beat_count++;
        return 1;
    }

    int c;
    if (after_reset) {
        /* first beats after a reset: a request and a pass */
        c = after_reset == 2 ? 0 : 1 % nch;
        struct emu *ch = &chans[c];
        ch->running = 1;
        ch->start_pending = 0;
        ch->eng_pending = 0;
        ch->signal = 1;
        ch->amp = 4194304.0;
        ch->sigma = ch->amp * 0.02;
        ch->cn0 = 720;
        ch->replica = REPLICA_CBOC_MINUS;
        ch->enable = 1;
        ch->delta = after_reset == 2 ? -1 : 0;
        ch->cfg = after_reset == 2 ? make_cfg(1, 4, 3, 5) : make_cfg(4, 1, 3, 5);
        ch->prev_full = 1;
        after_reset--;
    } else {
        c = pick_channel();
        if (c < 0)
            return 0;
        if (test == T_RANDOM || test == T_STALL || test == T_RESET)
            random_events(&chans[c], c);
        if (!chans[c].running) {
            c = pick_channel();
            if (c < 0)
                return 0;
        }
    }

    struct emu *ch = &chans[c];
    int f = 0;
    int len = FULL_LENGTH;
    if (ch->start_pending) {
        ch->start_pending = 0;
        f = FLAG_START | FLAG_PARTIAL;
        ch->jumps = 0;
        ch->slews = 0;
        ch->eng_pending = 0;
        ch->first_full = 1;
        len = 1000 + uniform(200000);
    } else {
        /* moves at this boundary */
        if (ch->pending_mode) {
            ch->pending_mode = 0;
            ch->cfg = ch->pending_mode_cfg;
            ch->enable = ch->pending_mode_enable;
            f |= FLAG_MODE_APPLIED;
        }
        if (ch->eng_pending) {
            if (ch->eng_wait > 0) {
                ch->eng_wait--;
                if (ch->pending_slew_partial && ch->prev_full) {
                    ch->pending_slew_partial = 0;
                    ch->slews = (ch->slews + 1) & 0xff;
                    f |= FLAG_SLEWED | FLAG_PARTIAL;
                    len = FULL_LENGTH - 3000;
                }
            } else if (ch->prev_full) {
                ch->delta += ch->eng_pending == JUMP_LATE ? 1 : -1;
                ch->jumps = (ch->jumps + 1) & 0xff;
                f |= FLAG_JUMPED | FLAG_PARTIAL;
                len = ch->eng_pending == JUMP_LATE ? FULL_LENGTH - HALF_CHIP_SAMPLES : HALF_CHIP_SAMPLES;
                ch->eng_pending = 0;
                if (ch->slew_with_jump) {
                    ch->slews = (ch->slews + 1) & 0xff;
                    f |= FLAG_SLEWED;
                }
                if (ch->mode_with_jump) {
                    ch->cfg = make_cfg(5, 3, 3, 5);
                    f |= FLAG_MODE_APPLIED;
                }
                if (ch->disable_in_freeze)
                    ch->pending_slew_partial = 2;
            }
        } else if (ch->pending_slew_partial == 2 && ch->prev_full) {
            /* back onto the side peak with bump-jumping off */
            ch->pending_slew_partial = 0;
            ch->delta = -1;
            ch->slews = (ch->slews + 1) & 0xff;
            f |= FLAG_SLEWED | FLAG_PARTIAL;
            len = FULL_LENGTH - 5000;
        }
        if (!(f & FLAG_PARTIAL) && ch->slewed_first_full && ch->first_full) {
            ch->slews = (ch->slews + 1) & 0xff;
            f |= FLAG_SLEWED;
        }
        if (test == T_RANDOM || test == T_STALL || test == T_RESET) {
            int roll = uniform(100);
            if (roll < 3 && ch->prev_full) {
                ch->slews = (ch->slews + 1) & 0xff;
                f |= FLAG_SLEWED;
                if (uniform(2)) {
                    f |= FLAG_PARTIAL;
                    ch->delta += uniform(3) - 1;
                    len = 1 + uniform(FULL_LENGTH);
                }
            } else if (roll < 5) {
                f |= FLAG_PARTIAL;
                len = 262143;
            } else if (roll < 8) {
                f |= FLAG_LATE_UPDATE;
            }
            if (uniform(10) == 0)
                f |= FLAG_GPS;
            if (uniform(200) == 0)
                f |= FLAG_JUMPED;
        }
        if (!(f & FLAG_PARTIAL))
            ch->first_full = 0;
    }
    if (ch->delta > 2)
        ch->delta = 2;
    if (ch->delta < -2)
        ch->delta = -2;

    sums_for(ch, sums);
    *channel = c;
    *flags = f;
    *first_index = (long long)ch->index;
    *length = len;
    *jumps = ch->jumps;
    *slews = ch->slews;
    /* the loop status word is that of the previous run, cleared by a start */
    int status_high = uniform(64) << 10;
    if (f & FLAG_START)
        *trk_word = 0;
    else if (ch->full_beats == 0 && test != T_RANDOM)
        *trk_word = 0;
    else
        *trk_word = status_high | ((ch->cn0 + uniform(17) - 8) & 0x3ff);
    if (f & FLAG_START)
        ch->full_beats = 0;
    else if (!(f & FLAG_PARTIAL))
        ch->full_beats++;

    ch->index += (uint64_t)len;
    if (uniform(50) == 0 && (test == T_RANDOM || test == T_RESET))
        ch->index = ~(uint64_t)0 - (uint64_t)uniform(300000);
    ch->prev_full = !(f & FLAG_PARTIAL);
    ch->beats++;
    ch->beats_since_request++;

    /* scripted stops and restarts after a request */
    if (ch->requests > 0 && ch->beats_since_request == 1) {
        if (ch->stop_after_request && ch->requests == 1) {
            ch->eng_pending = 0;
            ch->running = 0;
            ch->stop_rounds = 5;
        }
    }
    if (ch->restart_after_request && ch->requests == 1 &&
        ch->beats_since_request == ch->restart_after_request) {
        restart(ch, ch->resume_delta, ch->resume_signal);
        ch->restart_after_request = 0;
    }
    beat_count++;
    return 1;
}

static void expect_requests(int c, int count, int dir)
{
    struct emu *ch = &chans[c];
    char text[160];
    if (ch->requests != count) {
        snprintf(text, sizeof(text), "%d jump requests, expected %d", ch->requests, count);
        fail(text, c);
        return;
    }
    for (int k = 0; k < count && k < MAX_LOG; k++) {
        if (dir && ch->request_dirs[k] != dir) {
            snprintf(text, sizeof(text), "request %d has direction %d, expected %d", k,
                     ch->request_dirs[k], dir);
            fail(text, c);
        }
    }
}

static void expect_status(int c, int mask, int value)
{
    char text[160];
    if ((chans[c].status & mask) != value) {
        snprintf(text, sizeof(text), "status 0x%04x, expected 0x%04x under mask 0x%04x", chans[c].status,
                 value, mask);
        fail(text, c);
    }
}

static void expect_events(int c, const int *codes, int count)
{
    struct emu *ch = &chans[c];
    char text[160];
    if (ch->event_count != count) {
        snprintf(text, sizeof(text), "%d events, expected %d", ch->event_count, count);
        fail(text, c);
        return;
    }
    for (int k = 0; k < count; k++) {
        if (ch->events[k] != codes[k]) {
            snprintf(text, sizeof(text), "event %d has code 0x%02x, expected 0x%02x", k, ch->events[k],
                     codes[k]);
            fail(text, c);
        }
    }
}

static void expect_main_peak(int c)
{
    if (chans[c].delta != 0)
        fail("did not end on the main peak", c);
}

/* scenario checks once the stimulus is done and the records are drained */
const char *bjb_finish(int lost)
{
    static const int jump_pass[2] = {0x30, 0x31};
    static const int pass_only[1] = {0x31};
    static const int fail_only[1] = {0x32};
    switch (test) {
    case T_R3:
        expect_requests(0, 1, JUMP_LATE);
        expect_requests(1, 1, JUMP_EARLY);
        expect_requests(2, 1, JUMP_LATE);
        expect_requests(3, 1, JUMP_EARLY);
        for (int c = 0; c < 4; c++) {
            expect_main_peak(c);
            expect_status(c, 0xff0f, 0x0101);
            /* the dump integrated before the jump came after the request */
            if (chans[c].requests == 1 && chans[c].beats <= chans[c].request_beats[0] + 2)
                fail("too few dumps after the request", c);
        }
        break;
    case T_MEET:
        expect_requests(0, 1, JUMP_LATE);
        expect_requests(1, 1, JUMP_LATE);
        expect_requests(2, 1, JUMP_LATE);
        expect_requests(3, 2, 0);
        if (chans[3].requests == 2 && chans[3].request_dirs[1] != JUMP_EARLY)
            fail("second request after the restart is not -0.5 chip", 3);
        expect_requests(4, 1, JUMP_LATE);
        expect_requests(5, 1, JUMP_LATE);
        for (int c = 0; c < 5; c++) {
            expect_main_peak(c);
            expect_status(c, 0xff0f, 0x0101);
        }
        if (!chans[3].frozen_seen)
            fail("never seen frozen", 3);
        if (chans[5].delta != -1)
            fail("not back on the side peak", 5);
        expect_status(5, 0xff0f, 0x0100);
        if (!chans[5].verified)
            fail("not verified with bump-jumping off", 5);
        break;
    case T_BPSK:
        expect_requests(0, 0, 0);
        expect_requests(1, 0, 0);
        expect_requests(2, 0, 0);
        expect_status(1, 0xff0f, 0x0001);
        expect_events(1, pass_only, 1);
        expect_events(0, NULL, 0);
        break;
    case T_RESTART:
        expect_requests(0, 2, 0);
        if (chans[0].requests == 2 &&
            (chans[0].request_dirs[0] != JUMP_LATE || chans[0].request_dirs[1] != JUMP_EARLY))
            fail("requests are not +0.5 then -0.5 chip", 0);
        expect_status(0, 0xff3f, 0x0121);
        expect_main_peak(0);
        expect_requests(1, 1, JUMP_LATE);
        expect_status(1, 0xff3f, 0x0001);
        break;
    case T_VERIFY:
        expect_events(0, pass_only, 1);
        expect_status(0, 0x000f, ST_VERIFIED);
        expect_events(1, jump_pass, 2);
        expect_status(1, 0x000f, ST_VERIFIED);
        expect_events(2, fail_only, 1);
        expect_status(2, 0x0003, ST_FAILED);
        expect_events(3, NULL, 0);
        if (!chans[3].verified)
            fail("not verified with bump-jumping off", 3);
        expect_events(4, fail_only, 1);
        expect_status(4, 0x000f, ST_FAILED);
        if (chans[0].verified != 1 || chans[1].verified != 1 || chans[2].verified != 0 ||
            chans[4].verified != 0)
            fail("bj_verified does not follow the outcomes", 0);
        break;
    case T_TIMEOUT:
        expect_requests(0, 2, JUMP_LATE);
        expect_status(0, 0xff3f, 0x021d & 0xff3f ? 0x0219 : 0);
        expect_main_peak(0);
        expect_requests(1, 1, JUMP_EARLY);
        expect_status(1, 0xff3f, 0x0121);
        expect_main_peak(1);
        break;
    case T_RESET:
        if (resets_done != resets_planned)
            fail("not every reset was applied", 0);
        if (resets_after_loss == 0)
            fail("no reset came while an event loss was pending", 0);
        break;
    case T_STALL:
        if (lost == 0)
            fail("the stalls lost no event, so the loss count was not exercised", 0);
        break;
    default:
        break;
    }
    if (nch < CHANNELS && test == T_RANDOM && garbage_beats == 0)
        fail("no beat for an absent channel was sent", 0);
    return failed ? reason : "";
}

#ifdef __cplusplus
}
#endif

/* Tracking loop model */
#include <string.h>

#include "snp_model.h"
#include "snp_model_int.h"

#define TRK_SETS 2
#define TRK_BANKS 2
#define TRK_CLOSE_TIME 4096
#define TRK_CP_LATE 476
#define TRK_PROFILE_BINS 512
#define TRK_FOLD 256
#define TRK_SPREAD_SPAN 31
#define TRK_COMB6_DELTA 6
#define TRK_ANGLE_W 20
#define TRK_CORDIC_STEPS 18
#define TRK_SLOT_MASK 0x3FFF
#define TRK_AGE_MAX 7

static const long long cordic_table[TRK_CORDIC_STEPS] = {
    131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652,
    326,    163,   81,    41,    20,    10,   5,    3,    1};

static const long long dmrs_ratio[14] = {0,     489335, 244668, 163112, 122334,
                                         97867, 81556,  69905,  61167,  54371,
                                         48934, 44485,  40778,  37641};

static const long long delay_ratio[7] = {0, 32768, 16384, 10923, 8192, 6554, 5461};

static const long long sco_ratio[5] = {0, 559241, 279620, 186414, 139810};

struct trk_set {
    int open;
    int slot;
    int cp_seen;
    long long cp_re;
    long long cp_im;
    int slope_seen;
    int slope_delta;
    int slope_ramp;
    int slope_ramp_last;
    long long slope_re;
    long long slope_im;
    int time_seen;
    int time_sym;
    int time_dist;
    long long time_re;
    long long time_im;
    int profile_seen;
    long long profile_peak;
    int profile_first;
    int profile_spread;
};

static struct {
    int started;
    int slot;
    int restart;
    long long boundary_count;
    int d_now;
    int d_prev;
    int d_live;
    int bank_slot[TRK_BANKS];
    int bank_marked[TRK_BANKS];
    int dmrs_slot;
    int dmrs_seen;
    int dmrs_comb6;
    struct trk_set sets[TRK_SETS];

    /* Loop state */
    long long freq;
    long long integral;
    long long freq_e0;
    long long freq_e1;
    long long sco;
    int ref_valid;
    int ref_age;
    long long ref_delay;
    int ds_class;

    /* Configuration */
    int en_freq;
    int en_sco;
    int en_timing;
    int en_ds;
    int en_record;
    int gains;

    /* Reports not read yet */
    struct snp_model_trk_report queue[8];
    int queue_head;
    int queue_count;
} trk;

static long long wrap_bits(long long x, int width)
{
    unsigned long long mask = (1ULL << width) - 1;
    unsigned long long value = (unsigned long long)x & mask;

    if (value & (1ULL << (width - 1)))
        return (long long)value - (1LL << width);
    return (long long)value;
}

static int leading_one(unsigned long long x)
{
    int position = -1;

    while (x) {
        x >>= 1;
        position++;
    }
    return position;
}

long long snp_model_trk_cordic(long long x, long long y)
{
    long long g = (x < 0 ? -x : x) > (y < 0 ? -y : y) ? (x < 0 ? -x : x) : (y < 0 ? -y : y);
    long long x1;
    long long y1;
    long long z;
    int b;
    int i;

    if (g == 0)
        return 0;
    b = leading_one((unsigned long long)g);
    if (b >= 22) {
        x1 = x >> (b - 22);
        y1 = y >> (b - 22);
    } else {
        x1 = x * (1LL << (22 - b));
        y1 = y * (1LL << (22 - b));
    }
    if (x1 < 0) {
        x = -x1;
        y = -y1;
        z = -(1LL << 19);
    } else {
        x = x1;
        y = y1;
        z = 0;
    }
    for (i = 0; i < TRK_CORDIC_STEPS; i++) {
        long long d = y >= 0 ? 1 : -1;
        long long next_x = x + d * (y >> i);
        long long next_y = y - d * (x >> i);

        z = wrap_bits(z + d * cordic_table[i], TRK_ANGLE_W);
        x = next_x;
        y = next_y;
    }
    return z;
}

int snp_model_trk_pack(long long power)
{
    int j;

    if (power < 2048)
        return (int)power;
    j = leading_one((unsigned long long)power);
    return (j - 10) * 2048 + (int)(power >> (j - 10));
}

long long snp_model_trk_unpack(int word)
{
    return (long long)(word % 2048) << (word >> 11);
}

static int useful_start(int sym)
{
    return snp_model_sym_offset(sym) + snp_model_sym_cp(sym);
}

static int time_in_slot(long long count)
{
    return (int)((count - trk.boundary_count) & 0xFFFF);
}

static struct trk_set *set_for(int slot)
{
    return &trk.sets[slot & 1];
}

/* The set of a slot that is still open for input, opening it on first use */
static struct trk_set *accept(long long count, int slot)
{
    struct trk_set *set = set_for(slot);
    int current = trk.slot;
    int previous = (trk.slot - 1) & TRK_SLOT_MASK;

    if (slot != current && slot != previous)
        return NULL;
    if (slot == previous && time_in_slot(count) >= TRK_CLOSE_TIME)
        return NULL;
    if (set->open && set->slot == slot)
        return set;
    if (set->open)
        return NULL;
    memset(set, 0, sizeof(*set));
    set->open = 1;
    set->slot = slot;
    return set;
}

static void push_report(const struct snp_model_trk_report *report)
{
    int tail = (trk.queue_head + trk.queue_count) % 8;

    trk.queue[tail] = *report;
    if (trk.queue_count < 8)
        trk.queue_count++;
    else
        trk.queue_head = (trk.queue_head + 1) % 8;
}

static long long sat_bits(long long x, int width)
{
    return snp_model_sat(x, width);
}

/* Close engine: frequency, sample clock, timing, then the report */
static void close_slot(struct trk_set *set)
{
    struct snp_model_trk_report report;
    int n = set->slot;
    int kp = trk.gains & 0xF;
    int ki_field = (trk.gains >> 4) & 0xF;
    int ks = (trk.gains >> 8) & 0xF;
    int kt = (trk.gains >> 12) & 0x3;
    int hyst = (trk.gains >> 14) & 0x7;
    long long e_cp = 0;
    long long e = 0;
    int have_error = 0;
    int present_freq = 0;
    int present_sco = 0;
    int present_timing = 0;
    int step = 0;

    memset(&report, 0, sizeof(report));

    /* Frequency */
    if (set->cp_seen) {
        e_cp = -8 * snp_model_trk_cordic(set->cp_re, set->cp_im);
        e = e_cp;
        have_error = 1;
    }
    if (set->time_seen && set->time_dist >= 1 && set->time_dist <= set->time_sym) {
        long long delta = useful_start(set->time_sym) -
                          useful_start(set->time_sym - set->time_dist);
        long long a_t = snp_model_trk_cordic(set->time_re, set->time_im);
        long long pred = snp_model_rnd(e_cp * delta, 12);
        long long w = wrap_bits(a_t - pred, TRK_ANGLE_W);

        e = e_cp + snp_model_rnd(w * dmrs_ratio[set->time_dist], 16);
        have_error = 1;
    }
    if (have_error && trk.en_freq) {
        long long ec = sat_bits(e - (trk.freq - trk.freq_e1), 32);

        if (ki_field != 0)
            trk.integral = sat_bits(trk.integral + snp_model_rnd(ec, ki_field), 32);
        trk.freq = sat_bits(trk.freq + snp_model_rnd(ec, kp) + trk.integral, 32);
        present_freq = 1;
    }

    /* Sample clock */
    if (set->slope_seen && set->slope_delta >= 1 && set->slope_delta <= 6) {
        long long a_p = snp_model_trk_cordic(set->slope_re, set->slope_im);
        long long tau = -snp_model_rnd(a_p * delay_ratio[set->slope_delta], 10);
        long long ramp = snp_model_rnd((long long)set->slope_ramp + set->slope_ramp_last, 1);
        long long tabs = tau + ramp + 65536LL * trk.d_prev;
        int gap = trk.ref_age;

        if (trk.ref_valid && gap >= 1 && gap <= 4 && trk.en_sco) {
            long long dt = sat_bits(tabs - trk.ref_delay, 24);
            long long r = snp_model_rnd(dt * sco_ratio[gap], 16);

            trk.sco = sat_bits(trk.sco + snp_model_rnd(r - trk.sco, ks), 32);
            present_sco = 1;
        }
        trk.ref_valid = 1;
        trk.ref_age = 0;
        trk.ref_delay = tabs;
    }

    /* Timing and delay-spread class */
    if (set->profile_seen && (trk.en_timing || trk.en_ds)) {
        long long error = sat_bits(set->profile_first + snp_model_rnd(set->slope_ramp, 16) -
                                       (long long)(trk.d_live - trk.d_prev),
                                   16);

        present_timing = 1;
        if (error > hyst || error < -hyst)
            step = (int)sat_bits(snp_model_rnd(error, kt), 8);
        if (!trk.en_timing)
            step = 0;
        if (trk.en_ds) {
            int spread = set->profile_spread;

            trk.ds_class = spread < 16 ? 0 : spread < 32 ? 1 : spread < 64 ? 2 : 3;
        }
    }

    report.slot = n;
    report.present_freq = present_freq;
    report.present_sco = present_sco;
    report.present_timing = present_timing;
    report.freq = (int)trk.freq;
    report.sco = (int)trk.sco;
    report.timing_step = step;
    report.ds_class = trk.ds_class;
    report.record = trk.en_record;
    report.word[0] = (int)(0x80000000U | (2U << 28) | (unsigned)(n & TRK_SLOT_MASK) |
                           ((unsigned)present_freq << 14) | ((unsigned)present_sco << 15) |
                           ((unsigned)present_timing << 16) | ((unsigned)trk.ds_class << 17));
    report.word[1] = (int)trk.freq;
    report.word[2] = (int)trk.sco;
    if (set->profile_seen)
        report.word[3] = (int)(((unsigned)(16 * set->profile_first) & 0xFFFF) |
                               ((unsigned)set->profile_spread << 16));
    push_report(&report);
    set->open = 0;
}

/* Close the previous slot once the time in the current one reaches the close time */
static void close_due(long long count)
{
    struct trk_set *set;

    if (!trk.started)
        return;
    set = set_for((trk.slot - 1) & TRK_SLOT_MASK);
    if (set->open && set->slot == ((trk.slot - 1) & TRK_SLOT_MASK) &&
        time_in_slot(count) >= TRK_CLOSE_TIME)
        close_slot(set);
}

void snp_model_trk_reset(void)
{
    memset(&trk, 0, sizeof(trk));
}

void snp_model_trk_soft_reset(void)
{
    memset(trk.sets, 0, sizeof(trk.sets));
    memset(trk.bank_marked, 0, sizeof(trk.bank_marked));
    trk.dmrs_seen = 0;
}

void snp_model_trk_config(int freq, int sco, int timing, int ds_class, int record, int gains)
{
    trk.en_freq = freq != 0;
    trk.en_sco = sco != 0;
    trk.en_timing = timing != 0;
    trk.en_ds = ds_class != 0;
    trk.en_record = record != 0;
    trk.gains = gains & 0xFFFFFF;
}

void snp_model_trk_clear(void)
{
    trk.freq = 0;
    trk.integral = 0;
    trk.freq_e0 = 0;
    trk.freq_e1 = 0;
    trk.sco = 0;
    trk.ref_valid = 0;
}

void snp_model_trk_boundary(long long count, int slot, int d, int restart)
{
    close_due(count);
    if (trk.started) {
        struct trk_set *set = set_for((trk.slot - 1) & TRK_SLOT_MASK);

        /* A slot still open at the next boundary closes first */
        if (set->open && set->slot == ((trk.slot - 1) & TRK_SLOT_MASK))
            close_slot(set);
    }

    /* Age the reference, and forget it at the end of a slot opened by a restart */
    if (trk.restart)
        trk.ref_valid = 0;
    if (trk.ref_age < TRK_AGE_MAX)
        trk.ref_age++;
    trk.restart = restart;

    trk.started = 1;
    trk.slot = slot & TRK_SLOT_MASK;
    trk.boundary_count = count;
    trk.d_prev = trk.d_now;
    trk.d_now = d;
    trk.freq_e1 = trk.freq_e0;
    trk.freq_e0 = trk.freq;
}

void snp_model_trk_cp(long long count, int bank, int sym, long long re, long long im)
{
    struct trk_set *set;
    int slot;

    close_due(count);
    if (!trk.started)
        return;
    slot = time_in_slot(count) >= useful_start(sym) + TRK_CP_LATE ? trk.slot
                                                                   : (trk.slot - 1) & TRK_SLOT_MASK;
    trk.bank_slot[bank & 1] = slot;
    trk.bank_marked[bank & 1] = 1;
    set = accept(count, slot);
    if (!set)
        return;
    set->cp_seen = 1;
    set->cp_re = wrap_bits(set->cp_re + re, 44);
    set->cp_im = wrap_bits(set->cp_im + im, 44);
}

void snp_model_trk_dmrs(long long count, int bank, int sym, int freq_re, int freq_im,
                        int delta, int time_valid, int time_re, int time_im, int dist,
                        int ramp)
{
    struct trk_set *set;
    int slot;

    close_due(count);
    if (!trk.started || !trk.bank_marked[bank & 1])
        return;
    slot = trk.bank_slot[bank & 1];
    trk.dmrs_slot = slot;
    trk.dmrs_seen = 1;
    trk.dmrs_comb6 = delta == TRK_COMB6_DELTA;
    set = accept(count, slot);
    if (!set)
        return;
    if (!set->slope_seen) {
        set->slope_delta = delta;
        set->slope_ramp = ramp;
    }
    set->slope_seen = 1;
    set->slope_ramp_last = ramp;
    set->slope_re = wrap_bits(set->slope_re + freq_re, 36);
    set->slope_im = wrap_bits(set->slope_im + freq_im, 36);
    if (time_valid && (!set->time_seen || dist > set->time_dist)) {
        set->time_seen = 1;
        set->time_sym = sym;
        set->time_dist = dist;
        set->time_re = time_re;
        set->time_im = time_im;
    }
}

/* One inverse transform: bins in natural order, both antennas */
void snp_model_trk_profile(long long count, const int *re0, const int *im0, const int *re1,
                           const int *im1)
{
    static long long q[TRK_FOLD];
    struct trk_set *set;
    long long peak = 0;
    long long threshold;
    long long s0 = 0;
    long long s1 = 0;
    long long s2 = 0;
    long long x;
    int kthr = ((trk.gains >> 17) & 0x7) + 3;
    int first = 0;
    int lowest = trk.dmrs_comb6 ? -42 : -64;
    int highest = trk.dmrs_comb6 ? 42 : 63;
    int shift;
    int spread = 0;
    int found = 0;
    int index;
    int bit;
    int d;

    close_due(count);
    if (!trk.started || !trk.dmrs_seen)
        return;
    set = accept(count, trk.dmrs_slot);
    if (!set)
        return;

    /* Power, packing and folding */
    for (index = 0; index < TRK_FOLD; index++) {
        long long value = 0;
        int half;

        for (half = 0; half < 2; half++) {
            int bin = index + half * TRK_FOLD;
            long long power = (long long)re0[bin] * re0[bin] + (long long)im0[bin] * im0[bin] +
                              (long long)re1[bin] * re1[bin] + (long long)im1[bin] * im1[bin];

            value += snp_model_trk_unpack(snp_model_trk_pack(power));
        }
        q[index] = value;
        if (value > peak)
            peak = value;
    }
    set->profile_seen = 0;
    if (peak == 0)
        return;

    /* First path in delay order, within the unambiguous delays of the comb */
    threshold = peak >> kthr;
    for (d = lowest; d <= highest && !found; d++) {
        index = d < 0 ? d + TRK_FOLD : d;
        if (q[index] >= threshold) {
            first = d;
            found = 1;
        }
    }
    if (!found)
        return;

    /* Moments over the paths that follow it */
    shift = leading_one((unsigned long long)peak) - 11;
    if (shift < 0)
        shift = 0;
    for (d = first; d <= first + TRK_SPREAD_SPAN && d <= highest; d++) {
        long long v;
        long long r = d - first;

        index = d < 0 ? d + TRK_FOLD : d;
        if (q[index] < threshold)
            continue;
        v = q[index] >> shift;
        s0 += v;
        s1 += v * r;
        s2 += v * r * r;
    }
    x = s0 * s2 - s1 * s1;
    for (bit = 8; bit >= 0; bit--) {
        long long candidate = spread | (1 << bit);

        if ((candidate * s0) * (candidate * s0) <= 256 * x)
            spread = (int)candidate;
    }
    set->profile_seen = 1;
    set->profile_peak = peak;
    set->profile_first = first;
    set->profile_spread = spread;
}

void snp_model_trk_set_d(int d)
{
    trk.d_live = d;
}

void snp_model_trk_advance(long long count)
{
    close_due(count);
}

int snp_model_trk_report(struct snp_model_trk_report *report)
{
    if (trk.queue_count == 0)
        return 0;
    *report = trk.queue[trk.queue_head];
    trk.queue_head = (trk.queue_head + 1) % 8;
    trk.queue_count--;
    return 1;
}

int snp_model_trk_report_dpi(int *slot, int *present, int *freq, int *sco, int *timing_step,
                             int *ds_class, int *word0, int *word1, int *word2, int *word3)
{
    struct snp_model_trk_report report;

    if (!snp_model_trk_report(&report))
        return 0;
    *slot = report.slot;
    *present = report.present_freq | (report.present_sco << 1) | (report.present_timing << 2);
    *freq = report.freq;
    *sco = report.sco;
    *timing_step = report.timing_step;
    *ds_class = report.ds_class;
    *word0 = report.word[0];
    *word1 = report.word[1];
    *word2 = report.word[2];
    *word3 = report.word[3];
    return 1;
}

int snp_model_trk_state(int which)
{
    switch (which) {
    case 0:
        return (int)trk.freq;
    case 1:
        return (int)trk.integral;
    case 2:
        return (int)trk.sco;
    default:
        return trk.ds_class;
    }
}

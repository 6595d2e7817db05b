/* PSS correlator and candidate tracker */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_int.h"

#define TAPS 41
#define HISTORY 64
#define WINDOW 128
#define SEGMENTS 16
#define SEGMENT_LENGTH 8
#define ROOTS 3
#define HYPOTHESES 5
#define CANDIDATES 4
#define CHALLENGERS 8
#define TRACKS 32
#define COUNT_MAX 15
#define REACH 2
#define RING 7
#define BLOCK 64
#define FIRST_POSITION 132
#define TIMING_OFFSET 525
#define JOIN_REACH 2
#define CLEARANCE 3
#define P_MAX 0xFFFFFFFFULL
#define N_MAX 0xFFFFFFULL

static const int filter_half[21] = {-99,  -212,  -220,  -102, 162,  336,  259,
                                    -125, -520,  -559,  -42,  713,  1056, 460,
                                    -881, -1974, -1549, 995,  4983, 8641, 10124};
static const int cos16[16] = {256, 237, 181, 98, 0, -98, -181, -237,
                              -256, -237, -181, -98, 0, 98, 181, 237};
static const int atan_step[14] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                  81,   41,   20,   10,   5,   3,   1};
static const int root_offset[ROOTS] = {177, 64, -344};

/* Hypotheses in the order of the best-hypothesis rule */
static const int hypothesis_order[HYPOTHESES] = {0, -1, 1, -2, 2};

struct pss_position {
    unsigned long long q[ROOTS];
    unsigned long long plain[ROOTS][HYPOTHESES];
    int h[ROOTS];
    unsigned long long p[ROOTS][HYPOTHESES];
    long long dh_re[ROOTS][HYPOTHESES];
    long long dh_im[ROOTS][HYPOTHESES];
    long long d_re[ROOTS];
    long long d_im[ROOTS];
    unsigned long long n;
    int valid;
};

/* Track list entry, positions as listed at the start of the period */
struct pss_track {
    int root;
    int h;
    int position;
    int offset;
    int seen;
    int count;
    unsigned long long p_acc;
    unsigned long long n_acc;
    long long d_re;
    long long d_im;
    int metric;
    int free;
    int reach;
};

/* Candidate slot, linked to one track entry */
struct pss_entry {
    int valid;
    int linked;
    int track;
    int root;
    int h;
    int position;
    int generation;
    int metric;
    int cfo;
};

struct pss_challenger {
    int valid;
    int root;
    int h;
    int position;
    unsigned long long q;
    unsigned long long n;
    long long d_re;
    long long d_im;
    int metric;
};

static struct {
    int ready;
    int running;
    int in_period;
    int period;
    int threshold;
    long long sample;
    int history[HISTORY][4];
    int history_at;
    int shift;
    long long block_sum;
    int block_fill;
    int levels[WINDOW][4];
    long long decimated;
    struct pss_track track[TRACKS];
    int fill;
    int last_valid[ROOTS];
    int last_position[ROOTS];
    int last_moved[ROOTS];
    struct pss_entry table[CANDIDATES];
    struct pss_challenger challengers[CHALLENGERS];
    int best;
    int period_done;
} pss;

static int reference[ROOTS][WINDOW][2];
static int reference_ready;

/* Sign reference of each root, from the PSS and its 128-point inverse transform */
static void build_reference(void)
{
    int root;

    for (root = 0; root < ROOTS; root++) {
        int seq[127];
        int i;

        snp_model_pss_seq(root, seq);
        for (i = 0; i < WINDOW; i++) {
            double re = 0.0;
            double im = 0.0;
            int m;

            for (m = 0; m < 127; m++) {
                double angle = 2.0 * 3.14159265358979323846 * (double)((m - 64) * i % WINDOW) / WINDOW;

                re += seq[m] * cos(angle);
                im += seq[m] * sin(angle);
            }
            if (fabs(re) < 1e-6)
                re = 0.0;
            if (fabs(im) < 1e-6)
                im = 0.0;
            reference[root][i][0] = re < 0.0;
            reference[root][i][1] = im < 0.0;
        }
    }
    reference_ready = 1;
}

/* Segment word of the generated table: bit 2k bre, bit 2k+1 bim */
int snp_model_pss_segment(int root, int segment)
{
    int word = 0;
    int k;

    if (root < 0 || root >= ROOTS || segment < 0 || segment >= SEGMENTS)
        return SNP_MODEL_E_ARG;
    if (!reference_ready)
        build_reference();
    for (k = 0; k < SEGMENT_LENGTH; k++) {
        word |= reference[root][SEGMENT_LENGTH * segment + k][0] << (2 * k);
        word |= reference[root][SEGMENT_LENGTH * segment + k][1] << (2 * k + 1);
    }
    return word;
}

/* L8(x): 256 m + the eight bits below the leading one */
int snp_model_pss_log8(unsigned long long x)
{
    int m;
    int fraction;

    if (x == 0)
        return 0;
    m = snp_leading_one(x);
    fraction = m >= 8 ? (int)((x >> (m - 8)) & 255) : (int)((x << (8 - m)) & 255);
    return 256 * m + fraction;
}

static int metric_of(unsigned long long power, unsigned long long energy)
{
    int metric = snp_model_pss_log8(power) - snp_model_pss_log8(energy);

    return metric > 0 ? metric : 0;
}

static int bit_length(long long value)
{
    int bits = 0;

    while (value > 0) {
        value >>= 1;
        bits++;
    }
    return bits;
}

/* CFO of an accumulated half-window product, in 2^-12 subcarrier spacings */
int snp_model_pss_cfo(long long d_re, long long d_im, int root, int h)
{
    long long magnitude = llabs(d_re) > llabs(d_im) ? llabs(d_re) : llabs(d_im);
    int shift = bit_length(magnitude) - 16;
    long long x;
    long long y;
    long long phi = 0;
    long long fraction;
    int i;

    if (shift < 0)
        shift = 0;
    x = snp_asr(d_re, shift);
    y = snp_asr(d_im, shift);
    if (x < 0) {
        phi = y >= 0 ? 32768 : -32768;
        x = -x;
        y = -y;
    }
    for (i = 0; i < 14; i++) {
        long long x_old = x;
        long long y_old = y;

        if (y_old >= 0) {
            x = x_old + snp_asr(y_old, i);
            y = y_old - snp_asr(x_old, i);
            phi += atan_step[i];
        } else {
            x = x_old - snp_asr(y_old, i);
            y = y_old + snp_asr(x_old, i);
            phi -= atan_step[i];
        }
    }
    fraction = snp_model_rnd(phi, 3) - root_offset[root];
    if (fraction < -3072)
        fraction = -3072;
    if (fraction > 3072)
        fraction = 3072;
    return snp_sext(4096LL * h + fraction, 16);
}

int snp_model_pss_start(int threshold)
{
    if (!reference_ready)
        build_reference();
    memset(&pss, 0, sizeof(pss));
    pss.ready = 1;
    pss.running = 1;
    pss.threshold = threshold & 0xFF;
    return SNP_MODEL_OK;
}

int snp_model_pss_stop(void)
{
    pss.running = 0;
    pss.in_period = 0;
    return SNP_MODEL_OK;
}

int snp_model_pss_clear(void)
{
    memset(&pss, 0, sizeof(pss));
    return SNP_MODEL_OK;
}

/* Ring of the last seven positions, newest last */
static struct pss_position ring[RING];
static int ring_fill;

static void add_challenger(const struct pss_challenger *peak)
{
    int slot;
    int weakest = -1;

    for (slot = 0; slot < CHALLENGERS; slot++)
        if (!pss.challengers[slot].valid) {
            pss.challengers[slot] = *peak;
            return;
        }
    for (slot = 0; slot < CHALLENGERS; slot++)
        if (weakest < 0 || pss.challengers[slot].metric <= pss.challengers[weakest].metric)
            weakest = slot;
    if (peak->metric > pss.challengers[weakest].metric)
        pss.challengers[weakest] = *peak;
}

/* Ring slot of a position, newest d at RING - 1 */
static const struct pss_position *ring_at(long long newest, long long position)
{
    return &ring[RING - 1 - (int)(newest - position)];
}

/* Entries listed at the centre of the newest window take its largest power */
static void update_tracks(long long newest)
{
    long long center = newest - REACH;
    int e;

    if (ring_fill < 2 * REACH + 1)
        return;
    for (e = 0; e < pss.fill; e++) {
        struct pss_track *track = &pss.track[e];
        long long best = -1;
        const struct pss_position *at = NULL;
        long long position;
        long long low = center - REACH;
        long long high;
        long long d_re;
        long long d_im;

        if (track->free || track->position != center)
            continue;

        /* Keep the window clear of the neighbours of the same root */
        if (pss.last_valid[track->root] && pss.last_moved[track->root] + CLEARANCE > low)
            low = pss.last_moved[track->root] + CLEARANCE;
        high = center + track->reach;
        pss.last_valid[track->root] = 1;
        pss.last_position[track->root] = track->position;
        pss.last_moved[track->root] = track->position;
        for (position = low; position <= high; position++) {
            const struct pss_position *candidate = ring_at(newest, position);

            if (position < FIRST_POSITION)
                continue;
            if (best < 0 || candidate->q[track->root] > ring_at(newest, best)->q[track->root])
                best = position;
        }
        if (best < 0)
            continue;
        pss.last_moved[track->root] = (int)best;
        at = ring_at(newest, best);

        /* A neighbouring hypothesis sees the residual half a turn away */
        d_re = at->d_re[track->root];
        d_im = at->d_im[track->root];
        if ((at->h[track->root] - track->h) & 1) {
            d_re = -d_re;
            d_im = -d_im;
        }
        track->p_acc += at->q[track->root];
        if (track->p_acc > P_MAX)
            track->p_acc = P_MAX;
        track->n_acc += at->n;
        if (track->n_acc > N_MAX)
            track->n_acc = N_MAX;
        track->d_re += d_re;
        track->d_im += d_im;
        track->seen = 1;
        track->offset = (int)(best - center);
    }
}

/* Peaks at the centre of the oldest five positions of the ring */
static void find_peaks(long long newest)
{
    long long position = newest - 2 * REACH;
    const struct pss_position *middle = ring_at(newest, position);
    int root;

    if (ring_fill < RING || position < FIRST_POSITION)
        return;
    for (root = 0; root < ROOTS; root++) {
        unsigned long long q = middle->q[root];
        struct pss_challenger peak;

        if (!(q > ring_at(newest, position - 1)->q[root] &&
              q > ring_at(newest, position - 2)->q[root] &&
              q >= ring_at(newest, position + 1)->q[root] &&
              q >= ring_at(newest, position + 2)->q[root]))
            continue;
        if (4ULL * q < (unsigned long long)pss.threshold * middle->n)
            continue;

        /* A peak near a listed entry of its root is that entry seen again */
        if (pss.last_valid[root] && pss.last_position[root] + REACH >= position)
            continue;
        memset(&peak, 0, sizeof(peak));
        peak.valid = 1;
        peak.root = root;
        peak.h = middle->h[root];
        peak.position = (int)position;
        peak.q = q;
        peak.n = middle->n;
        peak.d_re = middle->d_re[root];
        peak.d_im = middle->d_im[root];
        peak.metric = metric_of(q, middle->n);
        add_challenger(&peak);
    }
}

/* Correlation of the window that ends at the newest level */
static void correlate(struct pss_position *out)
{
    long long g_re[ROOTS][2][SEGMENTS];
    long long g_im[ROOTS][2][SEGMENTS];
    int root;
    int antenna;
    int s;
    int k;
    int first = (int)((pss.decimated - WINDOW) & (WINDOW - 1));

    memset(out, 0, sizeof(*out));
    out->valid = 1;
    for (antenna = 0; antenna < 2; antenna++)
        for (k = 0; k < WINDOW; k++) {
            const int *level = pss.levels[(first + k) & (WINDOW - 1)];

            out->n += (unsigned long long)(level[2 * antenna] * level[2 * antenna] +
                                           level[2 * antenna + 1] * level[2 * antenna + 1]);
        }
    for (root = 0; root < ROOTS; root++)
        for (antenna = 0; antenna < 2; antenna++)
            for (s = 0; s < SEGMENTS; s++) {
                long long re = 0;
                long long im = 0;

                for (k = 0; k < SEGMENT_LENGTH; k++) {
                    int index = SEGMENT_LENGTH * s + k;
                    const int *level = pss.levels[(first + index) & (WINDOW - 1)];
                    int u_re = level[2 * antenna];
                    int u_im = level[2 * antenna + 1];
                    int r_re = 1 - 2 * reference[root][index][0];
                    int r_im = 1 - 2 * reference[root][index][1];

                    re += u_re * r_re + u_im * r_im;
                    im += u_im * r_re - u_re * r_im;
                }
                g_re[root][antenna][s] = re;
                g_im[root][antenna][s] = im;
            }

    for (root = 0; root < ROOTS; root++) {
        int order;

        /* Power per hypothesis */
        for (order = 0; order < HYPOTHESES; order++) {
            int h = hypothesis_order[order];
            unsigned long long power = 0;

            out->dh_re[root][h + 2] = 0;
            out->dh_im[root][h + 2] = 0;
            for (antenna = 0; antenna < 2; antenna++) {
                long long half_re[2];
                long long half_im[2];
                long long c_re;
                long long c_im;
                int half;

                /* Rotated segments summed per half window, each half rounded once */
                for (half = 0; half < 2; half++) {
                    long long sum_re = 0;
                    long long sum_im = 0;

                    for (s = 8 * half; s < 8 * half + 8; s++) {
                        int p = (abs(h) * s) & 15;
                        int w_re = cos16[p];
                        int w_im = h > 0 ? -cos16[(p + 12) & 15]
                                         : h < 0 ? cos16[(p + 12) & 15] : 0;

                        sum_re += g_re[root][antenna][s] * w_re - g_im[root][antenna][s] * w_im;
                        sum_im += g_re[root][antenna][s] * w_im + g_im[root][antenna][s] * w_re;
                    }
                    half_re[half] = snp_model_rnd(sum_re, 8);
                    half_im[half] = snp_model_rnd(sum_im, 8);
                }
                c_re = half_re[0] + half_re[1];
                c_im = half_im[0] + half_im[1];
                power += (unsigned long long)(c_re * c_re + c_im * c_im);

                /* Half-window product E2 conj(E1) */
                out->dh_re[root][h + 2] += half_re[1] * half_re[0] + half_im[1] * half_im[0];
                out->dh_im[root][h + 2] += half_im[1] * half_re[0] - half_re[1] * half_im[0];
            }
            out->p[root][h + 2] = power;
            out->plain[root][h + 2] = power;

            /* Half a spacing either side: the halves turned by a quarter turn against each other */
            {
                long long d_re = out->dh_re[root][h + 2];
                long long d_im = out->dh_im[root][h + 2];
                long long half = (long long)power - 2 * d_re + 2 * (d_im < 0 ? -d_im : d_im);

                if (half > (long long)power)
                    out->p[root][h + 2] = (unsigned long long)half;
            }
        }

        /* Best hypothesis on the plain power, first largest in the order 0, -1, +1, -2, +2 */
        out->h[root] = 0;
        for (order = 1; order < HYPOTHESES; order++) {
            int h = hypothesis_order[order];

            if (out->plain[root][h + 2] > out->plain[root][out->h[root] + 2])
                out->h[root] = h;
        }
        out->q[root] = out->p[root][out->h[root] + 2];

        out->d_re[root] = out->dh_re[root][out->h[root] + 2];
        out->d_im[root] = out->dh_im[root][out->h[root] + 2];
    }
}

/* One decimated sample of both antennas */
static void decimated_sample(const int *y)
{
    struct pss_position position;
    int component;
    long long d = pss.decimated;

    /* Quantize with the block shift */
    for (component = 0; component < 4; component++) {
        int q = (int)snp_asr(y[component], pss.shift);

        if (q < -4)
            q = -4;
        if (q > 3)
            q = 3;
        pss.levels[d & (WINDOW - 1)][component] = 2 * q + 1;
        pss.block_sum += y[component] < 0 ? -(long long)y[component] : y[component];
    }
    pss.block_fill++;
    if (pss.block_fill == BLOCK) {
        pss.shift = pss.block_sum < 256 ? 0 : snp_leading_one((unsigned long long)pss.block_sum) - 8;
        pss.block_sum = 0;
        pss.block_fill = 0;
    }
    pss.decimated = d + 1;
    if (d < WINDOW - 1)
        return;

    correlate(&position);

    /* Entries two positions behind, then peaks four behind */
    memmove(ring, ring + 1, (RING - 1) * sizeof(ring[0]));
    ring[RING - 1] = position;
    if (ring_fill < RING)
        ring_fill++;
    update_tracks(d);
    find_peaks(d);
}

/* Rank of an entry: seen in two periods first, then the metric */
static int track_key(const struct pss_track *track)
{
    return ((track->count >= 2) << 16) | track->metric;
}

/* Drop the link of every candidate slot on an entry */
static void unlink_track(int target)
{
    int c;

    for (c = 0; c < CANDIDATES; c++)
        if (pss.table[c].track == target)
            pss.table[c].linked = 0;
}

/* Entry that a new peak takes: a free one, an unused one, or the weakest below the peak */
static int insert_target(int metric)
{
    int victim = -1;
    int e;

    for (e = 0; e < pss.fill; e++)
        if (pss.track[e].free)
            return e;
    if (pss.fill < TRACKS)
        return pss.fill++;
    for (e = 0; e < TRACKS; e++)
        if (pss.track[e].metric < metric &&
            (victim < 0 || track_key(&pss.track[e]) <= track_key(&pss.track[victim])))
            victim = e;
    return victim;
}

/* Used entries in listed position order, the lower entry of equal positions first */
static int listed_order(int *order)
{
    int count = 0;
    int e;
    int k;

    for (e = 0; e < pss.fill; e++) {
        if (pss.track[e].free)
            continue;
        for (k = count; k > 0 && pss.track[order[k - 1]].position > pss.track[e].position; k--)
            order[k] = order[k - 1];
        order[k] = e;
        count++;
    }
    return count;
}

/* Join entries of one root within the reach, keep the higher key or the lower entry */
static void join_tracks(void)
{
    int order[TRACKS];
    int last[ROOTS];
    int count = listed_order(order);
    int k;

    for (k = 0; k < ROOTS; k++)
        last[k] = -1;
    for (k = 0; k < count; k++) {
        int e = order[k];
        struct pss_track *track = &pss.track[e];
        int previous = last[track->root];
        int loser;

        if (previous < 0 || track->position - pss.track[previous].position > JOIN_REACH) {
            last[track->root] = e;
            continue;
        }
        if (track_key(track) > track_key(&pss.track[previous]) ||
            (track_key(track) == track_key(&pss.track[previous]) && e < previous)) {
            loser = previous;
            last[track->root] = e;
        } else {
            loser = e;
        }
        pss.track[loser].free = 1;
        unlink_track(loser);
    }
}

/* Limit the upper reach of an entry to the clearance of its next entry of the same root */
static void reach_tracks(void)
{
    int order[TRACKS];
    int last[ROOTS];
    int count = listed_order(order);
    int k;

    for (k = 0; k < ROOTS; k++)
        last[k] = -1;
    for (k = 0; k < count; k++) {
        int e = order[k];
        int previous = last[pss.track[e].root];

        if (previous >= 0) {
            int gap = pss.track[e].position - pss.track[previous].position - CLEARANCE;

            if (gap < REACH)
                pss.track[previous].reach = gap < 0 ? 0 : gap;
        }
        last[pss.track[e].root] = e;
    }
}

/* End of a period: fold, take the challengers, choose and publish the candidates */
static void merge(void)
{
    int order[CHALLENGERS];
    int winners[CANDIDATES];
    int kept[CANDIDATES];
    int fresh[CANDIDATES];
    int chosen = 0;
    int count = 0;
    int c;
    int e;
    int k;

    /* Move every measured entry and count its period */
    for (e = 0; e < pss.fill; e++) {
        struct pss_track *track = &pss.track[e];

        if (track->seen) {
            track->position += track->offset;
            if (track->count < COUNT_MAX)
                track->count++;
        }
        track->seen = 0;
        track->offset = 0;
        track->reach = REACH;
        track->metric = metric_of(track->p_acc, track->n_acc);
    }

    /* Challengers by decreasing metric, equal metrics in slot order */
    for (c = 0; c < CHALLENGERS; c++)
        if (pss.challengers[c].valid)
            order[count++] = c;
    for (c = 1; c < count; c++)
        for (k = c; k > 0 && pss.challengers[order[k]].metric >
                              pss.challengers[order[k - 1]].metric; k--) {
            int swap = order[k];

            order[k] = order[k - 1];
            order[k - 1] = swap;
        }
    for (k = 0; k < count; k++) {
        const struct pss_challenger *peak = &pss.challengers[order[k]];
        struct pss_track *track;
        int target = insert_target(peak->metric);

        if (target < 0)
            continue;
        unlink_track(target);
        track = &pss.track[target];
        memset(track, 0, sizeof(*track));
        track->root = peak->root;
        track->h = peak->h;
        track->position = peak->position;
        track->count = 1;
        track->p_acc = peak->q;
        track->n_acc = peak->n;
        track->d_re = peak->d_re;
        track->d_im = peak->d_im;
        track->metric = peak->metric;
        track->reach = REACH;
    }

    /* Join entries that came within the reach, then limit the reach of close neighbours */
    join_tracks();
    reach_tracks();

    /* Four best used entries, the lowest entry of equal keys first */
    for (k = 0; k < CANDIDATES; k++) {
        int best = -1;

        for (e = 0; e < pss.fill; e++) {
            int taken = 0;
            int j;

            if (pss.track[e].free)
                continue;
            for (j = 0; j < chosen; j++)
                taken |= winners[j] == e;
            if (!taken && (best < 0 || track_key(&pss.track[e]) > track_key(&pss.track[best])))
                best = e;
        }
        if (best >= 0)
            winners[chosen++] = best;
    }

    /* Slots keep their entry while it stays among the four, the others take the rest */
    for (c = 0; c < CANDIDATES; c++) {
        kept[c] = 0;
        fresh[c] = 0;
        if (pss.table[c].valid && pss.table[c].linked)
            for (k = 0; k < chosen; k++)
                kept[c] |= pss.table[c].track == winners[k];
    }
    pss.best = 0;
    for (k = 0; k < chosen; k++) {
        int slot = -1;

        for (c = 0; c < CANDIDATES; c++)
            if (kept[c] && pss.table[c].track == winners[k])
                slot = c;
        if (slot < 0) {
            for (c = CANDIDATES - 1; c >= 0; c--)
                if (!kept[c])
                    slot = c;
            if (pss.table[slot].valid)
                pss.table[slot].generation = (pss.table[slot].generation + 1) & 15;
            pss.table[slot].valid = 1;
            pss.table[slot].linked = 1;
            pss.table[slot].track = winners[k];
            kept[slot] = 1;
            fresh[slot] = 1;
        }
        if (k == 0)
            pss.best = slot;
    }

    /* Candidate fields follow the entry, the CFO is frozen when the slot takes it */
    for (c = 0; c < CANDIDATES; c++) {
        struct pss_entry *entry = &pss.table[c];
        const struct pss_track *track = &pss.track[entry->track];

        if (!entry->valid || !entry->linked)
            continue;
        entry->position = track->position;
        entry->metric = track->metric;
        if (!fresh[c])
            continue;
        entry->root = track->root;
        entry->h = track->h;
        entry->cfo = snp_model_pss_cfo(track->d_re, track->d_im, track->root, track->h);
    }
    memset(pss.challengers, 0, sizeof(pss.challengers));
    pss.period_done = 1;
}

/* Burst marker on the next tap: the period in progress ends and a new one starts */
int snp_model_pss_burst(void)
{
    if (!pss.running)
        return SNP_MODEL_E_STATE;
    if (pss.in_period)
        merge();
    else
        memset(pss.history, 0, sizeof(pss.history));
    pss.in_period = 1;
    pss.period++;
    pss.sample = 0;
    pss.decimated = 0;
    pss.block_sum = 0;
    pss.block_fill = 0;
    ring_fill = 0;
    memset(pss.last_valid, 0, sizeof(pss.last_valid));
    memset(pss.challengers, 0, sizeof(pss.challengers));
    return SNP_MODEL_OK;
}

/* One tap of both antennas (I, Q, I, Q) */
int snp_model_pss_tap(const int *x)
{
    int y[4];
    int component;
    int k;

    if (!pss.running || !pss.in_period)
        return SNP_MODEL_OK;
    pss.history_at = (pss.history_at + 1) & (HISTORY - 1);
    memcpy(pss.history[pss.history_at], x, sizeof(pss.history[0]));
    pss.sample++;
    if ((pss.sample & 3) != 0)
        return SNP_MODEL_OK;

    /* Filter the group that ends with this sample */
    for (component = 0; component < 4; component++) {
        long long sum = 0;

        for (k = 0; k < TAPS; k++) {
            int tap = filter_half[k < 21 ? k : 40 - k];

            sum += (long long)tap * pss.history[(pss.history_at - k) & (HISTORY - 1)][component];
        }
        y[component] = (int)snp_model_sat(snp_model_rnd(sum, 15), 16);
    }
    decimated_sample(y);
    return SNP_MODEL_OK;
}

/* Candidate table: valid, timing, root, cfo, metric, generation, position, hypothesis */
int snp_model_pss_candidate(int c, int *fields)
{
    const struct pss_entry *entry;

    if (c < 0 || c >= CANDIDATES)
        return SNP_MODEL_E_ARG;
    entry = &pss.table[c];
    fields[0] = entry->valid;
    fields[1] = entry->valid ? 4 * entry->position - TIMING_OFFSET : 0;
    fields[2] = entry->root;
    fields[3] = entry->cfo;
    fields[4] = entry->metric;
    fields[5] = entry->generation;
    fields[6] = entry->position;
    fields[7] = entry->h;
    return SNP_MODEL_OK;
}

int snp_model_pss_best(void)
{
    return pss.best;
}

int snp_model_pss_period_done(void)
{
    int done = pss.period_done;

    pss.period_done = 0;
    return done;
}

/* Search sequences and measurement records */
#include <math.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_int.h"
#include "snp_model_search.h"

#define SEQ_LENGTH 127
#define PBCH_DMRS_BITS 288

/* m-sequence of length 127 from x(0) to x(6) and a feedback tap pair */
static void m_sequence(const int *start, int tap, int *x)
{
    int i;

    for (i = 0; i < 7; i++)
        x[i] = start[i];
    for (i = 0; i + 7 < SEQ_LENGTH; i++)
        x[i + 7] = (x[i + tap] + x[i]) & 1;
}

/* PSS, TS 38.211 7.4.2.2.1 */
int snp_model_pss_seq(int nid2, int *seq)
{
    static const int start[7] = {0, 1, 1, 0, 1, 1, 1};
    int x[SEQ_LENGTH];
    int n;

    if (nid2 < 0 || nid2 > 2)
        return SNP_MODEL_E_ARG;
    m_sequence(start, 4, x);
    for (n = 0; n < SEQ_LENGTH; n++)
        seq[n] = 1 - 2 * x[(n + 43 * nid2) % SEQ_LENGTH];
    return SNP_MODEL_OK;
}

/* SSS, TS 38.211 7.4.2.3.1 */
int snp_model_sss_seq(int cell, int *seq)
{
    static const int start[7] = {1, 0, 0, 0, 0, 0, 0};
    int x0[SEQ_LENGTH];
    int x1[SEQ_LENGTH];
    int nid1;
    int nid2;
    int m0;
    int m1;
    int n;

    if (cell < 0 || cell > 1007)
        return SNP_MODEL_E_ARG;
    nid1 = cell / 3;
    nid2 = cell % 3;
    m_sequence(start, 4, x0);
    m_sequence(start, 1, x1);
    m0 = 15 * (nid1 / 112) + 5 * nid2;
    m1 = nid1 % 112;
    for (n = 0; n < SEQ_LENGTH; n++)
        seq[n] = (1 - 2 * x0[(n + m0) % SEQ_LENGTH]) * (1 - 2 * x1[(n + m1) % SEQ_LENGTH]);
    return SNP_MODEL_OK;
}

/* PBCH DMRS bits c(0) to c(287), TS 38.211 7.4.1.4.1, ibar = i_SSB + 4 n_hf for L = 4 */
int snp_model_pbch_dmrs_bits(int cell, int ibar, int *bits)
{
    int c_init;
    int n;

    if (cell < 0 || cell > 1007 || ibar < 0 || ibar > 7)
        return SNP_MODEL_E_ARG;
    c_init = (1 << 11) * (ibar + 1) * (cell / 4 + 1) + (1 << 6) * (ibar + 1) + cell % 4;
    for (n = 0; n < PBCH_DMRS_BITS; n += 32) {
        int word = snp_model_rs_gold_word(c_init, n);
        int k;

        for (k = 0; k < 32 && n + k < PBCH_DMRS_BITS; k++)
            bits[n + k] = (int)(((unsigned)word >> k) & 1u);
    }
    return SNP_MODEL_OK;
}

/* L(x): 16 m + the four bits below the leading one, L(0) = 0 */
int snp_model_meas_log2(long long x)
{
    int m;
    int fraction;

    if (x <= 0)
        return 0;
    m = snp_leading_one((unsigned long long)x);
    if (m >= 4)
        fraction = (int)((x >> (m - 4)) & 15);
    else
        fraction = (int)((x << (4 - m)) & 15);
    return 16 * m + fraction;
}

/* Four record words of a search candidate (type 0) or an SSB measurement (type 1) */
int snp_model_meas_pack(int type, int tag, int cell, int ssb_index, int half_frame,
                        int candidate, int generation, int found, long long word1,
                        int cfo, int rsrp, int sinr, int metric, int *record)
{
    unsigned w0;

    if (type < 0 || type > 1 || tag < 0 || tag > 15 || cell < 0 || cell > 1007)
        return SNP_MODEL_E_ARG;
    if (type == 1) {
        candidate = 0;
        generation = 0;
    }
    w0 = 0x80000000u | ((unsigned)type << 28) | ((unsigned)tag << 24);
    w0 |= (unsigned)cell | ((unsigned)(ssb_index & 7) << 10) | ((unsigned)(half_frame & 1) << 13);
    w0 |= ((unsigned)(candidate & 3) << 14) | ((unsigned)(generation & 15) << 16);
    w0 |= (unsigned)(found & 1) << 20;
    record[0] = (int)w0;
    record[1] = (int)(unsigned)(word1 & 0xFFFFFFFFLL);
    record[2] = (int)(((unsigned)rsrp << 16) | ((unsigned)cfo & 0xFFFFu));
    record[3] = (int)(((unsigned)metric << 16) | ((unsigned)sinr & 0xFFFFu));
    return SNP_MODEL_OK;
}

/* snp_sss work item: energies, products, correlation, measurement, PBCH DMRS */

#define FOUND_FACTOR 33
#define METRIC_MAX 32767
#define PBCH_SUM_MAX ((1LL << 20) - 1)
#define SEARCH_SC_FIRST 30
#define SEARCH_SC_LAST 269

static const int cordic_step[14] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                    81,   41,   20,   10,   5,   3,   1};

/* Vectoring CORDIC: final angle in 2^-16 turns and final x */
static void cordic(long long x, long long y, long long *angle, long long *length)
{
    long long z = 0;
    int i;

    if (x < 0) {
        x = -x;
        y = -y;
        z = -32768;
    }
    for (i = 0; i < 14; i++) {
        long long x_old = x;
        long long y_old = y;

        if (y_old >= 0) {
            x = x_old + snp_asr(y_old, i);
            y = y_old - snp_asr(x_old, i);
            z += cordic_step[i];
        } else {
            x = x_old - snp_asr(y_old, i);
            y = y_old + snp_asr(x_old, i);
            z -= cordic_step[i];
        }
    }
    *angle = z;
    *length = x;
}

/* T(r) = round(16384 cos(2 pi r / 512)) for r = 0 to 128 */
static long long quarter_cos(int r)
{
    const double pi = 3.14159265358979323846;

    return (long long)floor(16384.0 * cos(2.0 * pi * r / 512.0) + 0.5);
}

/*
 * Stored value turned by exp(+2 pi j p / 512), p = (k A) mod 512 for grid
 * subcarrier k, rounded to 16 bits, then aligned. This removes the phase
 * slope that a window advance of A samples leaves across the subcarriers.
 */
static void turned(const struct snp_model_grid_store *grid, int sym, int sc, int antenna,
                   int exponent, int advance, int *re, int *im)
{
    int own = grid->exponent[sym][antenna];
    int p = (sc * advance) & 511;
    int r = p & 127;
    long long near = quarter_cos(r);
    long long far = quarter_cos(128 - r);
    long long c;
    long long s;
    long long vr = grid->re[sym][sc][antenna];
    long long vi = grid->im[sym][sc][antenna];
    int tr;
    int ti;

    switch (p >> 7) {
    case 0:
        c = near;
        s = far;
        break;
    case 1:
        c = -far;
        s = near;
        break;
    case 2:
        c = -near;
        s = -far;
        break;
    default:
        c = far;
        s = -near;
        break;
    }
    tr = (int)snp_model_sat(snp_model_rnd(vr * c - vi * s, 14), 16);
    ti = (int)snp_model_sat(snp_model_rnd(vr * s + vi * c, 14), 16);
    *re = snp_model_grid_align(tr, own, exponent);
    *im = snp_model_grid_align(ti, own, exponent);
}

static unsigned long long rnd_unsigned(unsigned long long x, int k)
{
    if (k <= 0)
        return x;
    if (k >= 40)
        return 0;
    return (x + (1ULL << (k - 1))) >> k;
}

/* L(x) of a positive count that may pass 63 bits of a signed value */
static int log_unsigned(unsigned long long x)
{
    int m;

    if (x == 0)
        return 0;
    m = snp_leading_one(x);
    return 16 * m + (int)(m >= 4 ? (x >> (m - 4)) & 15 : (x << (4 - m)) & 15);
}

/* Larger part plus 3/8 of the smaller, capped to the 16-bit field */
static int metric_of(long long re, long long im)
{
    long long mag_re = re < 0 ? -re : re;
    long long mag_im = im < 0 ? -im : im;
    long long larger = mag_re > mag_im ? mag_re : mag_im;
    long long smaller = mag_re > mag_im ? mag_im : mag_re;
    long long metric = larger + ((3 * smaller) >> 3);

    return metric > METRIC_MAX ? METRIC_MAX : (int)metric;
}

/* SSB subcarrier of PBCH DMRS RE m and its symbol after the PSS */
static void dmrs_position(int m, int v, int *symbol, int *k)
{
    if (m < 60) {
        *symbol = 1;
        *k = 4 * m + v;
    } else if (m < 72) {
        *symbol = 2;
        *k = 4 * (m - 60) + v;
    } else if (m < 84) {
        *symbol = 2;
        *k = 192 + 4 * (m - 72) + v;
    } else {
        *symbol = 3;
        *k = 4 * (m - 84) + v;
    }
}

/*
 * Metric D and pair sum Q of one PBCH DMRS hypothesis. A search slot holds
 * grid subcarriers 30 to 269 only, so a shifted read past its edge is zero.
 */
static void dmrs_hypothesis(const struct snp_model_grid_store *grid, int p, int o, int shift,
                            int cell, int ibar, int exponent, int search, int advance,
                            long long *metric, long long *pair_re, long long *pair_im)
{
    static const int later[4] = {60, 72, 84, 132};
    static const int earlier[4] = {0, 48, 60, 72};
    int bits[288];
    long long t_re[144][2];
    long long t_im[144][2];
    long long block_re[12][2];
    long long block_im[12][2];
    int v = cell % 4;
    int antenna;
    int pair;
    int m;
    int i;

    memset(block_re, 0, sizeof(block_re));
    memset(block_im, 0, sizeof(block_im));
    snp_model_pbch_dmrs_bits(cell, ibar, bits);
    for (m = 0; m < 144; m++) {
        int s0 = 1 - 2 * bits[2 * m];
        int s1 = 1 - 2 * bits[2 * m + 1];
        int symbol;
        int k;
        int sc;

        dmrs_position(m, v, &symbol, &k);
        sc = o + shift + k;
        for (antenna = 0; antenna < 2; antenna++) {
            int yr = 0;
            int yi = 0;

            if (!search || (sc >= SEARCH_SC_FIRST && sc <= SEARCH_SC_LAST))
                turned(grid, p + symbol, sc, antenna, exponent, advance, &yr, &yi);
            t_re[m][antenna] = s0 * yr + s1 * yi;
            t_im[m][antenna] = s0 * yi - s1 * yr;
            block_re[m / 12][antenna] += t_re[m][antenna];
            block_im[m / 12][antenna] += t_im[m][antenna];
        }
    }
    *metric = 0;
    for (m = 0; m < 12; m++)
        for (antenna = 0; antenna < 2; antenna++)
            *metric += (block_re[m][antenna] < 0 ? -block_re[m][antenna] : block_re[m][antenna]) +
                       (block_im[m][antenna] < 0 ? -block_im[m][antenna] : block_im[m][antenna]);

    /* Later RE times the conjugate of the same subcarrier one symbol earlier */
    *pair_re = 0;
    *pair_im = 0;
    for (pair = 0; pair < 4; pair++)
        for (i = 0; i < 12; i++)
            for (antenna = 0; antenna < 2; antenna++) {
                int late = later[pair] + i;
                int early = earlier[pair] + i;

                *pair_re += t_re[late][antenna] * t_re[early][antenna] +
                            t_im[late][antenna] * t_im[early][antenna];
                *pair_im += t_im[late][antenna] * t_re[early][antenna] -
                            t_re[late][antenna] * t_im[early][antenna];
            }
}

/*
 * Table entries of the four leaders: an entry of the same hypothesis keeps
 * its sums, and a new leader takes an empty entry, else the entry that led
 * longest ago and not in this burst, the lowest on a tie.
 */
static void pbch_entries(struct snp_sss_phase *state, const int *leaders, int bursts,
                         int *slot, int *fresh)
{
    int entry;
    int j;

    for (entry = 0; entry < SNP_SSS_PBCH_ENTRIES; entry++)
        state->pbch[entry].used = 0;
    for (j = 0; j < SNP_SSS_LEADERS; j++) {
        slot[j] = -1;
        fresh[j] = 0;
        for (entry = 0; entry < SNP_SSS_PBCH_ENTRIES; entry++) {
            struct snp_sss_pbch_entry *kept = &state->pbch[entry];

            if (kept->valid && kept->hyp == leaders[j]) {
                slot[j] = entry;
                kept->used = 1;
                kept->stamp = bursts;
            }
        }
    }
    for (j = 0; j < SNP_SSS_LEADERS; j++) {
        int victim = -1;

        if (slot[j] >= 0)
            continue;
        for (entry = 0; entry < SNP_SSS_PBCH_ENTRIES && victim < 0; entry++)
            if (!state->pbch[entry].valid)
                victim = entry;
        for (entry = 0; entry < SNP_SSS_PBCH_ENTRIES && victim < 0; entry++)
            if (!state->pbch[entry].used)
                victim = entry;
        for (entry = victim + 1; entry < SNP_SSS_PBCH_ENTRIES && state->pbch[victim].valid; entry++)
            if (!state->pbch[entry].used && state->pbch[entry].stamp < state->pbch[victim].stamp)
                victim = entry;
        state->pbch[victim].valid = 1;
        state->pbch[victim].hyp = leaders[j];
        state->pbch[victim].used = 1;
        state->pbch[victim].stamp = bursts;
        slot[j] = victim;
        fresh[j] = 1;
    }
}

int snp_sss_run(const struct snp_sss_item *item, struct snp_sss_result *out)
{
    static struct snp_sss_phase scratch;
    const struct snp_model_grid_store *grid = item->grid;
    int search = item->nid1 < 0;
    int first_burst = item->first_burst || !item->phase;
    struct snp_sss_phase *state = item->phase ? item->phase : &scratch;
    int p = item->pss_sym;
    int o = item->first_sc;
    int x_p[127];
    int x_0[127];
    int x_1[127];
    static const int start_p[7] = {0, 1, 1, 0, 1, 1, 1};
    static const int start_01[7] = {1, 0, 0, 0, 0, 0, 0};
    unsigned long long energy[2][2];
    static int z_re[3][127];
    static int z_im[3][127];
    long long leader_metric[SNP_SSS_LEADERS] = {0};
    int leader_count = 0;
    int exponent;
    int norm;
    int lp;
    int sym;
    int antenna;
    int n;
    int j;
    int nid1;
    int nid1_first = item->nid1 < 0 ? 0 : item->nid1;
    int nid1_last = item->nid1 < 0 ? 335 : item->nid1;
    int shift_first = item->nid1 < 0 ? -1 : 0;
    int shift_last = item->nid1 < 0 ? 1 : 0;
    long long x;
    long long z;
    unsigned long long signal;
    unsigned long long noise;
    int ibar;
    int cell;

    memset(out, 0, sizeof(*out));
    if (o < 0 || o + 239 > SNP_MODEL_SC - 1 || p < 0 || p + 3 >= SNP_MODEL_SYMBOLS)
        return SNP_MODEL_E_ARG;
    if (search && (o - 1 < 0 || o + 240 > SNP_MODEL_SC - 1))
        return SNP_MODEL_E_ARG;
    if (item->advance < 0 || item->advance > 36)
        return SNP_MODEL_E_ARG;

    /* Energy and reference exponent */
    exponent = grid->exponent[p][0];
    for (sym = 0; sym < 2; sym++)
        for (antenna = 0; antenna < 2; antenna++)
            if (grid->exponent[p + 2 * sym][antenna] > exponent)
                exponent = grid->exponent[p + 2 * sym][antenna];
    out->energy = 0;
    for (sym = 0; sym < 2; sym++)
        for (antenna = 0; antenna < 2; antenna++) {
            int shift = 2 * (exponent - grid->exponent[p + 2 * sym][antenna]);

            energy[sym][antenna] = 0;
            for (n = 0; n < 127; n++) {
                long long re = grid->re[p + 2 * sym][o + 56 + n][antenna];
                long long im = grid->im[p + 2 * sym][o + 56 + n][antenna];

                energy[sym][antenna] += (unsigned long long)(re * re + im * im);
            }
            out->energy += rnd_unsigned(energy[sym][antenna], shift);
        }
    lp = out->energy ? snp_leading_one(out->energy) : 0;
    norm = lp > 13 ? lp - 13 : 0;
    out->exponent = exponent;
    out->norm = norm;

    /* One product pass per shift: a seven-subcarrier PSS estimate against the SSS */
    m_sequence(start_p, 4, x_p);
    m_sequence(start_01, 4, x_0);
    m_sequence(start_01, 1, x_1);
    for (j = shift_first; j <= shift_last; j++) {
        long long p_re[127][2];
        long long p_im[127][2];
        int m;

        for (m = 0; m < 127; m++) {
            int sign = 1 - 2 * x_p[(m + 43 * item->nid2) % 127];

            for (antenna = 0; antenna < 2; antenna++) {
                int pr;
                int pi;

                turned(grid, p, o + 56 + j + m, antenna, exponent, item->advance, &pr, &pi);
                p_re[m][antenna] = sign * pr;
                p_im[m][antenna] = sign * pi;
            }
        }
        for (n = 0; n < 127; n++) {
            long long q_re = 0;
            long long q_im = 0;

            for (antenna = 0; antenna < 2; antenna++) {
                long long h_re = 0;
                long long h_im = 0;
                int sr;
                int si;

                for (m = n - 3 < 0 ? 0 : n - 3; m <= (n + 3 > 126 ? 126 : n + 3); m++) {
                    h_re += p_re[m][antenna];
                    h_im += p_im[m][antenna];
                }
                turned(grid, p + 2, o + 56 + j + n, antenna, exponent, item->advance, &sr,
                       &si);
                q_re += h_re * sr + h_im * si;
                q_im += h_re * si - h_im * sr;
            }
            z_re[j + 1][n] = (int)snp_model_sat(snp_model_rnd(q_re, norm), 16);
            z_im[j + 1][n] = (int)snp_model_sat(snp_model_rnd(q_im, norm), 16);
        }
    }

    /* Burst number of a search candidate, which stamps its PBCH entries */
    if (search) {
        state->bursts = first_burst ? 1
                        : state->bursts < SNP_SSS_BURSTS_MAX ? state->bursts + 1
                                                             : SNP_SSS_BURSTS_MAX;
        if (first_burst)
            memset(state->pbch, 0, sizeof(state->pbch));
    }

    /* Correlation over the identities and shifts, summed into the metric store */
    out->m2 = -32768;
    for (nid1 = nid1_first; nid1 <= nid1_last; nid1++) {
        int m0 = 15 * (nid1 / 112) + 5 * item->nid2;
        int m1 = nid1 % 112;
        int shift;

        for (shift = shift_first; shift <= shift_last; shift++) {
            long long a_re = 0;
            long long a_im = 0;
            long long sum_re;
            long long sum_im;
            int h = 3 * nid1 + shift + 1;
            int metric;
            int place;
            int k;

            for (n = 0; n < 127; n++) {
                int b = x_0[(n + m0) % 127] ^ x_1[(n + m1) % 127];

                a_re += b ? -z_re[shift + 1][n] : z_re[shift + 1][n];
                a_im += b ? -z_im[shift + 1][n] : z_im[shift + 1][n];
            }
            sum_re = snp_model_rnd(a_re, 5);
            sum_im = snp_model_rnd(a_im, 5);
            if (search && !first_burst) {
                sum_re += state->sum_re[h];
                sum_im += state->sum_im[h];
            }
            sum_re = snp_model_sat(sum_re, 16);
            sum_im = snp_model_sat(sum_im, 16);
            if (search) {
                state->sum_re[h] = (short)sum_re;
                state->sum_im[h] = (short)sum_im;
            }
            metric = metric_of(sum_re, sum_im);
            if (item->metrics)
                item->metrics[h] = (short)metric;
            out->metric_sum += metric;

            /* Leaders in falling metric, the lower hypothesis first on a tie */
            place = 0;
            while (place < leader_count && leader_metric[place] >= metric)
                place++;
            if (place < SNP_SSS_LEADERS) {
                for (k = leader_count < SNP_SSS_LEADERS ? leader_count : SNP_SSS_LEADERS - 1;
                     k > place; k--) {
                    leader_metric[k] = leader_metric[k - 1];
                    out->leaders[k] = out->leaders[k - 1];
                }
                leader_metric[place] = metric;
                out->leaders[place] = h;
                if (leader_count < SNP_SSS_LEADERS)
                    leader_count++;
            }
            if (place == 0) {
                out->c_re = a_re;
                out->c_im = a_im;
                out->acc_re = sum_re;
                out->acc_im = sum_im;
            }
        }
    }
    out->m1 = (int)leader_metric[0];
    if (leader_count > 1)
        out->m2 = (int)leader_metric[1];
    out->h1 = out->leaders[0];
    out->found = out->m1 > 0 && 8064LL * out->m1 >= (long long)FOUND_FACTOR * out->metric_sum;
    out->nid1 = out->h1 / 3;
    out->shift = out->h1 % 3 - 1;
    if (!search) {
        out->nid1 = item->nid1;
        out->shift = 0;
        out->acc_re = out->c_re;
        out->acc_im = out->c_im;
    }
    cell = 3 * out->nid1 + item->nid2;
    out->cell = cell;

    /* Phase of the summed pair and magnitude of this burst */
    cordic(out->acc_re, out->acc_im, &z, &x);
    out->phase = snp_sext(z, 16);
    cordic(out->c_re, out->c_im, &z, &x);
    out->magnitude = snp_model_rnd(x * 11526, 16);
    out->fine_cfo = (int)snp_model_rnd((long long)out->phase * 1914, 16);

    /* RSRP and SINR */
    out->rsrp = (int)snp_model_sat(
        (long long)log_unsigned(rnd_unsigned(out->energy * 129ULL, 16)) + 32LL * exponent, 16);
    signal = out->magnitude > 0 ? (unsigned long long)out->magnitude << norm : 0;
    noise = out->energy > signal ? out->energy - signal : 0;
    out->sinr = (int)snp_model_sat(
        (long long)(out->magnitude > 0
                        ? log_unsigned((unsigned long long)out->magnitude) + 16 * norm
                        : 0) -
            log_unsigned(noise),
        16);

    /* The same measurements in double precision, in the units of the fields */
    {
        const double pi = 3.14159265358979323846;
        double energy = (double)out->energy;
        double amplitude = hypot((double)out->c_re, (double)out->c_im) * pow(2.0, norm) *
                           254.0 / 877.0;

        out->float_cfo = atan2((double)out->acc_im, (double)out->acc_re) / (2.0 * pi) * 1914.0;
        out->float_rsrp = energy > 0.0 ? 16.0 * (log2(energy / 508.0) + 2.0 * exponent) : 0.0;
        out->float_sinr = amplitude > 0.0 && energy > amplitude
                              ? 16.0 * log2(amplitude / (energy - amplitude))
                              : 0.0;
    }

    if (!search) {
        /* PBCH DMRS hypotheses of the known identity, this burst alone */
        long long best_re = 0;
        long long best_im = 0;

        out->ibar = 0;
        for (ibar = 0; ibar < 8; ibar++) {
            long long pair_re;
            long long pair_im;

            dmrs_hypothesis(grid, p, o, 0, cell, ibar, exponent, 0, item->advance,
                            &out->dmrs[ibar], &pair_re, &pair_im);
            if (ibar == 0 || out->dmrs[ibar] > out->dmrs[out->ibar]) {
                out->ibar = ibar;
                best_re = pair_re;
                best_im = pair_im;
            }
        }
        out->dmrs_re = best_re;
        out->dmrs_im = best_im;
    } else {
        /* PBCH DMRS hypotheses of the four leaders, summed by identity */
        int slot[SNP_SSS_LEADERS];
        int fresh[SNP_SSS_LEADERS];

        pbch_entries(state, out->leaders, state->bursts, slot, fresh);
        for (j = 0; j < SNP_SSS_LEADERS; j++) {
            struct snp_sss_pbch_entry *kept = &state->pbch[slot[j]];
            int h = out->leaders[j];
            int leader_cell = 3 * (h / 3) + item->nid2;

            for (ibar = 0; ibar < 8; ibar++) {
                long long metric;
                long long pair_re;
                long long pair_im;
                long long scaled;

                dmrs_hypothesis(grid, p, o, h % 3 - 1, leader_cell, ibar, exponent, 1,
                                item->advance, &metric, &pair_re, &pair_im);
                scaled = snp_model_rnd(metric, (norm >> 1) + 1);
                scaled = scaled > 65535 ? 65535 : scaled;
                if (fresh[j]) {
                    kept->d[ibar] = 0;
                    kept->q_re[ibar] = 0;
                    kept->q_im[ibar] = 0;
                }
                kept->d[ibar] += scaled;
                if (kept->d[ibar] > PBCH_SUM_MAX)
                    kept->d[ibar] = PBCH_SUM_MAX;
                kept->q_re[ibar] = snp_model_sat(
                    kept->q_re[ibar] + snp_model_sat(snp_model_rnd(pair_re, norm + 2), 16), 20);
                kept->q_im[ibar] = snp_model_sat(
                    kept->q_im[ibar] + snp_model_sat(snp_model_rnd(pair_im, norm + 2), 16), 20);
            }
        }

        /* Best and second sums of the leading identity */
        {
            const struct snp_sss_pbch_entry *kept = &state->pbch[slot[0]];

            out->ibar = 0;
            out->pbch_first = kept->d[0];
            out->pbch_second = 0;
            for (ibar = 0; ibar < 8; ibar++)
                out->dmrs[ibar] = kept->d[ibar];
            for (ibar = 1; ibar < 8; ibar++) {
                if (kept->d[ibar] > out->pbch_first) {
                    out->pbch_second = out->pbch_first;
                    out->pbch_first = kept->d[ibar];
                    out->ibar = ibar;
                } else if (kept->d[ibar] > out->pbch_second) {
                    out->pbch_second = kept->d[ibar];
                }
            }
            out->dmrs_re = kept->q_re[out->ibar];
            out->dmrs_im = kept->q_im[out->ibar];
        }
    }
    out->dmrs_field = out->dmrs[out->ibar] >> 6 > 65535 ? 65535 : (int)(out->dmrs[out->ibar] >> 6);

    /* Resolve the wrap of the fine CFO with the phase between PBCH symbols 548 samples apart */
    cordic(out->dmrs_re, out->dmrs_im, &z, &x);
    out->dmrs_phase = snp_sext(z, 16);
    out->coarse_cfo = (int)snp_model_rnd((long long)out->dmrs_phase * 3827, 16);
    out->wrap = out->coarse_cfo - out->fine_cfo > 957    ? 1
                : out->coarse_cfo - out->fine_cfo < -957 ? -1
                                                         : 0;
    out->fine_cfo += 1914 * out->wrap;
    out->float_cfo += 1914.0 * out->wrap;
    return SNP_MODEL_OK;
}

/*
 * sss_lead: the best identity over the served candidates leads the second by
 * the margin, and the PBCH hypothesis of its candidate leads its second too.
 */
int snp_sss_lead(int margin, const struct snp_sss_lead_input *cands, int count)
{
    long long m1 = -32768;
    long long m2 = -32768;
    int best = -1;
    int c;

    for (c = 0; c < count; c++) {
        if (!cands[c].served)
            continue;
        if (best < 0 || cands[c].m1 > m1) {
            m1 = cands[c].m1;
            best = c;
        }
    }
    if (best < 0 || margin == 0 || m1 <= 0)
        return 0;
    m2 = cands[best].m2;
    for (c = 0; c < count; c++)
        if (cands[c].served && c != best && cands[c].m1 > m2)
            m2 = cands[c].m1;
    return 16 * m1 >= (16LL + margin) * m2 &&
           16 * cands[best].pbch_first >= (16LL + margin) * cands[best].pbch_second;
}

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

static const int found_factor[8] = {33, 33, 26, 23, 21, 20, 20, 20};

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

static void aligned(const struct snp_model_grid_store *grid, int sym, int sc, int antenna,
                    int exponent, int *re, int *im)
{
    int own = grid->exponent[sym][antenna];

    *re = snp_model_grid_align(grid->re[sym][sc][antenna], own, exponent);
    *im = snp_model_grid_align(grid->im[sym][sc][antenna], own, exponent);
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

int snp_sss_run(const struct snp_sss_item *item, struct snp_sss_result *out)
{
    const struct snp_model_grid_store *grid = item->grid;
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
    int v;
    int bursts;

    memset(out, 0, sizeof(*out));
    if (o < 0 || o + 239 > SNP_MODEL_SC - 1 || p < 0 || p + 3 >= SNP_MODEL_SYMBOLS)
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

                aligned(grid, p, o + 56 + j + m, antenna, exponent, &pr, &pi);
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
                aligned(grid, p + 2, o + 56 + j + n, antenna, exponent, &sr, &si);
                q_re += h_re * sr + h_im * si;
                q_im += h_re * si - h_im * sr;
            }
            z_re[j + 1][n] = (int)snp_model_sat(snp_model_rnd(q_re, norm), 16);
            z_im[j + 1][n] = (int)snp_model_sat(snp_model_rnd(q_im, norm), 16);
        }
    }

    /* Correlation over the identities and shifts */
    out->m1 = -32768;
    out->m2 = -32768;
    out->h1 = 0;
    for (nid1 = nid1_first; nid1 <= nid1_last; nid1++) {
        int m0 = 15 * (nid1 / 112) + 5 * item->nid2;
        int m1 = nid1 % 112;
        int shift;

        for (shift = shift_first; shift <= shift_last; shift++) {
            long long a_re = 0;
            long long a_im = 0;
            int h = 3 * nid1 + shift + 1;
            int metric;

            for (n = 0; n < 127; n++) {
                int b = x_0[(n + m0) % 127] ^ x_1[(n + m1) % 127];

                a_re += b ? -z_re[shift + 1][n] : z_re[shift + 1][n];
                a_im += b ? -z_im[shift + 1][n] : z_im[shift + 1][n];
            }
            if (item->metrics) {
                long long mag_re = a_re < 0 ? -a_re : a_re;
                long long mag_im = a_im < 0 ? -a_im : a_im;
                long long larger = mag_re > mag_im ? mag_re : mag_im;
                long long smaller = mag_re > mag_im ? mag_im : mag_re;
                int u = (int)snp_model_sat(
                    snp_model_rnd(larger + ((3 * smaller) >> 3), 4), 16);
                int old = item->first_burst ? 0 : item->metrics[h];

                metric = (int)snp_model_sat((long long)old + u, 16);
                item->metrics[h] = (short)metric;
                out->metric_sum += metric;
            } else {
                metric = 0;
            }
            if (!item->metrics || h == 0 || metric > out->m1) {
                out->m2 = out->m1;
                out->m1 = metric;
                out->h1 = h;
                out->c_re = a_re;
                out->c_im = a_im;
            } else if (metric > out->m2) {
                out->m2 = metric;
            }
        }
    }
    /* Found bit: the threshold factor in eighths falls as the bursts average the noise */
    bursts = 1;
    if (item->phase) {
        bursts = item->first_burst ? 1 : item->phase->bursts + 1;
        if (bursts > 7)
            bursts = 7;
        item->phase->bursts = bursts;
    }
    out->found = out->m1 > 0 &&
                 8064LL * out->m1 >= (long long)found_factor[bursts] * out->metric_sum;
    out->nid1 = out->h1 / 3;
    out->shift = out->h1 % 3 - 1;
    if (item->nid1 >= 0) {
        out->nid1 = item->nid1;
        out->shift = 0;
    }
    cell = 3 * out->nid1 + item->nid2;
    out->cell = cell;

    /* Sum the phase pair over the bursts that kept the best hypothesis */
    out->acc_re = out->c_re;
    out->acc_im = out->c_im;
    if (item->phase) {
        struct snp_sss_phase *kept = item->phase;

        if (!item->first_burst && kept->nid1 == out->nid1 && kept->shift == out->shift) {
            out->acc_re += kept->re;
            out->acc_im += kept->im;
        }
        kept->re = out->acc_re;
        kept->im = out->acc_im;
        kept->nid1 = out->nid1;
        kept->shift = out->shift;
    }

    /* Phase of the sum and magnitude of this burst */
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

    /* PBCH DMRS hypotheses of the best identity */
    v = cell % 4;
    out->ibar = 0;
    for (ibar = 0; ibar < 8; ibar++) {
        int bits[288];
        long long block_re[12][2];
        long long block_im[12][2];
        long long metric = 0;
        int m;

        memset(block_re, 0, sizeof(block_re));
        memset(block_im, 0, sizeof(block_im));
        snp_model_pbch_dmrs_bits(cell, ibar, bits);
        for (m = 0; m < 144; m++) {
            int k;
            int yr;
            int yi;
            int s0 = 1 - 2 * bits[2 * m];
            int s1 = 1 - 2 * bits[2 * m + 1];

            if (m < 60) {
                sym = p + 1;
                k = 4 * m + v;
            } else if (m < 72) {
                sym = p + 2;
                k = 4 * (m - 60) + v;
            } else if (m < 84) {
                sym = p + 2;
                k = 192 + 4 * (m - 72) + v;
            } else {
                sym = p + 3;
                k = 4 * (m - 84) + v;
            }
            for (antenna = 0; antenna < 2; antenna++) {
                aligned(grid, sym, o + out->shift + k, antenna, exponent, &yr, &yi);
                block_re[m / 12][antenna] += s0 * yr + s1 * yi;
                block_im[m / 12][antenna] += s0 * yi - s1 * yr;
            }
        }
        for (m = 0; m < 12; m++)
            for (antenna = 0; antenna < 2; antenna++)
                metric += (block_re[m][antenna] < 0 ? -block_re[m][antenna] : block_re[m][antenna]) +
                          (block_im[m][antenna] < 0 ? -block_im[m][antenna] : block_im[m][antenna]);
        out->dmrs[ibar] = metric;
        if (metric > out->dmrs[out->ibar])
            out->ibar = ibar;
    }
    out->dmrs_field = out->dmrs[out->ibar] >> 6 > 65535 ? 65535 : (int)(out->dmrs[out->ibar] >> 6);

    /* Resolve the wrap of the fine CFO with the phase between PBCH symbols 548 samples apart */
    {
        static const int later[4] = {60, 72, 84, 132};
        static const int earlier[4] = {0, 48, 60, 72};
        int bits[288];
        int pair;
        int i;

        snp_model_pbch_dmrs_bits(cell, out->ibar, bits);
        out->dmrs_re = 0;
        out->dmrs_im = 0;
        for (pair = 0; pair < 4; pair++)
            for (i = 0; i < 12; i++)
                for (antenna = 0; antenna < 2; antenna++) {
                    long long t_re[2];
                    long long t_im[2];
                    int side;

                    for (side = 0; side < 2; side++) {
                        int m = (side ? earlier[pair] : later[pair]) + i;
                        int s0 = 1 - 2 * bits[2 * m];
                        int s1 = 1 - 2 * bits[2 * m + 1];
                        int k;
                        int yr;
                        int yi;

                        if (m < 60) {
                            sym = p + 1;
                            k = 4 * m + v;
                        } else if (m < 72) {
                            sym = p + 2;
                            k = 4 * (m - 60) + v;
                        } else if (m < 84) {
                            sym = p + 2;
                            k = 192 + 4 * (m - 72) + v;
                        } else {
                            sym = p + 3;
                            k = 4 * (m - 84) + v;
                        }
                        aligned(grid, sym, o + out->shift + k, antenna, exponent, &yr, &yi);
                        t_re[side] = s0 * yr + s1 * yi;
                        t_im[side] = s0 * yi - s1 * yr;
                    }
                    out->dmrs_re += t_re[0] * t_re[1] + t_im[0] * t_im[1];
                    out->dmrs_im += t_im[0] * t_re[1] - t_re[0] * t_im[1];
                }
        cordic(out->dmrs_re, out->dmrs_im, &z, &x);
        out->dmrs_phase = snp_sext(z, 16);
        out->coarse_cfo = (int)snp_model_rnd((long long)out->dmrs_phase * 3827, 16);
        out->wrap = out->coarse_cfo - out->fine_cfo > 957 ? 1 : out->coarse_cfo - out->fine_cfo < -957 ? -1 : 0;
        out->fine_cfo += 1914 * out->wrap;
        out->float_cfo += 1914.0 * out->wrap;
    }
    return SNP_MODEL_OK;
}

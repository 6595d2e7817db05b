/* Equalizer and LLR model */
#include <math.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_chest.h"
#include "snp_model_int.h"

#define MAX_BEATS (SNP_MODEL_SYMBOLS * SNP_MODEL_SC * 2)

struct real_value {
    long long m;
    int e;
};

struct complex_value {
    long long r;
    long long i;
    int e;
};

struct beat_record {
    int beat[SNP_MODEL_BEAT_WORDS];
    double x_re;
    double x_im;
    double sinr;
};

static struct beat_record beats[MAX_BEATS];
static int beat_count = -1;

static int msb(unsigned long long v)
{
    return snp_leading_one(v);
}

static struct real_value normalize(unsigned long long v, int e)
{
    struct real_value out = {0, 0};
    int n;

    if (v == 0)
        return out;
    n = msb(v);
    if (n >= 15) {
        out.m = (long long)(v >> (n - 15));
    } else {
        out.m = (long long)(v << (15 - n));
    }
    out.e = e + n - 15;
    return out;
}

static struct real_value fmul(struct real_value a, struct real_value b)
{
    return normalize((unsigned long long)(a.m * b.m), a.e + b.e);
}

static struct real_value fadd(struct real_value a, struct real_value b)
{
    struct real_value t;
    int gap;

    if (a.m == 0)
        return b;
    if (b.m == 0)
        return a;
    if (a.e < b.e) {
        t = a;
        a = b;
        b = t;
    }
    gap = a.e - b.e;
    if (gap > 31)
        gap = 31;
    return normalize((unsigned long long)(a.m + (b.m >> gap)), a.e);
}

static struct complex_value complex_normalize(long long vr, long long vi, int e)
{
    struct complex_value out = {0, 0, 0};
    unsigned long long magnitude;
    int n;

    magnitude = (unsigned long long)(vr < 0 ? -vr : vr) | (unsigned long long)(vi < 0 ? -vi : vi);
    if (magnitude == 0)
        return out;
    n = msb(magnitude);
    if (n >= 14) {
        out.r = snp_asr(vr, n - 14);
        out.i = snp_asr(vi, n - 14);
    } else {
        out.r = vr * (1LL << (14 - n));
        out.i = vi * (1LL << (14 - n));
    }
    out.e = e + n - 14;
    return out;
}

static long long seed(int index)
{
    return snp_round_ratio(1LL << 32, (1LL << 15) + 256LL * index + 128);
}

static struct real_value reciprocal(struct real_value q)
{
    long long s = seed((int)((q.m >> 8) & 127));
    long long t = q.m * s;
    long long f = snp_asr((1LL << 33) - t, 16);
    long long r = snp_asr(s * f, 16);

    return normalize((unsigned long long)r, -q.e - 32);
}

/* Place p * 2^e with 1.0 at 2048 */
static int place(long long p, int e)
{
    int k = -(e + 11);

    if (k >= 1)
        return (int)snp_model_sat(snp_model_rnd(p, k < 48 ? k : 48), 16);
    if (p == 0)
        return 0;
    if (-k > 40)
        return p > 0 ? 32767 : -32768;
    return (int)snp_model_sat(p * (1LL << (-k)), 16);
}

struct layer_result {
    int x_re;
    int x_im;
    struct real_value sinr;
};

/* One layer of the MMSE solve, integer inputs in E_ref */
static struct layer_result solve_layer(long long y[2][2], long long hk[2][2],
                                       long long ho[2][2], long long noise)
{
    struct layer_result out;
    long long pk = hk[0][0] * hk[0][0] + hk[0][1] * hk[0][1] + hk[1][0] * hk[1][0] +
                   hk[1][1] * hk[1][1];
    long long po = ho[0][0] * ho[0][0] + ho[0][1] * ho[0][1] + ho[1][0] * ho[1][0] +
                   ho[1][1] * ho[1][1];
    long long dt_re = hk[0][0] * ho[1][0] - hk[0][1] * ho[1][1] -
                      (ho[0][0] * hk[1][0] - ho[0][1] * hk[1][1]);
    long long dt_im = hk[0][0] * ho[1][1] + hk[0][1] * ho[1][0] -
                      (ho[0][0] * hk[1][1] + ho[0][1] * hk[1][0]);
    long long u_re = ho[1][0] * y[0][0] - ho[1][1] * y[0][1] -
                     (ho[0][0] * y[1][0] - ho[0][1] * y[1][1]);
    long long u_im = ho[1][0] * y[0][1] + ho[1][1] * y[0][0] -
                     (ho[0][0] * y[1][1] + ho[0][1] * y[1][0]);
    long long z_re = hk[0][0] * y[0][0] + hk[0][1] * y[0][1] + hk[1][0] * y[1][0] +
                     hk[1][1] * y[1][1];
    long long z_im = hk[0][0] * y[0][1] - hk[0][1] * y[0][0] + hk[1][0] * y[1][1] -
                     hk[1][1] * y[1][0];
    struct real_value fv = normalize((unsigned long long)noise, 0);
    struct real_value fp = normalize((unsigned long long)pk, 0);
    struct real_value fw = normalize((unsigned long long)(po + noise), 0);
    struct complex_value cd = complex_normalize(dt_re, dt_im, 0);
    struct complex_value cu = complex_normalize(u_re, u_im, 0);
    struct complex_value cz = complex_normalize(z_re, z_im, 0);
    struct real_value g = normalize((unsigned long long)(cd.r * cd.r + cd.i * cd.i), 2 * cd.e);
    struct real_value d = fadd(g, fmul(fv, fp));
    struct real_value s = fmul(fv, fw);
    long long a1_re = cd.r * cu.r + cd.i * cu.i;
    long long a1_im = cd.r * cu.i - cd.i * cu.r;
    int e1 = cd.e + cu.e;
    long long a2_re = fv.m * cz.r;
    long long a2_im = fv.m * cz.i;
    int e2 = fv.e + cz.e;
    struct complex_value a;
    struct real_value r;
    struct real_value t;
    struct real_value b;

    if (a1_re == 0 && a1_im == 0) {
        a = complex_normalize(a2_re, a2_im, e2);
    } else if (a2_re == 0 && a2_im == 0) {
        a = complex_normalize(a1_re, a1_im, e1);
    } else if (e1 >= e2) {
        int gap = e1 - e2 < 40 ? e1 - e2 : 40;

        a = complex_normalize(a1_re + snp_asr(a2_re, gap), a1_im + snp_asr(a2_im, gap), e1);
    } else {
        int gap = e2 - e1 < 40 ? e2 - e1 : 40;

        a = complex_normalize(snp_asr(a1_re, gap) + a2_re, snp_asr(a1_im, gap) + a2_im, e2);
    }
    r = reciprocal(fmul(d, s));
    t = fmul(s, r);
    b = fmul(d, r);
    out.sinr = fmul(b, d);
    out.x_re = place(a.r * t.m, a.e + t.e);
    out.x_im = place(a.i * t.m, a.e + t.e);
    return out;
}

/* Exact MMSE of one layer in double precision */
static void solve_layer_float(double y[2][2], double hk[2][2], double ho[2][2],
                              double noise, double *x_re, double *x_im, double *sinr)
{
    double pk = hk[0][0] * hk[0][0] + hk[0][1] * hk[0][1] + hk[1][0] * hk[1][0] +
                hk[1][1] * hk[1][1];
    double po = ho[0][0] * ho[0][0] + ho[0][1] * ho[0][1] + ho[1][0] * ho[1][0] +
                ho[1][1] * ho[1][1];
    double dt_re = hk[0][0] * ho[1][0] - hk[0][1] * ho[1][1] -
                   (ho[0][0] * hk[1][0] - ho[0][1] * hk[1][1]);
    double dt_im = hk[0][0] * ho[1][1] + hk[0][1] * ho[1][0] -
                   (ho[0][0] * hk[1][1] + ho[0][1] * hk[1][0]);
    double u_re = ho[1][0] * y[0][0] - ho[1][1] * y[0][1] - (ho[0][0] * y[1][0] - ho[0][1] * y[1][1]);
    double u_im = ho[1][0] * y[0][1] + ho[1][1] * y[0][0] - (ho[0][0] * y[1][1] + ho[0][1] * y[1][0]);
    double z_re = hk[0][0] * y[0][0] + hk[0][1] * y[0][1] + hk[1][0] * y[1][0] + hk[1][1] * y[1][1];
    double z_im = hk[0][0] * y[0][1] - hk[0][1] * y[0][0] + hk[1][0] * y[1][1] - hk[1][1] * y[1][0];
    double d = dt_re * dt_re + dt_im * dt_im + noise * pk;
    double s = noise * (po + noise);
    double a_re = dt_re * u_re + dt_im * u_im + noise * z_re;
    double a_im = dt_re * u_im - dt_im * u_re + noise * z_im;

    *x_re = d > 0.0 ? a_re / d : 0.0;
    *x_im = d > 0.0 ? a_im / d : 0.0;
    *sinr = s > 0.0 ? d / s : 0.0;
}

static const int level_unit[4] = {1448, 648, 316, 157};
static const int weight_unit[4] = {23170, 10362, 5056, 2513};

static long long absolute(long long v)
{
    return v < 0 ? -v : v;
}

/* Piecewise-linear distance term of bits 2 depth and 2 depth + 1 */
static long long distance(int modulation, int depth, long long c)
{
    long long unit = level_unit[modulation];
    long long term = c;
    int step;

    for (step = 1; step <= depth; step++)
        term = (unit << (modulation - step + 1)) - absolute(term);
    return term;
}

static int llr_byte(long long d, struct real_value g)
{
    long long w;
    int k;

    if (g.m == 0)
        return 0;
    k = 28 - g.e;
    if (k >= 1) {
        w = snp_model_rnd(d * g.m, k < 48 ? k : 48);
    } else if (d == 0) {
        w = 0;
    } else if (-k > 30) {
        w = d > 0 ? 127 : -127;
    } else {
        w = d * g.m * (1LL << (-k));
    }
    if (w > 127)
        w = 127;
    if (w < -127)
        w = -127;
    return (int)w;
}

static int sinr_field(struct real_value sinr)
{
    int k = sinr.e + 6;

    if (sinr.m == 0)
        return 0;
    if (k >= 0) {
        if (k > 20)
            return 65535;
        return (int)(sinr.m * (1LL << k) > 65535 ? 65535 : sinr.m * (1LL << k));
    }
    return (int)(sinr.m >> (-k < 16 ? -k : 16));
}

static void fill_beat(const struct snp_desc *desc, int sym, int sc, int layer, int flagged,
                      struct layer_result result, int scale, int *beat)
{
    long long tdata_lo = 0;
    long long tdata_hi = 0;
    int qm = 2 * (desc->modulation + 1);

    if (desc->format) {
        tdata_lo = ((unsigned)result.x_re & 0xFFFFu) | (((unsigned)result.x_im & 0xFFFFu) << 16);
        tdata_hi = sinr_field(result.sinr);
        beat[SNP_MODEL_BEAT_TKEEP] = 0x3F;
    } else {
        struct real_value g = normalize((unsigned long long)(result.sinr.m * scale *
                                                             weight_unit[desc->modulation]),
                                        result.sinr.e);
        int bit;

        for (bit = 0; bit < qm; bit++) {
            long long c = (bit & 1) ? result.x_im : result.x_re;
            int value = llr_byte(distance(desc->modulation, bit >> 1, c), g) & 0xFF;

            if (bit < 4)
                tdata_lo |= (long long)value << (8 * bit);
            else
                tdata_hi |= (long long)value << (8 * (bit - 4));
        }
        beat[SNP_MODEL_BEAT_TKEEP] = (1 << qm) - 1;
    }
    beat[SNP_MODEL_BEAT_TDATA_LO] = (int)(unsigned)tdata_lo;
    beat[SNP_MODEL_BEAT_TDATA_HI] = (int)(unsigned)tdata_hi;
    beat[SNP_MODEL_BEAT_TID] = desc->tag;
    beat[SNP_MODEL_BEAT_TUSER] = (flagged ? 1 : 0) | (layer << 1) | (sym << 2) |
                                 ((sc / 12) << 6) | ((sc % 12) << 11);
    beat[SNP_MODEL_BEAT_TLAST] = 0;
}

/* Beats of one symbol of the job held in the chest store */
int snp_eq_symbol(const int *desc_words, int cell, int eq_cfg, int sym,
                  struct snp_eq_output *out, int capacity)
{
    struct snp_desc desc;
    int scale = eq_cfg & 0xFF;
    int sc_list[SNP_MODEL_SC];
    int count;
    int index;
    int produced = 0;
    int e_ref = snp_chest_store.e_ref;

    snp_desc_unpack(desc_words, &desc);
    if (!snp_chest_store.valid ||
        memcmp(desc_words, snp_chest_store.desc_words, sizeof(snp_chest_store.desc_words)))
        return SNP_MODEL_E_STATE;

    /* PBCH is one layer of QPSK whatever MOD says */
    if (desc.type == 1) {
        desc.modulation = 0;
        desc.layers = 1;
    }
    snp_model_rs_data(desc_words, cell, sym, sc_list, &count);
    if (count * desc.layers > capacity)
        return SNP_MODEL_E_ARG;

    for (index = 0; index < count; index++) {
        int sc = sc_list[index];
        int est[8];
        double est_float[8];
        long long noise;
        double noise_float;
        long long y[2][2];
        long long h[2][2][2];
        double yf[2][2];
        double hf[2][2][2];
        int antenna;
        int layer;

        snp_chest_read(sym, sc, est, &noise, est_float, &noise_float);
        for (antenna = 0; antenna < 2; antenna++) {
            int exponent = snp_grid_store.exponent[sym][antenna];

            y[antenna][0] = snp_model_grid_align(snp_grid_store.re[sym][sc][antenna], exponent,
                                                 e_ref);
            y[antenna][1] = snp_model_grid_align(snp_grid_store.im[sym][sc][antenna], exponent,
                                                 e_ref);
            snp_grid_value_float(sym, sc, antenna, &yf[antenna][0], &yf[antenna][1]);
        }
        for (layer = 0; layer < 2; layer++)
            for (antenna = 0; antenna < 2; antenna++) {
                int active = layer < desc.layers;

                h[layer][antenna][0] = active ? est[4 * layer + 2 * antenna] : 0;
                h[layer][antenna][1] = active ? est[4 * layer + 2 * antenna + 1] : 0;
                hf[layer][antenna][0] = active ? est_float[4 * layer + 2 * antenna] : 0.0;
                hf[layer][antenna][1] = active ? est_float[4 * layer + 2 * antenna + 1] : 0.0;
            }
        if (noise < 1)
            noise = 1;

        for (layer = 0; layer < desc.layers; layer++) {
            struct snp_eq_output *record = &out[produced++];
            struct layer_result result = solve_layer(y, h[layer], h[1 - layer], noise);

            fill_beat(&desc, sym, sc, layer, snp_grid_store.overrun[sym], result, scale,
                      record->beat);
            record->fixed_re = result.x_re / 2048.0;
            record->fixed_im = result.x_im / 2048.0;
            record->fixed_sinr = ldexp((double)result.sinr.m, result.sinr.e);
            solve_layer_float(yf, hf[layer], hf[1 - layer], noise_float, &record->float_re,
                              &record->float_im, &record->float_sinr);
        }
    }
    return produced;
}

int snp_model_eq_run(const int *desc_words, int cell, int eq_cfg)
{
    static struct snp_eq_output symbol_beats[SNP_MODEL_SC * 2];
    struct snp_desc desc;
    int sym;

    snp_desc_unpack(desc_words, &desc);
    beat_count = -1;
    if (!snp_chest_store.valid ||
        memcmp(desc_words, snp_chest_store.desc_words, sizeof(snp_chest_store.desc_words)))
        return SNP_MODEL_E_STATE;
    beat_count = 0;

    for (sym = desc.start_sym; sym < desc.start_sym + desc.num_sym && sym < 14; sym++) {
        int produced = snp_eq_symbol(desc_words, cell, eq_cfg, sym, symbol_beats,
                                     SNP_MODEL_SC * 2);
        int index;

        if (produced < 0)
            return produced;
        for (index = 0; index < produced; index++) {
            struct beat_record *record = &beats[beat_count++];

            memcpy(record->beat, symbol_beats[index].beat, sizeof(record->beat));
            record->x_re = symbol_beats[index].float_re;
            record->x_im = symbol_beats[index].float_im;
            record->sinr = symbol_beats[index].float_sinr;
        }
    }
    if (beat_count > 0)
        beats[beat_count - 1].beat[SNP_MODEL_BEAT_TLAST] = 1;
    return SNP_MODEL_OK;
}

int snp_model_eq_beat_count(void)
{
    return beat_count < 0 ? SNP_MODEL_E_STATE : beat_count;
}

int snp_model_eq_beat(int index, int *beat)
{
    if (index < 0 || index >= beat_count)
        return SNP_MODEL_E_ARG;
    memcpy(beat, beats[index].beat, sizeof(beats[index].beat));
    return SNP_MODEL_OK;
}

int snp_model_eq_symbol_float(int index, double *re, double *im, double *sinr)
{
    if (index < 0 || index >= beat_count)
        return SNP_MODEL_E_ARG;
    *re = beats[index].x_re;
    *im = beats[index].x_im;
    *sinr = beats[index].sinr;
    return SNP_MODEL_OK;
}

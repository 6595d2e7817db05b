/* Channel estimation model */
#include <math.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_chest.h"
#include "snp_model_int.h"
#include "snp_model_chest_taps.h"

#define MAX_LS 75
#define STREAMS 4

struct snp_model_grid_store snp_grid_store;
struct snp_model_chest_store snp_chest_store;

static int float_mode;

/* Classes of the running job, and the linear set kept for comparison */
static int filter_ds_class;
static int filter_snr_class;
static int filter_linear;
static short filter_rom[4][4][4][4][24][4];
static int filter_rom_ready;

/* Dense coefficient ROM from the generated rows */
static void filter_rom_load(void)
{
    int row;

    for (row = 0; row < SNP_CHEST_TAP_ROWS; row++) {
        const short *entry = snp_chest_tap_rows[row];

        memcpy(filter_rom[entry[0]][entry[1]][entry[2]][entry[3]][entry[4]], entry + 5,
               4 * sizeof(short));
    }
    filter_rom_ready = 1;
}

/* Bit 0 puts the fixed-point path on the linear set, bit 1 the double-precision path */
int snp_model_chest_linear(int on)
{
    int old = filter_linear;

    filter_linear = on & 3;
    return old;
}

int snp_model_chest_classes(void)
{
    return filter_ds_class | (filter_snr_class << 4);
}

static int filter_pattern(const struct snp_desc *desc)
{
    if (desc->type == 1)
        return 3;
    if (desc->type == 2)
        return 2;
    return desc->dmrs_type == 2 ? 1 : 0;
}

/* Taps of one output subcarrier, 14 fractional bits */
static void filter_taps(const struct snp_desc *desc, int edge, int position, long long unit,
                        long long *coefficient, int linear)
{
    int t;

    if (linear) {
        if (edge == 3) {
            coefficient[0] = -unit;
            coefficient[1] = 16384 + unit;
            coefficient[2] = 0;
            coefficient[3] = 0;
        } else {
            coefficient[0] = 0;
            coefficient[1] = 16384 - unit;
            coefficient[2] = unit;
            coefficient[3] = 0;
        }
        return;
    }
    if (!filter_rom_ready)
        filter_rom_load();
    for (t = 0; t < 4; t++)
        coefficient[t] =
            filter_rom[filter_ds_class][filter_snr_class][filter_pattern(desc)][edge][position][t];
}

int snp_model_float_mode(int on)
{
    float_mode = on != 0;
    return SNP_MODEL_OK;
}

int snp_model_is_float(void)
{
    return float_mode;
}

int snp_model_grid_clear(void)
{
    memset(&snp_grid_store, 0, sizeof(snp_grid_store));
    return SNP_MODEL_OK;
}

int snp_model_grid_put(int sym, int sc, int a0_re, int a0_im, int a1_re, int a1_im)
{
    if (sym < 0 || sym >= SNP_MODEL_SYMBOLS || sc < 0 || sc >= SNP_MODEL_SC)
        return SNP_MODEL_E_ARG;
    snp_grid_store.re[sym][sc][0] = a0_re;
    snp_grid_store.im[sym][sc][0] = a0_im;
    snp_grid_store.re[sym][sc][1] = a1_re;
    snp_grid_store.im[sym][sc][1] = a1_im;
    return SNP_MODEL_OK;
}

int snp_model_grid_put_exp(int sym, int exp0, int exp1, int overrun)
{
    if (sym < 0 || sym >= SNP_MODEL_SYMBOLS)
        return SNP_MODEL_E_ARG;
    snp_grid_store.exponent[sym][0] = exp0;
    snp_grid_store.exponent[sym][1] = exp1;
    snp_grid_store.overrun[sym] = overrun != 0;
    return SNP_MODEL_OK;
}

int snp_model_grid_put_float(int sym, int sc, double a0_re, double a0_im, double a1_re,
                             double a1_im)
{
    if (sym < 0 || sym >= SNP_MODEL_SYMBOLS || sc < 0 || sc >= SNP_MODEL_SC)
        return SNP_MODEL_E_ARG;
    snp_grid_store.float_re[sym][sc][0] = a0_re;
    snp_grid_store.float_im[sym][sc][0] = a0_im;
    snp_grid_store.float_re[sym][sc][1] = a1_re;
    snp_grid_store.float_im[sym][sc][1] = a1_im;
    snp_grid_store.float_written = 1;
    return SNP_MODEL_OK;
}

/* Grid value in double precision, stored float values or integer times 2^E */
void snp_grid_value_float(int sym, int sc, int antenna, double *re, double *im)
{
    if (snp_grid_store.float_written) {
        *re = snp_grid_store.float_re[sym][sc][antenna];
        *im = snp_grid_store.float_im[sym][sc][antenna];
        return;
    }
    *re = ldexp(snp_grid_store.re[sym][sc][antenna], snp_grid_store.exponent[sym][antenna]);
    *im = ldexp(snp_grid_store.im[sym][sc][antenna], snp_grid_store.exponent[sym][antenna]);
}

static long long floor_div(long long a, long long b)
{
    long long q = a / b;

    if ((a % b != 0) && ((a < 0) != (b < 0)))
        q--;
    return q;
}

/* round(x) as floor(x + 0.5) of the fraction a / b */
long long snp_round_ratio(long long a, long long b)
{
    return floor_div(2 * a + b, 2 * b);
}

/* Delay rotation table, quadrant folded */
static void rotation(int p, long long *c, long long *s)
{
    int r = p & 127;
    int quadrant = (p >> 7) & 3;
    int wr;
    int wi;
    long long t_r;
    long long t_q;

    snp_model_twiddle(1, r, &wr, &wi);
    t_r = wr;
    snp_model_twiddle(1, 128 - r, &wr, &wi);
    t_q = wr;
    switch (quadrant) {
    case 0:
        *c = t_r;
        *s = t_q;
        break;
    case 1:
        *c = -t_q;
        *s = t_r;
        break;
    case 2:
        *c = -t_r;
        *s = -t_q;
        break;
    default:
        *c = t_q;
        *s = -t_r;
        break;
    }
}

static int ls_spacing(const struct snp_desc *desc)
{
    return (desc->type == 3 && desc->dmrs_type == 2) ? 6 : 4;
}

/* Twice the LS position x_i in subcarriers from the job's first subcarrier */
static int ls_position2(const struct snp_desc *desc, int i)
{
    int group;

    if (desc->type == 2)
        return 8 * i + 2;
    if (desc->dmrs_type == 1) {
        group = (desc->port >> 1) & 1;
        return 8 * i + 2 + 2 * group;
    }
    group = (desc->port % 6) >> 1;
    return 12 * i + 1 + 4 * group;
}

static int ls_count(const struct snp_desc *desc)
{
    if (desc->type != 2 && desc->dmrs_type == 2)
        return 2 * desc->rb_num;
    return 3 * desc->rb_num;
}

/* One run of LS positions x_i = x_0 + s i and the subcarriers filtered from it */
struct ls_span {
    int first;
    int width;
    int offset;
    int count;
    int base2;
};

/* Spans of an estimate symbol: one, or two in SSB symbol 2 around the SSS */
static int ls_spans(const struct snp_desc *desc, int cell, int sym, struct ls_span *span)
{
    if (desc->type == 1) {
        int first = 12 * desc->rb_start + desc->k_ssb;
        int base2 = 2 * (SNP_FIELD(cell, 0, 10) % 4);

        if (sym - desc->start_sym == 2) {
            span[0] = (struct ls_span){first, 48, 0, 12, base2};
            span[1] = (struct ls_span){first + 192, 48, 12, 12, base2};
            return 2;
        }
        span[0] = (struct ls_span){first, 240, 0, 60, base2};
        return 1;
    }
    span[0] = (struct ls_span){12 * desc->rb_start, 12 * desc->rb_num, 0, ls_count(desc),
                               ls_position2(desc, 0)};
    return 1;
}

static int boost_constant(int groups)
{
    static const int table[4] = {23170, 23170, 16384, 13377};

    return table[groups & 3];
}

static int time_weight(const struct snp_desc *desc)
{
    if (desc->dmrs_type == 1)
        return desc->port >= 4 ? -1 : 1;
    return desc->port >= 6 ? -1 : 1;
}

/* LS values of one estimate symbol, fixed point */
static void measure_fixed(const struct snp_desc *desc, int cell, int adv, int first_sym,
                          int pair, int e_ref, long long ls[MAX_LS][STREAMS][2])
{
    int words[6];
    int sc[SNP_MODEL_SC];
    int ref_bits[SNP_MODEL_SC];
    int kprime[SNP_MODEL_SC];
    int count;
    int half;
    int k;
    int antenna;
    int groups = desc->cdm_nodata;
    long long boost = boost_constant(groups);
    int weight = time_weight(desc);

    memcpy(words, snp_chest_store.desc_words, sizeof(words));
    for (half = 0; half < (pair ? 2 : 1); half++) {
        int sym = first_sym + half;

        snp_model_rs_dmrs(words, cell, sym, half, sc, ref_bits, kprime, &count);
        for (k = 0; k < count; k++) {
            long long z[2][2];
            long long c;
            long long s;
            int q_re = 1 - 2 * (ref_bits[k] & 1);
            int q_im = 1 - 2 * ((ref_bits[k] >> 1) & 1);

            rotation((sc[k] * adv) & 511, &c, &s);
            for (antenna = 0; antenna < 2; antenna++) {
                long long y_re = snp_model_grid_align(snp_grid_store.re[sym][sc[k]][antenna],
                                                      snp_grid_store.exponent[sym][antenna],
                                                      e_ref);
                long long y_im = snp_model_grid_align(snp_grid_store.im[sym][sc[k]][antenna],
                                                      snp_grid_store.exponent[sym][antenna],
                                                      e_ref);
                long long v_re = q_re * y_re + q_im * y_im;
                long long v_im = q_re * y_im - q_im * y_re;

                z[antenna][0] = snp_model_rnd(v_re * c - v_im * s, 14);
                z[antenna][1] = snp_model_rnd(v_re * s + v_im * c, 14);
            }

            /* PDCCH and PBCH: every RE is one LS value of layer 0 */
            if (desc->type <= 2) {
                for (antenna = 0; antenna < 2; antenna++) {
                    ls[k][antenna][0] = snp_model_sat(snp_model_rnd(z[antenna][0] * 23170, 15), 16);
                    ls[k][antenna][1] = snp_model_sat(snp_model_rnd(z[antenna][1] * 23170, 15), 16);
                }
                continue;
            }

            /* PDSCH: hold k' = 0 and despread on k' = 1 */
            if (kprime[k] == 0) {
                for (antenna = 0; antenna < 2; antenna++) {
                    snp_chest_store.held[antenna][0] = z[antenna][0];
                    snp_chest_store.held[antenna][1] = z[antenna][1];
                }
                continue;
            }
            for (antenna = 0; antenna < 2; antenna++) {
                int position = k / 2;
                int layer;

                for (layer = 0; layer < desc->layers; layer++) {
                    int stream = 2 * layer + antenna;
                    int part;

                    for (part = 0; part < 2; part++) {
                        long long z0 = snp_chest_store.held[antenna][part];
                        long long z1 = z[antenna][part];
                        long long u;

                        if (layer == 0 && !(desc->port & 1))
                            u = z0 + z1;
                        else
                            u = z0 - z1;
                        if (!pair)
                            ls[position][stream][part] =
                                snp_model_sat(snp_model_rnd(u * boost, 16), 16);
                        else if (half == 0)
                            ls[position][stream][part] =
                                snp_model_sat(snp_model_rnd(u * boost, 17), 16);
                        else
                            ls[position][stream][part] = snp_model_sat(
                                ls[position][stream][part] +
                                    weight * snp_model_rnd(u * boost, 17),
                                16);
                    }
                }
            }
        }
    }
}

/* Noise variance of one estimate symbol from the LS residuals */
static long long noise_fixed(const struct snp_desc *desc, int pair, const struct ls_span *span,
                             int spans, long long ls[MAX_LS][STREAMS][2])
{
    int streams = 2 * desc->layers;
    int interior = 0;
    int edge = 0;
    int n = desc->type <= 2 ? 1 : (pair ? 4 : 2);
    int g = desc->type <= 2 ? 1 : desc->cdm_nodata;
    long long sum = 0;
    long long reciprocal;
    long long gain;
    long long p;
    long long noise;
    int run;
    int i;
    int stream;
    int part;

    for (run = 0; run < spans; run++) {
        int last = span[run].offset + span[run].count - 1;

        if (span[run].count > 2)
            interior += span[run].count - 2;
        for (i = span[run].offset + 1; i < last; i++)
            for (stream = 0; stream < streams; stream++)
                for (part = 0; part < 2; part++) {
                    long long r = ls[i][stream][part] -
                                  snp_model_rnd(ls[i - 1][stream][part] + ls[i + 1][stream][part],
                                                1);

                    sum += r * r;
                }

        /* Two LS positions give one difference residual */
        if (span[run].count == 2) {
            edge = 1;
            for (stream = 0; stream < streams; stream++)
                for (part = 0; part < 2; part++) {
                    long long r = ls[last - 1][stream][part] - ls[last][stream][part];

                    sum += r * r;
                }
        }
    }
    if (interior > 0)
        reciprocal = snp_round_ratio(1LL << 24, interior);
    else
        reciprocal = edge ? 3LL << 22 : 0;
    gain = snp_round_ratio((1LL << 14) * 2 * n * g, 3LL * streams);
    p = snp_model_rnd(sum * reciprocal, 24);
    noise = snp_model_rnd(p * gain, 14);
    return noise > (1LL << 24) - 1 ? (1LL << 24) - 1 : noise;
}

/* SNR class from the tracking values of the first DMRS symbol */
static int snr_measure(int cell, int sym, int e_ref, long long noise)
{
    int words[6];
    int sc[SNP_MODEL_SC];
    int ref_bits[SNP_MODEL_SC];
    int kprime[SNP_MODEL_SC];
    int count;
    int k;
    int antenna;
    long long power = 0;
    long long x;

    memcpy(words, snp_chest_store.desc_words, sizeof(words));
    snp_model_rs_dmrs(words, cell, sym, 0, sc, ref_bits, kprime, &count);
    for (k = 0; k < count; k++) {
        int q_re = 1 - 2 * (ref_bits[k] & 1);
        int q_im = 1 - 2 * ((ref_bits[k] >> 1) & 1);

        for (antenna = 0; antenna < 2; antenna++) {
            long long y_re = snp_model_grid_align(snp_grid_store.re[sym][sc[k]][antenna],
                                                  snp_grid_store.exponent[sym][antenna], e_ref);
            long long y_im = snp_model_grid_align(snp_grid_store.im[sym][sc[k]][antenna],
                                                  snp_grid_store.exponent[sym][antenna], e_ref);
            long long t_re = snp_model_sat(snp_model_rnd(q_re * y_re + q_im * y_im, 2), 16);
            long long t_im = snp_model_sat(snp_model_rnd(q_re * y_im - q_im * y_re, 2), 16);

            power += t_re * t_re + t_im * t_im;
        }
    }
    x = (long long)count * noise;
    return (power >= x) + (power >= 4 * x) + (power >= 16 * x);
}

/* Interpolate the LS values over the job's subcarriers */
static void filter_fixed(const struct snp_desc *desc, int adv, const struct ls_span *span,
                         int spans, long long ls[MAX_LS][STREAMS][2],
                         int est[SNP_MODEL_SC][STREAMS][2])
{
    int spacing = ls_spacing(desc);
    int run;

    for (run = 0; run < spans; run++) {
        int count = span[run].count;
        int first = span[run].first;
        long long(*values)[STREAMS][2] = ls + span[run].offset;
        int j;

        for (j = 0; j < span[run].width; j++) {
            int i0 = 0;
            int edge;
            int delta2;
            long long unit;
            long long coefficient[4];
            long long c;
            long long s;
            int stream;
            int i;

            for (i = 0; i < count; i++)
                if (span[run].base2 + 2 * spacing * i <= 2 * j)
                    i0 = i;
            if (i0 == 0)
                edge = 1;
            else if (i0 == count - 1)
                edge = 3;
            else if (i0 == count - 2)
                edge = 2;
            else
                edge = 0;
            delta2 = 2 * j - span[run].base2 - 2 * spacing * i0;
            unit = snp_round_ratio(16384LL * delta2, 2LL * spacing);
            filter_taps(desc, edge, delta2 + 12, unit, coefficient, filter_linear & 1);

            rotation(((first + j) * adv) & 511, &c, &s);
            for (stream = 0; stream < STREAMS; stream++) {
                long long f[2];
                int part;
                int t;

                for (part = 0; part < 2; part++) {
                    long long sum = 0;

                    for (t = 0; t < 4; t++) {
                        int position = i0 - 1 + t;

                        if (position >= 0 && position < count)
                            sum += coefficient[t] * values[position][stream][part];
                    }
                    f[part] = snp_model_rnd(sum, 14);
                }
                est[first + j][stream][0] =
                    (int)snp_model_sat(snp_model_rnd(f[0] * c + f[1] * s, 14), 16);
                est[first + j][stream][1] =
                    (int)snp_model_sat(snp_model_rnd(f[1] * c - f[0] * s, 14), 16);
            }
        }
    }
}

/* Double-precision LS, noise and interpolation of one estimate symbol */
static void estimate_float(const struct snp_desc *desc, int cell, int adv, int first_sym,
                           int pair, const struct ls_span *span, int spans,
                           double est[SNP_MODEL_SC][STREAMS][2], double *noise)
{
    const double pi = 3.14159265358979323846;
    double ls[MAX_LS][STREAMS][2];
    double held[2][2] = {{0.0, 0.0}, {0.0, 0.0}};
    int sc[SNP_MODEL_SC];
    int ref_bits[SNP_MODEL_SC];
    int kprime[SNP_MODEL_SC];
    int words[6];
    int count;
    int half;
    int k;
    int antenna;
    int groups = desc->cdm_nodata;
    int weight = time_weight(desc);
    int streams = 2 * desc->layers;
    int spacing = ls_spacing(desc);
    int interior = 0;
    int edge = 0;
    double sum = 0.0;
    int run;

    memset(ls, 0, sizeof(ls));
    memcpy(words, snp_chest_store.desc_words, sizeof(words));
    for (half = 0; half < (pair ? 2 : 1); half++) {
        int sym = first_sym + half;

        snp_model_rs_dmrs(words, cell, sym, half, sc, ref_bits, kprime, &count);
        for (k = 0; k < count; k++) {
            double angle = 2.0 * pi * ((sc[k] * adv) & 511) / 512.0;
            double q_re = 1 - 2 * (ref_bits[k] & 1);
            double q_im = 1 - 2 * ((ref_bits[k] >> 1) & 1);
            double z[2][2];

            for (antenna = 0; antenna < 2; antenna++) {
                double y_re;
                double y_im;
                double v_re;
                double v_im;

                snp_grid_value_float(sym, sc[k], antenna, &y_re, &y_im);
                v_re = q_re * y_re + q_im * y_im;
                v_im = q_re * y_im - q_im * y_re;
                z[antenna][0] = v_re * cos(angle) - v_im * sin(angle);
                z[antenna][1] = v_re * sin(angle) + v_im * cos(angle);
            }
            if (desc->type <= 2) {
                for (antenna = 0; antenna < 2; antenna++) {
                    ls[k][antenna][0] = z[antenna][0] / sqrt(2.0);
                    ls[k][antenna][1] = z[antenna][1] / sqrt(2.0);
                }
                continue;
            }
            if (kprime[k] == 0) {
                memcpy(held, z, sizeof(held));
                continue;
            }
            for (antenna = 0; antenna < 2; antenna++) {
                int layer;

                for (layer = 0; layer < desc->layers; layer++) {
                    int part;

                    for (part = 0; part < 2; part++) {
                        double u = (layer == 0 && !(desc->port & 1))
                                       ? held[antenna][part] + z[antenna][part]
                                       : held[antenna][part] - z[antenna][part];
                        double scaled = u / (2.0 * sqrt(2.0 * groups));

                        if (!pair)
                            ls[k / 2][2 * layer + antenna][part] = scaled;
                        else
                            ls[k / 2][2 * layer + antenna][part] +=
                                (half ? weight : 1) * scaled / 2.0;
                    }
                }
            }
        }
    }

    /* Noise from the same residuals */
    for (run = 0; run < spans; run++) {
        int last = span[run].offset + span[run].count - 1;

        if (span[run].count > 2)
            interior += span[run].count - 2;
        for (k = span[run].offset + 1; k < last; k++) {
            int stream;
            int part;

            for (stream = 0; stream < streams; stream++)
                for (part = 0; part < 2; part++) {
                    double r = ls[k][stream][part] -
                               0.5 * (ls[k - 1][stream][part] + ls[k + 1][stream][part]);

                    sum += r * r;
                }
        }
        if (span[run].count == 2) {
            int stream;
            int part;

            edge = 1;
            for (stream = 0; stream < streams; stream++)
                for (part = 0; part < 2; part++) {
                    double r = ls[last - 1][stream][part] - ls[last][stream][part];

                    sum += r * r;
                }
        }
    }
    {
        int n = desc->type <= 2 ? 1 : (pair ? 4 : 2);
        int g = desc->type <= 2 ? 1 : groups;

        if (interior > 0)
            *noise = sum / interior * 2.0 * n * g / (3.0 * streams);
        else
            *noise = edge ? sum * 0.75 * 2.0 * n * g / (3.0 * streams) : 0.0;
    }

    /* Linear interpolation and extrapolation, or the class set */
    for (run = 0; run < spans; run++) {
        int total = span[run].count;
        int first = span[run].first;
        double(*values)[STREAMS][2] = ls + span[run].offset;
        int j;

        for (j = 0; j < span[run].width; j++) {
            int i0 = 0;
            int i;
            int stream;
            int delta2;
            double u;
            double angle = 2.0 * pi * (((first + j) * adv) & 511) / 512.0;
            int edge;
            long long taps[4];

            for (i = 0; i < total; i++)
                if (span[run].base2 + 2 * spacing * i <= 2 * j)
                    i0 = i;
            delta2 = 2 * j - span[run].base2 - 2 * spacing * i0;
            u = delta2 / (2.0 * spacing);
            edge = i0 == 0 ? 1 : i0 == total - 1 ? 3 : i0 == total - 2 ? 2 : 0;
            if (!(filter_linear & 2))
                filter_taps(desc, edge, delta2 + 12, 0, taps, 0);
            for (stream = 0; stream < STREAMS; stream++) {
                double f[2];
                int part;

                for (part = 0; part < 2; part++) {
                    if (!(filter_linear & 2)) {
                        int t;

                        f[part] = 0.0;
                        for (t = 0; t < 4; t++)
                            if (i0 - 1 + t >= 0 && i0 - 1 + t < total)
                                f[part] += taps[t] / 16384.0 * values[i0 - 1 + t][stream][part];
                    } else if (i0 == total - 1 && total > 1)
                        f[part] = -u * values[i0 - 1][stream][part] +
                                  (1.0 + u) * values[i0][stream][part];
                    else if (total > 1)
                        f[part] = (1.0 - u) * values[i0][stream][part] +
                                  u * values[i0 + 1][stream][part];
                    else
                        f[part] = values[i0][stream][part];
                }
                est[first + j][stream][0] = f[0] * cos(angle) + f[1] * sin(angle);
                est[first + j][stream][1] = f[1] * cos(angle) - f[0] * sin(angle);
            }
        }
    }
}

int snp_model_chest_run(const int *desc_words, int cell, int chest_cfg, int adv)
{
    struct snp_desc desc;
    struct snp_model_chest_store *store = &snp_chest_store;
    long long ls[MAX_LS][STREAMS][2];
    int sym;

    memset(store, 0, sizeof(*store));
    memcpy(store->desc_words, desc_words, sizeof(store->desc_words));
    snp_desc_unpack(desc_words, &desc);
    store->desc = desc;
    if (desc.type == 0)
        return SNP_MODEL_E_ARG;
    if (adv < 0 || adv > 36)
        return SNP_MODEL_E_ARG;

    /* Estimate symbols of the job */
    for (sym = desc.start_sym; sym < desc.start_sym + desc.num_sym && sym < 14; sym++) {
        int marked = desc.type == 3 ? (desc.dmrs_pos >> sym) & 1
                                    : (snp_desc_dmrs_mask(&desc) >> sym) & 1;

        if (marked && store->estimates < SNP_MODEL_SYMBOLS)
            store->estimate_sym[store->estimates++] = sym;
    }
    if (store->estimates == 0)
        return SNP_MODEL_E_ARG;
    store->pair = desc.type == 3 && desc.dmrs_double;
    store->e_ref = snp_grid_store.exponent[store->estimate_sym[0]][0];
    if (snp_grid_store.exponent[store->estimate_sym[0]][1] > store->e_ref)
        store->e_ref = snp_grid_store.exponent[store->estimate_sym[0]][1];

    for (sym = 0; sym < store->estimates; sym++) {
        int m = sym + 1;
        int sc;
        int stream;
        int part;
        struct ls_span span[2];
        int spans = ls_spans(&desc, cell, store->estimate_sym[sym], span);

        memset(ls, 0, sizeof(ls));
        measure_fixed(&desc, cell, adv, store->estimate_sym[sym], store->pair, store->e_ref, ls);
        store->noise[sym] = noise_fixed(&desc, store->pair, span, spans, ls);

        /* Classes: descriptor override, else the configuration or the first estimate */
        if (sym == 0) {
            filter_ds_class = desc.ds_override ? desc.ds_class : chest_cfg & 3;
            if (desc.snr_override)
                filter_snr_class = desc.snr_class;
            else if (desc.type == 3)
                filter_snr_class = snr_measure(cell, store->estimate_sym[0], store->e_ref,
                                               store->noise[0]);
            else
                filter_snr_class = (chest_cfg >> 4) & 3;
        }
        filter_fixed(&desc, adv, span, spans, ls, store->estimate[sym]);
        estimate_float(&desc, cell, adv, store->estimate_sym[sym], store->pair, span, spans,
                       store->estimate_float[sym], &store->noise_float[sym]);

        /* Running mean of class AVERAGE, and none for the SSB */
        if (m == 1 || desc.type == 1) {
            memcpy(store->mean[sym], store->estimate[sym], sizeof(store->mean[sym]));
            memcpy(store->mean_float[sym], store->estimate_float[sym],
                   sizeof(store->mean_float[sym]));
            store->mean_noise[sym] = store->noise[sym];
            store->mean_noise_float[sym] = store->noise_float[sym];
            continue;
        }
        {
            long long new_weight = snp_round_ratio(16384, m);
            long long old_weight = 16384 - new_weight;
            long long noise;

            for (sc = 0; sc < SNP_MODEL_SC; sc++)
                for (stream = 0; stream < STREAMS; stream++)
                    for (part = 0; part < 2; part++) {
                        store->mean[sym][sc][stream][part] = (int)snp_model_sat(
                            snp_model_rnd(old_weight * store->mean[sym - 1][sc][stream][part] +
                                              new_weight * store->estimate[sym][sc][stream][part],
                                          14),
                            16);
                        store->mean_float[sym][sc][stream][part] =
                            ((m - 1) * store->mean_float[sym - 1][sc][stream][part] +
                             store->estimate_float[sym][sc][stream][part]) /
                            m;
                    }
            noise = snp_model_rnd(old_weight * store->mean_noise[sym - 1] +
                                      new_weight * store->noise[sym],
                                  14);
            store->mean_noise[sym] = noise > (1LL << 24) - 1 ? (1LL << 24) - 1 : noise;
            store->mean_noise_float[sym] =
                ((m - 1) * store->mean_noise_float[sym - 1] + store->noise_float[sym]) / m;
        }
    }
    store->valid = 1;
    return SNP_MODEL_OK;
}

/* Time rule: fixed-point estimate and noise of (sym, sc) */
int snp_chest_read(int sym, int sc, int *est, long long *noise, double *est_float,
                   double *noise_float)
{
    struct snp_model_chest_store *store = &snp_chest_store;
    const struct snp_desc *desc = &store->desc;
    int m = 0;
    int newest;
    int oldest;
    int stream;
    int part;
    long long weight_new = 16384;
    long long weight_old = 0;
    double float_new = 1.0;
    double float_old = 0.0;
    int both = 0;
    int first = 12 * desc->rb_start + (desc->type == 1 ? desc->k_ssb : 0);
    int width = desc->type == 1 ? 240 : 12 * desc->rb_num;

    if (!store->valid || sym < desc->start_sym || sym >= desc->start_sym + desc->num_sym ||
        sc < first || sc >= first + width)
        return SNP_MODEL_E_ARG;

    while (m < store->estimates && store->estimate_sym[m] <= sym)
        m++;
    if (m == 0)
        m = 1;
    newest = m - 1;
    oldest = m - 2;

    /* A PBCH symbol reads its own estimate */
    if (desc->doppler == 0 || desc->type == 1) {
        for (stream = 0; stream < STREAMS; stream++)
            for (part = 0; part < 2; part++) {
                est[2 * stream + part] = store->mean[newest][sc][stream][part];
                est_float[2 * stream + part] = store->mean_float[newest][sc][stream][part];
            }
        *noise = store->mean_noise[newest];
        *noise_float = store->mean_noise_float[newest];
        return SNP_MODEL_OK;
    }

    if (m >= 2 && sym > store->estimate_sym[newest]) {
        long long ahead = sym - store->estimate_sym[newest];
        long long span = store->estimate_sym[newest] - store->estimate_sym[oldest];
        long long h = snp_round_ratio(16384 * ahead, span);

        weight_new = 16384 + h;
        weight_old = -h;
        float_new = 1.0 + (double)ahead / span;
        float_old = -(double)ahead / span;
        both = 1;
    }
    for (stream = 0; stream < STREAMS; stream++)
        for (part = 0; part < 2; part++) {
            long long value = weight_new * store->estimate[newest][sc][stream][part];

            est_float[2 * stream + part] =
                float_new * store->estimate_float[newest][sc][stream][part];
            if (both) {
                value += weight_old * store->estimate[oldest][sc][stream][part];
                est_float[2 * stream + part] +=
                    float_old * store->estimate_float[oldest][sc][stream][part];
            }
            est[2 * stream + part] = (int)snp_model_sat(snp_model_rnd(value, 14), 16);
        }
    if (both) {
        *noise = (store->noise[newest] + store->noise[oldest] + 1) >> 1;
        *noise_float = 0.5 * (store->noise_float[newest] + store->noise_float[oldest]);
    } else {
        *noise = store->noise[newest];
        *noise_float = store->noise_float[newest];
    }
    return SNP_MODEL_OK;
}

int snp_model_chest_estimate(int sym, int sc, int *est)
{
    double est_float[8];
    double noise_float;
    long long noise;
    int status;

    status = snp_chest_read(sym, sc, est, &noise, est_float, &noise_float);
    if (status != SNP_MODEL_OK)
        return status;
    est[SNP_MODEL_EST_NOISE0] = (int)noise;
    est[SNP_MODEL_EST_NOISE1] = (int)noise;
    return SNP_MODEL_OK;
}

int snp_model_chest_estimate_float(int sym, int sc, double *est)
{
    int est_fixed[8];
    double noise_float;
    long long noise;
    int status;

    status = snp_chest_read(sym, sc, est_fixed, &noise, est, &noise_float);
    if (status != SNP_MODEL_OK)
        return status;
    est[SNP_MODEL_EST_NOISE0] = noise_float;
    est[SNP_MODEL_EST_NOISE1] = noise_float;
    return SNP_MODEL_OK;
}

int snp_model_chest_exponent(void)
{
    if (!snp_chest_store.valid)
        return SNP_MODEL_E_STATE;
    return snp_chest_store.e_ref;
}

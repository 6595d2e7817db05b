/* FFT model */
#include <math.h>

#include "snp_model.h"
#include "snp_model_int.h"

#define FFT_N SNP_MODEL_FFT_N
#define FFT_INTERNAL_W 21
#define FFT_INPUT_LIMIT 32767
#define FFT_SHIFT_MAX 5

static int internal_overflow;

static void check_width(long long re, long long im)
{
    long long limit = 1LL << (FFT_INTERNAL_W - 1);

    if (re >= limit || re < -limit || im >= limit || im < -limit)
        internal_overflow = 1;
}

int snp_model_fft_bitrev(int position)
{
    int bin = 0;
    int bit;

    for (bit = 0; bit < 9; bit++)
        if (position & (1 << bit))
            bin |= 1 << (8 - bit);
    return bin;
}

int snp_model_fft_exponent(int shift, int out_shift)
{
    return 5 - shift + out_shift;
}

/* Smallest output shift s with B below 511 * 2^(12 + s) */
int snp_model_fft_out_shift(long long bound)
{
    int s;

    for (s = 0; s < FFT_SHIFT_MAX; s++)
        if (bound < 511LL * (1LL << (12 + s)))
            return s;
    return FFT_SHIFT_MAX;
}

/* Round half to even */
long long snp_model_rne(long long x, int k)
{
    long long q;
    long long r;
    long long half;

    if (k <= 0)
        return x;
    q = x >> k;
    r = x - q * (1LL << k);
    half = 1LL << (k - 1);
    if (r > half || (r == half && (q & 1)))
        return q + 1;
    return q;
}

static long long clamp_input(long long x)
{
    if (x > FFT_INPUT_LIMIT)
        return FFT_INPUT_LIMIT;
    if (x < -FFT_INPUT_LIMIT)
        return -FFT_INPUT_LIMIT;
    return x;
}

static long long magnitude_bound(long long re, long long im)
{
    long long a = re < 0 ? -re : re;
    long long b = im < 0 ? -im : im;

    return a > b ? 2 * a + b : 2 * b + a;
}

int snp_model_fft_overrun(long long start, long long count)
{
    return count - start > 1536;
}

int snp_fft_overflowed(void)
{
    return internal_overflow;
}

/* Radix-2 stage that halves, used first in every pair and last */
static void scaled_butterflies(long long *re, long long *im, int span)
{
    int base;
    int i;

    for (base = 0; base < FFT_N; base += span) {
        for (i = 0; i < span / 2; i++) {
            long long ar = re[base + i];
            long long ai = im[base + i];
            long long br = re[base + i + span / 2];
            long long bi = im[base + i + span / 2];

            re[base + i] = snp_model_rnd(ar + br, 1);
            im[base + i] = snp_model_rnd(ai + bi, 1);
            re[base + i + span / 2] = snp_model_rnd(ar - br, 1);
            im[base + i + span / 2] = snp_model_rnd(ai - bi, 1);
            check_width(re[base + i], im[base + i]);
            check_width(re[base + i + span / 2], im[base + i + span / 2]);
        }
    }
}

/* Second stage of a pair, with the trivial rotation in the second half */
static void rotating_butterflies(long long *re, long long *im, int span, int inverse)
{
    int base;
    int half;
    int i;

    for (base = 0; base < FFT_N; base += span) {
        for (half = 0; half < 2; half++) {
            int start = base + half * span / 2;

            for (i = 0; i < span / 4; i++) {
                long long ar = re[start + i];
                long long ai = im[start + i];
                long long br = re[start + i + span / 4];
                long long bi = im[start + i + span / 4];

                if (half) {
                    long long tr = br;

                    /* -j (re, im) = (im, -re) and +j (re, im) = (-im, re) */
                    if (inverse) {
                        br = -bi;
                        bi = tr;
                    } else {
                        br = bi;
                        bi = -tr;
                    }
                }
                re[start + i] = ar + br;
                im[start + i] = ai + bi;
                re[start + i + span / 4] = ar - br;
                im[start + i + span / 4] = ai - bi;
                check_width(re[start + i], im[start + i]);
                check_width(re[start + i + span / 4], im[start + i + span / 4]);
            }
        }
    }
}

static void twiddle_pass(long long *re, long long *im, int span, int inverse)
{
    static const int quarter_power[4] = {0, 2, 1, 3};
    int base;
    int quarter;
    int i;

    for (base = 0; base < FFT_N; base += span) {
        for (quarter = 0; quarter < 4; quarter++) {
            for (i = 0; i < span / 4; i++) {
                int position = base + quarter * span / 4 + i;
                int power = i * quarter_power[quarter];
                int wr;
                int wi;
                long long ar;
                long long ai;

                if (power == 0)
                    continue;
                snp_model_twiddle(inverse, power * (FFT_N / span), &wr, &wi);
                ar = re[position];
                ai = im[position];
                re[position] = snp_model_rnd(ar * wr - ai * wi, 14);
                im[position] = snp_model_rnd(ar * wi + ai * wr, 14);
                check_width(re[position], im[position]);
            }
        }
    }
}

int snp_model_fft(int inverse, int shift, const int *in_re, const int *in_im,
                  int *out_re, int *out_im)
{
    long long re[FFT_N];
    long long im[FFT_N];
    int span;
    int p;

    long long bound = 0;
    int out_shift;

    if (shift < 0 || shift > 15)
        return SNP_MODEL_E_ARG;

    /* Shift and clamp the input, and sum the magnitude bound */
    for (p = 0; p < FFT_N; p++) {
        re[p] = clamp_input((long long)in_re[p] * (1LL << shift));
        im[p] = clamp_input((long long)in_im[p] * (1LL << shift));
        bound += magnitude_bound(re[p], im[p]);
    }
    out_shift = snp_model_fft_out_shift(bound);

    /* Run four stage pairs and the last radix-2 stage */
    internal_overflow = 0;
    for (span = FFT_N; span >= 8; span /= 4) {
        scaled_butterflies(re, im, span);
        rotating_butterflies(re, im, span, inverse);
        twiddle_pass(re, im, span, inverse);
    }
    scaled_butterflies(re, im, 2);

    /* Reorder to natural bins */
    for (p = 0; p < FFT_N; p++) {
        int bin = snp_model_fft_bitrev(p);

        out_re[bin] = (int)snp_model_sat(snp_model_rne(re[p], out_shift), 16);
        out_im[bin] = (int)snp_model_sat(snp_model_rne(im[p], out_shift), 16);
    }
    return internal_overflow ? SNP_MODEL_E_STATE : out_shift;
}

/* Unscaled DFT in double precision, sum of x(n) exp(-+2 pi j n k / 512) */
int snp_model_dft(int inverse, const double *in_re, const double *in_im,
                  double *out_re, double *out_im)
{
    const double pi = 3.14159265358979323846;
    double cos_table[FFT_N];
    double sin_table[FFT_N];
    double sign = inverse ? 1.0 : -1.0;
    int k;
    int n;

    for (k = 0; k < FFT_N; k++) {
        cos_table[k] = cos(2.0 * pi * k / FFT_N);
        sin_table[k] = sign * sin(2.0 * pi * k / FFT_N);
    }
    for (k = 0; k < FFT_N; k++) {
        double sum_re = 0.0;
        double sum_im = 0.0;

        for (n = 0; n < FFT_N; n++) {
            int index = (n * k) % FFT_N;

            sum_re += in_re[n] * cos_table[index] - in_im[n] * sin_table[index];
            sum_im += in_re[n] * sin_table[index] + in_im[n] * cos_table[index];
        }
        out_re[k] = sum_re;
        out_im[k] = sum_im;
    }
    return SNP_MODEL_OK;
}

/*
 * Search window derotation on the input-buffer read. Sample n of the window
 * (n from the request's start) is turned by -2 pi theta / 2^32 with
 * theta = rot_inc * (rot_offset + n) mod 2^32, through the sine table of the
 * front-end NCO.
 */
int snp_model_fft_derotate(unsigned int rot_inc, int rot_offset, int count, int *re, int *im)
{
    unsigned int theta;
    int n;

    if (rot_offset < 0 || rot_offset > 4095 || count < 0 || count > FFT_N)
        return SNP_MODEL_E_ARG;
    theta = rot_inc * (unsigned int)rot_offset;
    for (n = 0; n < count; n++) {
        int p = snp_phase_index(theta);
        long long c = snp_model_cos(p);
        long long s = snp_model_sin(p);
        long long xr = re[n];
        long long xi = im[n];

        re[n] = (int)snp_model_sat(snp_model_rnd(xr * c + xi * s, 15), 16);
        im[n] = (int)snp_model_sat(snp_model_rnd(xi * c - xr * s, 15), 16);
        theta += rot_inc;
    }
    return SNP_MODEL_OK;
}

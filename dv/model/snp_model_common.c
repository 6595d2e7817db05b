/* Model arithmetic and tables */
#include <math.h>

#include "snp_model.h"
#include "snp_model_int.h"

static const int sym_offset_table[SNP_MODEL_SYMBOLS] = {
    0, 552, 1100, 1648, 2196, 2744, 3292, 3840, 4392, 4940, 5488, 6036, 6584, 7132};

static int tables_ready;
static int cos_table[1024];
static int sin_table[1024];
static int twiddle_cos[512];
static int twiddle_sin[512];

long long snp_asr(long long x, int k)
{
    if (k <= 0)
        return x;
    if (k > 62)
        return x < 0 ? -1 : 0;
    if (x >= 0)
        return x >> k;
    return -((-(x + 1)) >> k) - 1;
}

long long snp_model_rnd(long long x, int k)
{
    if (k <= 0)
        return x;
    return snp_asr(x + (1LL << (k - 1)), k);
}

long long snp_model_sat(long long x, int width)
{
    long long high = (1LL << (width - 1)) - 1;
    long long low = -(1LL << (width - 1));

    if (x > high)
        return high;
    if (x < low)
        return low;
    return x;
}

long long snp_wrap32(long long x)
{
    unsigned long long u = (unsigned long long)x & 0xFFFFFFFFULL;

    return u >= 0x80000000ULL ? (long long)u - 0x100000000LL : (long long)u;
}

int snp_sext(long long x, int width)
{
    unsigned long long mask = (1ULL << width) - 1;
    unsigned long long u = (unsigned long long)x & mask;

    if (u >> (width - 1))
        return (int)((long long)u - (1LL << width));
    return (int)u;
}

int snp_leading_one(unsigned long long x)
{
    int m = -1;

    while (x) {
        x >>= 1;
        m++;
    }
    return m;
}

/* Round half away from zero, as the table generators do */
static int round_scaled(double scale, double value)
{
    return (int)lround(scale * value);
}

void snp_tables_init(void)
{
    const double pi = 3.14159265358979323846;
    int k;

    if (tables_ready)
        return;

    for (k = 0; k < 1024; k++) {
        cos_table[k] = round_scaled(32767.0, cos(2.0 * pi * k / 1024.0));
        sin_table[k] = round_scaled(32767.0, sin(2.0 * pi * k / 1024.0));
    }
    for (k = 0; k < 512; k++) {
        twiddle_cos[k] = round_scaled(16384.0, cos(2.0 * pi * k / 512.0));
        twiddle_sin[k] = round_scaled(16384.0, sin(2.0 * pi * k / 512.0));
    }
    tables_ready = 1;
}

int snp_model_cos(int p)
{
    snp_tables_init();
    return cos_table[p & 1023];
}

int snp_model_sin(int p)
{
    snp_tables_init();
    return sin_table[p & 1023];
}

/* Twiddle W_512^k, forward exp(-2 pi j k / 512) or its conjugate */
int snp_model_twiddle(int inverse, int k, int *wr, int *wi)
{
    snp_tables_init();
    k &= 511;
    *wr = twiddle_cos[k];
    *wi = inverse ? twiddle_sin[k] : -twiddle_sin[k];
    return SNP_MODEL_OK;
}

int snp_model_sym_offset(int sym)
{
    if (sym < 0 || sym >= SNP_MODEL_SYMBOLS)
        return SNP_MODEL_E_ARG;
    return sym_offset_table[sym];
}

int snp_model_sym_cp(int sym)
{
    if (sym < 0 || sym >= SNP_MODEL_SYMBOLS)
        return SNP_MODEL_E_ARG;
    return (sym == 0 || sym == 7) ? 40 : 36;
}

int snp_phase_index(long long phase)
{
    return (int)(snp_model_rnd(phase & 0xFFFFFFFFLL, 22) & 1023);
}

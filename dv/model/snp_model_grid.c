/* Grid model */
#include "snp_model.h"
#include "snp_model_int.h"

static const int gain_mantissa[4] = {16384, 13777, 11585, 9742};

int snp_model_grid_bin_to_sc(int bin)
{
    int f;

    if (bin < 0 || bin >= SNP_MODEL_FFT_N)
        return SNP_MODEL_E_ARG;
    f = bin < 256 ? bin : bin - 512;
    if (f < -150 || f > 149)
        return -1;
    return f + 150;
}

int snp_model_grid_factor_ramp(int gain, int carrier_inc, int sym, int ramp, int f, int *cr,
                               int *ci)
{
    long long theta;
    int mantissa;
    int p;

    if (gain < 0 || gain > 31 || sym < 0 || sym >= SNP_MODEL_SYMBOLS || f < -256 || f > 255 ||
        ramp < -(1 << (SNP_MODEL_RAMP_W - 1)) || ramp >= (1 << (SNP_MODEL_RAMP_W - 1)))
        return SNP_MODEL_E_ARG;

    /* Carrier phase at the useful part of the symbol, plus f ramp / 512 turns of delay */
    theta = ((long long)(unsigned)carrier_inc *
             (snp_model_sym_offset(sym) + snp_model_sym_cp(sym))) & 0xFFFFFFFFLL;
    theta += ((long long)f * ramp * (1LL << (32 - SNP_MODEL_RAMP_FRAC - 9))) & 0xFFFFFFFFLL;
    p = snp_phase_index(theta);

    mantissa = gain_mantissa[gain & 3];
    *cr = (int)snp_model_rnd((long long)mantissa * snp_model_cos(p), 15);
    *ci = (int)snp_model_rnd((long long)mantissa * snp_model_sin(p), 15);
    return SNP_MODEL_OK;
}

int snp_model_grid_factor(int gain, int carrier_inc, int sym, int *cr, int *ci)
{
    return snp_model_grid_factor_ramp(gain, carrier_inc, sym, 0, 0, cr, ci);
}

int snp_model_grid_re(int xr, int xi, int cr, int ci, int *yr, int *yi)
{
    *yr = (int)snp_model_sat(snp_model_rnd((long long)xr * cr - (long long)xi * ci, 14), 16);
    *yi = (int)snp_model_sat(snp_model_rnd((long long)xr * ci + (long long)xi * cr, 14), 16);
    return SNP_MODEL_OK;
}

int snp_model_grid_exponent(int fft_exponent, int gain)
{
    return fft_exponent - (gain >> 2);
}

int snp_model_grid_align(int value, int exponent, int exponent_ref)
{
    int up = exponent - exponent_ref;

    if (up > 0) {
        if (up > 15)
            return value > 0 ? 32767 : (value < 0 ? -32768 : 0);
        return (int)snp_model_sat((long long)value * (1LL << up), 16);
    }
    if (-up > 15)
        return 0;
    return (int)snp_model_rnd(value, -up);
}

int snp_model_grid_symbol_ramp(int carrier_inc, int sym, int gain, int fft_exponent, int ramp,
                               const int *bin_re, const int *bin_im, int *sc_re, int *sc_im,
                               int *exponent)
{
    int cr;
    int ci;
    int bin;
    int status;

    for (bin = 0; bin < SNP_MODEL_FFT_N; bin++) {
        int k = snp_model_grid_bin_to_sc(bin);

        if (k < 0)
            continue;
        status = snp_model_grid_factor_ramp(gain, carrier_inc, sym, ramp, k - 150, &cr, &ci);
        if (status != SNP_MODEL_OK)
            return status;
        snp_model_grid_re(bin_re[bin], bin_im[bin], cr, ci, &sc_re[k], &sc_im[k]);
    }
    *exponent = snp_model_grid_exponent(fft_exponent, gain);
    return SNP_MODEL_OK;
}

int snp_model_grid_symbol(int carrier_inc, int sym, int gain, int fft_exponent,
                          const int *bin_re, const int *bin_im, int *sc_re,
                          int *sc_im, int *exponent)
{
    return snp_model_grid_symbol_ramp(carrier_inc, sym, gain, fft_exponent, 0, bin_re, bin_im,
                                      sc_re, sc_im, exponent);
}

/* Search slot s: SSB subcarriers 0 to 239, carrier phase of symbol 2 + s mod 4, no ramp */
int snp_model_grid_search_symbol(int carrier_inc, int slot, int gain, int fft_exponent,
                                 const int *bin_re, const int *bin_im, int *k_re, int *k_im,
                                 int *exponent)
{
    int cr;
    int ci;
    int k;
    int status;

    if (slot < 0 || slot >= SNP_MODEL_SEARCH_SLOTS)
        return SNP_MODEL_E_ARG;
    status = snp_model_grid_factor(gain, carrier_inc, SNP_MODEL_SEARCH_SYM0 + (slot & 3), &cr, &ci);
    if (status != SNP_MODEL_OK)
        return status;
    for (k = 0; k < SNP_MODEL_SEARCH_SC; k++) {
        int f = k - SNP_MODEL_SEARCH_SC / 2;
        int bin = f < 0 ? f + SNP_MODEL_FFT_N : f;

        snp_model_grid_re(bin_re[bin], bin_im[bin], cr, ci, &k_re[k], &k_im[k]);
    }
    *exponent = snp_model_grid_exponent(fft_exponent, gain);
    return SNP_MODEL_OK;
}

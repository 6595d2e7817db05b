/* Model grid and estimate store */
#ifndef SNP_MODEL_CHEST_H
#define SNP_MODEL_CHEST_H

#include "snp_model.h"
#include "snp_model_int.h"

struct snp_model_grid_store {
    int re[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][2];
    int im[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][2];
    int exponent[SNP_MODEL_SYMBOLS][2];
    int overrun[SNP_MODEL_SYMBOLS];
    double float_re[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][2];
    double float_im[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][2];
    int float_written;
};

struct snp_model_chest_store {
    int valid;
    int desc_words[6];
    struct snp_desc desc;
    int estimates;
    int estimate_sym[SNP_MODEL_SYMBOLS];
    int pair;
    int e_ref;
    long long held[2][2];
    int estimate[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][4][2];
    int mean[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][4][2];
    long long noise[SNP_MODEL_SYMBOLS];
    long long mean_noise[SNP_MODEL_SYMBOLS];
    double estimate_float[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][4][2];
    double mean_float[SNP_MODEL_SYMBOLS][SNP_MODEL_SC][4][2];
    double noise_float[SNP_MODEL_SYMBOLS];
    double mean_noise_float[SNP_MODEL_SYMBOLS];
};

extern struct snp_model_grid_store snp_grid_store;
extern struct snp_model_chest_store snp_chest_store;

int snp_model_is_float(void);
void snp_grid_value_float(int sym, int sc, int antenna, double *re, double *im);
long long snp_round_ratio(long long a, long long b);
/* One equalized beat with its symbol from both paths, unit power */
struct snp_eq_output {
    int beat[SNP_MODEL_BEAT_WORDS];
    double fixed_re;
    double fixed_im;
    double fixed_sinr;
    double float_re;
    double float_im;
    double float_sinr;
};

int snp_eq_symbol(const int *desc_words, int cell, int eq_cfg, int sym,
                  struct snp_eq_output *out, int capacity);
int snp_chest_read(int sym, int sc, int *est, long long *noise, double *est_float,
                   double *noise_float);

#endif

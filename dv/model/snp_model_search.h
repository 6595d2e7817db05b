/* Search unit models */
#ifndef SNP_MODEL_SEARCH_H
#define SNP_MODEL_SEARCH_H

#include "snp_model_chest.h"

#define SNP_SSS_HYPOTHESES 1008

/* PSS-to-SSS phase summed over the bursts of one best hypothesis */
struct snp_sss_phase {
    long long re;
    long long im;
    int nid1;
    int shift;
    int bursts;
};

/* One SSB in a grid store and the answer of snp_sss for it */
struct snp_sss_item {
    const struct snp_model_grid_store *grid;
    int pss_sym;
    int first_sc;
    int nid2;
    int nid1;
    short *metrics;
    struct snp_sss_phase *phase;
    int first_burst;
};

struct snp_sss_result {
    int m1;
    int m2;
    long long metric_sum;
    int found;
    int h1;
    int nid1;
    int shift;
    int cell;
    long long c_re;
    long long c_im;
    long long acc_re;
    long long acc_im;
    int exponent;
    unsigned long long energy;
    int norm;
    int phase;
    long long magnitude;
    int fine_cfo;
    int rsrp;
    int sinr;
    int ibar;
    long long dmrs[8];
    int dmrs_field;
    long long dmrs_re;
    long long dmrs_im;
    int dmrs_phase;
    int coarse_cfo;
    int wrap;
    double float_cfo;
    double float_rsrp;
    double float_sinr;
};

int snp_sss_run(const struct snp_sss_item *item, struct snp_sss_result *out);

#endif

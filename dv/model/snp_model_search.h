/* Search unit models */
#ifndef SNP_MODEL_SEARCH_H
#define SNP_MODEL_SEARCH_H

#include "snp_model_chest.h"

#define SNP_SSS_HYPOTHESES 1008
#define SNP_SSS_LEADERS 4
#define SNP_SSS_PBCH_ENTRIES 8
#define SNP_SSS_PBCH_HYPOTHESES 8
#define SNP_SSS_BURSTS_MAX 15

/* PBCH DMRS sums of one hypothesis of the SSS, over the bursts in which it led */
struct snp_sss_pbch_entry {
    int valid;
    int hyp;
    int used;
    int stamp;
    long long d[SNP_SSS_PBCH_HYPOTHESES];
    long long q_re[SNP_SSS_PBCH_HYPOTHESES];
    long long q_im[SNP_SSS_PBCH_HYPOTHESES];
};

/*
 * Search state of one candidate: the summed SSS correlations of every
 * identity and shift (the metric store) and the PBCH DMRS sums kept by
 * identity. The name is kept from the first burst-summing design.
 */
struct snp_sss_phase {
    short sum_re[SNP_SSS_HYPOTHESES];
    short sum_im[SNP_SSS_HYPOTHESES];
    struct snp_sss_pbch_entry pbch[SNP_SSS_PBCH_ENTRIES];
    int bursts;
};

/*
 * One SSB in a grid store. A search item (nid1 below zero) reads the packed
 * search slot, so REs outside grid subcarriers 30 to 269 read as zero, and
 * phase carries its state from burst to burst (none for a single burst).
 * metrics, when set, receives the metric M of every hypothesis. advance is
 * the window advance A (0 to 36) that the item's symbols were transformed
 * with.
 */
struct snp_sss_item {
    const struct snp_model_grid_store *grid;
    int pss_sym;
    int first_sc;
    int nid2;
    int nid1;
    short *metrics;
    struct snp_sss_phase *phase;
    int first_burst;
    int advance;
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
    int leaders[SNP_SSS_LEADERS];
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
    long long pbch_first;
    long long pbch_second;
    long long dmrs_re;
    long long dmrs_im;
    int dmrs_phase;
    int coarse_cfo;
    int wrap;
    double float_cfo;
    double float_rsrp;
    double float_sinr;
};

/* Per served candidate of a search, for the early end */
struct snp_sss_lead_input {
    int served;
    int m1;
    int m2;
    long long pbch_first;
    long long pbch_second;
};

int snp_sss_run(const struct snp_sss_item *item, struct snp_sss_result *out);
int snp_sss_lead(int margin, const struct snp_sss_lead_input *cands, int count);

#endif

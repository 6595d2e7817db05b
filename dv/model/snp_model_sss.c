/* Search sequences and measurement records */
#include "snp_model.h"
#include "snp_model_int.h"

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

/* The correlator, detector and SSS engine follow the snp_pss and snp_sss pages */
int snp_model_search_available(void)
{
    return SNP_MODEL_E_NOT_IMPLEMENTED;
}

/* snp_sss model calls for the unit testbench */
#include <string.h>

#include "snp_model.h"
#include "snp_model_search.h"

#define BANKS 2
#define CANDIDATES 4
#define STORES (BANKS + CANDIDATES)

/* Keep C names when the simulator builds this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Stores 0 and 1 are the banks, 2 to 5 hold the four packed symbols of each candidate */
static struct snp_model_grid_store stores[STORES];
static struct snp_sss_phase phases[CANDIDATES];

/* Exponents of one grid symbol */
int tb_sss_model_exponents(int bank, int sym, int exponent0, int exponent1)
{
    if (bank < 0 || bank >= STORES || sym < 0 || sym >= SNP_MODEL_SYMBOLS)
        return SNP_MODEL_E_ARG;
    stores[bank].exponent[sym][0] = exponent0;
    stores[bank].exponent[sym][1] = exponent1;
    return SNP_MODEL_OK;
}

/* One grid word, both antennas */
int tb_sss_model_word(int bank, int sym, int sc, int re0, int im0, int re1, int im1)
{
    if (bank < 0 || bank >= STORES || sym < 0 || sym >= SNP_MODEL_SYMBOLS || sc < 0 ||
        sc >= SNP_MODEL_SC)
        return SNP_MODEL_E_ARG;
    stores[bank].re[sym][sc][0] = re0;
    stores[bank].im[sym][sc][0] = im0;
    stores[bank].re[sym][sc][1] = re1;
    stores[bank].im[sym][sc][1] = im1;
    return SNP_MODEL_OK;
}

/*
 * Run one work item. nid1 is -1 for a search candidate. The result holds the
 * cell, SSB hypothesis, M1, M2, shift, fine CFO, RSRP, SINR and DMRS field.
 */
int tb_sss_model_run(int bank, int pss_sym, int first_sc, int nid2, int nid1, int cand,
                     int first_burst, int *result)
{
    struct snp_sss_item item;
    struct snp_sss_result out;
    int code;

    if (bank < 0 || bank >= STORES || cand < 0 || cand >= CANDIDATES)
        return SNP_MODEL_E_ARG;
    memset(&item, 0, sizeof(item));
    item.grid = &stores[bank];
    item.pss_sym = pss_sym;
    item.first_sc = first_sc;
    item.nid2 = nid2;
    item.nid1 = nid1;
    item.metrics = NULL;
    item.phase = nid1 < 0 ? &phases[cand] : NULL;
    item.first_burst = first_burst;
    code = snp_sss_run(&item, &out);
    result[0] = out.cell;
    result[1] = out.ibar;
    result[2] = out.m1;
    result[3] = out.m2;
    result[4] = out.shift;
    result[5] = out.fine_cfo;
    result[6] = out.rsrp;
    result[7] = out.sinr;
    result[8] = out.dmrs_field;
    result[9] = out.found;
    return code;
}

#ifdef __cplusplus
}
#endif

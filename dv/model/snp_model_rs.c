/* Reference-signal model */
#include <math.h>

#include "snp_model.h"
#include "snp_model_int.h"

#define GOLD_NC 1600

/* Port table: CDM group, delta, w_f(1), w_t(1) */
static const int port_type1[8][4] = {
    {0, 0, 1, 1}, {0, 0, -1, 1}, {1, 1, 1, 1}, {1, 1, -1, 1},
    {0, 0, 1, -1}, {0, 0, -1, -1}, {1, 1, 1, -1}, {1, 1, -1, -1}};
static const int port_type2[12][4] = {
    {0, 0, 1, 1}, {0, 0, -1, 1}, {1, 2, 1, 1}, {1, 2, -1, 1},
    {2, 4, 1, 1}, {2, 4, -1, 1}, {0, 0, 1, -1}, {0, 0, -1, -1},
    {1, 2, 1, -1}, {1, 2, -1, -1}, {2, 4, 1, -1}, {2, 4, -1, -1}};

void snp_desc_unpack(const int *words, struct snp_desc *desc)
{
    int w0 = words[0];
    int w3 = words[3];
    int w4 = words[4];
    int w5 = words[5];

    desc->type = SNP_FIELD(w0, 0, 2);
    desc->irq = SNP_FIELD(w0, 2, 1);
    desc->format = SNP_FIELD(w0, 3, 1);
    desc->tag = SNP_FIELD(w0, 4, 4);
    desc->modulation = SNP_FIELD(w0, 8, 2);
    desc->layers = SNP_FIELD(w0, 10, 1) + 1;
    desc->doppler = SNP_FIELD(w0, 11, 1);
    desc->ds_override = SNP_FIELD(w0, 12, 1);
    desc->ds_class = SNP_FIELD(w0, 13, 2);
    desc->snr_override = SNP_FIELD(w0, 15, 1);
    desc->snr_class = SNP_FIELD(w0, 16, 2);
    desc->start_sym = SNP_FIELD(w0, 18, 4);
    desc->num_sym = SNP_FIELD(w0, 22, 4);
    desc->t = (long long)(((unsigned long long)(unsigned)words[2] << 32) |
                          (unsigned long long)(unsigned)words[1]);
    desc->frame = SNP_FIELD(w3, 0, 10);
    desc->slot = SNP_FIELD(w3, 10, 4);
    desc->rb_start = SNP_FIELD(w3, 14, 5);
    desc->rb_num = SNP_FIELD(w3, 19, 5);
    desc->dmrs_type = SNP_FIELD(w3, 24, 1) + 1;
    desc->dmrs_double = SNP_FIELD(w3, 25, 1);
    desc->cdm_nodata = SNP_FIELD(w3, 26, 2);
    desc->port = SNP_FIELD(w3, 28, 4);
    desc->nid = SNP_FIELD(w4, 0, 16);
    desc->nscid = SNP_FIELD(w4, 16, 1);
    desc->dmrs_pos = SNP_FIELD(w4, 17, 14);
    desc->capture = SNP_FIELD(w5, 0, 14);
    desc->ssb_index = SNP_FIELD(w5, 14, 3);
    desc->half_frame = SNP_FIELD(w5, 17, 1);
    desc->k_ssb = SNP_FIELD(w5, 18, 4);
}

static int job_symbols(const struct snp_desc *desc)
{
    int mask = 0;
    int sym;

    for (sym = desc->start_sym; sym < desc->start_sym + desc->num_sym && sym < 14; sym++)
        mask |= 1 << sym;
    return mask;
}

/* DMRS symbols of the job, both symbols of a double pair */
int snp_desc_dmrs_mask(const struct snp_desc *desc)
{
    int mask;

    if (desc->type == 2)
        return job_symbols(desc);
    if (desc->type == 1)
        return (0xE << desc->start_sym) & 0x3FFF;
    mask = desc->dmrs_pos;
    if (desc->dmrs_double)
        mask |= mask << 1;
    return mask & job_symbols(desc) & 0x3FFF;
}

static int port_group(int dmrs_type, int port)
{
    return dmrs_type == 1 ? port_type1[port & 7][0] : port_type2[port % 12][0];
}

/* PUSH field checks, nonzero when malformed */
int snp_desc_check(const struct snp_desc *desc)
{
    int port_limit;
    int group;
    int pos;
    int sym;

    if (desc->num_sym == 0 || desc->start_sym + desc->num_sym > 14)
        return 1;
    if (desc->rb_num == 0 || desc->rb_start + desc->rb_num > 25)
        return 1;
    if (desc->slot > 9)
        return 1;
    if (desc->type == 0 || desc->type == 1)
        return 1;
    if (desc->type == 2 && (desc->modulation != 0 || desc->layers != 1))
        return 1;
    if (desc->capture && desc->type != 2)
        return 1;
    if (desc->type == 2)
        return 0;

    if (desc->layers == 2 && (desc->port & 1))
        return 1;
    port_limit = desc->dmrs_type == 1 ? (desc->dmrs_double ? 7 : 3)
                                      : (desc->dmrs_double ? 11 : 5);
    if (desc->port + desc->layers - 1 > port_limit)
        return 1;
    group = port_group(desc->dmrs_type, desc->port);
    if (desc->cdm_nodata == 0 || desc->cdm_nodata < group + 1)
        return 1;
    if ((snp_desc_dmrs_mask(desc) & job_symbols(desc)) == 0)
        return 1;
    if (desc->dmrs_double) {
        pos = desc->dmrs_pos & job_symbols(desc);
        for (sym = 0; sym < 14; sym++)
            if ((pos >> sym) & 1 && !((job_symbols(desc) >> (sym + 1)) & 1))
                return 1;
        /* Two pairs that share a symbol */
        if (pos & (pos >> 1))
            return 1;
    }
    return 0;
}

/* 32 bits c(n) to c(n + 31) of the Gold sequence, c(n) in bit 0 */
int snp_model_rs_gold_word(int c_init, int n)
{
    unsigned x1 = 1;
    unsigned x2 = (unsigned)c_init & 0x7FFFFFFFu;
    unsigned word = 0;
    long long step;
    long long last = (long long)GOLD_NC + n + 31;

    if (n < 0)
        return 0;
    for (step = 0; step <= last; step++) {
        if (step >= (long long)GOLD_NC + n)
            word |= ((x1 ^ x2) & 1u) << (step - GOLD_NC - n);
        x1 = (x1 >> 1) | ((((x1 >> 3) ^ x1) & 1u) << 30);
        x2 = (x2 >> 1) | ((((x2 >> 3) ^ (x2 >> 2) ^ (x2 >> 1) ^ x2) & 1u) << 30);
    }
    return (int)word;
}

/* Gold bits c(0) to c(count - 1) into bits[] */
static void gold_bits(unsigned c_init, int count, unsigned char *bits)
{
    unsigned x1 = 1;
    unsigned x2 = c_init & 0x7FFFFFFFu;
    int step;

    for (step = 0; step < GOLD_NC + count; step++) {
        if (step >= GOLD_NC)
            bits[step - GOLD_NC] = (unsigned char)((x1 ^ x2) & 1u);
        x1 = (x1 >> 1) | ((((x1 >> 3) ^ x1) & 1u) << 30);
        x2 = (x2 >> 1) | ((((x2 >> 3) ^ (x2 >> 2) ^ (x2 >> 1) ^ x2) & 1u) << 30);
    }
}

static unsigned dmrs_cinit(const struct snp_desc *desc, int sym)
{
    unsigned long long scramble = (unsigned long long)desc->nid;
    unsigned long long symbol_term = (unsigned long long)(14 * desc->slot + sym + 1);
    unsigned long long value;

    if (desc->type == 2)
        value = (symbol_term * (2 * scramble + 1) << 17) + 2 * scramble;
    else
        value = (symbol_term * (2 * scramble + 1) << 17) + 2 * scramble +
                (unsigned long long)desc->nscid;
    return (unsigned)(value & 0x7FFFFFFFULL);
}

/* DMRS REs of the job's CDM group with their sequence index */
static int dmrs_positions(const struct snp_desc *desc, int crb_offset, int *sc,
                          int *index, int *kprime)
{
    int count = 0;
    int rb;

    for (rb = desc->rb_start; rb < desc->rb_start + desc->rb_num; rb++) {
        int crb = rb + crb_offset;
        int j;

        if (desc->type == 2) {
            for (j = 0; j < 3; j++) {
                sc[count] = 12 * rb + 4 * j + 1;
                index[count] = 3 * crb + j;
                kprime[count] = j;
                count++;
            }
        } else if (desc->dmrs_type == 1) {
            int delta = port_type1[desc->port & 7][1];

            for (j = 0; j < 6; j++) {
                sc[count] = 12 * rb + 2 * j + delta;
                index[count] = 6 * crb + j;
                kprime[count] = j & 1;
                count++;
            }
        } else {
            int delta = port_type2[desc->port % 12][1];

            for (j = 0; j < 4; j++) {
                sc[count] = 12 * rb + 6 * (j >> 1) + (j & 1) + delta;
                index[count] = 4 * crb + j;
                kprime[count] = j & 1;
                count++;
            }
        }
    }
    return count;
}

/* PBCH DMRS of SSB symbol s: subcarriers from the SSB's first one and sequence index */
static int pbch_dmrs_positions(int ssb_sym, int v, int *k, int *index)
{
    int count = 0;
    int first = ssb_sym == 3 ? 84 : ssb_sym == 2 ? 60 : 0;
    int i;

    for (i = 0; i < 60; i++) {
        int offset = 4 * i + v;

        if (ssb_sym < 1 || ssb_sym > 3)
            break;
        if (ssb_sym == 2 && offset >= 48 && offset < 192)
            continue;
        k[count] = offset;
        index[count] = first + count;
        count++;
    }
    return count;
}

static unsigned pbch_cinit(const struct snp_desc *desc, int cell_id)
{
    unsigned ibar = (unsigned)((desc->ssb_index & 3) + 4 * desc->half_frame);

    return (1u << 11) * (ibar + 1) * ((unsigned)cell_id / 4 + 1) + (1u << 6) * (ibar + 1) +
           (unsigned)cell_id % 4;
}

int snp_model_rs_is_dmrs_symbol(const int *desc_words, int sym)
{
    struct snp_desc desc;

    snp_desc_unpack(desc_words, &desc);
    if (sym < 0 || sym >= 14)
        return 0;
    return (snp_desc_dmrs_mask(&desc) >> sym) & 1;
}

int snp_model_rs_dmrs(const int *desc_words, int cell, int sym, int second, int *sc,
                      int *ref_bits, int *kprime, int *count)
{
    static unsigned char bits[8192];
    struct snp_desc desc;
    int index[SNP_MODEL_SC];
    int crb_offset = SNP_FIELD(cell, 16, 9);
    int total;
    int k;

    (void)second;
    snp_desc_unpack(desc_words, &desc);
    *count = 0;
    if (sym < 0 || sym >= 14 || !((snp_desc_dmrs_mask(&desc) >> sym) & 1))
        return SNP_MODEL_OK;

    if (desc.type == 1) {
        int cell_id = SNP_FIELD(cell, 0, 10);
        int first = 12 * desc.rb_start + desc.k_ssb;

        total = pbch_dmrs_positions(sym - desc.start_sym, cell_id % 4, sc, index);
        for (k = 0; k < total; k++) {
            sc[k] += first;
            kprime[k] = 0;
        }
        gold_bits(pbch_cinit(&desc, cell_id), 2 * (index[total - 1] + 1), bits);
    } else {
        total = dmrs_positions(&desc, crb_offset, sc, index, kprime);
        gold_bits(dmrs_cinit(&desc, sym), 2 * (index[total - 1] + 1), bits);
    }
    for (k = 0; k < total; k++)
        ref_bits[k] = bits[2 * index[k]] | (bits[2 * index[k] + 1] << 1);
    *count = total;
    return SNP_MODEL_OK;
}

int snp_model_rs_dmrs_port(const int *desc_words, int cell, int sym, int second, int port,
                           int *sc, double *re, double *im, int *count)
{
    struct snp_desc desc;
    int ref_bits[SNP_MODEL_SC];
    int kprime[SNP_MODEL_SC];
    int weight_f = 1;
    int weight_t = 1;
    int status;
    int k;

    snp_desc_unpack(desc_words, &desc);
    if (desc.type != 2) {
        const int *row;

        if ((desc.dmrs_type == 1 && (port < 0 || port > 7)) ||
            (desc.dmrs_type == 2 && (port < 0 || port > 11)))
            return SNP_MODEL_E_ARG;
        if (port_group(desc.dmrs_type, port) != port_group(desc.dmrs_type, desc.port))
            return SNP_MODEL_E_ARG;
        row = desc.dmrs_type == 1 ? port_type1[port] : port_type2[port];
        weight_f = row[2];
        weight_t = second ? row[3] : 1;
    }
    status = snp_model_rs_dmrs(desc_words, cell, sym, second, sc, ref_bits, kprime, count);
    if (status != SNP_MODEL_OK)
        return status;
    for (k = 0; k < *count; k++) {
        double scale = (kprime[k] ? weight_f : 1) * weight_t / sqrt(2.0);

        re[k] = scale * (1 - 2 * (ref_bits[k] & 1));
        im[k] = scale * (1 - 2 * ((ref_bits[k] >> 1) & 1));
    }
    return SNP_MODEL_OK;
}

int snp_model_rs_data(const int *desc_words, int cell, int sym, int *sc, int *count)
{
    struct snp_desc desc;
    int dmrs;
    int rb;

    snp_desc_unpack(desc_words, &desc);
    *count = 0;
    if (sym < desc.start_sym || sym >= desc.start_sym + desc.num_sym || sym >= 14)
        return SNP_MODEL_OK;
    dmrs = (snp_desc_dmrs_mask(&desc) >> sym) & 1;

    /* PBCH data REs: the SSB symbol's PBCH REs off the DMRS comb */
    if (desc.type == 1) {
        int ssb_sym = sym - desc.start_sym;
        int v = SNP_FIELD(cell, 0, 10) % 4;
        int k;

        if (ssb_sym < 1 || ssb_sym > 3)
            return SNP_MODEL_OK;
        for (k = 0; k < 240; k++) {
            if (ssb_sym == 2 && k >= 48 && k < 192)
                continue;
            if (k % 4 != v)
                sc[(*count)++] = 12 * desc.rb_start + desc.k_ssb + k;
        }
        return SNP_MODEL_OK;
    }

    for (rb = desc.rb_start; rb < desc.rb_start + desc.rb_num; rb++) {
        int j;

        for (j = 0; j < 12; j++) {
            int k = 12 * rb + j;
            int group;

            if (dmrs && desc.type == 2 && (j & 3) == 1)
                continue;
            if (dmrs && desc.type != 2) {
                group = desc.dmrs_type == 1 ? (j & 1) : (j % 6) >> 1;
                if (group < desc.cdm_nodata)
                    continue;
            }
            sc[(*count)++] = k;
        }
    }
    return SNP_MODEL_OK;
}

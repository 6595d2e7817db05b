/* Model internal helpers */
#ifndef SNP_MODEL_INT_H
#define SNP_MODEL_INT_H

long long snp_asr(long long x, int k);
long long snp_wrap32(long long x);
int snp_sext(long long x, int width);
int snp_leading_one(unsigned long long x);
void snp_tables_init(void);
int snp_phase_index(long long phase);
void snp_fe_abandon_symbol(void);

/* Descriptor fields */
#define SNP_FIELD(word, lsb, width) \
    ((int)(((unsigned)(word) >> (lsb)) & ((1u << (width)) - 1u)))

struct snp_desc {
    int type;
    int irq;
    int format;
    int tag;
    int modulation;
    int layers;
    int doppler;
    int ds_override;
    int ds_class;
    int snr_override;
    int snr_class;
    int start_sym;
    int num_sym;
    long long t;
    int frame;
    int slot;
    int rb_start;
    int rb_num;
    int dmrs_type;
    int dmrs_double;
    int cdm_nodata;
    int port;
    int nid;
    int nscid;
    int dmrs_pos;
    int capture;
    int ssb_index;
    int half_frame;
    int k_ssb;
};

void snp_desc_unpack(const int *words, struct snp_desc *desc);
int snp_desc_dmrs_mask(const struct snp_desc *desc);
int snp_desc_check(const struct snp_desc *desc);

#endif

/* Tracking at the job level */
#ifndef SNP_MODEL_TRACK_TOP_H
#define SNP_MODEL_TRACK_TOP_H

#include "snp_model_chest.h"

#define TRACK_REG_TRK_CFG 0x094
#define TRACK_REG_TRK_FREQ 0x098
#define TRACK_REG_TRK_SCO 0x09C
#define TRACK_REG_TRK_TIMING 0x0A0

void track_top_reset(void);
void track_top_soft_reset(void);
int track_top_listed(int addr);
void track_top_write(int addr, int data, int enable);
int track_top_read(int addr, int *data);
long long track_top_freq(void);
long long track_top_g(void);
void track_top_sample(long long count, int enable);
int track_top_sample_record(long long count, int enable, int *record);
int track_top_ds_class(int fallback);
int track_top_boundary(long long count, int slot, int d_placed, int restart, int has_job,
                       int has_pdsch);
void track_top_live_d(int d);
int track_top_ramp(void);
void track_top_cp(long long count, int bank, int sym, int adv, const int (*history)[4],
                  int history_mask, long long first);
void track_top_dmrs(long long count, int bank, long long job_uid, const int *words, int cell,
                    const struct snp_model_grid_store *grid, int sym, int adv, int ramp);

#endif

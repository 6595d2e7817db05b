/* Sinope-RX reference model */
#ifndef SNP_MODEL_H
#define SNP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Return codes */
#define SNP_MODEL_OK 0
#define SNP_MODEL_E_ARG (-1)
#define SNP_MODEL_E_NOT_IMPLEMENTED (-2)
#define SNP_MODEL_E_EMPTY (-3)
#define SNP_MODEL_E_STATE (-4)

/* Sizes */
#define SNP_MODEL_FFT_N 512
#define SNP_MODEL_SC 300
#define SNP_MODEL_SYMBOLS 14
/* Packed search slots of one grid bank: 240 SSB subcarriers each, symbol 2 + slot mod 4 */
#define SNP_MODEL_SEARCH_SLOTS 16
#define SNP_MODEL_SEARCH_SC 240
#define SNP_MODEL_SEARCH_SYM0 2
#define SNP_MODEL_RAMP_W 22
#define SNP_MODEL_RAMP_FRAC 16
#define SNP_MODEL_SLOT_SAMPLES 7680

/* PUSH outcomes */
#define SNP_MODEL_PUSH_QUEUED 0
#define SNP_MODEL_PUSH_FULL 1
#define SNP_MODEL_PUSH_MALFORMED 2
#define SNP_MODEL_PUSH_ORDER 3
#define SNP_MODEL_PUSH_JOINED 4
#define SNP_MODEL_PUSH_SOFT_RESET 5

/* FE sample results, indices into the out[] array of snp_model_fe_sample */
#define SNP_MODEL_FE_BUF_A0_I 0
#define SNP_MODEL_FE_BUF_A0_Q 1
#define SNP_MODEL_FE_BUF_A1_I 2
#define SNP_MODEL_FE_BUF_A1_Q 3
#define SNP_MODEL_FE_PSS_A0_I 4
#define SNP_MODEL_FE_PSS_A0_Q 5
#define SNP_MODEL_FE_PSS_A1_I 6
#define SNP_MODEL_FE_PSS_A1_Q 7
#define SNP_MODEL_FE_GAIN 8
#define SNP_MODEL_FE_SYM_VALID 9
#define SNP_MODEL_FE_SYM_INDEX 10
#define SNP_MODEL_FE_SYM_GAIN 11
#define SNP_MODEL_FE_SYM_SHIFT0 12
#define SNP_MODEL_FE_SYM_SHIFT1 13
#define SNP_MODEL_FE_AGC_LEVEL 14
#define SNP_MODEL_FE_OUT_WORDS 16

/* Beat fields, indices into the beat[] array of the beat getters */
#define SNP_MODEL_BEAT_TDATA_LO 0
#define SNP_MODEL_BEAT_TDATA_HI 1
#define SNP_MODEL_BEAT_TKEEP 2
#define SNP_MODEL_BEAT_TID 3
#define SNP_MODEL_BEAT_TUSER 4
#define SNP_MODEL_BEAT_TLAST 5
#define SNP_MODEL_BEAT_WORDS 6

/* Estimate fields, indices into the est[] array of snp_model_chest_estimate */
#define SNP_MODEL_EST_L0A0_RE 0
#define SNP_MODEL_EST_L0A0_IM 1
#define SNP_MODEL_EST_L0A1_RE 2
#define SNP_MODEL_EST_L0A1_IM 3
#define SNP_MODEL_EST_L1A0_RE 4
#define SNP_MODEL_EST_L1A0_IM 5
#define SNP_MODEL_EST_L1A1_RE 6
#define SNP_MODEL_EST_L1A1_IM 7
#define SNP_MODEL_EST_NOISE0 8
#define SNP_MODEL_EST_NOISE1 9
#define SNP_MODEL_EST_WORDS 10

/* Arithmetic and tables */
long long snp_model_rnd(long long x, int k);
long long snp_model_sat(long long x, int width);
int snp_model_cos(int p);
int snp_model_sin(int p);
int snp_model_twiddle(int inverse, int k, int *wr, int *wi);
int snp_model_sym_offset(int sym);
int snp_model_sym_cp(int sym);

/* FFT: returns the output shift (0 to 5) or an error below zero */
int snp_model_fft(int inverse, int shift, const int *in_re, const int *in_im,
                  int *out_re, int *out_im);
int snp_model_fft_bitrev(int position);
int snp_model_fft_exponent(int shift, int out_shift);
int snp_model_fft_out_shift(long long bound);
long long snp_model_rne(long long x, int k);
int snp_model_fft_overrun(long long start, long long count);
int snp_model_fft_derotate(unsigned int rot_inc, int rot_offset, int count, int *re, int *im);
int snp_model_dft(int inverse, const double *in_re, const double *in_im,
                  double *out_re, double *out_im);

/* Front end */
int snp_model_fe_reset(void);
int snp_model_fe_config(int immediate, int fe_cfg, int agc_cfg, int agc_limits,
                        int nco_inc);
int snp_model_fe_sample(const int *adc, int sym_start, int sym, int sym_len,
                        int boundary, int *out);
int snp_model_fe_skip(int sym_start, int sym_len, int boundary, int *out);
long long snp_model_fe_phase(void);
int snp_model_fe_shift(int peak);
int snp_model_fe_gain_next(void);
int snp_model_fe_change_pending(void);
int snp_model_fe_gain_hold(int hold);

/* Grid */
int snp_model_grid_bin_to_sc(int bin);
int snp_model_grid_factor(int gain, int carrier_inc, int sym, int *cr, int *ci);
int snp_model_grid_factor_ramp(int gain, int carrier_inc, int sym, int ramp, int f, int *cr,
                               int *ci);
int snp_model_grid_re(int xr, int xi, int cr, int ci, int *yr, int *yi);
int snp_model_grid_exponent(int fft_exponent, int gain);
int snp_model_grid_align(int value, int exponent, int exponent_ref);
int snp_model_grid_symbol(int carrier_inc, int sym, int gain, int fft_exponent,
                          const int *bin_re, const int *bin_im, int *sc_re,
                          int *sc_im, int *exponent);
int snp_model_grid_symbol_ramp(int carrier_inc, int sym, int gain, int fft_exponent, int ramp,
                               const int *bin_re, const int *bin_im, int *sc_re, int *sc_im,
                               int *exponent);
int snp_model_grid_search_symbol(int carrier_inc, int slot, int gain, int fft_exponent,
                                 const int *bin_re, const int *bin_im, int *k_re, int *k_im,
                                 int *exponent);

/* Reference signals */
int snp_model_rs_gold_word(int c_init, int n);
int snp_model_rs_dmrs(const int *desc, int cell, int sym, int second, int *sc,
                      int *ref_bits, int *kprime, int *count);
int snp_model_rs_dmrs_port(const int *desc, int cell, int sym, int second,
                           int port, int *sc, double *re, double *im, int *count);
int snp_model_rs_data(const int *desc, int cell, int sym, int *sc, int *count);
int snp_model_rs_is_dmrs_symbol(const int *desc, int sym);

/* Channel estimation and equalization on the model grid */
int snp_model_float_mode(int on);
int snp_model_grid_clear(void);
int snp_model_grid_put(int sym, int sc, int a0_re, int a0_im, int a1_re,
                       int a1_im);
int snp_model_grid_put_exp(int sym, int exp0, int exp1, int overrun);
int snp_model_grid_put_float(int sym, int sc, double a0_re, double a0_im,
                             double a1_re, double a1_im);
int snp_model_chest_run(const int *desc, int cell, int chest_cfg, int adv);
int snp_model_chest_linear(int on);
int snp_model_chest_classes(void);
int snp_model_chest_estimate(int sym, int sc, int *est);
int snp_model_chest_estimate_float(int sym, int sc, double *est);
int snp_model_chest_exponent(void);
int snp_model_eq_run(const int *desc, int cell, int eq_cfg);
int snp_model_eq_beat_count(void);
int snp_model_eq_beat(int index, int *beat);
int snp_model_eq_symbol_float(int index, double *re, double *im, double *sinr);

/* Search sequences and measurement records */
int snp_model_pss_seq(int nid2, int *seq);
int snp_model_sss_seq(int cell, int *seq);
int snp_model_pbch_dmrs_bits(int cell, int ibar, int *bits);
int snp_model_meas_log2(long long x);
int snp_model_meas_pack(int type, int tag, int cell, int ssb_index, int half_frame,
                        int candidate, int generation, int found, long long word1,
                        int cfo, int rsrp, int sinr, int metric, int *record);
int snp_model_pss_start(int threshold);
int snp_model_pss_stop(void);
int snp_model_pss_clear(void);
int snp_model_pss_burst(void);
int snp_model_pss_tap(const int *x);
int snp_model_pss_candidate(int c, int *fields);
int snp_model_pss_best(void);
int snp_model_pss_period_done(void);
int snp_model_pss_segment(int root, int segment);
int snp_model_pss_log8(unsigned long long x);
int snp_model_pss_cfo(long long d_re, long long d_im, int root, int h);

/* Job-level model */
int snp_model_top_reset(void);
int snp_model_top_soft_reset(void);
int snp_model_top_soft_reset_held(int tid);
int snp_model_top_reg_write(int addr, int data);
int snp_model_top_reg_write_at(long long count, int addr, int data);
int snp_model_top_reg_read(int addr, int *data);
int snp_model_top_push(const int *desc);
int snp_model_top_push_at(long long count, const int *desc);
int snp_model_top_sample(int a0_i, int a0_q, int a1_i, int a1_q);
int snp_model_top_sample_gain(int a0_i, int a0_q, int a1_i, int a1_q);
int snp_model_top_sample_taken(int a0_i, int a0_q, int a1_i, int a1_q, int taken);
int snp_model_top_sample_boundary(void);
int snp_model_top_work_idle(int idle);
long long snp_model_top_untaken(void);
long long snp_model_top_untaken_reads(void);
long long snp_model_top_drx_fe_open(void);
long long snp_model_top_count(void);
int snp_model_top_gain(void);
int snp_model_top_gain_next(void);
int snp_model_top_boundary(int index, long long *sample);
int snp_model_top_window(long long slot_start, int sym, long long *sample);
int snp_model_top_beats_ready(int tid);
int snp_model_top_beats_pending(void);
int snp_model_top_next_beat(int tid, int *beat);
int snp_model_top_next_beat_tid(int tid, int *beat);
int snp_model_top_last_symbol(double *re, double *im, double *sinr);
int snp_model_top_next_event(int *record);
int snp_model_top_status(void);
int snp_model_top_next_meas(int *record);
int snp_model_top_meas_write(const int *record);
int snp_model_top_search_missing(void);
int snp_model_top_irq_status(void);
int snp_model_top_overrun(int bank, int sym);
int snp_model_top_overrun_at(long long t, int sym);
int snp_model_top_bank_of(long long t);
int snp_model_top_grid_saturated(void);
int snp_model_top_drx_asleep(void);
long long snp_model_top_drx_slept(void);
int snp_model_top_drx_sleeps(void);
int snp_model_top_drx_interval(int index, long long *fall, long long *wake, int *cause);
long long snp_model_top_drx_wake_due(void);

/* Tracking loops */
struct snp_model_trk_report {
    int slot;
    int present_freq;
    int present_sco;
    int present_timing;
    int freq;
    int sco;
    int timing_step;
    int ds_class;
    int record;
    int word[4];
};

void snp_model_trk_reset(void);
void snp_model_trk_soft_reset(void);
void snp_model_trk_config(int freq, int sco, int timing, int ds_class, int record, int gains);
void snp_model_trk_clear(void);
void snp_model_trk_boundary(long long count, int slot, int d, int restart);
void snp_model_trk_cp(long long count, int bank, int sym, long long re, long long im);
void snp_model_trk_dmrs(long long count, int bank, int sym, int freq_re, int freq_im,
                        int delta, int time_valid, int time_re, int time_im, int dist,
                        int ramp);
void snp_model_trk_profile(long long count, const int *re0, const int *im0, const int *re1,
                           const int *im1);
void snp_model_trk_set_d(int d);
void snp_model_trk_advance(long long count);
int snp_model_trk_report(struct snp_model_trk_report *report);
int snp_model_trk_report_dpi(int *slot, int *present, int *freq, int *sco, int *timing_step,
                             int *ds_class, int *word0, int *word1, int *word2, int *word3);
int snp_model_trk_state(int which);
long long snp_model_trk_cordic(long long x, long long y);
int snp_model_trk_pack(long long power);
long long snp_model_trk_unpack(int word);

#ifdef __cplusplus
}
#endif

#endif

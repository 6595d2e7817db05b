// Sinope-RX reference model imports
`ifndef SNP_MODEL_DPI_SVH
`define SNP_MODEL_DPI_SVH

// Return codes
localparam int SNP_MODEL_OK = 0;
localparam int SNP_MODEL_E_ARG = -1;
localparam int SNP_MODEL_E_NOT_IMPLEMENTED = -2;
localparam int SNP_MODEL_E_EMPTY = -3;
localparam int SNP_MODEL_E_STATE = -4;

// PUSH outcomes
localparam int SNP_MODEL_PUSH_QUEUED = 0;
localparam int SNP_MODEL_PUSH_FULL = 1;
localparam int SNP_MODEL_PUSH_MALFORMED = 2;
localparam int SNP_MODEL_PUSH_ORDER = 3;
localparam int SNP_MODEL_PUSH_JOINED = 4;
localparam int SNP_MODEL_PUSH_SOFT_RESET = 5;

// FE sample results
localparam int SNP_MODEL_FE_BUF_A0_I = 0;
localparam int SNP_MODEL_FE_BUF_A0_Q = 1;
localparam int SNP_MODEL_FE_BUF_A1_I = 2;
localparam int SNP_MODEL_FE_BUF_A1_Q = 3;
localparam int SNP_MODEL_FE_PSS_A0_I = 4;
localparam int SNP_MODEL_FE_PSS_A0_Q = 5;
localparam int SNP_MODEL_FE_PSS_A1_I = 6;
localparam int SNP_MODEL_FE_PSS_A1_Q = 7;
localparam int SNP_MODEL_FE_GAIN = 8;
localparam int SNP_MODEL_FE_SYM_VALID = 9;
localparam int SNP_MODEL_FE_SYM_INDEX = 10;
localparam int SNP_MODEL_FE_SYM_GAIN = 11;
localparam int SNP_MODEL_FE_SYM_SHIFT0 = 12;
localparam int SNP_MODEL_FE_SYM_SHIFT1 = 13;
localparam int SNP_MODEL_FE_AGC_LEVEL = 14;
localparam int SNP_MODEL_FE_OUT_WORDS = 16;

// Beat fields
localparam int SNP_MODEL_BEAT_TDATA_LO = 0;
localparam int SNP_MODEL_BEAT_TDATA_HI = 1;
localparam int SNP_MODEL_BEAT_TKEEP = 2;
localparam int SNP_MODEL_BEAT_TID = 3;
localparam int SNP_MODEL_BEAT_TUSER = 4;
localparam int SNP_MODEL_BEAT_TLAST = 5;
localparam int SNP_MODEL_BEAT_WORDS = 6;

// Estimate fields
localparam int SNP_MODEL_EST_L0A0_RE = 0;
localparam int SNP_MODEL_EST_L0A0_IM = 1;
localparam int SNP_MODEL_EST_L0A1_RE = 2;
localparam int SNP_MODEL_EST_L0A1_IM = 3;
localparam int SNP_MODEL_EST_L1A0_RE = 4;
localparam int SNP_MODEL_EST_L1A0_IM = 5;
localparam int SNP_MODEL_EST_L1A1_RE = 6;
localparam int SNP_MODEL_EST_L1A1_IM = 7;
localparam int SNP_MODEL_EST_NOISE0 = 8;
localparam int SNP_MODEL_EST_NOISE1 = 9;
localparam int SNP_MODEL_EST_WORDS = 10;

// Arithmetic and tables
import "DPI-C" function longint snp_model_rnd(input longint x, input int k);
import "DPI-C" function longint snp_model_sat(input longint x, input int width);
import "DPI-C" function int snp_model_cos(input int p);
import "DPI-C" function int snp_model_sin(input int p);
import "DPI-C" function int snp_model_twiddle(input int inverse, input int k,
                                              output int wr, output int wi);
import "DPI-C" function int snp_model_sym_offset(input int sym);
import "DPI-C" function int snp_model_sym_cp(input int sym);

// FFT
import "DPI-C" function int snp_model_fft(input int inverse, input int shift,
                                          input int in_re[512], input int in_im[512],
                                          output int out_re[512], output int out_im[512]);
import "DPI-C" function int snp_model_fft_bitrev(input int position);
import "DPI-C" function int snp_model_fft_exponent(input int shift, input int out_shift);
import "DPI-C" function int snp_model_fft_out_shift(input longint bound);
import "DPI-C" function longint snp_model_rne(input longint x, input int k);
import "DPI-C" function int snp_model_fft_overrun(input longint start, input longint count);
import "DPI-C" function int snp_model_fft_derotate(input int unsigned rot_inc, input int rot_offset,
                                                   input int count, inout int re[512],
                                                   inout int im[512]);
import "DPI-C" function int snp_model_dft(input int inverse,
                                          input real in_re[512], input real in_im[512],
                                          output real out_re[512], output real out_im[512]);

// Front end
import "DPI-C" function int snp_model_fe_reset();
import "DPI-C" function int snp_model_fe_config(input int immediate, input int fe_cfg,
                                                input int agc_cfg, input int agc_limits,
                                                input int nco_inc);
import "DPI-C" function int snp_model_fe_sample(input int adc[4], input int sym_start,
                                                input int sym, input int sym_len,
                                                input int boundary, output int out[16]);
import "DPI-C" function int snp_model_fe_skip(input int sym_start, input int sym_len,
                                             input int boundary, output int out[16]);
import "DPI-C" function longint snp_model_fe_phase();
import "DPI-C" function int snp_model_fe_shift(input int peak);
import "DPI-C" function int snp_model_fe_gain_next();
import "DPI-C" function int snp_model_fe_change_pending();
import "DPI-C" function int snp_model_fe_gain_hold(input int hold);

// Grid
import "DPI-C" function int snp_model_grid_bin_to_sc(input int bin);
import "DPI-C" function int snp_model_grid_factor(input int gain, input int carrier_inc,
                                                  input int sym, output int cr, output int ci);
import "DPI-C" function int snp_model_grid_factor_ramp(input int gain, input int carrier_inc,
                                                       input int sym, input int ramp, input int f,
                                                       output int cr, output int ci);
import "DPI-C" function int snp_model_grid_re(input int xr, input int xi, input int cr,
                                              input int ci, output int yr, output int yi);
import "DPI-C" function int snp_model_grid_exponent(input int fft_exponent, input int gain);
import "DPI-C" function int snp_model_grid_align(input int value, input int exponent,
                                                 input int exponent_ref);
import "DPI-C" function int snp_model_grid_symbol(input int carrier_inc, input int sym,
                                                  input int gain, input int fft_exponent,
                                                  input int bin_re[512], input int bin_im[512],
                                                  output int sc_re[300], output int sc_im[300],
                                                  output int exponent);
import "DPI-C" function int snp_model_grid_search_symbol(input int carrier_inc, input int slot,
                                                         input int gain, input int fft_exponent,
                                                         input int bin_re[512],
                                                         input int bin_im[512],
                                                         output int k_re[240],
                                                         output int k_im[240],
                                                         output int exponent);

// Reference signals
import "DPI-C" function int snp_model_rs_gold_word(input int c_init, input int n);
import "DPI-C" function int snp_model_rs_dmrs(input int desc[6], input int cell_reg, input int sym,
                                              input int second, output int sc[300],
                                              output int ref_bits[300], output int kprime[300],
                                              output int count);
import "DPI-C" function int snp_model_rs_dmrs_port(input int desc[6], input int cell_reg,
                                                   input int sym, input int second,
                                                   input int port, output int sc[300],
                                                   output real re[300], output real im[300],
                                                   output int count);
import "DPI-C" function int snp_model_rs_data(input int desc[6], input int cell_reg, input int sym,
                                              output int sc[300], output int count);
import "DPI-C" function int snp_model_rs_is_dmrs_symbol(input int desc[6], input int sym);

// Channel estimation and equalization on the model grid
import "DPI-C" function int snp_model_float_mode(input int on);
import "DPI-C" function int snp_model_grid_clear();
import "DPI-C" function int snp_model_grid_put(input int sym, input int sc, input int a0_re,
                                               input int a0_im, input int a1_re,
                                               input int a1_im);
import "DPI-C" function int snp_model_grid_put_exp(input int sym, input int exp0,
                                                   input int exp1, input int overrun);
import "DPI-C" function int snp_model_grid_put_float(input int sym, input int sc,
                                                     input real a0_re, input real a0_im,
                                                     input real a1_re, input real a1_im);
import "DPI-C" function int snp_model_chest_run(input int desc[6], input int cell_reg,
                                                input int chest_cfg, input int adv);
import "DPI-C" function int snp_model_chest_estimate(input int sym, input int sc,
                                                     output int est[10]);
import "DPI-C" function int snp_model_chest_estimate_float(input int sym, input int sc,
                                                           output real est[10]);
import "DPI-C" function int snp_model_chest_exponent();
import "DPI-C" function int snp_model_eq_run(input int desc[6], input int cell_reg,
                                             input int eq_cfg);
import "DPI-C" function int snp_model_eq_beat_count();
import "DPI-C" function int snp_model_eq_beat(input int index, output int beat[6]);
import "DPI-C" function int snp_model_eq_symbol_float(input int index, output real re,
                                                      output real im, output real sinr);

// Search sequences and measurement records
import "DPI-C" function int snp_model_pss_seq(input int nid2, output int seq[127]);
import "DPI-C" function int snp_model_sss_seq(input int cell_id, output int seq[127]);
import "DPI-C" function int snp_model_pbch_dmrs_bits(input int cell_id, input int ibar,
                                                     output int bits[288]);
import "DPI-C" function int snp_model_meas_log2(input longint x);
import "DPI-C" function int snp_model_pss_start(input int threshold);
import "DPI-C" function int snp_model_pss_stop();
import "DPI-C" function int snp_model_pss_clear();
import "DPI-C" function int snp_model_pss_burst();
import "DPI-C" function int snp_model_pss_tap(input int x[4]);
import "DPI-C" function int snp_model_pss_candidate(input int c, output int fields[8]);
import "DPI-C" function int snp_model_pss_best();
import "DPI-C" function int snp_model_pss_segment(input int root, input int segment);
import "DPI-C" function int snp_model_pss_cfo(input longint d_re, input longint d_im,
                                              input int root, input int h);

// Job-level model
import "DPI-C" function int snp_model_top_reset();
import "DPI-C" function int snp_model_top_soft_reset();
import "DPI-C" function int snp_model_top_soft_reset_held(input int tid);
import "DPI-C" function int snp_model_top_reg_write(input int addr, input int data);
import "DPI-C" function int snp_model_top_reg_write_at(input longint count, input int addr,
                                                       input int data);
import "DPI-C" function int snp_model_top_reg_read(input int addr, output int data);
import "DPI-C" function int snp_model_top_push(input int desc[6]);
import "DPI-C" function int snp_model_top_push_at(input longint count, input int desc[6]);
import "DPI-C" function int snp_model_top_sample(input int a0_i, input int a0_q,
                                                 input int a1_i, input int a1_q);
import "DPI-C" function int snp_model_top_sample_gain(input int a0_i, input int a0_q,
                                                      input int a1_i, input int a1_q);
import "DPI-C" function int snp_model_top_sample_taken(input int a0_i, input int a0_q,
                                                       input int a1_i, input int a1_q,
                                                       input int taken);
import "DPI-C" function int snp_model_top_sample_boundary();
import "DPI-C" function int snp_model_top_work_idle(input int idle);
import "DPI-C" function longint snp_model_top_untaken();
import "DPI-C" function longint snp_model_top_untaken_reads();
import "DPI-C" function longint snp_model_top_count();
import "DPI-C" function int snp_model_top_gain();
import "DPI-C" function int snp_model_top_gain_next();
import "DPI-C" function int snp_model_top_boundary(input int index, output longint sample);
import "DPI-C" function int snp_model_top_window(input longint slot_start, input int sym,
                                                 output longint sample);
import "DPI-C" function int snp_model_top_beats_ready(input int tid);
import "DPI-C" function int snp_model_top_beats_pending();
import "DPI-C" function int snp_model_top_next_beat(input int tid, output int beat[6]);
import "DPI-C" function int snp_model_top_next_beat_tid(input int tid, output int beat[6]);
import "DPI-C" function int snp_model_top_last_symbol(output real re, output real im,
                                                      output real sinr);
import "DPI-C" function int snp_model_top_next_event(output int record);
import "DPI-C" function int snp_model_top_status();
import "DPI-C" function int snp_model_top_next_meas(output int record[4]);
import "DPI-C" function int snp_model_top_search_missing();
import "DPI-C" function int snp_model_top_irq_status();
import "DPI-C" function int snp_model_top_overrun(input int bank, input int sym);
import "DPI-C" function int snp_model_top_overrun_at(input longint t, input int sym);
import "DPI-C" function int snp_model_top_bank_of(input longint t);
import "DPI-C" function int snp_model_top_grid_saturated();
import "DPI-C" function int snp_model_top_drx_asleep();
import "DPI-C" function longint snp_model_top_drx_slept();
import "DPI-C" function int snp_model_top_drx_sleeps();
import "DPI-C" function int snp_model_top_drx_interval(input int index, output longint fall,
                                                        output longint wake, output int cause);
import "DPI-C" function longint snp_model_top_drx_wake_due();
import "DPI-C" function longint snp_model_top_drx_fe_open();
import "DPI-C" function int snp_model_chest_linear(input int on);
import "DPI-C" function int snp_model_chest_classes();

// Tracking loops
import "DPI-C" function void snp_model_trk_reset();
import "DPI-C" function void snp_model_trk_soft_reset();
import "DPI-C" function void snp_model_trk_config(input int freq, input int sco, input int timing,
                                                  input int ds_class, input int record,
                                                  input int gains);
import "DPI-C" function void snp_model_trk_clear();
import "DPI-C" function void snp_model_trk_boundary(input longint count, input int slot,
                                                    input int d, input int restart);
import "DPI-C" function void snp_model_trk_cp(input longint count, input int bank, input int sym,
                                              input longint re, input longint im);
import "DPI-C" function void snp_model_trk_dmrs(input longint count, input int bank,
                                                input int sym, input int freq_re,
                                                input int freq_im, input int delta,
                                                input int time_valid, input int time_re,
                                                input int time_im, input int distance,
                                                input int ramp);
import "DPI-C" function void snp_model_trk_profile(input longint count, input int re0[512],
                                                   input int im0[512], input int re1[512],
                                                   input int im1[512]);
import "DPI-C" function void snp_model_trk_set_d(input int d);
import "DPI-C" function void snp_model_trk_advance(input longint count);
import "DPI-C" function int snp_model_trk_report_dpi(output int slot, output int present,
                                                     output int freq, output int sco,
                                                     output int timing_step,
                                                     output int ds_class, output int word0,
                                                     output int word1, output int word2,
                                                     output int word3);
import "DPI-C" function int snp_model_trk_state(input int which);
import "DPI-C" function longint snp_model_trk_cordic(input longint x, input longint y);
import "DPI-C" function int snp_model_trk_pack(input longint power);
import "DPI-C" function longint snp_model_trk_unpack(input int word);

`endif

/* Tracking at the job level */
#include <math.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_chest.h"
#include "snp_model_int.h"
#include "snp_model_track_top.h"

#define TRK_CFG_MASK 0xFFFFFF1F
#define TRK_CFG_CLEAR 0x20
#define SLOT_MASK 0x3FFF
#define EXPECT_SLOTS 4
#define BANKS 2
#define MAX_DMRS SNP_MODEL_SC

struct track_bank {
    long long job_uid;
    int prev_valid;
    int prev_sym;
    int prev_count;
    long long prev[MAX_DMRS][2][2];
    int first_ls[MAX_DMRS / 2][2][2];
};

struct track_top_state {
    int cfg;
    int clear_pending;
    long long freq;
    long long g;
    long long rate;
    long long accumulator;
    int boundary_added;
    long long move_last;
    int ds_class;
    int ds_valid;
    int last_error;
    int hold_valid;
    struct snp_model_trk_report hold;
    int expect_valid[EXPECT_SLOTS];
    int expect_slot[EXPECT_SLOTS];
    int expect_job[EXPECT_SLOTS];
    int expect_pdsch[EXPECT_SLOTS];
    int last_slot;
    struct track_bank bank[BANKS];
};

static struct track_top_state track;

static long long wrap32(long long x)
{
    return (long long)(int)(unsigned)(x & 0xFFFFFFFFLL);
}

/* Rotation table of the channel estimator page */
static void rotation(int p, long long *c, long long *s)
{
    const double pi = 3.14159265358979323846;
    int r = p & 127;
    long long t_r = (long long)floor(16384.0 * cos(2.0 * pi * r / 512.0) + 0.5);
    long long t_q = (long long)floor(16384.0 * cos(2.0 * pi * (128 - r) / 512.0) + 0.5);

    switch ((p >> 7) & 3) {
    case 0:
        *c = t_r;
        *s = t_q;
        break;
    case 1:
        *c = -t_q;
        *s = t_r;
        break;
    case 2:
        *c = -t_r;
        *s = -t_q;
        break;
    default:
        *c = t_q;
        *s = -t_r;
        break;
    }
}

static int time_weight(const struct snp_desc *desc)
{
    if (desc->dmrs_type == 1)
        return desc->port >= 4 ? -1 : 1;
    return desc->port >= 6 ? -1 : 1;
}

static int first_estimate(const struct snp_desc *desc)
{
    int sym;

    for (sym = desc->start_sym; sym < desc->start_sym + desc->num_sym && sym < 14; sym++)
        if ((desc->dmrs_pos >> sym) & 1)
            return sym;
    return -1;
}

void track_top_reset(void)
{
    memset(&track, 0, sizeof(track));
    snp_model_trk_reset();
}

void track_top_soft_reset(void)
{
    memset(track.bank, 0, sizeof(track.bank));
    snp_model_trk_soft_reset();
}

int track_top_listed(int addr)
{
    return addr >= TRACK_REG_TRK_CFG && addr <= TRACK_REG_TRK_TIMING;
}

void track_top_write(int addr, int data, int enable)
{
    if (addr != TRACK_REG_TRK_CFG)
        return;
    track.cfg = data & TRK_CFG_MASK;
    snp_model_trk_config(track.cfg & 1, (track.cfg >> 1) & 1, (track.cfg >> 2) & 1,
                         (track.cfg >> 3) & 1, (track.cfg >> 4) & 1,
                         (int)(((unsigned)track.cfg >> 8) & 0xFFFFFF));
    if (!(data & TRK_CFG_CLEAR))
        return;

    /* snp_trk takes the pulse at once, snp_seq at the next boundary */
    snp_model_trk_clear();
    if (enable) {
        track.clear_pending = 1;
    } else {
        track.freq = 0;
        track.g = 0;
        track.rate = 0;
        track.accumulator = 0;
        track.move_last = 0;
    }
}

int track_top_read(int addr, int *data)
{
    switch (addr) {
    case TRACK_REG_TRK_CFG:
        *data = track.cfg;
        return 1;
    case TRACK_REG_TRK_FREQ:
        *data = (int)track.freq;
        return 1;
    case TRACK_REG_TRK_SCO:
        *data = (int)track.rate;
        return 1;
    case TRACK_REG_TRK_TIMING:
        *data = (int)((track.g & 0xFFFF) | ((long long)(track.last_error & 0xFFFF) << 16));
        return 1;
    default:
        return 0;
    }
}

long long track_top_freq(void)
{
    return track.freq;
}

long long track_top_g(void)
{
    return track.g;
}

/* Reports leave snp_trk at the close; the newest is held for the boundary */
static int take_reports(int *record)
{
    struct snp_model_trk_report report;
    int written = 0;

    while (snp_model_trk_report(&report)) {
        track.hold = report;
        track.hold_valid = 1;
        if (report.record) {
            memcpy(record, report.word, sizeof(report.word));
            written = 1;
        }
    }
    return written;
}

int track_top_sample_record(long long count, int enable, int *record)
{
    snp_model_trk_advance(count);
    if (enable && !track.boundary_added)
        track.accumulator += track.rate;
    track.boundary_added = 0;
    return take_reports(record);
}

void track_top_sample(long long count, int enable)
{
    int record[4];

    track_top_sample_record(count, enable, record);
}

int track_top_boundary(long long count, int slot, int d_placed, int restart, int has_job,
                       int has_pdsch)
{
    int m2 = (slot - 2) & SLOT_MASK;
    int index = m2 & (EXPECT_SLOTS - 1);
    int expect_job = track.expect_valid[index] && track.expect_slot[index] == m2 &&
                     track.expect_job[index];
    int expect_pdsch = expect_job && track.expect_pdsch[index];
    int used = 0;
    int missing = 0;
    int record[4];
    long long whole;

    snp_model_trk_boundary(count, slot & SLOT_MASK, d_placed, restart);
    take_reports(record);

    /* The boundary sample adds the rate in force before the commit */
    track.accumulator += track.rate;
    track.boundary_added = 1;

    /* Record of slot m - 2, else dropped */
    if (track.hold_valid && track.hold.slot == m2)
        used = 1;
    if (used) {
        const struct snp_model_trk_report *r = &track.hold;

        if ((track.cfg & 1) && r->present_freq)
            track.freq = wrap32(r->freq);
        if ((track.cfg & 2) && r->present_sco)
            track.rate = wrap32(r->sco);
        if ((track.cfg & 4) && r->present_timing)
            track.g += r->timing_step;
        if ((track.cfg & 8) && r->present_timing) {
            track.ds_class = r->ds_class;
            track.ds_valid = 1;
        }
        if (r->present_timing)
            track.last_error = r->word[3] & 0xFFFF;
    }
    if ((track.cfg & 1) && expect_job && !(used && track.hold.present_freq))
        missing = 1;
    if ((track.cfg & 2) && expect_pdsch && !(used && track.hold.present_sco))
        missing = 1;
    if ((track.cfg & 0xC) && expect_pdsch && !(used && track.hold.present_timing))
        missing = 1;
    track.hold_valid = 0;

    /* Whole samples of the drift into G */
    whole = track.accumulator >> 32;
    track.g += whole;
    track.accumulator -= whole * (1LL << 32);
    track.move_last = (long long)(short)(whole & 0xFFFF);
    track.g = (long long)(short)(track.g & 0xFFFF);

    if (track.clear_pending) {
        track.freq = 0;
        track.g = 0;
        track.rate = 0;
        track.accumulator = 0;
        track.move_last = 0;
        track.clear_pending = 0;
    }

    track.last_slot = slot & SLOT_MASK;
    index = slot & (EXPECT_SLOTS - 1);
    track.expect_valid[index] = 1;
    track.expect_slot[index] = slot & SLOT_MASK;
    track.expect_job[index] = has_job;
    track.expect_pdsch[index] = has_pdsch;
    return missing;
}

/* Drift after the current sample as a delay ramp, 2^-16 samples, saturated */
int track_top_ramp(void)
{
    long long limit = (1LL << (SNP_MODEL_RAMP_W - 1)) - 1;
    long long ramp =
        snp_model_rnd(track.accumulator + track.move_last * (1LL << 32), 32 - SNP_MODEL_RAMP_FRAC);

    if (ramp > limit)
        return (int)limit;
    if (ramp < -limit - 1)
        return (int)(-limit - 1);
    return (int)ramp;
}

void track_top_live_d(int d)
{
    snp_model_trk_set_d(d);
}

int track_top_ds_class(int fallback)
{
    return (track.cfg & 8) && track.ds_valid ? track.ds_class : fallback;
}

/* Cyclic-prefix correlation of one forward request */
void track_top_cp(long long count, int bank, int sym, int adv, const int (*history)[4],
                  int history_mask, long long first)
{
    int early = snp_model_sym_cp(sym) - adv;
    long long re = 0;
    long long im = 0;
    int j;
    int antenna;

    if (early < 0)
        early = 0;
    for (j = 0; j < early; j++) {
        const int *e = history[(first - early + j) & history_mask];
        const int *t = history[(first - early + j + SNP_MODEL_FFT_N) & history_mask];

        for (antenna = 0; antenna < 2; antenna++) {
            long long e_re = e[2 * antenna];
            long long e_im = e[2 * antenna + 1];
            long long t_re = t[2 * antenna];
            long long t_im = t[2 * antenna + 1];

            re += e_re * t_re + e_im * t_im;
            im += e_im * t_re - e_re * t_im;
        }
    }
    snp_model_trk_cp(count, bank, sym, re, im);
}

/* Layer 0 LS values of the first estimate, both antennas, as on the LS page */
static void first_ls(const struct snp_desc *desc, const int *words, int cell,
                     const struct snp_model_grid_store *grid, int first_sym, int pair, int adv,
                     int e_ref, int ls[MAX_DMRS / 2][2][2])
{
    static const int boost_table[4] = {23170, 23170, 16384, 13377};
    long long boost = boost_table[desc->cdm_nodata & 3];
    int weight = time_weight(desc);
    int sc[SNP_MODEL_SC];
    int ref_bits[SNP_MODEL_SC];
    int kprime[SNP_MODEL_SC];
    long long held[2][2] = {{0, 0}, {0, 0}};
    int count;
    int half;
    int k;
    int antenna;
    int part;

    for (half = 0; half < (pair ? 2 : 1); half++) {
        int sym = first_sym + half;

        snp_model_rs_dmrs(words, cell, sym, half, sc, ref_bits, kprime, &count);
        for (k = 0; k < count; k++) {
            long long z[2][2];
            long long c;
            long long s;
            int q_re = 1 - 2 * (ref_bits[k] & 1);
            int q_im = 1 - 2 * ((ref_bits[k] >> 1) & 1);

            rotation((sc[k] * adv) & 511, &c, &s);
            for (antenna = 0; antenna < 2; antenna++) {
                long long y_re = snp_model_grid_align(grid->re[sym][sc[k]][antenna],
                                                      grid->exponent[sym][antenna], e_ref);
                long long y_im = snp_model_grid_align(grid->im[sym][sc[k]][antenna],
                                                      grid->exponent[sym][antenna], e_ref);
                long long v_re = q_re * y_re + q_im * y_im;
                long long v_im = q_re * y_im - q_im * y_re;

                z[antenna][0] = snp_model_rnd(v_re * c - v_im * s, 14);
                z[antenna][1] = snp_model_rnd(v_re * s + v_im * c, 14);
            }
            if (kprime[k] == 0) {
                memcpy(held, z, sizeof(held));
                continue;
            }
            for (antenna = 0; antenna < 2; antenna++)
                for (part = 0; part < 2; part++) {
                    long long u = (desc->port & 1) ? held[antenna][part] - z[antenna][part]
                                                   : held[antenna][part] + z[antenna][part];
                    int position = k / 2;

                    if (!pair)
                        ls[position][antenna][part] =
                            (int)snp_model_sat(snp_model_rnd(u * boost, 16), 16);
                    else if (half == 0)
                        ls[position][antenna][part] =
                            (int)snp_model_sat(snp_model_rnd(u * boost, 17), 16);
                    else
                        ls[position][antenna][part] = (int)snp_model_sat(
                            ls[position][antenna][part] + weight * snp_model_rnd(u * boost, 17),
                            16);
                }
        }
    }
}

/* LS stream through the inverse FFT into the delay profile */
static void stream_profile(long long count, const struct snp_desc *desc,
                           int ls[MAX_DMRS / 2][2][2])
{
    static int in_re[2][SNP_MODEL_FFT_N];
    static int in_im[2][SNP_MODEL_FFT_N];
    static int out_re[2][SNP_MODEL_FFT_N];
    static int out_im[2][SNP_MODEL_FFT_N];
    int type2 = desc->dmrs_type == 2;
    int group = type2 ? (desc->port % 6) >> 1 : (desc->port >> 1) & 1;
    int positions = type2 ? 2 * desc->rb_num : 3 * desc->rb_num;
    int i;
    int antenna;

    memset(in_re, 0, sizeof(in_re));
    memset(in_im, 0, sizeof(in_im));
    for (i = 0; i < positions; i++) {
        int k = 12 * desc->rb_start + (type2 ? 6 * i + 2 * group : 4 * i + 1 + group);
        int bin = (k - SNP_MODEL_SC / 2 + SNP_MODEL_FFT_N) % SNP_MODEL_FFT_N;

        for (antenna = 0; antenna < 2; antenna++) {
            in_re[antenna][bin] = ls[i][antenna][0];
            in_im[antenna][bin] = ls[i][antenna][1];
        }
    }
    for (antenna = 0; antenna < 2; antenna++)
        snp_model_fft(1, 0, in_re[antenna], in_im[antenna], out_re[antenna], out_im[antenna]);
    snp_model_trk_profile(count, out_re[0], out_im[0], out_re[1], out_im[1]);
}

/* Tracking record of one DMRS symbol of a PDSCH job, and the LS stream of its first */
void track_top_dmrs(long long count, int bank, long long job_uid, const int *words, int cell,
                    const struct snp_model_grid_store *grid, int sym, int adv, int ramp)
{
    static long long t[MAX_DMRS][2][2];
    struct track_bank *state = &track.bank[bank & 1];
    struct snp_desc desc;
    int sc[SNP_MODEL_SC];
    int ref_bits[SNP_MODEL_SC];
    int kprime[SNP_MODEL_SC];
    int first;
    int second;
    int e_ref;
    int weight;
    int dmrs;
    int r;
    int antenna;
    long long f_re = 0;
    long long f_im = 0;
    long long x_re = 0;
    long long x_im = 0;
    int time_valid;

    snp_desc_unpack(words, &desc);
    if (desc.type != 3 || !snp_model_rs_is_dmrs_symbol(words, sym))
        return;
    first = first_estimate(&desc);
    if (first < 0)
        return;
    second = desc.dmrs_double && !((desc.dmrs_pos >> sym) & 1);
    e_ref = grid->exponent[first][0] > grid->exponent[first][1] ? grid->exponent[first][0]
                                                                 : grid->exponent[first][1];
    weight = second ? time_weight(&desc) : 1;
    if (state->job_uid != job_uid) {
        memset(state, 0, sizeof(*state));
        state->job_uid = job_uid;
    }

    /* Scaled LS values of the CDM group in stream order */
    snp_model_rs_dmrs(words, cell, sym, second, sc, ref_bits, kprime, &dmrs);
    for (r = 0; r < dmrs; r++) {
        int q_re = 1 - 2 * (ref_bits[r] & 1);
        int q_im = 1 - 2 * ((ref_bits[r] >> 1) & 1);

        for (antenna = 0; antenna < 2; antenna++) {
            long long y_re = snp_model_grid_align(grid->re[sym][sc[r]][antenna],
                                                  grid->exponent[sym][antenna], e_ref);
            long long y_im = snp_model_grid_align(grid->im[sym][sc[r]][antenna],
                                                  grid->exponent[sym][antenna], e_ref);
            long long v_re = q_re * y_re + q_im * y_im;
            long long v_im = q_re * y_im - q_im * y_re;

            t[r][antenna][0] = snp_model_sat(snp_model_rnd(weight * v_re, 2), 16);
            t[r][antenna][1] = snp_model_sat(snp_model_rnd(weight * v_im, 2), 16);
        }
    }

    /* Frequency and time sums, conj(earlier) times later */
    for (r = 0; r < dmrs; r++)
        for (antenna = 0; antenna < 2; antenna++) {
            long long b_re = t[r][antenna][0];
            long long b_im = t[r][antenna][1];

            if (r >= 2) {
                long long a_re = t[r - 2][antenna][0];
                long long a_im = t[r - 2][antenna][1];

                f_re += a_re * b_re + a_im * b_im;
                f_im += a_re * b_im - a_im * b_re;
            }
            if (state->prev_valid && r < state->prev_count) {
                long long a_re = state->prev[r][antenna][0];
                long long a_im = state->prev[r][antenna][1];

                x_re += a_re * b_re + a_im * b_im;
                x_im += a_re * b_im - a_im * b_re;
            }
        }
    time_valid = state->prev_valid;
    snp_model_trk_dmrs(count, bank, sym, (int)snp_model_sat(snp_model_rnd(f_re, 8), 32),
                       (int)snp_model_sat(snp_model_rnd(f_im, 8), 32), desc.dmrs_type == 2 ? 6 : 4,
                       time_valid, time_valid ? (int)snp_model_sat(snp_model_rnd(x_re, 8), 32) : 0,
                       time_valid ? (int)snp_model_sat(snp_model_rnd(x_im, 8), 32) : 0,
                       time_valid ? sym - state->prev_sym : 0, ramp);
    memcpy(state->prev, t, sizeof(state->prev));
    state->prev_count = dmrs;
    state->prev_sym = sym;
    state->prev_valid = 1;

    /* First estimate: after its only symbol, or after the second of its pair */
    if ((!desc.dmrs_double && sym == first) || (desc.dmrs_double && sym == first + 1)) {
        memset(state->first_ls, 0, sizeof(state->first_ls));
        first_ls(&desc, words, cell, grid, first, desc.dmrs_double, adv, e_ref, state->first_ls);
        stream_profile(count, &desc, state->first_ls);
    }
}

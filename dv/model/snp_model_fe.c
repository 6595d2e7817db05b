/* Front-end model */
#include <string.h>

#include "snp_model.h"
#include "snp_model_int.h"

#define IQ_LIMIT (1LL << 29)
#define DC_GEAR_START 6
#define DC_COUNT_MAX (1 << 14)
#define CP_SHORT 36
#define TAIL_SPAN (SNP_MODEL_FFT_N + CP_SHORT)

struct fe_config {
    int fe_cfg;
    int agc_cfg;
    int agc_limits;
    long long nco_inc;
};

struct fe_state {
    struct fe_config active;
    struct fe_config pending;
    struct fe_config staged;
    int staged_valid;

    long long dc_acc[2][2];
    int dc_count;
    long long iq_used[2][2];
    long long iq_next[2][2];
    long long phase;

    int in_symbol;
    int sym_complete;
    int sym_index;
    long long sym_last;
    int peak[2];
    long long power;
    int sym_gain;

    /* A symbol cut short by the next boundary, measured over TAIL_SPAN samples */
    int tail_active;
    int tail_index;
    int tail_gain;
    long long tail_last;
    int tail_peak[2];

    long long sample;
    int gain_adc;
    int gain_drive;
    int change_pending;
    int change_value;
    int change_wait_tick;
    long long change_land;
    long long change_drive;
    long long next_start;
    int gain_hold;
    int level;
};

static struct fe_state fe;

static int field(int word, int lsb, int width)
{
    return SNP_FIELD(word, lsb, width);
}

int snp_model_fe_reset(void)
{
    memset(&fe, 0, sizeof(fe));

    /* AGC_LIMITS.MAX resets to 31 */
    fe.active.agc_limits = 31 << 8;
    fe.pending.agc_limits = 31 << 8;
    return SNP_MODEL_OK;
}

int snp_model_fe_config(int immediate, int fe_cfg, int agc_cfg, int agc_limits,
                        int nco_inc)
{
    fe.pending.fe_cfg = fe_cfg;
    fe.pending.agc_cfg = agc_cfg;
    fe.pending.agc_limits = agc_limits;
    fe.pending.nco_inc = (long long)(unsigned)nco_inc;
    if (immediate) {
        fe.active = fe.pending;
        fe.staged_valid = 0;
    }
    return SNP_MODEL_OK;
}

long long snp_model_fe_phase(void)
{
    return fe.phase;
}

int snp_model_fe_shift(int peak)
{
    int m;

    if (peak <= 0)
        return 15;
    m = snp_leading_one((unsigned long long)peak);
    return m >= 14 ? 0 : 14 - m;
}

static int agc_level(long long power)
{
    int m;

    if (power < 2)
        return 0;
    m = snp_leading_one((unsigned long long)power);
    return 2 * m + (int)((power >> (m - 1)) & 1);
}

static int clamp_int(int x, int low, int high)
{
    if (x < low)
        return low;
    if (x > high)
        return high;
    return x;
}

static long long clamp_wide(long long x)
{
    if (x > IQ_LIMIT)
        return IQ_LIMIT;
    if (x < -IQ_LIMIT)
        return -IQ_LIMIT;
    return x;
}

/*
 * Shift of the DC loop for the next sample: the bit length of the samples
 * taken since DC removal was turned on, at least DC_GEAR_START and at most
 * DC_SHIFT
 */
static int dc_shift(void)
{
    int shift = field(fe.active.fe_cfg, 0, 4);
    int gear = 0;

    while (gear < 15 && (fe.dc_count >> gear) != 0)
        gear++;
    if (gear < DC_GEAR_START)
        gear = DC_GEAR_START;
    return shift < gear ? shift : gear;
}

static void dc_removal(int antenna, int component, int shift, long long x, long long *y)
{
    long long *acc = &fe.dc_acc[antenna][component];

    if (shift == 0) {
        *acc = 0;
        *y = x;
        return;
    }
    *y = snp_model_sat(x - snp_model_rnd(*acc, 12), 16);
    *acc = snp_wrap32(*acc + snp_asr(x * 4096 - *acc, shift));
}

/*
 * DC estimates after a gain step of 4q + r steps, multiplied by
 * round(2^14 2^(r/4)) and shifted right by 14 - q with rounding
 */
static void dc_scale(int step)
{
    static const long long factor[4] = {16384, 19484, 23170, 27554};
    int shift = 14 - snp_asr(step, 2);
    long long limit = 1LL << 31;
    int antenna;
    int component;

    for (antenna = 0; antenna < 2; antenna++)
        for (component = 0; component < 2; component++) {
            long long *acc = &fe.dc_acc[antenna][component];
            long long scaled = snp_model_rnd(*acc * factor[step & 3], shift);

            if (scaled > limit - 1)
                scaled = limit - 1;
            if (scaled < -limit)
                scaled = -limit;
            *acc = scaled;
        }
}

/* IQ correction, one coefficient per antenna */
static void iq_correction(int antenna, long long y[2], long long z[2])
{
    int step = field(fe.active.fe_cfg, 4, 5);
    int enable = field(fe.active.fe_cfg, 9, 1);
    int freeze = field(fe.active.fe_cfg, 10, 1);
    long long *used = fe.iq_used[antenna];
    long long *next = fe.iq_next[antenna];
    long long wr = snp_asr(used[0], 15);
    long long wi = snp_asr(used[1], 15);
    long long acc_re = next[0];
    long long acc_im = next[1];

    z[0] = snp_model_sat(y[0] + snp_model_rnd(wr * y[0] + wi * y[1], 15), 16);
    z[1] = snp_model_sat(y[1] + snp_model_rnd(wi * y[0] - wr * y[1], 15), 16);

    if (!enable) {
        used[0] = used[1] = next[0] = next[1] = 0;
        return;
    }
    if (!freeze) {
        acc_re = clamp_wide(acc_re - snp_asr(z[0] * z[0] - z[1] * z[1], step));
        acc_im = clamp_wide(acc_im - snp_asr(2 * z[0] * z[1], step));
    }

    /* Product of sample n is used from sample n + 2 on */
    used[0] = next[0];
    used[1] = next[1];
    next[0] = acc_re;
    next[1] = acc_im;
}

static void derotate(long long z[2][2], long long v[2][2])
{
    int p = snp_phase_index(fe.phase);
    long long c = snp_model_cos(p);
    long long s = snp_model_sin(p);
    int antenna;

    for (antenna = 0; antenna < 2; antenna++) {
        long long zr = z[antenna][0];
        long long zi = z[antenna][1];

        v[antenna][0] = snp_model_sat(snp_model_rnd(zr * c + zi * s, 15), 16);
        v[antenna][1] = snp_model_sat(snp_model_rnd(zi * c - zr * s, 15), 16);
    }
}

static int magnitude(long long x)
{
    long long a = x < 0 ? -x : x;

    return (int)(a > 32767 ? 32767 : a);
}

/* Decide at the end of a symbol with no change pending */
static void agc_decide(void)
{
    int target = field(fe.active.agc_cfg, 16, 6);
    int hyst = field(fe.active.agc_cfg, 24, 4);
    int gain_min = field(fe.active.agc_limits, 0, 5);
    int gain_max = field(fe.active.agc_limits, 8, 5);
    int error = target - fe.level;
    int next;

    if (fe.change_pending)
        return;
    if (field(fe.active.agc_cfg, 0, 1)) {
        if (error <= hyst && error >= -hyst)
            return;
        next = clamp_int(fe.gain_adc + error, gain_min, gain_max);
    } else {
        next = field(fe.active.agc_cfg, 8, 5);
    }
    if (next == fe.gain_adc)
        return;

    /* Land on the first sample of the symbol after the next one */
    fe.change_pending = 1;
    fe.change_value = next;
    fe.change_wait_tick = 1;
}

int snp_model_fe_sample(const int *adc, int sym_start, int sym, int sym_len,
                        int boundary, int *out)
{
    int latency;
    long long y[2][2];
    long long z[2][2];
    long long v[2][2];
    int antenna;
    int component;
    int k;
    int step = 0;
    int shift;

    for (k = 0; k < SNP_MODEL_FE_OUT_WORDS; k++)
        out[k] = 0;

    /* Apply fields committed at the previous boundary */
    if (fe.staged_valid) {
        fe.active.fe_cfg = fe.staged.fe_cfg;
        fe.active.agc_cfg = fe.staged.agc_cfg;
        fe.active.agc_limits = fe.staged.agc_limits;
        fe.staged_valid = 0;
    }

    /* Commit at the boundary, the increment for the step out of this sample */
    if (boundary) {
        fe.active.nco_inc = fe.pending.nco_inc;
        fe.staged = fe.pending;
        fe.staged_valid = 1;
    }
    latency = field(fe.active.agc_limits, 16, 8);

    /* Start a symbol, ignoring a start of zero length */
    if (sym_start && sym_len <= 0)
        sym_start = 0;
    if (sym_start && sym_len < TAIL_SPAN) {
        fe.in_symbol = 0;
        fe.tail_active = 1;
        fe.tail_index = sym & 15;
        fe.tail_last = fe.sample + TAIL_SPAN - 1;
        fe.tail_peak[0] = 0;
        fe.tail_peak[1] = 0;
    } else if (sym_start) {
        fe.in_symbol = 1;
        fe.sym_complete = 1;
        fe.sym_index = sym & 15;
        fe.sym_last = fe.sample + sym_len - 1;
        fe.peak[0] = 0;
        fe.peak[1] = 0;
        fe.power = 0;
    }
    if (sym_start) {
        fe.next_start = fe.sample + sym_len;
        /*
         * A latency within three samples of this symbol's length lands a
         * symbol later. So does a symbol shorter than TAIL_SPAN, whose FFT
         * window runs past its end.
         */
        if (fe.change_pending && fe.change_wait_tick && sym_len >= TAIL_SPAN &&
            latency < sym_len - 3) {
            fe.change_wait_tick = 0;
            fe.change_land = fe.next_start;
            fe.change_drive = fe.change_land - latency;
        }
    }

    /* A drive sample under the gain hold of a search sends the change to a later start */
    if (fe.change_pending && !fe.change_wait_tick && fe.gain_hold &&
        fe.sample == fe.change_drive - 1)
        fe.change_wait_tick = 1;

    /* Drive a gain change to the transceiver, before it lands when the latency is zero */
    if (fe.change_pending && !fe.change_wait_tick && fe.sample == fe.change_drive)
        fe.gain_drive = fe.change_value;

    /* Land a gain change on the first taken sample at or after its target */
    if (fe.change_pending && !fe.change_wait_tick && fe.sample >= fe.change_land) {
        step = fe.change_value - fe.gain_adc;
        fe.gain_adc = fe.change_value;
        fe.change_pending = 0;
    }
    if (sym_start && sym_len < TAIL_SPAN)
        fe.tail_gain = fe.gain_adc;
    else if (sym_start)
        fe.sym_gain = fe.gain_adc;

    /* Scale and remove DC */
    shift = dc_shift();
    for (antenna = 0; antenna < 2; antenna++)
        for (component = 0; component < 2; component++)
            dc_removal(antenna, component, shift,
                       (long long)snp_sext(adc[2 * antenna + component], 12) * 16,
                       &y[antenna][component]);
    if (shift == 0)
        fe.dc_count = 0;
    else if (fe.dc_count < DC_COUNT_MAX)
        fe.dc_count++;
    if (step != 0)
        dc_scale(step);

    for (antenna = 0; antenna < 2; antenna++)
        iq_correction(antenna, y[antenna], z[antenna]);
    derotate(z, v);

    /* Advance the NCO with the increment in force after this sample */
    fe.phase = (fe.phase + fe.active.nco_inc) & 0xFFFFFFFFLL;

    for (antenna = 0; antenna < 2; antenna++) {
        out[SNP_MODEL_FE_PSS_A0_I + 2 * antenna] = (int)z[antenna][0];
        out[SNP_MODEL_FE_PSS_A0_Q + 2 * antenna] = (int)z[antenna][1];
        out[SNP_MODEL_FE_BUF_A0_I + 2 * antenna] = (int)v[antenna][0];
        out[SNP_MODEL_FE_BUF_A0_Q + 2 * antenna] = (int)v[antenna][1];
    }

    /* Measure peak and power of the symbol, and the peaks of a cut symbol */
    if (fe.tail_active) {
        for (antenna = 0; antenna < 2; antenna++) {
            int peak = magnitude(v[antenna][0]);

            if (magnitude(v[antenna][1]) > peak)
                peak = magnitude(v[antenna][1]);
            if (peak > fe.tail_peak[antenna])
                fe.tail_peak[antenna] = peak;
        }
    }
    if (fe.in_symbol) {
        for (antenna = 0; antenna < 2; antenna++) {
            int peak = magnitude(v[antenna][0]);

            if (magnitude(v[antenna][1]) > peak)
                peak = magnitude(v[antenna][1]);
            if (peak > fe.peak[antenna])
                fe.peak[antenna] = peak;
            for (component = 0; component < 2; component++) {
                long long scaled = snp_asr(z[antenna][component], 8);

                fe.power += scaled * scaled;
            }
        }
    }

    /* Close the symbol, measured only when every one of its samples was taken */
    if (fe.in_symbol && fe.sample == fe.sym_last && !fe.sym_complete)
        fe.in_symbol = 0;
    if (fe.in_symbol && fe.sample == fe.sym_last) {
        fe.level = agc_level(fe.power);
        out[SNP_MODEL_FE_SYM_VALID] = 1;
        out[SNP_MODEL_FE_SYM_INDEX] = fe.sym_index;
        out[SNP_MODEL_FE_SYM_GAIN] = fe.sym_gain;
        out[SNP_MODEL_FE_SYM_SHIFT0] = snp_model_fe_shift(fe.peak[0]);
        out[SNP_MODEL_FE_SYM_SHIFT1] = snp_model_fe_shift(fe.peak[1]);
        fe.in_symbol = 0;
        agc_decide();
    }

    /* Close a cut symbol with a record and no AGC decision, after any other record */
    if (fe.tail_active && fe.sample == fe.tail_last) {
        if (!out[SNP_MODEL_FE_SYM_VALID]) {
            out[SNP_MODEL_FE_SYM_VALID] = 1;
            out[SNP_MODEL_FE_SYM_INDEX] = fe.tail_index;
            out[SNP_MODEL_FE_SYM_GAIN] = fe.tail_gain;
            out[SNP_MODEL_FE_SYM_SHIFT0] = snp_model_fe_shift(fe.tail_peak[0]);
            out[SNP_MODEL_FE_SYM_SHIFT1] = snp_model_fe_shift(fe.tail_peak[1]);
        }
        fe.tail_active = 0;
    }

    out[SNP_MODEL_FE_GAIN] = fe.gain_drive;
    out[SNP_MODEL_FE_AGC_LEVEL] = fe.level;
    fe.sample++;
    return SNP_MODEL_OK;
}

/*
 * Sample that snp_fe did not take. The phase steps by the increment in force
 * and the sample still counts in the symbol timing and the gain change times,
 * but the loops, the measurement and the outputs stand still.
 */
int snp_model_fe_skip(int sym_start, int sym_len, int boundary, int *out)
{
    int k;

    for (k = 0; k < SNP_MODEL_FE_OUT_WORDS; k++)
        out[k] = 0;

    /* Fields committed at a boundary apply from the next taken sample */
    if (fe.staged_valid) {
        fe.active.fe_cfg = fe.staged.fe_cfg;
        fe.active.agc_cfg = fe.staged.agc_cfg;
        fe.active.agc_limits = fe.staged.agc_limits;
        fe.staged_valid = 0;
    }
    if (boundary) {
        fe.active.nco_inc = fe.pending.nco_inc;
        fe.staged = fe.pending;
        fe.staged_valid = 1;
    }

    /* An untaken start opens no symbol, and an open symbol loses its measurement */
    fe.tail_active = 0;
    if (sym_start && sym_len > 0) {
        fe.in_symbol = 0;
    } else if (fe.in_symbol) {
        fe.sym_complete = 0;
        if (fe.sample == fe.sym_last)
            fe.in_symbol = 0;
    }

    /* An untaken drive sample sends the change to a later start */
    if (fe.change_pending && !fe.change_wait_tick) {
        if (fe.sample == fe.change_drive - 1)
            fe.change_wait_tick = 1;
        else if (fe.sample == fe.change_drive)
            fe.gain_drive = fe.change_value;
    }

    fe.phase = (fe.phase + fe.active.nco_inc) & 0xFFFFFFFFLL;
    out[SNP_MODEL_FE_GAIN] = fe.gain_drive;
    out[SNP_MODEL_FE_AGC_LEVEL] = fe.level;
    fe.sample++;
    return SNP_MODEL_OK;
}

/* Gain hold of a search for the next sample */
int snp_model_fe_gain_hold(int hold)
{
    fe.gain_hold = hold != 0;
    return SNP_MODEL_OK;
}

/* A decided gain change that has not landed */
int snp_model_fe_change_pending(void)
{
    return fe.change_pending;
}

/* Word at the strobe of the next sample */
int snp_model_fe_gain_next(void)
{
    if (fe.change_pending && !fe.change_wait_tick && fe.sample == fe.change_drive)
        return fe.change_value;
    return fe.gain_drive;
}

/* Soft reset: the open symbol gives no record and no decision */
void snp_fe_abandon_symbol(void)
{
    fe.in_symbol = 0;
    fe.tail_active = 0;
}

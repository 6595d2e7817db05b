/* Reference model self-test */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"

#define N SNP_MODEL_FFT_N

static int failures;
static int checks;

static void check(int condition, const char *what)
{
    checks++;
    if (!condition) {
        failures++;
        printf("  FAIL %s\n", what);
    }
}

static unsigned long long rng_state = 0x2545F4914F6CDD1DULL;

static int random_int(int low, int high)
{
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return low + (int)(rng_state % (unsigned long long)(high - low + 1));
}

/* Delta, DC, tone and saturation cases, results worked by hand */
static void test_fft_exact(void)
{
    int in_re[N] = {0};
    int in_im[N] = {0};
    int out_re[N];
    int out_im[N];
    int all_ok = 1;
    int shift;
    int k;

    printf("fft: delta, DC, tone and output shift\n");

    /* Delta of 8192 shifted once leaves 16384 / 32 in every bin, bound 32768 */
    in_re[0] = 8192;
    shift = snp_model_fft(0, 1, in_re, in_im, out_re, out_im);
    check(shift == 0, "delta needs no output shift");
    for (k = 0; k < N; k++)
        all_ok &= out_re[k] == 512 && out_im[k] == 0;
    check(all_ok, "delta gives 512 in every bin");

    /* Imaginary delta through the inverse */
    in_re[0] = 0;
    in_im[0] = -2048;
    shift = snp_model_fft(1, 3, in_re, in_im, out_re, out_im);
    all_ok = shift == 0;
    for (k = 0; k < N; k++)
        all_ok &= out_re[k] == 0 && out_im[k] == -512;
    check(all_ok, "inverse delta with shift code 3 gives -512j");

    /* DC of (100, -100) shifted by 5 is (3200, -3200): B = 512 * 9600 needs s = 2 */
    for (k = 0; k < N; k++) {
        in_re[k] = 100;
        in_im[k] = -100;
    }
    shift = snp_model_fft(0, 5, in_re, in_im, out_re, out_im);
    all_ok = shift == 2 && out_re[0] == 12800 && out_im[0] == -12800;
    for (k = 1; k < N; k++)
        all_ok &= out_re[k] == 0 && out_im[k] == 0;
    check(all_ok, "DC gives 51200 / 4 in bin 0 and zero elsewhere");
    check(snp_model_fft_exponent(5, shift) == 2, "exponent 5 - u + s");

    /* Full-scale DC on both components reaches the largest shift */
    for (k = 0; k < N; k++) {
        in_re[k] = 32767;
        in_im[k] = 32767;
    }
    shift = snp_model_fft(0, 0, in_re, in_im, out_re, out_im);
    check(shift == 5, "full-scale DC gives the output shift 5");
    check(out_re[0] == 16384 && out_im[0] == 16384, "full-scale DC stays below 2^15");

    /* Input clamp after the shift, symmetric at 32767, halved five times half up */
    for (k = 0; k < N; k++) {
        in_re[k] = k == 0 ? -20000 : 0;
        in_im[k] = 0;
    }
    shift = snp_model_fft(0, 2, in_re, in_im, out_re, out_im);
    check(shift == 0 && out_re[7] == -1023 && out_im[7] == 0, "shifted input clamps to -32767");

    /* The bound rule at its edges */
    check(snp_model_fft_out_shift(511LL * 4096 - 1) == 0 && snp_model_fft_out_shift(511LL * 4096) == 1,
          "output shift threshold 511 * 2^12");
    check(snp_model_fft_out_shift(511LL * 65536) == 5, "output shift saturates at 5");
    check(snp_model_rne(6, 2) == 2 && snp_model_rne(10, 2) == 2 && snp_model_rne(14, 2) == 4 &&
              snp_model_rne(-6, 2) == -2 && snp_model_rne(-10, 2) == -2 && snp_model_rne(7, 1) == 4,
          "round half to even");

    check(snp_model_fft_bitrev(1) == 256 && snp_model_fft_bitrev(3) == 384 &&
              snp_model_fft_bitrev(511) == 511 && snp_model_fft_bitrev(0x0F0) == 0x01E,
          "bit reversal of the output position");
    check(!snp_model_fft_overrun(1000, 2536) && snp_model_fft_overrun(1000, 2537),
          "overrun past 1,536 samples");
}

/*
 * Error model of the fixed-point transform against DFT / 32, per component,
 * with the output scaled back by 2^s. A halving stage rounds half up, so it
 * leaves 0 or 1/2: a bias of 1/4 and a variance of 1/16. Behind the stage that
 * halves span M the graph is a set of DFTs of M/2 points scaled by 2/M, which
 * has unit power gain and sends a constant bias into the first bin of each
 * block with gain 16, 8, 4, 2 and 1 for the five halving stages. Bin 0
 * therefore carries a bias of 31/4 in each component, and the bins sum to
 * 992/4. A twiddle rounding has variance 1/12 at power gain 1/2, twiddle
 * quantization adds 2^-28 / 12 of the node power four times at gain 1/2, and
 * the output rounding to even adds 4^s / 12 without bias.
 */
#define HALVING_BIAS 0.25
#define BIN0_BIAS (31.0 * HALVING_BIAS)
#define BIN_SUM_BIAS (992.0 * HALVING_BIAS)
#define BIAS_BOUND (31.0 * HALVING_BIAS * 1.41421356)

static double random_mse(double input_power, int out_shift)
{
    return 5.0 * 0.0625 + 4.0 * 0.5 / 12.0 + 4.0 * 0.5 * input_power / 12.0 / 268435456.0 +
           (double)(1 << (2 * out_shift)) / 12.0;
}

static void compare_with_dft(int inverse, int shift, int amplitude, int trials)
{
    static double errors[64][2][N];
    int in_re[N];
    int in_im[N];
    int out_re[N];
    int out_im[N];
    double x_re[N];
    double x_im[N];
    double ref_re[N];
    double ref_im[N];
    double bias[2][N];
    double residual_sum = 0.0;
    double input_power = 0.0;
    double bin_sum[2] = {0.0, 0.0};
    double worst = 0.0;
    double rms;
    double model;
    int out_shift = 0;
    int trial;
    int part;
    int k;

    for (trial = 0; trial < trials; trial++) {
        int status;

        for (k = 0; k < N; k++) {
            in_re[k] = random_int(-amplitude, amplitude) >> shift;
            in_im[k] = random_int(-amplitude, amplitude) >> shift;
            x_re[k] = (double)in_re[k] * (1 << shift);
            x_im[k] = (double)in_im[k] * (1 << shift);
            input_power += x_re[k] * x_re[k] + x_im[k] * x_im[k];
        }
        status = snp_model_fft(inverse, shift, in_re, in_im, out_re, out_im);
        check(status >= 0, "no internal overflow");
        if (trial == 0)
            out_shift = status;
        check(status == out_shift, "one output shift for inputs of one level");
        snp_model_dft(inverse, x_re, x_im, ref_re, ref_im);
        for (k = 0; k < N; k++) {
            errors[trial][0][k] = out_re[k] * (double)(1 << out_shift) - ref_re[k] / 32.0;
            errors[trial][1][k] = out_im[k] * (double)(1 << out_shift) - ref_im[k] / 32.0;
            if (fabs(errors[trial][0][k]) > worst)
                worst = fabs(errors[trial][0][k]);
            if (fabs(errors[trial][1][k]) > worst)
                worst = fabs(errors[trial][1][k]);
        }
    }
    input_power /= (double)trials * N;

    /* Split each bin into its mean and the residual */
    for (part = 0; part < 2; part++) {
        for (k = 0; k < N; k++) {
            bias[part][k] = 0.0;
            for (trial = 0; trial < trials; trial++)
                bias[part][k] += errors[trial][part][k] / trials;
            bin_sum[part] += bias[part][k];
            for (trial = 0; trial < trials; trial++) {
                double residual = errors[trial][part][k] - bias[part][k];

                residual_sum += residual * residual;
            }
        }
    }
    rms = sqrt(residual_sum / (2.0 * (trials - 1) * N));
    model = sqrt(random_mse(input_power, out_shift));
    printf("  %s shift %d, output shift %d: bin 0 bias %.2f %.2f (model %.2f), "
           "bin sum %.1f %.1f (model %.1f)\n",
           inverse ? "inverse" : "forward", shift, out_shift, bias[0][0], bias[1][0], BIN0_BIAS,
           bin_sum[0], bin_sum[1], BIN_SUM_BIAS);
    printf("  %s shift %d, output shift %d: residual rms %.3f LSB (model %.3f), "
           "max error %.2f LSB\n",
           inverse ? "inverse" : "forward", shift, out_shift, rms, model, worst);

    /* Inputs that are multiples of 2^shift make the first halvings exact */
    if (shift == 0 && out_shift == 0) {
        check(fabs(bias[0][0] - BIN0_BIAS) < 1.0 && fabs(bias[1][0] - BIN0_BIAS) < 1.0,
              "bin 0 bias");
        check(fabs(bin_sum[0] - BIN_SUM_BIAS) < 8.0 && fabs(bin_sum[1] - BIN_SUM_BIAS) < 8.0,
              "sum of bin biases");
    }
    check(rms < 1.2 * model && rms > 0.8 * model, "residual rms within 20 % of the model");
    check(worst < BIAS_BOUND + 6.0 * model, "max error within the bias bound and 6 rms");
}

static void test_fft_random(void)
{
    printf("fft: random input against the double-precision DFT\n");
    compare_with_dft(0, 0, 2000, 40);
    compare_with_dft(1, 0, 2000, 40);
    compare_with_dft(0, 0, 16000, 40);
    compare_with_dft(0, 3, 16000, 40);
}

/*
 * Forward with shift code u1 then inverse with u2 returns the input times
 * 2^g, g = u1 + u2 - s1 - s2 - 1, from the two output shifts. The forward
 * error at its output scale reaches the result with power gain
 * 512 (2^(u2 - s2) / 32)^2, and the inverse adds its own error, at most
 * 1.5 LSB squared per component with the bias included, plus its output
 * rounding of 4^s2 / 12. The two norms add at worst.
 */
static void test_fft_round_trip(void)
{
    int in_re[N];
    int in_im[N];
    int mid_re[N];
    int mid_im[N];
    int out_re[N];
    int out_im[N];
    double x_re[N];
    double x_im[N];
    double ref_re[N];
    double ref_im[N];
    double forward_sum = 0.0;
    double trip_sum = 0.0;
    double forward_mse;
    double trip_mse;
    double gain;
    double bound;
    int trials = 10;
    int same = 1;
    int first = 0;
    int second = 0;
    int trial;
    int k;

    printf("fft: forward then inverse\n");
    for (trial = 0; trial < trials; trial++) {
        int s1;
        int s2;
        double scale;

        for (k = 0; k < N; k++) {
            in_re[k] = random_int(-4000, 4000);
            in_im[k] = random_int(-4000, 4000);
            x_re[k] = in_re[k] * 2.0;
            x_im[k] = in_im[k] * 2.0;
        }
        s1 = snp_model_fft(0, 1, in_re, in_im, mid_re, mid_im);
        s2 = snp_model_fft(1, 2, mid_re, mid_im, out_re, out_im);
        if (trial == 0) {
            first = s1;
            second = s2;
        }
        same &= s1 == first && s2 == second;
        snp_model_dft(0, x_re, x_im, ref_re, ref_im);
        scale = 1.0 / (32.0 * (1 << s1));
        for (k = 0; k < N; k++) {
            double forward_re = mid_re[k] - ref_re[k] * scale;
            double forward_im = mid_im[k] - ref_im[k] * scale;
            double expect = pow(2.0, 1 + 2 - s1 - s2 - 1);
            double trip_re = out_re[k] - in_re[k] * expect;
            double trip_im = out_im[k] - in_im[k] * expect;

            forward_sum += forward_re * forward_re + forward_im * forward_im;
            trip_sum += trip_re * trip_re + trip_im * trip_im;
        }
    }
    check(same && first >= 0 && second >= 0, "one pair of output shifts for every trial");
    forward_mse = forward_sum / (2.0 * trials * N);
    trip_mse = trip_sum / (2.0 * trials * N);
    gain = 512.0 * pow(pow(2.0, 2 - second) / 32.0, 2.0);
    bound = sqrt(gain * forward_mse) + sqrt(1.5 + (double)(1 << (2 * second)) / 12.0);
    bound *= bound;
    printf("  output shifts %d and %d, forward mse %.3f LSB^2, round trip mse %.3f LSB^2 "
           "(bound %.3f)\n", first, second, forward_mse, trip_mse, bound);
    check(trip_mse < bound, "round trip error energy");
}

/* Tone at the NCO frequency comes out with a continuous phase */
static void test_fe_nco(void)
{
    const double pi = 3.14159265358979323846;
    int increments[2] = {0x01000000, -0x02800000};
    int adc[4];
    int out[SNP_MODEL_FE_OUT_WORDS];
    double tone_phase = 0.0;
    double previous = 0.0;
    double worst_step = 0.0;
    long long expected_phase = 0;
    int phase_ok = 1;
    int n;

    printf("fe: NCO phase continuity across an increment change\n");
    snp_model_fe_reset();
    snp_model_fe_config(1, 0, 0, 31 << 8, increments[0]);
    snp_model_fe_config(0, 0, 0, 31 << 8, increments[1]);

    for (n = 0; n < 3000; n++) {
        int boundary = n == 1500;
        int increment = n >= 1500 ? increments[1] : increments[0];
        double angle;
        double step;

        check(snp_model_fe_phase() == expected_phase, "phase accumulator");
        if (snp_model_fe_phase() != expected_phase)
            phase_ok = 0;

        adc[0] = (int)lround(1500.0 * cos(tone_phase));
        adc[1] = (int)lround(1500.0 * sin(tone_phase));
        adc[2] = adc[0];
        adc[3] = adc[1];
        snp_model_fe_sample(adc, 0, 0, 0, boundary, out);

        /* The step from b to b + 1 is the first with the new increment */
        expected_phase = (expected_phase + (long long)(unsigned)increment) & 0xFFFFFFFFLL;
        tone_phase += 2.0 * pi * increment / 4294967296.0;

        angle = atan2(out[SNP_MODEL_FE_BUF_A0_Q], out[SNP_MODEL_FE_BUF_A0_I]);
        step = fabs(remainder(angle - previous, 2.0 * pi));
        if (n > 0 && step > worst_step)
            worst_step = step;
        previous = angle;
    }
    printf("  largest sample-to-sample phase step %.5f rad\n", worst_step);
    check(phase_ok, "accumulator follows the committed increment");

    /* Table step pi/512 plus ADC quantization on both sides */
    check(worst_step < 2.0 * (pi / 1024.0 + 1.0 / 1500.0), "derotated phase stays continuous");
}

/* Records and gain words of a symbol stream with a span of untaken samples */
static void fe_skip_run(long long skip_first, long long skip_end, int *record_gain, int *gain_seen)
{
    int adc[4] = {400, -300, 250, 120};
    int out[SNP_MODEL_FE_OUT_WORDS];
    long long n;

    snp_model_fe_reset();
    snp_model_fe_config(1, 0, 5 << 8, (31 << 8) | (10 << 16), 0);
    for (n = 0; n < 8; n++)
        record_gain[n] = -1;
    for (n = 0; n < 4416; n++) {
        int start = n % 552 == 0;

        gain_seen[n] = snp_model_fe_gain_next();
        if (n >= skip_first && n < skip_end)
            snp_model_fe_skip(start, 552, 0, out);
        else
            snp_model_fe_sample(adc, start, (int)(n / 552), 552, 0, out);
        if (out[SNP_MODEL_FE_SYM_VALID])
            record_gain[n / 552] = out[SNP_MODEL_FE_SYM_GAIN];
    }
}

/* Untaken samples: the NCO phase moves, the loops and the measurement stand still */
static void test_fe_skip(void)
{
    static int reference[3000][SNP_MODEL_FE_OUT_WORDS];
    static int gain_seen[4416];
    int record_gain[8];
    int fe_cfg = 10 | (12 << 4) | (1 << 9);
    int adc[4];
    int out[SNP_MODEL_FE_OUT_WORDS];
    long long expected_phase = 0;
    int same = 1;
    int pass;
    int n;
    int k;

    printf("fe: untaken samples\n");

    /* DC and IQ loops hold over untaken samples */
    for (pass = 0; pass < 2; pass++) {
        int taken = 0;

        snp_model_fe_reset();
        snp_model_fe_config(1, fe_cfg, 0, 31 << 8, 0);
        for (n = 0; n < 3000; n++) {
            if (n >= 1000 && n < 1600) {
                if (pass == 1)
                    snp_model_fe_skip(0, 0, 0, out);
                continue;
            }
            adc[0] = 300 + (int)lround(700.0 * cos(0.01 * n));
            adc[1] = -200 + (int)lround(500.0 * sin(0.01 * n + 0.2));
            adc[2] = adc[1] + 40;
            adc[3] = adc[0] - 25;
            snp_model_fe_sample(adc, 0, 0, 0, 0, out);
            for (k = 0; k < SNP_MODEL_FE_OUT_WORDS; k++) {
                if (pass == 0)
                    reference[taken][k] = out[k];
                else if (reference[taken][k] != out[k])
                    same = 0;
            }
            taken++;
        }
    }
    check(same, "DC and IQ loops hold over untaken samples");

    /* Phase over a skipped span with an increment commit inside it */
    snp_model_fe_reset();
    snp_model_fe_config(1, 0, 0, 31 << 8, 0x01000000);
    snp_model_fe_config(0, 0, 0, 31 << 8, -0x02800000);
    for (n = 0; n < 2000; n++) {
        int boundary = n == 1200;

        if (n >= 1000 && n < 1500) {
            snp_model_fe_skip(0, 0, boundary, out);
        } else {
            adc[0] = adc[1] = adc[2] = adc[3] = 100;
            snp_model_fe_sample(adc, 0, 0, 0, boundary, out);
        }
        expected_phase = (expected_phase + (n >= 1200 ? (long long)(unsigned)-0x02800000
                                                        : 0x01000000)) & 0xFFFFFFFFLL;
    }
    check(snp_model_fe_phase() == expected_phase,
          "phase advances by the increment in force over untaken samples");

    /* Manual gain 5, latency 10: decided at 551, driven at sample 1093 for the start at 1104 */
    fe_skip_run(-1, -1, record_gain, gain_seen);
    check(gain_seen[1093] == 0 && gain_seen[1094] == 5, "gain word at the strobe of c - L");
    check(record_gain[1] == 0 && record_gain[2] == 5, "change lands on the start at 1104");

    /* Drive sample untaken: symbol 1 gives no record and the change moves to the start at 1656 */
    fe_skip_run(1093, 1094, record_gain, gain_seen);
    check(record_gain[1] == -1, "a symbol with an untaken sample gives no record");
    check(gain_seen[1094] == 0 && gain_seen[1645] == 0 && gain_seen[1646] == 5,
          "untaken drive sample moves the change to the next start");
    check(record_gain[2] == 0 && record_gain[3] == 5, "change lands on the start at 1656");

    /* Target start untaken: landing on the next taken sample, the untaken start opens no symbol */
    fe_skip_run(1100, 1111, record_gain, gain_seen);
    check(gain_seen[1094] == 5, "change driven before its untaken target");
    check(record_gain[1] == -1 && record_gain[2] == -1, "no record for symbols with untaken samples");
    check(record_gain[3] == 5, "next symbol has the landed gain");
}

static void test_fe_shift(void)
{
    printf("fe: FFT input shift from the symbol peak\n");
    check(snp_model_fe_shift(0) == 15, "zero peak gives 15");
    check(snp_model_fe_shift(1) == 14, "peak 1 gives 14");
    check(snp_model_fe_shift(8191) == 2, "peak 8191 gives 2");
    check(snp_model_fe_shift(16384) == 0, "peak 16384 gives 0");
    check(snp_model_fe_shift(32767) == 0, "peak 32767 gives 0");
}

/* Gold sequence straight from the definition, one array per register */
static int gold_reference(unsigned c_init, int n)
{
    static unsigned char x1[1600 + 4096 + 31];
    static unsigned char x2[1600 + 4096 + 31];
    int i;

    for (i = 0; i < 31; i++) {
        x1[i] = i == 0;
        x2[i] = (c_init >> i) & 1u;
    }
    for (i = 0; i < 1600 + n; i++) {
        x1[i + 31] = (x1[i + 3] + x1[i]) % 2;
        x2[i + 31] = (x2[i + 3] + x2[i + 2] + x2[i + 1] + x2[i]) % 2;
    }
    return (x1[n + 1600] + x2[n + 1600]) % 2;
}

static void test_gold(void)
{
    static const unsigned known[4][3] = {
        {0x00000000u, 0x5e485840u, 0x6ac0a9a4u},
        {0x00000001u, 0x2ec0c140u, 0x47bf59d4u},
        {0x00012345u, 0xde5eea6bu, 0x92cde15cu},
        {0x7fffffffu, 0x71cfd0bfu, 0x71ea0674u}};
    int row;
    int trial;

    printf("rs: Gold sequence\n");
    for (row = 0; row < 4; row++) {
        unsigned first = (unsigned)snp_model_rs_gold_word((int)known[row][0], 0);
        unsigned second = (unsigned)snp_model_rs_gold_word((int)known[row][0], 32);

        printf("  c_init 0x%08x: c(0..31) 0x%08x c(32..63) 0x%08x\n", known[row][0], first,
               second);
        check(first == known[row][1] && second == known[row][2], "first 64 bits");
    }
    for (trial = 0; trial < 20; trial++) {
        unsigned c_init = (unsigned)random_int(0, 0x7FFFFFFF);
        int n = random_int(0, 4000);
        unsigned word = (unsigned)snp_model_rs_gold_word((int)c_init, n);
        int bit;
        int ok = 1;

        for (bit = 0; bit < 32; bit++)
            ok &= (int)((word >> bit) & 1u) == gold_reference(c_init, n + bit);
        check(ok, "word matches the definition");
    }
}

static void test_rs_lists(void)
{
    int desc[6] = {0};
    int sc[SNP_MODEL_SC];
    int ref_bits[SNP_MODEL_SC];
    int kprime[SNP_MODEL_SC];
    int count;
    int data_count;

    printf("rs: DMRS and data RE lists\n");

    /* PDSCH, type 1, ports 0 and 1, DMRS on symbol 2, CDM groups 1, 25 RB */
    desc[0] = 3 | (1 << 10) | (0 << 18) | (14 << 22);
    desc[3] = (0 << 14) | (25 << 19) | (1 << 26);
    desc[4] = 1 | (1 << (17 + 2));
    snp_model_rs_dmrs(desc, 0, 2, 0, sc, ref_bits, kprime, &count);
    check(count == 150 && sc[0] == 0 && sc[1] == 2 && sc[149] == 298, "type 1 group 0 REs");
    snp_model_rs_data(desc, 0, 2, sc, &data_count);
    check(data_count == 150 && sc[0] == 1, "type 1 data beside one CDM group");
    snp_model_rs_data(desc, 0, 3, sc, &data_count);
    check(data_count == 300, "all REs are data off the DMRS symbol");

    /* Type 2, port 2 (group 1), two CDM groups without data */
    desc[3] = (2 << 14) | (3 << 19) | (1 << 24) | (2 << 26) | (2 << 28);
    snp_model_rs_dmrs(desc, 0, 2, 0, sc, ref_bits, kprime, &count);
    check(count == 12 && sc[0] == 26 && sc[1] == 27 && sc[2] == 32 && sc[3] == 33,
          "type 2 group 1 REs");
    snp_model_rs_data(desc, 0, 2, sc, &data_count);
    check(data_count == 12 && sc[0] == 28 && sc[1] == 29, "type 2 data in group 2");

    /* PDCCH on every fourth subcarrier from 1 */
    desc[0] = 2 | (1 << 18) | (2 << 22);
    desc[3] = (4 << 14) | (2 << 19);
    snp_model_rs_dmrs(desc, 0, 1, 0, sc, ref_bits, kprime, &count);
    check(count == 6 && sc[0] == 49 && sc[1] == 53 && sc[5] == 69, "PDCCH DMRS REs");
    snp_model_rs_data(desc, 0, 2, sc, &data_count);
    check(data_count == 18 && sc[0] == 48 && sc[1] == 50, "PDCCH data REs");
}

static void test_grid(void)
{
    int cr;
    int ci;
    int yr;
    int yi;

    printf("grid: bins, compensation and alignment\n");
    check(snp_model_grid_bin_to_sc(0) == 150 && snp_model_grid_bin_to_sc(149) == 299 &&
              snp_model_grid_bin_to_sc(150) == -1 && snp_model_grid_bin_to_sc(362) == 0 &&
              snp_model_grid_bin_to_sc(361) == -1,
          "bin to subcarrier");
    snp_model_grid_factor(0, 0, 3, &cr, &ci);
    check(cr == 16384 && ci == 0, "unit factor for gain 0 and no carrier phase");
    snp_model_grid_factor(6, 0, 0, &cr, &ci);
    check(cr == 11585 && ci == 0, "gain 6 mantissa");
    check(snp_model_grid_exponent(3, 6) == 2, "exponent E - (g >> 2)");

    /* A 1/32 turn per sample puts symbol 0 (40 samples in) a quarter turn on */
    snp_model_grid_factor(0, 1 << 27, 0, &cr, &ci);
    check(cr == 0 && ci == 16384, "quarter-turn carrier phase on symbol 0");
    snp_model_grid_re(1000, 0, 0, 16384, &yr, &yi);
    check(yr == 0 && yi == 1000, "rotation by the factor");
    snp_model_grid_re(30000, 30000, 16384, 16384, &yr, &yi);
    check(yr == 0 && yi == 32767, "stored RE saturates");

    check(snp_model_grid_align(1000, 3, 1) == 4000, "align up");
    check(snp_model_grid_align(20000, 3, 1) == 32767, "align up saturates");
    check(snp_model_grid_align(1001, 1, 3) == 250 && snp_model_grid_align(-1002, 1, 3) == -250,
          "align down rounds half up");
    check(snp_model_grid_align(-5, 20, 0) == -32768 && snp_model_grid_align(30000, 0, 20) == 0,
          "shifts above 15");
}

static double gaussian(void)
{
    double u = (random_int(1, 1000000) - 0.5) / 1000000.0;
    double v = random_int(0, 999999) / 1000000.0;

    return sqrt(-2.0 * log(u)) * cos(2.0 * 3.14159265358979323846 * v);
}

/*
 * Flat 2x2 channel, two layers on ports 1000 and 1001, DMRS on symbol 2.
 * Post-SINR of the double-precision mode must equal the closed-form MMSE
 * value 1 / (v [(H^H H + v I)^-1]_kk) - 1 for the estimated H and v.
 */
static void test_chest_eq_flat(void)
{
    static const double channel[2][2][2] = {{{0.9, 0.2}, {-0.3, 0.5}}, {{0.1, -0.6}, {0.7, 0.4}}};
    static double grid[14][300][2][2];
    static int bits[14][300][2][2];
    int desc[6] = {0};
    int sc[SNP_MODEL_SC];
    int data_sc[SNP_MODEL_SC];
    double dmrs_re[2][SNP_MODEL_SC];
    double dmrs_im[2][SNP_MODEL_SC];
    double sigma = 0.02;
    double worst_theory = 0.0;
    double worst_sinr = 0.0;
    double worst_x = 0.0;
    double worst_h = 0.0;
    int sign_errors = 0;
    int count;
    int sym;
    int k;
    int beat_index = 0;
    int order_ok = 1;

    printf("chest and eq: flat 2x2 channel, theory check\n");
    desc[0] = 3 | (1 << 3) | (5 << 4) | (1 << 10) | (0 << 18) | (14 << 22);
    desc[3] = 3 << 10 | (0 << 14) | (25 << 19) | (1 << 26);
    desc[4] = 100 | (1 << (17 + 2));

    /* Build the grid: DMRS of both ports, QPSK data on both layers, noise */
    for (sym = 0; sym < 14; sym++) {
        int layer;
        int antenna;

        for (k = 0; k < 300; k++)
            for (layer = 0; layer < 2; layer++) {
                bits[sym][k][layer][0] = random_int(0, 1);
                bits[sym][k][layer][1] = random_int(0, 1);
            }
        for (k = 0; k < 300; k++)
            for (antenna = 0; antenna < 2; antenna++) {
                grid[sym][k][antenna][0] = sigma * gaussian();
                grid[sym][k][antenna][1] = sigma * gaussian();
            }
        if (sym == 2) {
            for (layer = 0; layer < 2; layer++)
                snp_model_rs_dmrs_port(desc, 0, sym, 0, layer, sc, dmrs_re[layer], dmrs_im[layer],
                                       &count);
            for (k = 0; k < count; k++)
                for (layer = 0; layer < 2; layer++)
                    for (antenna = 0; antenna < 2; antenna++) {
                        const double *h = channel[layer][antenna];

                        grid[sym][sc[k]][antenna][0] += h[0] * dmrs_re[layer][k] - h[1] * dmrs_im[layer][k];
                        grid[sym][sc[k]][antenna][1] += h[0] * dmrs_im[layer][k] + h[1] * dmrs_re[layer][k];
                    }
        }
        snp_model_rs_data(desc, 0, sym, data_sc, &count);
        for (k = 0; k < count; k++)
            for (layer = 0; layer < 2; layer++) {
                double s_re = (1 - 2 * bits[sym][data_sc[k]][layer][0]) / sqrt(2.0);
                double s_im = (1 - 2 * bits[sym][data_sc[k]][layer][1]) / sqrt(2.0);

                for (antenna = 0; antenna < 2; antenna++) {
                    const double *h = channel[layer][antenna];

                    grid[sym][data_sc[k]][antenna][0] += h[0] * s_re - h[1] * s_im;
                    grid[sym][data_sc[k]][antenna][1] += h[0] * s_im + h[1] * s_re;
                }
            }
    }

    /* Quantize at 8192 per unit into the model grid */
    snp_model_grid_clear();
    for (sym = 0; sym < 14; sym++) {
        snp_model_grid_put_exp(sym, -13, -13, 0);
        for (k = 0; k < 300; k++)
            snp_model_grid_put(sym, k, (int)lround(8192 * grid[sym][k][0][0]),
                               (int)lround(8192 * grid[sym][k][0][1]),
                               (int)lround(8192 * grid[sym][k][1][0]),
                               (int)lround(8192 * grid[sym][k][1][1]));
    }
    check(snp_model_chest_run(desc, 0, 0, 0) == SNP_MODEL_OK, "chest run");
    check(snp_model_chest_exponent() == -13, "reference exponent");
    check(snp_model_eq_run(desc, 0, 16) == SNP_MODEL_OK, "eq run");

    for (sym = 0; sym < 14; sym++) {
        snp_model_rs_data(desc, 0, sym, data_sc, &count);
        for (k = 0; k < count; k++) {
            double est[SNP_MODEL_EST_WORDS];
            double w[2][2][2];
            double v;
            double det;
            int layer;
            int a;
            int b;

            snp_model_chest_estimate_float(sym, data_sc[k], est);
            for (layer = 0; layer < 2; layer++)
                for (a = 0; a < 2; a++) {
                    double dr = est[4 * layer + 2 * a] - channel[layer][a][0];
                    double di = est[4 * layer + 2 * a + 1] - channel[layer][a][1];

                    if (sqrt(dr * dr + di * di) > worst_h)
                        worst_h = sqrt(dr * dr + di * di);
                }
            v = est[SNP_MODEL_EST_NOISE0];

            /* W = H^H H + v I over layers a, b */
            for (a = 0; a < 2; a++)
                for (b = 0; b < 2; b++) {
                    double re = a == b ? v : 0.0;
                    double im = 0.0;
                    int antenna;

                    for (antenna = 0; antenna < 2; antenna++) {
                        double ar = est[4 * a + 2 * antenna];
                        double ai = est[4 * a + 2 * antenna + 1];
                        double br = est[4 * b + 2 * antenna];
                        double bi = est[4 * b + 2 * antenna + 1];

                        re += ar * br + ai * bi;
                        im += ar * bi - ai * br;
                    }
                    w[a][b][0] = re;
                    w[a][b][1] = im;
                }
            det = w[0][0][0] * w[1][1][0] - (w[0][1][0] * w[1][0][0] - w[0][1][1] * w[1][0][1]);

            for (layer = 0; layer < 2; layer++) {
                int beat[SNP_MODEL_BEAT_WORDS];
                double x_re;
                double x_im;
                double sinr;
                double closed = 1.0 / (v * w[1 - layer][1 - layer][0] / det) - 1.0;
                double fixed_sinr;
                int fixed_re;
                int fixed_im;
                int expect_user = (layer << 1) | (sym << 2) | ((data_sc[k] / 12) << 6) |
                                  ((data_sc[k] % 12) << 11);

                snp_model_eq_symbol_float(beat_index, &x_re, &x_im, &sinr);
                snp_model_eq_beat(beat_index, beat);
                beat_index++;
                order_ok &= beat[SNP_MODEL_BEAT_TUSER] == expect_user &&
                            beat[SNP_MODEL_BEAT_TID] == 5 && beat[SNP_MODEL_BEAT_TKEEP] == 0x3F;
                if (fabs(sinr - closed) / closed > worst_theory)
                    worst_theory = fabs(sinr - closed) / closed;
                fixed_re = (short)(beat[SNP_MODEL_BEAT_TDATA_LO] & 0xFFFF);
                fixed_im = (short)((beat[SNP_MODEL_BEAT_TDATA_LO] >> 16) & 0xFFFF);
                fixed_sinr = (beat[SNP_MODEL_BEAT_TDATA_HI] & 0xFFFF) / 64.0;
                if (fabs(fixed_sinr - sinr) / sinr > worst_sinr)
                    worst_sinr = fabs(fixed_sinr - sinr) / sinr;
                if (hypot(fixed_re - 2048.0 * x_re, fixed_im - 2048.0 * x_im) > worst_x)
                    worst_x = hypot(fixed_re - 2048.0 * x_re, fixed_im - 2048.0 * x_im);
                if ((x_re < 0) != bits[sym][data_sc[k]][layer][0] ||
                    (x_im < 0) != bits[sym][data_sc[k]][layer][1])
                    sign_errors++;
            }
        }
    }
    printf("  %d beats, largest estimate error %.4f, theory mismatch %.2e\n", beat_index, worst_h,
           worst_theory);
    printf("  fixed against double: SINR %.2f %%, symbol %.1f LSB of 2048\n", 100.0 * worst_sinr,
           worst_x);
    check(beat_index == snp_model_eq_beat_count() && beat_index == 2 * (13 * 300 + 150),
          "beat count");
    check(order_ok, "beat order, TUSER, TID and TKEEP");
    check(worst_h < 10.0 * sigma, "flat channel estimate");
    check(worst_theory < 1e-9, "post-SINR equals the closed-form MMSE value");
    check(worst_sinr < 0.05, "fixed-point SINR within 5 % of double precision");
    check(worst_x < 40.0, "fixed-point symbol within 40 LSB of double precision");
    check(sign_errors == 0, "no symbol sign errors at high SNR");
}

/* Job-level cases: a slot synthesized in the time domain */

#define TOP_ORIGIN 1000
#define TOP_SLOT_T (TOP_ORIGIN + SNP_MODEL_SLOT_SAMPLES)
#define TOP_SAMPLES (TOP_SLOT_T + 2 * SNP_MODEL_SLOT_SAMPLES)
#define TOP_WATCHDOG (TOP_SAMPLES + 4 * SNP_MODEL_SLOT_SAMPLES)
#define TOP_ADVANCE 18
#define TOP_SCALE 16.0

struct top_case_job {
    int words[6];
    int type;
    int tag;
    int qm;
    int layers;
    int start;
    int num;
    int rb_start;
    int rb_num;
    int dmrs_mask;
};

static double top_tx[2][14][300][2][2];
static int top_bits[2][14][300][8];
static double top_rx[14][300][2][2];
static int top_adc[TOP_SAMPLES][4];

static int top_pdsch_words(int *words, int tag, int modulation, int layers, int start, int num,
                           int dmrs_mask)
{
    words[0] = 3 | (tag << 4) | (modulation << 8) | ((layers - 1) << 10) | (start << 18) |
               (num << 22);
    words[1] = TOP_SLOT_T;
    words[2] = 0;
    words[3] = (1 << 10) | (0 << 14) | (25 << 19) | (2 << 26);
    words[4] = 100 | (dmrs_mask << 17);
    words[5] = 0;
    return 0;
}

/* Data REs of a job, enumerated here from the RE rules */
static int top_data_res(const struct top_case_job *job, int sym, int *sc)
{
    int count = 0;
    int k;

    if (sym < job->start || sym >= job->start + job->num)
        return 0;
    for (k = 12 * job->rb_start; k < 12 * (job->rb_start + job->rb_num); k++) {
        if (job->type == 2 && k % 4 == 1)
            continue;
        if (job->type == 3 && ((job->dmrs_mask >> sym) & 1))
            continue;
        sc[count++] = k;
    }
    return count;
}

/* NR Gray mapping of one modulation symbol */
static void top_map(int qm, const int *bits, double *re, double *im)
{
    double scale = qm == 2 ? sqrt(2.0) : qm == 4 ? sqrt(10.0) : qm == 6 ? sqrt(42.0) : sqrt(170.0);
    double level[2];
    int part;

    for (part = 0; part < 2; part++) {
        double value = 0.0;
        int depth = qm / 2;
        int step;

        /* Innermost level first: 1, then 2 - x, then 4 - x ... */
        value = 1.0;
        for (step = depth - 1; step >= 1; step--)
            value = (double)(1 << step) - (1 - 2 * bits[2 * step + part]) * value;
        level[part] = (1 - 2 * bits[part]) * value;
    }
    *re = level[0] / scale;
    *im = level[1] / scale;
}

/* Place one job's DMRS and data on its layers */
static void top_fill(const struct top_case_job *job, int slot_job)
{
    int sc[SNP_MODEL_SC];
    double dmrs_re[SNP_MODEL_SC];
    double dmrs_im[SNP_MODEL_SC];
    int count;
    int sym;
    int layer;
    int k;
    int bit;

    for (sym = job->start; sym < job->start + job->num; sym++) {
        int dmrs = job->type == 2 || ((job->dmrs_mask >> sym) & 1);

        if (dmrs)
            for (layer = 0; layer < job->layers; layer++) {
                double boost = job->type == 3 ? sqrt(2.0) : 1.0;

                snp_model_rs_dmrs_port(job->words, 17, sym, 0, layer, sc, dmrs_re, dmrs_im,
                                       &count);
                for (k = 0; k < count; k++) {
                    top_tx[layer][sym][sc[k]][slot_job][0] = boost * dmrs_re[k];
                    top_tx[layer][sym][sc[k]][slot_job][1] = boost * dmrs_im[k];
                }
            }
        count = top_data_res(job, sym, sc);
        for (k = 0; k < count; k++)
            for (layer = 0; layer < job->layers; layer++) {
                int *bits = top_bits[layer][sym][sc[k]];

                for (bit = 0; bit < job->qm; bit++)
                    bits[bit] = random_int(0, 1);
                top_map(job->qm, bits, &top_tx[layer][sym][sc[k]][slot_job][0],
                        &top_tx[layer][sym][sc[k]][slot_job][1]);
            }
    }
}

/* Flat channel, noise per RE, OFDM modulation with a direct IDFT, 12-bit ADC */
static void top_synthesize(const double channel[2][2][2], int layers, double snr_db)
{
    static double table_re[512];
    static double table_im[512];
    const double pi = 3.14159265358979323846;
    double signal[2] = {0.0, 0.0};
    double sigma[2];
    int sym;
    int k;
    int antenna;
    int layer;
    long long n;

    for (k = 0; k < 512; k++) {
        table_re[k] = cos(2.0 * pi * k / 512.0);
        table_im[k] = sin(2.0 * pi * k / 512.0);
    }
    /* One noise level for both antennas, SNR against their mean signal power */
    for (antenna = 0; antenna < 2; antenna++)
        for (layer = 0; layer < layers; layer++)
            signal[antenna] += channel[layer][antenna][0] * channel[layer][antenna][0] +
                               channel[layer][antenna][1] * channel[layer][antenna][1];
    sigma[0] = sqrt((signal[0] + signal[1]) / 2.0 / pow(10.0, snr_db / 10.0) / 2.0);
    sigma[1] = sigma[0];

    /* Received grid, both jobs of the slot summed */
    for (sym = 0; sym < 14; sym++)
        for (k = 0; k < 300; k++)
            for (antenna = 0; antenna < 2; antenna++) {
                double re = sigma[antenna] * gaussian();
                double im = sigma[antenna] * gaussian();
                int job;

                for (layer = 0; layer < layers; layer++)
                    for (job = 0; job < 2; job++) {
                        const double *h = channel[layer][antenna];
                        const double *x = top_tx[layer][sym][k][job];

                        re += h[0] * x[0] - h[1] * x[1];
                        im += h[0] * x[1] + h[1] * x[0];
                    }
                top_rx[sym][k][antenna][0] = re;
                top_rx[sym][k][antenna][1] = im;
            }

    /* Time samples, the cyclic prefix taken from the periodic extension */
    memset(top_adc, 0, sizeof(top_adc));
    for (sym = 0; sym < 14; sym++) {
        int cp = snp_model_sym_cp(sym);
        int length = (sym < 13 ? snp_model_sym_offset(sym + 1) : SNP_MODEL_SLOT_SAMPLES) -
                     snp_model_sym_offset(sym);
        int i;

        for (i = 0; i < length; i++) {
            n = TOP_SLOT_T + snp_model_sym_offset(sym) + i;
            for (antenna = 0; antenna < 2; antenna++) {
                double re = 0.0;
                double im = 0.0;

                for (k = 0; k < 300; k++) {
                    int phase = (((k - 150) * (i - cp)) % 512 + 512) % 512;
                    double yr = top_rx[sym][k][antenna][0];
                    double yi = top_rx[sym][k][antenna][1];

                    re += yr * table_re[phase] - yi * table_im[phase];
                    im += yr * table_im[phase] + yi * table_re[phase];
                }
                re = floor(TOP_SCALE * re + 0.5);
                im = floor(TOP_SCALE * im + 0.5);
                top_adc[n][2 * antenna] = (int)(re > 2047 ? 2047 : re < -2048 ? -2048 : re);
                top_adc[n][2 * antenna + 1] = (int)(im > 2047 ? 2047 : im < -2048 ? -2048 : im);
            }
        }
    }
}

static void top_configure(void)
{
    snp_model_top_reset();
    snp_model_top_reg_write(0x060, 17);
    snp_model_top_reg_write(0x05C, 0);
    snp_model_top_reg_write(0x080, 16);
    snp_model_top_reg_write(0x074, 256);
    snp_model_top_reg_write(0x054, TOP_ADVANCE);
    snp_model_top_reg_write(0x048, TOP_ORIGIN);
    snp_model_top_reg_write(0x008, 1);
}

/* Feed samples until the expected beats are in, within the watchdog */
static long long top_run(int expected_beats)
{
    long long n;

    for (n = 0; n < TOP_WATCHDOG; n++) {
        const int *adc = n < TOP_SAMPLES ? top_adc[n] : top_adc[0];

        snp_model_top_sample(adc[0], adc[1], adc[2], adc[3]);
        if (n >= TOP_SAMPLES && snp_model_top_beats_pending() >= expected_beats)
            return n;
        if (n % SNP_MODEL_SLOT_SAMPLES == 0)
            printf("  sample %lld, %d beats pending\n", n, snp_model_top_beats_pending());
    }
    return -1;
}

/* PDCCH in symbols 0 and 1, 16QAM PDSCH in 2 to 13 with DMRS in 2 and 11 */
static void test_top_slot(void)
{
    static const double channel[2][2][2] = {{{0.8, 0.25}, {-0.35, 0.5}}, {{0.0, 0.0}, {0.0, 0.0}}};
    struct top_case_job jobs[2];
    int sc[SNP_MODEL_SC];
    int expected = 0;
    int order_ok = 1;
    int fields_ok = 1;
    int last_ok = 1;
    int bit_errors = 0;
    int bits_checked = 0;
    int record;
    int sym;
    int j;
    int k;
    long long finished;

    printf("top: PDCCH and 16QAM PDSCH in one slot, LLR signs and beat order\n");
    memset(top_tx, 0, sizeof(top_tx));
    memset(jobs, 0, sizeof(jobs));

    jobs[0].type = 2;
    jobs[0].tag = 1;
    jobs[0].qm = 2;
    jobs[0].layers = 1;
    jobs[0].start = 0;
    jobs[0].num = 2;
    jobs[0].rb_start = 0;
    jobs[0].rb_num = 12;
    jobs[0].words[0] = 2 | (1 << 4) | (0 << 18) | (2 << 22);
    jobs[0].words[1] = TOP_SLOT_T;
    jobs[0].words[3] = (1 << 10) | (0 << 14) | (12 << 19);
    jobs[0].words[4] = 55;

    jobs[1].type = 3;
    jobs[1].tag = 2;
    jobs[1].qm = 4;
    jobs[1].layers = 1;
    jobs[1].start = 2;
    jobs[1].num = 12;
    jobs[1].rb_start = 0;
    jobs[1].rb_num = 25;
    jobs[1].dmrs_mask = (1 << 2) | (1 << 11);
    top_pdsch_words(jobs[1].words, 2, 1, 1, 2, 12, jobs[1].dmrs_mask);

    for (j = 0; j < 2; j++)
        top_fill(&jobs[j], j);
    top_synthesize(channel, 1, 30.0);

    for (sym = 0; sym < 14; sym++)
        for (j = 0; j < 2; j++)
            expected += top_data_res(&jobs[j], sym, sc) * jobs[j].layers;

    top_configure();
    check(snp_model_top_push(jobs[0].words) == SNP_MODEL_PUSH_QUEUED, "PDCCH push queued");
    check(snp_model_top_push(jobs[1].words) == SNP_MODEL_PUSH_QUEUED, "PDSCH push queued");
    finished = top_run(expected);
    printf("  %d beats expected, %d produced by sample %lld\n", expected,
           snp_model_top_beats_pending(), finished);
    check(finished >= 0, "beats complete before the watchdog");
    check(snp_model_top_beats_pending() == expected, "beat count");
    check(snp_model_top_gain() == 0, "gain word stays at the manual value");

    /* Global order: symbol by symbol, job by job */
    for (sym = 0; sym < 14; sym++)
        for (j = 0; j < 2; j++) {
            int count = top_data_res(&jobs[j], sym, sc);

            for (k = 0; k < count; k++) {
                int beat[SNP_MODEL_BEAT_WORDS];
                int user = (sym << 2) | ((sc[k] / 12) << 6) | ((sc[k] % 12) << 11);
                int is_last = sym == jobs[j].start + jobs[j].num - 1 && k == count - 1;
                int bit;

                if (snp_model_top_next_beat(-1, beat) != SNP_MODEL_OK) {
                    order_ok = 0;
                    continue;
                }
                order_ok &= beat[SNP_MODEL_BEAT_TID] == jobs[j].tag &&
                            beat[SNP_MODEL_BEAT_TUSER] == user;
                fields_ok &= beat[SNP_MODEL_BEAT_TKEEP] == (1 << jobs[j].qm) - 1 &&
                             beat[SNP_MODEL_BEAT_TDATA_HI] == 0;
                last_ok &= beat[SNP_MODEL_BEAT_TLAST] == is_last;
                for (bit = 0; bit < jobs[j].qm; bit++) {
                    int llr = (signed char)((beat[SNP_MODEL_BEAT_TDATA_LO] >> (8 * bit)) & 0xFF);
                    int sent = top_bits[0][sym][sc[k]][bit];

                    bits_checked++;
                    if (llr == 0 || (llr < 0) != sent)
                        bit_errors++;
                }
            }
        }
    printf("  %d LLR signs checked, %d wrong\n", bits_checked, bit_errors);
    check(order_ok, "beats in symbol, job and subcarrier order with TID and TUSER");
    check(fields_ok, "TKEEP by modulation");
    check(last_ok, "TLAST on the last beat of each job only");
    check(bits_checked > 0 && bit_errors == 0, "LLR signs recover the transmitted bits");
    check(snp_model_top_beats_pending() == 0, "no beat left over");

    /* Events in finishing order, then the bank is free */
    check(snp_model_top_next_event(&record) == SNP_MODEL_OK && record == (int)0x80000001,
          "done event of the PDCCH job");
    check(snp_model_top_next_event(&record) == SNP_MODEL_OK && record == (int)0x80000002,
          "done event of the PDSCH job");
    check(snp_model_top_next_event(&record) == SNP_MODEL_E_EMPTY, "no further event");
    check(snp_model_top_status() == 0, "no status bit");
    snp_model_top_reg_read(0x018, &record);
    check(record == (1 << 9), "queue empty, no context or slot in use");
}

/* 64QAM on two layers at 30 dB: fixed point against double precision */
static double top_evm_run(const struct top_case_job *job, int float_mode, int *count)
{
    int sc[SNP_MODEL_SC];
    double error = 0.0;
    double power = 0.0;
    int sym;
    int k;
    int layer;

    snp_model_float_mode(float_mode);
    top_configure();
    snp_model_top_reg_write(0x080, 16);
    *count = 0;
    if (snp_model_top_push(job->words) != SNP_MODEL_PUSH_QUEUED)
        return 0.0;
    if (top_run(2 * 12 * 300) < 0)
        return 0.0;
    for (sym = 0; sym < 14; sym++) {
        int res = top_data_res(job, sym, sc);

        for (k = 0; k < res; k++)
            for (layer = 0; layer < 2; layer++) {
                int beat[SNP_MODEL_BEAT_WORDS];
                double re;
                double im;
                double sinr;
                const double *sent = top_tx[layer][sym][sc[k]][0];

                if (snp_model_top_next_beat_tid(job->tag, beat) != SNP_MODEL_OK ||
                    snp_model_top_last_symbol(&re, &im, &sinr) != SNP_MODEL_OK)
                    return 0.0;
                error += (re - sent[0]) * (re - sent[0]) + (im - sent[1]) * (im - sent[1]);
                power += sent[0] * sent[0] + sent[1] * sent[1];
                (*count)++;
            }
    }
    snp_model_float_mode(0);
    return 10.0 * log10(error / power);
}

static void test_top_evm(void)
{
    static const double channel[2][2][2] = {{{0.9, 0.2}, {0.25, -0.45}},
                                            {{-0.2, 0.55}, {0.75, -0.3}}};
    struct top_case_job job;
    double fixed_db;
    double float_db;
    double ideal_db;
    int fixed_count;
    int float_count;

    printf("top: 64QAM, 25 RB, two layers at 30 dB SNR, EVM against double precision\n");
    memset(top_tx, 0, sizeof(top_tx));
    memset(&job, 0, sizeof(job));
    job.type = 3;
    job.tag = 6;
    job.qm = 6;
    job.layers = 2;
    job.start = 0;
    job.num = 14;
    job.rb_start = 0;
    job.rb_num = 25;
    job.dmrs_mask = (1 << 2) | (1 << 11);
    top_pdsch_words(job.words, job.tag, 2, 2, 0, 14, job.dmrs_mask);
    job.words[0] |= 1 << 3;
    top_fill(&job, 0);
    top_synthesize(channel, 2, 30.0);

    /* Closed-form MMSE error with the true channel, mean of 1 / SINR over the layers */
    {
        double power = 0.0;
        double noise;
        double g[2][2][2];
        double det;
        int a;
        int b;
        int antenna;

        for (a = 0; a < 2; a++)
            for (antenna = 0; antenna < 2; antenna++)
                power += channel[a][antenna][0] * channel[a][antenna][0] +
                         channel[a][antenna][1] * channel[a][antenna][1];
        noise = power / 2.0 / 1000.0;
        for (a = 0; a < 2; a++)
            for (b = 0; b < 2; b++) {
                g[a][b][0] = a == b ? 1.0 : 0.0;
                g[a][b][1] = 0.0;
                for (antenna = 0; antenna < 2; antenna++) {
                    const double *ha = channel[a][antenna];
                    const double *hb = channel[b][antenna];

                    g[a][b][0] += (ha[0] * hb[0] + ha[1] * hb[1]) / noise;
                    g[a][b][1] += (ha[0] * hb[1] - ha[1] * hb[0]) / noise;
                }
            }
        det = g[0][0][0] * g[1][1][0] - (g[0][1][0] * g[0][1][0] + g[0][1][1] * g[0][1][1]);
        ideal_db = 10.0 * log10(0.5 / (det / g[1][1][0] - 1.0) + 0.5 / (det / g[0][0][0] - 1.0));
    }

    fixed_db = top_evm_run(&job, 0, &fixed_count);
    float_db = top_evm_run(&job, 1, &float_count);
    printf("  EVM %.2f dB fixed point, %.2f dB double precision, %.2f dB with the true channel\n",
           fixed_db, float_db, ideal_db);
    check(fixed_count == 2 * 12 * 300 && float_count == fixed_count, "symbol count in both modes");
    check(float_db < ideal_db + 1.5, "double-precision EVM within 1.5 dB of the true-channel MMSE");
    check(fixed_db - float_db <= 0.5, "fixed-point EVM within 0.5 dB of double precision");
}

static void top_idle_samples(long long count)
{
    long long n;

    for (n = 0; n < count; n++)
        snp_model_top_sample(0, 0, 0, 0);
}

/* PUSH checks, lateness, no-bank rejection and the late PDSCH */
static void test_top_push(void)
{
    int words[6];
    int record;
    int value;
    int k;

    printf("top: PUSH checks, late and no-bank rejection, late PDSCH\n");
    top_configure();
    snp_model_top_reg_write(0x078, 4000);

    /* Eight jobs fill the queue, the ninth is refused */
    for (k = 0; k < 9; k++) {
        top_pdsch_words(words, k, 0, 1, 0, 14, 1 << 2);
        words[1] = TOP_SLOT_T + (k + 10) * SNP_MODEL_SLOT_SAMPLES;
        check(snp_model_top_push(words) ==
                  (k < 8 ? SNP_MODEL_PUSH_QUEUED : SNP_MODEL_PUSH_FULL),
              k < 8 ? "push into the queue" : "ninth push finds the queue full");
    }
    check(snp_model_top_status() == 0x001, "PUSH_FULL set");
    snp_model_top_reg_write(0x00C, 0x001);
    snp_model_top_reg_write(0x008, 3);
    snp_model_top_soft_reset();
    snp_model_top_reg_read(0x018, &value);
    check(value == (1 << 9), "soft reset empties the queue");
    snp_model_top_reg_read(0x030, &value);
    check(value == 0, "soft reset clears the staging registers");

    /* Malformed and out of order */
    top_pdsch_words(words, 1, 0, 1, 0, 14, 1 << 2);
    words[3] |= 3 << 26;
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_MALFORMED, "CDM_NODATA 3 with type 1");
    top_pdsch_words(words, 1, 0, 1, 0, 14, 1 << 2);
    words[1] = TOP_SLOT_T + 2 * SNP_MODEL_SLOT_SAMPLES;
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "PDSCH queued");
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_MALFORMED, "second PDSCH with the same T");
    words[1] = TOP_SLOT_T + SNP_MODEL_SLOT_SAMPLES;
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_ORDER, "T below the previous job's");
    check(snp_model_top_status() == 0x006, "PUSH_MALFORMED and PUSH_ORDER set");
    snp_model_top_reg_write(0x00C, 0x3FF);
    snp_model_top_reg_write(0x008, 3);

    /* Slots 1, 2 and 3 with nobody taking beats: slot 3 finds no bank */
    for (k = 1; k <= 3; k++) {
        top_pdsch_words(words, k, 0, 1, 0, 14, 1 << 2);
        words[1] = TOP_ORIGIN + k * SNP_MODEL_SLOT_SAMPLES;
        check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "slot job queued");
    }
    top_idle_samples(TOP_ORIGIN + 3 * SNP_MODEL_SLOT_SAMPLES);
    check(snp_model_top_next_event(&record) == SNP_MODEL_OK && record == (int)0x83000003,
          "third slot rejected with no bank");
    check(snp_model_top_status() == 0x010 && (snp_model_top_irq_status() & 2),
          "JOB_NO_BANK and JOB_REJECT set");
    snp_model_top_reg_read(0x018, &value);
    check(((value >> 20) & 3) == 2 && ((value >> 16) & 7) == 2, "two slots and two contexts in use");
    snp_model_top_reg_write(0x008, 3);
    snp_model_top_soft_reset_held(-1);

    /* A job pushed after its dispatch time is late */
    top_pdsch_words(words, 4, 0, 1, 0, 14, 1 << 2);
    words[1] = (int)(snp_model_top_count() - 200);
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "late job queued");
    check(snp_model_top_next_event(&record) == SNP_MODEL_OK && record == (int)0x82000004,
          "late job rejected at the head");
    snp_model_top_reg_write(0x00C, 0x3FF);

    /* PDCCH holding a capture, then a PDSCH of its slot pushed after the slot start */
    {
        long long start = TOP_ORIGIN + 5 * SNP_MODEL_SLOT_SAMPLES;
        int pdcch[6] = {0};
        int beat[SNP_MODEL_BEAT_WORDS];
        int count = 0;
        int order_ok = 1;
        int previous = -1;

        pdcch[0] = 2 | (7 << 4) | (0 << 18) | (2 << 22);
        pdcch[1] = (int)start;
        pdcch[3] = (1 << 10) | (12 << 19);
        pdcch[4] = 55;
        pdcch[5] = 0x3FFC;
        check(snp_model_top_push(pdcch) == SNP_MODEL_PUSH_QUEUED, "PDCCH with capture queued");
        top_idle_samples(start + 3000 - snp_model_top_count());
        top_pdsch_words(words, 8, 0, 1, 2, 12, 1 << 2);
        words[1] = (int)start;
        check(snp_model_top_push(words) == SNP_MODEL_PUSH_JOINED, "late PDSCH joins the capture");
        top_idle_samples(start + 8000 - snp_model_top_count());
        while (snp_model_top_next_beat_tid(8, beat) == SNP_MODEL_OK) {
            int sym = (beat[SNP_MODEL_BEAT_TUSER] >> 2) & 15;

            order_ok &= sym >= previous;
            previous = sym;
            count++;
        }
        printf("  late PDSCH: %d beats\n", count);
        check(count == 11 * 300 && order_ok, "late PDSCH beats cover its symbols in order");
        top_idle_samples(start + 4001 - snp_model_top_count() + SNP_MODEL_SLOT_SAMPLES);
        words[1] = (int)(start + SNP_MODEL_SLOT_SAMPLES);
        words[0] = (words[0] & ~0xF0) | (9 << 4);
        check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "next slot still queues");
        words[1] = (int)start;
        check(snp_model_top_push(words) == SNP_MODEL_PUSH_ORDER,
              "after the deadline a late PDSCH is an ordinary push");

        /* Soft reset with the PDCCH packet open and its fourth beat on the port */
        for (k = 0; k < 3; k++)
            snp_model_top_next_beat_tid(7, beat);
        snp_model_top_reg_write(0x008, 3);
        check(snp_model_top_soft_reset_held(7) == SNP_MODEL_OK, "soft reset with a held beat");
        check(snp_model_top_beats_pending() == 2, "held beat and one closing beat");
        check(snp_model_top_push(words) == SNP_MODEL_PUSH_SOFT_RESET, "PUSH refused while closing");
        snp_model_top_reg_read(0x008, &value);
        check(value == 7, "CTRL reads enable, soft reset and busy");
        check(snp_model_top_next_beat(-1, beat) == SNP_MODEL_OK && beat[SNP_MODEL_BEAT_TID] == 7 &&
                  beat[SNP_MODEL_BEAT_TKEEP] == 3 && beat[SNP_MODEL_BEAT_TLAST] == 0,
              "held beat first");
        check(snp_model_top_next_beat(-1, beat) == SNP_MODEL_OK && beat[SNP_MODEL_BEAT_TID] == 7 &&
                  beat[SNP_MODEL_BEAT_TKEEP] == 0 && beat[SNP_MODEL_BEAT_TLAST] == 1 &&
                  beat[SNP_MODEL_BEAT_TUSER] == 1 && beat[SNP_MODEL_BEAT_TDATA_LO] == 0,
              "closing beat with TLAST and the error flag");
        snp_model_top_reg_read(0x008, &value);
        check(value == 1, "soft reset finished after the closing beat");
        check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "PUSH accepted again");
    }
}

/* One slot of the drift loop scenes: a boundary and, with a delay, a DMRS record */
static void trk_drift_slot(long long base, int slot, int restart, int with_dmrs)
{
    const double pi = 3.14159265358979323846;
    double angle = -2.0 * pi * 2.0 * (slot / 64.0) / 512.0;

    snp_model_trk_boundary(base, slot, 0, restart);
    if (with_dmrs) {
        snp_model_trk_cp(base + 3000, slot & 1, 3, 1000, 0);
        snp_model_trk_dmrs(base + 3500, slot & 1, 2, (int)(100000000 * cos(angle)),
                           (int)(100000000 * sin(angle)), 2, 0, 0, 0, 0, 0);
    }
    snp_model_trk_advance(base + 4200);
}

/* Sample-clock presence bit of the newest report of a slot, -1 without one */
static int trk_sco_present(int slot)
{
    struct snp_model_trk_report report;
    int present = -1;

    while (snp_model_trk_report(&report))
        if (report.slot == (slot & 0x3FFF))
            present = report.present_sco;
    return present;
}

/* Tracking: CORDIC, packing and one response of each loop */
static void test_trk(void)
{
    static int re0[N];
    static int im0[N];
    static int re1[N];
    static int im1[N];
    struct snp_model_trk_report report;
    const double pi = 3.14159265358979323846;
    double worst = 0.0;
    long long previous = -1;
    int monotonic = 1;
    int trial;
    int slot;
    int k;

    printf("trk: CORDIC, profile packing and loop responses\n");
    for (trial = 0; trial < 2000; trial++) {
        long long x = (long long)random_int(-2000000, 2000000) * random_int(1, 4000);
        long long y = (long long)random_int(-2000000, 2000000) * random_int(1, 4000);
        double exact = atan2((double)y, (double)x) / (2.0 * pi) * 1048576.0;
        double error = fabs((double)snp_model_trk_cordic(x, y) - exact);

        if (error > 524288.0)
            error = 1048576.0 - error;
        if (error > worst)
            worst = error;
    }
    printf("  CORDIC worst error %.1f units of 2^-20 turn\n", worst);
    check(worst < 8.0, "CORDIC angle within 8 units of 2^-20 turn");
    check(llabs(snp_model_trk_cordic(-5, 0) + 524288) <= 4 && snp_model_trk_cordic(0, 0) == 0,
          "CORDIC at a half turn and at zero");
    for (k = 0; k < 40; k++) {
        long long power = (1LL << k) + k;
        long long value = snp_model_trk_unpack(snp_model_trk_pack(power));

        monotonic &= value >= previous && value <= power && value * 1024 >= power * 1023 - 1024;
        previous = value;
    }
    check(monotonic, "packing keeps order and 10 bits of the power");

    /* Frequency: a correlation of -512 f turns with f = 2^-16, kp = 0, no integral */
    snp_model_trk_reset();
    snp_model_trk_config(1, 0, 0, 0, 1, 0);
    snp_model_trk_boundary(100, 0, 0, 1);
    snp_model_trk_cp(100 + 3000, 0, 3, 1000000, -(long long)(1000000 * tan(2 * pi / 128)));
    snp_model_trk_boundary(100 + 7680, 1, 0, 0);
    snp_model_trk_advance(100 + 7680 + 4096);
    check(snp_model_trk_report(&report) && report.slot == 0 && report.present_freq &&
              report.freq > 65536 - 64 && report.freq < 65536 + 64,
          "one report corrects a CFO step of 2^-16 turn per sample");
    check(((unsigned)report.word[0] & 0xF001FFFFU) == (0xA0000000U | (1U << 14)),
          "record word 0 of a frequency report");

    /* Sample clock: the delay grows by 1/64 sample per slot, comb 2 */
    snp_model_trk_reset();
    snp_model_trk_config(0, 1, 0, 0, 0, 0);
    for (slot = 0; slot < 4; slot++) {
        long long base = 100 + 7680LL * slot;
        double tau = slot / 64.0;
        double angle = -2.0 * pi * 2.0 * tau / 512.0;

        snp_model_trk_boundary(base, slot, 0, slot == 0);
        snp_model_trk_cp(base + 3000, 1, 3, 1000, 0);
        snp_model_trk_dmrs(base + 3500, 1, 2, (int)(100000000 * cos(angle)),
                           (int)(100000000 * sin(angle)), 2, 0, 0, 0, 0, 0);
    }
    snp_model_trk_boundary(100 + 7680LL * 4, 4, 0, 0);
    snp_model_trk_advance(100 + 7680LL * 4 + 4096);
    while (snp_model_trk_report(&report))
        if (report.slot == 3)
            break;
    printf("  sample clock after 3 slots: %d (expected %.0f)\n", report.sco,
           4294967296.0 / 64.0 / 7680.0);
    check(report.slot == 3 && report.present_sco &&
              fabs(report.sco - 4294967296.0 / 64.0 / 7680.0) < 200.0,
          "drift rate of 1/64 sample per slot");

    /* Sample clock: the reference ages by boundaries, not by the 14-bit slot count */
    snp_model_trk_reset();
    snp_model_trk_config(0, 1, 0, 0, 0, 0);
    trk_drift_slot(100, 0, 1, 1);
    trk_drift_slot(100 + 7680LL, 1, 0, 1);
    for (slot = 2; slot <= 16385; slot++)
        trk_drift_slot(100 + 7680LL * slot, slot, 0, 0);
    trk_drift_slot(100 + 7680LL * 16386, 16386, 0, 1);
    trk_drift_slot(100 + 7680LL * 16387, 16387, 0, 1);
    check(trk_sco_present(16386) == 0, "no update from a reference 16,385 slots old");
    trk_drift_slot(100 + 7680LL * 16388, 16388, 0, 0);
    check(trk_sco_present(16387) == 1, "the measurement at the wrap is the new reference");

    /* Sample clock: a restart 10 slots late, the last slot before it still updating */
    trk_drift_slot(100 + 7680LL * 16389, 16389, 0, 1);
    trk_drift_slot(100 + 7680LL * 16390, 16390, 0, 1);
    trk_drift_slot(100 + 7680LL * 16401, 16391, 1, 1);
    check(trk_sco_present(16390) == 1, "the slot before the restart updates after it");
    trk_drift_slot(100 + 7680LL * 16402, 16392, 0, 1);
    check(trk_sco_present(16391) == 0, "no update across a restart 10 slots late");
    trk_drift_slot(100 + 7680LL * 16403, 16393, 0, 0);
    check(trk_sco_present(16392) == 1, "the slot after the restart updates");

    /* Sample clock: a restart with no slot missed also drops the reference */
    trk_drift_slot(100 + 7680LL * 16404, 16394, 0, 1);
    trk_drift_slot(100 + 7680LL * 16405, 16395, 1, 1);
    trk_drift_slot(100 + 7680LL * 16406, 16396, 0, 0);
    check(trk_sco_present(16395) == 0, "no update across a restart in step");

    /* Timing: one path at delay 5 gives a step of 5 and spread 0 */
    snp_model_trk_reset();
    snp_model_trk_config(0, 0, 1, 1, 1, 0);
    for (k = 0; k < N; k++) {
        re0[k] = k == 5 ? 3000 : 0;
        im0[k] = 0;
        re1[k] = k == 5 ? 0 : 0;
        im1[k] = k == 5 ? 3000 : 0;
    }
    snp_model_trk_boundary(100, 0, 0, 1);
    snp_model_trk_cp(100 + 3000, 0, 3, 1000, 0);
    snp_model_trk_dmrs(100 + 3500, 0, 2, 1000, 0, 2, 0, 0, 0, 0, 0);
    snp_model_trk_profile(100 + 4000, re0, im0, re1, im1);
    snp_model_trk_boundary(100 + 7680, 1, 0, 0);
    snp_model_trk_advance(100 + 7680 + 4096);
    check(snp_model_trk_report(&report) && report.present_timing && report.timing_step == 5 &&
              report.ds_class == 0 && (report.word[3] & 0xFFFF) == 80,
          "a single path at delay 5 gives a step of 5 and class 0");
}

/* DRX sleep: fall, wake by the head job, by a push and by a clear, and the count */
static void test_top_drx(void)
{
    int words[6];
    int beat[6];
    int value;
    int cause;
    long long fall;
    long long wake;
    long long start;
    long long due;
    long long t;

    printf("top: DRX sleep and wake\n");
    top_configure();
    snp_model_top_reg_write(0x084, 1);
    snp_model_top_reg_write(0x0BC, 2048);
    snp_model_top_reg_write(0x0C0, 1100 | (600 << 16));
    snp_model_top_reg_write(0x0C4, 300 << 16);

    /* Stand in for the testbench, which passes the idle state of the block's units */
    snp_model_top_work_idle(1);
    check(!snp_model_top_drx_asleep(), "awake until DRX_CFG.ENABLE");
    snp_model_top_reg_write(0x0B8, 1);
    check(snp_model_top_drx_asleep() && snp_model_top_drx_sleeps() == 1,
          "asleep at once with an empty queue");
    start = snp_model_top_count();
    top_idle_samples(1000);
    snp_model_top_reg_read(0x0CC, &value);
    check(value == 1000, "DRX_SLEPT counts the samples asleep");
    snp_model_top_reg_read(0x0C8, &value);
    check(value == 1, "DRX_STATUS.ASLEEP");

    /* A push of a distant job wakes the block, which sleeps again at once */
    t = TOP_ORIGIN + 3 * SNP_MODEL_SLOT_SAMPLES;
    top_pdsch_words(words, 4, 0, 1, 0, 14, 1 << 2);
    words[1] = (int)t;
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "push in sleep queued");
    check(snp_model_top_drx_interval(0, &fall, &wake, &cause) == SNP_MODEL_OK && fall == start &&
              wake == start + 1000 && cause == 2,
          "first sleep ends at the push");
    check(snp_model_top_drx_sleeps() == 2 && snp_model_top_drx_asleep(), "asleep again after the push");
    due = t - 256 - 1100;
    check(snp_model_top_drx_wake_due() == due, "wake due at T + D - LEAD less the largest lead");

    /* The head job wakes the block at its due count */
    top_idle_samples(due - snp_model_top_count());
    check(!snp_model_top_drx_asleep(), "awake when the counter reaches the wake time");
    check(snp_model_top_drx_interval(1, &fall, &wake, &cause) == SNP_MODEL_OK &&
              fall == start + 1000 && wake == due && cause == 1,
          "second sleep ends at the head's wake time");
    check(snp_model_top_drx_slept() == due - start, "DRX_SLEPT over both sleeps");

    /* The job runs, and the block sleeps once the job has left and the units are idle */
    while (snp_model_top_count() < t + 2 * SNP_MODEL_SLOT_SAMPLES + 1) {
        snp_model_top_work_idle(snp_model_top_count() >= t + SNP_MODEL_SLOT_SAMPLES + 200);
        snp_model_top_sample(0, 0, 0, 0);
        while (snp_model_top_next_beat(-1, beat) == SNP_MODEL_OK)
            ;
        if (snp_model_top_drx_asleep())
            break;
    }
    check(snp_model_top_drx_sleeps() == 3 && snp_model_top_drx_interval(2, &fall, &wake, &cause) ==
                                                  SNP_MODEL_OK && fall == t + SNP_MODEL_SLOT_SAMPLES + 201,
          "asleep from the sample after the units report idle");
    snp_model_top_work_idle(1);
    check(snp_model_top_next_event(&value) == SNP_MODEL_OK && value == (int)0x80000004,
          "job after the wake done");

    /* A head job within DRX_SLEEP.LEAD keeps the block awake, a clear wakes it */
    snp_model_top_reg_write(0x0B8, 0);
    check(!snp_model_top_drx_asleep() && snp_model_top_drx_interval(2, &fall, &wake, &cause) ==
                                             SNP_MODEL_OK && cause == 3,
          "clear of DRX_CFG.ENABLE wakes");
    t = ((snp_model_top_count() + 2500 - TOP_ORIGIN) / SNP_MODEL_SLOT_SAMPLES + 1) *
            SNP_MODEL_SLOT_SAMPLES + TOP_ORIGIN;
    words[1] = (int)t;
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "near job queued");
    top_idle_samples(t - 256 - 2048 - snp_model_top_count() + 1);
    snp_model_top_reg_write(0x0B8, 1);
    check(!snp_model_top_drx_asleep(), "no sleep with the head within DRX_SLEEP.LEAD");
}

int main(void)
{
    printf("model self-test\n");
    test_fft_exact();
    test_fft_random();
    test_fft_round_trip();
    test_fe_nco();
    test_fe_skip();
    test_fe_shift();
    test_gold();
    test_rs_lists();
    test_grid();
    test_chest_eq_flat();
    test_top_slot();
    test_top_evm();
    test_top_push();
    test_top_drx();
    test_trk();
    printf("%d checks, %d failed\n", checks, failures);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}

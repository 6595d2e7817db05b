/* PBCH estimate and LLR test */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_chest.h"

#define START_SYM 2
#define SC 300

static int checks;
static int failures;

static void check(int condition, const char *what, int number)
{
    checks++;
    if (!condition) {
        failures++;
        printf("  FAIL case %d: %s\n", number, what);
    }
}

static int grid[4][SC][4];
static int bits[4][SC][2];
static int has_bits[4][SC];

/* Run one case: estimates, beats and both checks against the stimulus */
static void run_case(int number, int cell, int rb_start, int k_ssb, int advance, int index,
                     int half, double noise)
{
    static struct snp_eq_output out[SC];
    int desc[6] = {0, 0, 0, 0, 0, 0};
    int expected_count[4] = {0, 180, 72, 180};
    int sym;
    int sc;
    double error = 0.0;
    double power = 0.0;
    double noise_sum = 0.0;
    int wrong = 0;
    int total = 0;

    desc[0] = 1 | (1 << 4) | (START_SYM << 18) | (4 << 22);
    desc[3] = (rb_start << 14) | (20 << 19);
    desc[5] = (index << 14) | (half << 17) | (k_ssb << 18);

    snp_model_grid_clear();
    for (sym = 0; sym < 4; sym++) {
        snp_model_grid_put_exp(START_SYM + sym, 0, 0, 0);
        for (sc = 0; sc < SC; sc++)
            snp_model_grid_put(START_SYM + sym, sc, grid[sym][sc][0], grid[sym][sc][1],
                               grid[sym][sc][2], grid[sym][sc][3]);
    }
    check(snp_model_chest_run(desc, cell, 0x30, advance) == SNP_MODEL_OK, "chest run", number);

    for (sym = 1; sym < 4; sym++) {
        int count = snp_eq_symbol(desc, cell, 16, START_SYM + sym, out, SC);
        int k;

        check(count == expected_count[sym], "PBCH data RE count", number);
        for (k = 0; k < count; k++) {
            int user = out[k].beat[SNP_MODEL_BEAT_TUSER];
            int rb = (user >> 6) & 31;
            int in_rb = (user >> 11) & 15;
            int carrier = 12 * rb + in_rb;
            int llr0 = (signed char)(out[k].beat[SNP_MODEL_BEAT_TDATA_LO] & 0xFF);
            int llr1 = (signed char)((out[k].beat[SNP_MODEL_BEAT_TDATA_LO] >> 8) & 0xFF);
            double est[SNP_MODEL_EST_WORDS];
            double dr;
            double di;

            check(carrier >= 0 && carrier < SC && has_bits[sym][carrier], "RE is a PBCH RE",
                  number);
            check(((user >> 2) & 15) == START_SYM + sym, "symbol field", number);
            check(out[k].beat[SNP_MODEL_BEAT_TKEEP] == 3, "TKEEP of QPSK", number);
            if (carrier < 0 || carrier >= SC)
                continue;
            wrong += (llr0 < 0) != bits[sym][carrier][0];
            wrong += (llr1 < 0) != bits[sym][carrier][1];
            total += 2;

            /* Fixed point against the double-precision path */
            dr = out[k].fixed_re - out[k].float_re;
            di = out[k].fixed_im - out[k].float_im;
            error += dr * dr + di * di;
            power += out[k].float_re * out[k].float_re + out[k].float_im * out[k].float_im;
            snp_model_chest_estimate_float(START_SYM + sym, carrier, est);
            if (k == 0)
                noise_sum += est[SNP_MODEL_EST_NOISE0];
        }
    }
    printf("  case %d: cell %d, RB %d, K_SSB %d, A %d: %d of %d bits wrong, "
           "fixed against double %.1f dB, noise %.0f against %.0f\n",
           number, cell, rb_start, k_ssb, advance, wrong, total,
           10.0 * log10(error / power + 1e-30), noise_sum / 3.0, noise);
    check(total == 864, "864 LLRs", number);
    check(wrong == 0, "hard decisions equal the sent bits", number);
    check(10.0 * log10(error / power + 1e-30) < -30.0, "fixed point within -30 dB", number);
    check(noise_sum / 3.0 > 0.5 * noise && noise_sum / 3.0 < 2.0 * noise,
          "noise variance within a factor of two", number);
}

int main(int argc, char **argv)
{
    FILE *file;
    char word[16];
    int cases = 0;
    int number = -1;
    int cell = 0;
    int rb_start = 0;
    int k_ssb = 0;
    int advance = 0;
    int index = 0;
    int half = 0;
    double noise = 0.0;

    if (argc != 2 || !(file = fopen(argv[1], "r"))) {
        printf("pbch_selftest: give the case file of pbch_cases.py\nFAIL\n");
        return 1;
    }
    printf("pbch: estimates and LLRs of SSB jobs against py3gpp grids\n");
    while (fscanf(file, "%15s", word) == 1) {
        if (!strcmp(word, "case") || !strcmp(word, "end")) {
            if (number >= 0) {
                run_case(number, cell, rb_start, k_ssb, advance, index, half, noise);
                cases++;
            }
            if (!strcmp(word, "end"))
                break;
            memset(grid, 0, sizeof(grid));
            memset(has_bits, 0, sizeof(has_bits));
            if (fscanf(file, "%d %d %d %d %d %d %d %lf", &number, &cell, &rb_start, &k_ssb,
                       &advance, &index, &half, &noise) != 8)
                break;
        } else if (!strcmp(word, "re")) {
            int sym;
            int sc;
            int v[4];

            if (fscanf(file, "%d %d %d %d %d %d", &sym, &sc, &v[0], &v[1], &v[2], &v[3]) != 6 ||
                sym < 0 || sym > 3 || sc < 0 || sc >= SC)
                break;
            memcpy(grid[sym][sc], v, sizeof(v));
        } else if (!strcmp(word, "bits")) {
            int sym;
            int sc;
            int b0;
            int b1;

            if (fscanf(file, "%d %d %d %d", &sym, &sc, &b0, &b1) != 4 || sym < 0 || sym > 3 ||
                sc < 0 || sc >= SC)
                break;
            bits[sym][sc][0] = b0;
            bits[sym][sc][1] = b1;
            has_bits[sym][sc] = 1;
        } else {
            break;
        }
    }
    fclose(file);
    check(cases > 0 && !strcmp(word, "end"), "case file read to its end", -1);
    printf("%d cases, %d checks, %d failed\n%s\n", cases, checks, failures,
           failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}

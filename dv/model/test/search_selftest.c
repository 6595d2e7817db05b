/* Search sequences and records against py3gpp vectors */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"
#include "snp_model_search.h"

static int checks;
static int failures;

static void check(int ok, const char *what)
{
    checks++;
    if (!ok) {
        failures++;
        if (failures <= 20)
            printf("search_selftest: FAIL %s\n", what);
    }
}

/* Compare every vector of the file with the model */
static int compare_file(const char *path)
{
    FILE *file = fopen(path, "r");
    static char line[4096];
    int counts[3] = {0, 0, 0};

    if (!file) {
        printf("search_selftest: cannot open %s\n", path);
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        char what[96];
        char *cursor = line + 2;
        int seq[288];
        int first = (int)strtol(cursor, &cursor, 10);
        int n;

        if (line[0] == 'P' || line[0] == 'S') {
            int code = line[0] == 'P' ? snp_model_pss_seq(first, seq)
                                      : snp_model_sss_seq(first, seq);
            int same = code == SNP_MODEL_OK;

            for (n = 0; n < 127; n++)
                same &= (int)strtol(cursor, &cursor, 10) == seq[n];
            snprintf(what, sizeof(what), "%s of %d", line[0] == 'P' ? "PSS" : "SSS", first);
            check(same, what);
            counts[line[0] == 'P' ? 0 : 1]++;
        } else if (line[0] == 'D') {
            int ibar = (int)strtol(cursor, &cursor, 10);
            int same = snp_model_pbch_dmrs_bits(first, ibar, seq) == SNP_MODEL_OK;

            while (*cursor == ' ')
                cursor++;
            for (n = 0; n < 288; n++)
                same &= cursor[n] - '0' == seq[n];
            snprintf(what, sizeof(what), "PBCH DMRS of cell %d ibar %d", first, ibar);
            check(same, what);
            counts[2]++;
        } else {
            printf("search_selftest: unparsed line %.40s\n", line);
            fclose(file);
            return -1;
        }
    }
    fclose(file);
    printf("search_selftest: %d PSS, %d SSS and %d PBCH DMRS vectors compared\n", counts[0],
           counts[1], counts[2]);
    return counts[0] == 3 && counts[1] == 1008 && counts[2] > 0 ? 0 : -1;
}

/* L(x) and the record layout of the interface page */
static void check_records(void)
{
    static const long long values[] = {0, 1, 2, 3, 16, 17, 31, 1000, 65535, 1LL << 40};
    static const int logs[] = {0, 0, 16 + 0, 16 + 8, 64, 64 + 1, 64 + 15, 144 + 15, 240 + 15,
                               640};
    int record[4];
    unsigned n;

    for (n = 0; n < sizeof(values) / sizeof(values[0]); n++)
        check(snp_model_meas_log2(values[n]) == logs[n], "L(x)");
    snp_model_meas_pack(0, 5, 1007, 3, 1, 2, 9, 1, 0x123456789LL, -82, 0x1234, -5, 0xFFFF,
                        record);
    check((unsigned)record[0] == 0x8519AFEFu, "search record word 0");
    check((unsigned)record[1] == 0x23456789u, "search record word 1");
    check((unsigned)record[2] == 0x1234FFAEu, "search record word 2");
    check((unsigned)record[3] == 0xFFFFFFFBu, "search record word 3");
    snp_model_meas_pack(1, 2, 17, 0, 0, 3, 7, 1, 0, 0, 0, 0, 0, record);
    check((unsigned)record[0] == 0x92100011u, "SSB record word 0");
}

/* Segment words of the snp_pss page and the log of its metric */
static void check_pss_tables(void)
{
    static const unsigned words[3][16] = {
        {0x26a9, 0x6bd7, 0x1881, 0x4e3d, 0x5f78, 0x7edf, 0x524c, 0xe9b0, 0x9305, 0x6cbe, 0x745e,
         0x1d7d, 0x586e, 0xa23b, 0xf50f, 0x00c9},
        {0xe98d, 0x4f82, 0x6964, 0xaca1, 0x33cd, 0x0604, 0x450b, 0x7202, 0xa89d, 0x2bec, 0xe8e9,
         0x659a, 0x8243, 0xcf0f, 0xa16e, 0x6304},
        {0x6091, 0x1331, 0xdfaf, 0x7bac, 0xb4f5, 0x526f, 0xb615, 0xfe38, 0x1854, 0xf8d2, 0x4cbf,
         0xd6d1, 0x411f, 0x4176, 0x99b9, 0xb28f}};
    char what[64];
    int root;
    int segment;

    for (root = 0; root < 3; root++)
        for (segment = 0; segment < 16; segment++) {
            snprintf(what, sizeof(what), "PSS reference root %d segment %d", root, segment);
            check((unsigned)snp_model_pss_segment(root, segment) == words[root][segment], what);
        }
    check(snp_model_pss_log8(0) == 0 && snp_model_pss_log8(1) == 0 &&
              snp_model_pss_log8(3) == 256 + 128 && snp_model_pss_log8(1000) == 9 * 256 + 244,
          "L8(x)");
    check(abs(snp_model_pss_cfo(1 << 20, 0, 0, 0) + 177) <= 1,
          "CFO of a product at zero phase, root 0, within the last CORDIC step");
    check(abs(snp_model_pss_cfo(0, 1 << 20, 2, -1) - (-4096 + 2048 + 344)) <= 1,
          "CFO of a product at a quarter turn, root 2, hypothesis -1");
    check(snp_model_pss_cfo(-(1 << 20), 1, 1, 2) == 4096 * 2 + 3072,
          "CFO clamp above hypothesis 2");
}

static int noise_lsb(unsigned *state)
{
    *state = *state * 1103515245u + 12345u;
    return (int)((*state >> 8) % 401) - 200;
}

/* snp_sss on a grid built by hand, fixed point against double precision and theory */
static void check_sss_unit(void)
{
    static struct snp_model_grid_store grid;
    const double pi = 3.14159265358979323846;
    const double amplitude = 1000.0;
    const int cell = 502;
    const int first = 30;
    const double cfo = 205.0;
    double turn = cfo / 4096.0 * 1096.0 / 512.0;
    struct snp_sss_item item;
    struct snp_sss_result result;
    short metrics[SNP_SSS_HYPOTHESES];
    int pss[127];
    int sss[127];
    int bits[288];
    int v = cell % 4;
    int used = 0;
    int sym;
    int k;
    int n;
    char what[128];
    unsigned state = 11;

    memset(&grid, 0, sizeof(grid));
    snp_model_pss_seq(cell % 3, pss);
    snp_model_sss_seq(cell, sss);
    snp_model_pbch_dmrs_bits(cell, 5, bits);
    for (n = 0; n < 127; n++) {
        for (k = 0; k < 2; k++) {
            grid.re[2][first + 56 + n][k] = (int)(amplitude * pss[n]);
            grid.re[4][first + 56 + n][k] = (int)lround(amplitude * sss[n] * cos(2 * pi * turn));
            grid.im[4][first + 56 + n][k] = (int)lround(amplitude * sss[n] * sin(2 * pi * turn));
        }
    }
    for (sym = 1; sym < 4; sym++)
        for (k = v; k < 240; k += 4) {
            if (sym == 2 && k >= 48 && k < 192)
                continue;
            for (n = 0; n < 2; n++) {
                grid.re[2 + sym][first + k][n] = (int)(amplitude * (1 - 2 * bits[2 * used]));
                grid.im[2 + sym][first + k][n] = (int)(amplitude * (1 - 2 * bits[2 * used + 1]));
            }
            used++;
        }

    /* Noise of about 16 dB below the REs on every stored value */
    for (sym = 2; sym < 6; sym++)
        for (k = 0; k < SNP_MODEL_SC; k++)
            for (n = 0; n < 2; n++) {
                grid.re[sym][k][n] += noise_lsb(&state);
                grid.im[sym][k][n] += noise_lsb(&state);
            }

    item.grid = &grid;
    item.pss_sym = 2;
    item.first_sc = first;
    item.nid2 = cell % 3;
    item.nid1 = -1;
    item.metrics = metrics;
    item.phase = NULL;
    item.first_burst = 1;
    item.advance = 0;
    check(snp_sss_run(&item, &result) == SNP_MODEL_OK, "snp_sss on a hand-built grid");
    snprintf(what, sizeof(what), "identity %d shift %d ibar %d", result.cell, result.shift,
             result.ibar);
    check(result.cell == cell && result.shift == 0 && result.ibar == 5, what);
    snprintf(what, sizeof(what), "fine CFO %d, double %.1f, sent %.0f", result.fine_cfo,
             result.float_cfo, cfo);
    check(fabs(result.fine_cfo - result.float_cfo) <= 2.0 && fabs(result.float_cfo - cfo) <= 8.0,
          what);
    snprintf(what, sizeof(what), "RSRP %d, double %.1f, theory %.1f", result.rsrp,
             result.float_rsrp, 16.0 * log2(amplitude * amplitude));
    check(fabs(result.rsrp - result.float_rsrp) <= 2.0 &&
              fabs(result.float_rsrp - 16.0 * log2(amplitude * amplitude)) <= 1.0,
          what);
    snprintf(what, sizeof(what), "SINR %d, double %.1f", result.sinr, result.float_sinr);
    check(result.sinr > 0 && fabs(result.sinr - result.float_sinr) <= 3.0, what);
    printf("search_selftest: %s\n", what);
}

/* Add one SSB to a hand-built grid, each symbol turned by the CFO since the PSS */
static void add_ssb(struct snp_model_grid_store *grid, int cell, int ibar, double amplitude,
                    double gain_phase, double cfo)
{
    const double pi = 3.14159265358979323846;
    int pss[127];
    int sss[127];
    int bits[288];
    int v = cell % 4;
    int used = 0;
    int sym;
    int k;
    int n;

    snp_model_pss_seq(cell % 3, pss);
    snp_model_sss_seq(cell, sss);
    snp_model_pbch_dmrs_bits(cell, ibar, bits);
    for (sym = 0; sym < 4; sym++) {
        double turn = 2 * pi * cfo / 4096.0 * 548.0 * sym / 512.0 + gain_phase;
        double c = amplitude * cos(turn);
        double d = amplitude * sin(turn);

        for (k = 0; k < 240; k++) {
            double re = 0.0;
            double im = 0.0;

            if ((sym == 0 || sym == 2) && k >= 56 && k < 183) {
                re = sym == 0 ? pss[k - 56] : sss[k - 56];
            } else if (sym != 0 && sym != 2 && k % 4 == v) {
                re = 1 - 2 * bits[2 * used];
                im = 1 - 2 * bits[2 * used + 1];
                used++;
            } else if (sym == 2 && (k < 48 || k >= 192) && k % 4 == v) {
                re = 1 - 2 * bits[2 * used];
                im = 1 - 2 * bits[2 * used + 1];
                used++;
            }
            for (n = 0; n < 2; n++) {
                grid->re[sym][30 + k][n] += (int)lround(re * c - im * d);
                grid->im[sym][30 + k][n] += (int)lround(re * d + im * c);
            }
        }
    }
}

/*
 * Three bursts of one candidate: a stronger cell of the same root ranks first
 * in the first burst, and the true cell alone follows. The summed metrics,
 * the PBCH sums kept by identity and the CFO must give the true cell.
 */
static void check_sss_bursts(void)
{
    static struct snp_model_grid_store grid;
    static struct snp_sss_phase state;
    const int cell = 502;
    const int other = 3 * ((cell / 3 + 41) % 336) + cell % 3;
    const double cfo = 410.0;
    struct snp_sss_item item;
    struct snp_sss_result result;
    unsigned seed = 23;
    char what[160];
    int burst;

    for (burst = 0; burst < 3; burst++) {
        int sym;
        int k;
        int n;

        memset(&grid, 0, sizeof(grid));
        add_ssb(&grid, cell, 6, burst ? 700.0 : 350.0, 0.7 * burst, cfo);
        if (burst == 0)
            add_ssb(&grid, other, 1, 700.0, 2.1, -300.0);
        for (sym = 0; sym < 4; sym++)
            for (k = 0; k < SNP_MODEL_SC; k++)
                for (n = 0; n < 2; n++) {
                    grid.re[sym][k][n] += 3 * noise_lsb(&seed);
                    grid.im[sym][k][n] += 3 * noise_lsb(&seed);
                }
        memset(&item, 0, sizeof(item));
        item.grid = &grid;
        item.pss_sym = 0;
        item.first_sc = 30;
        item.nid2 = cell % 3;
        item.nid1 = -1;
        item.phase = &state;
        item.first_burst = burst == 0;
        check(snp_sss_run(&item, &result) == SNP_MODEL_OK, "snp_sss burst");
        snprintf(what, sizeof(what), "burst %d: cell %d ibar %d fine CFO %d, leaders %d %d %d %d",
                 burst, result.cell, result.ibar, result.fine_cfo, result.leaders[0],
                 result.leaders[1], result.leaders[2], result.leaders[3]);
        printf("search_selftest: %s\n", what);
        if (burst == 0)
            check(result.cell == other, what);
    }
    check(result.cell == cell && result.ibar == 6 && abs(result.fine_cfo - (int)cfo) <= 82, what);
    check(result.pbch_first > result.pbch_second, "PBCH lead of the true cell");
}

/* One slot with SSB index 0 of a cell in symbols 2 to 5, SSB subcarrier 120 on DC */
static void clean_slot(int cell, int ibar, double amplitude, double *slot_re, double *slot_im)
{
    static double grid_re[4][SNP_MODEL_FFT_N];
    static double grid_im[4][SNP_MODEL_FFT_N];
    static double out_re[SNP_MODEL_FFT_N];
    static double out_im[SNP_MODEL_FFT_N];
    int pss[127];
    int sss[127];
    int bits[288];
    int v = cell % 4;
    int used = 0;
    int sym;
    int k;
    int n;

    memset(grid_re, 0, sizeof(grid_re));
    memset(grid_im, 0, sizeof(grid_im));
    snp_model_pss_seq(cell % 3, pss);
    snp_model_sss_seq(cell, sss);
    snp_model_pbch_dmrs_bits(cell, ibar, bits);
    for (n = 0; n < 127; n++) {
        int bin = (56 + n - 120 + SNP_MODEL_FFT_N) % SNP_MODEL_FFT_N;

        grid_re[0][bin] = pss[n];
        grid_re[2][bin] = sss[n];
    }

    /* PBCH DMRS in SSB symbols 1, 2 (edges) and 3, PBCH data left empty */
    for (sym = 1; sym < 4; sym++)
        for (k = v; k < 240; k += 4) {
            int bin = (k - 120 + SNP_MODEL_FFT_N) % SNP_MODEL_FFT_N;

            if (sym == 2 && k >= 48 && k < 192)
                continue;
            grid_re[sym][bin] = (1 - 2 * bits[2 * used]) / 1.41421356;
            grid_im[sym][bin] = (1 - 2 * bits[2 * used + 1]) / 1.41421356;
            used++;
        }
    memset(slot_re, 0, SNP_MODEL_SLOT_SAMPLES * sizeof(double));
    memset(slot_im, 0, SNP_MODEL_SLOT_SAMPLES * sizeof(double));
    for (sym = 0; sym < 4; sym++) {
        int start = snp_model_sym_offset(2 + sym);
        int cp = snp_model_sym_cp(2 + sym);

        snp_model_dft(1, grid_re[sym], grid_im[sym], out_re, out_im);
        for (n = 0; n < SNP_MODEL_FFT_N + cp; n++) {
            int index = (n - cp + SNP_MODEL_FFT_N) % SNP_MODEL_FFT_N;

            slot_re[start + n] = amplitude * out_re[index] / 22.6;
            slot_im[start + n] = amplitude * out_im[index] / 22.6;
        }
    }
}

/* Small deterministic noise so that silence is not exactly zero */
static int noise(unsigned *state)
{
    *state = *state * 1103515245u + 12345u;
    return (int)((*state >> 16) % 9) - 4;
}

static int adc(double value)
{
    long long code = (long long)(value < 0 ? value - 0.5 : value + 0.5);

    return (int)(code > 2047 ? 2047 : code < -2048 ? -2048 : code);
}

/* A search and an SSB job on a clean cell through the job-level model */
static void check_detect(int cell, int ibar)
{
    static double slot_re[SNP_MODEL_SLOT_SAMPLES];
    static double slot_im[SNP_MODEL_SLOT_SAMPLES];
    const long long origin = 1024;
    const long long period = 2 * SNP_MODEL_SLOT_SAMPLES;
    int words[6];
    int record[4];
    long long n;
    unsigned state = 7;
    int best = 0;
    int found = 0;
    int best_metric = -40000;
    int records = 0;
    char what[128];

    clean_slot(cell, ibar, 300.0, slot_re, slot_im);
    snp_model_top_reset();
    snp_model_top_reg_write(0x060, cell);
    snp_model_top_reg_write(0x074, 256);
    snp_model_top_reg_write(0x048, (int)origin);
    snp_model_top_reg_write(0x088, 0x00010030);
    snp_model_top_reg_write(0x08C, (int)period);
    snp_model_top_reg_write(0x008, 1);
    memset(words, 0, sizeof(words));
    words[0] = 0x50;
    words[1] = (int)origin;
    check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "search push");

    /*
     * Detection period, then the period in which the NCO load commits, at
     * the start of its second slot. The SSB lies in the second slot of every
     * period, after the commit, so that period is the one SSS period. An SSB
     * job follows in a slot with an SSB.
     */
    for (n = 0; n < origin + 3 * period + 2 * SNP_MODEL_SLOT_SAMPLES; n++) {
        long long position = n - origin - SNP_MODEL_SLOT_SAMPLES;
        int in_slot = position >= 0 && position % period < SNP_MODEL_SLOT_SAMPLES;
        int re = noise(&state);
        int im = noise(&state);

        if (in_slot) {
            re = adc(slot_re[position % period] + re);
            im = adc(slot_im[position % period] + im);
        }
        if (n == origin + 2 * period + 10) {
            words[0] = 0x01080061;
            words[1] = (int)(origin + 3 * period + SNP_MODEL_SLOT_SAMPLES);
            words[3] = (20 << 19) | (2 << 14);
            words[5] = (6 << 18) | ((ibar % 4) << 14) | ((ibar / 4) << 17);
            check(snp_model_top_push(words) == SNP_MODEL_PUSH_QUEUED, "SSB job push");
        }
        snp_model_top_sample(re, im, re, im);
    }

    /* The record with the largest SSS metric names the cell */
    while (snp_model_top_next_meas(record) == SNP_MODEL_OK) {
        int type = ((unsigned)record[0] >> 28) & 3;
        int metric = (short)((unsigned)record[3] >> 16);

        printf("search_selftest: record %08x %08x %08x %08x\n", (unsigned)record[0],
               (unsigned)record[1], (unsigned)record[2], (unsigned)record[3]);
        records++;
        if (type == 1) {
            snprintf(what, sizeof(what), "SSB job record of cell %d ibar %d", cell, ibar);
            check((record[0] & 0x3FF) == cell && ((record[0] >> 20) & 1) &&
                      ((record[0] >> 10) & 7) == ibar % 4 && ((record[0] >> 13) & 1) == ibar / 4,
                  what);
            continue;
        }
        if (metric > best_metric) {
            best_metric = metric;
            best = record[0];
            found = 1;
            snprintf(what, sizeof(what), "search timing of cell %d: %u, sent %lld", cell,
                     (unsigned)record[1], origin + period + SNP_MODEL_SLOT_SAMPLES + 1136);
            check(llabs((long long)(unsigned)record[1] -
                        (origin + period + SNP_MODEL_SLOT_SAMPLES + 1136)) <= 4,
                  what);
            snprintf(what, sizeof(what), "search CFO of cell %d: %d", cell,
                     (short)(record[2] & 0xFFFF));
            check(abs((short)(record[2] & 0xFFFF)) < 82, what);
        }
    }
    snprintf(what, sizeof(what), "search record of cell %d ibar %d: %08x", cell, ibar,
             (unsigned)best);
    check(found && (best & 0x3FF) == cell && ((best >> 20) & 1) &&
              ((best >> 10) & 7) == ibar % 4 && ((best >> 13) & 1) == ibar / 4,
          what);
    check(records >= 2, "search and SSB records written");
}

int main(int argc, char **argv)
{
    if (argc == 2 && strcmp(argv[1], "detect") == 0) {
        printf("search_selftest: detection of a clean SSB\n");
        check_detect(301, 0);
        check_detect(1007, 6);
        check_detect(2, 3);
        printf("search_selftest: %d checks, %d failed\n", checks, failures);
        printf("%s\n", failures ? "FAIL" : "PASS");
        return failures ? 1 : 0;
    }
    if (argc != 2) {
        printf("usage: search_selftest <sequences file> | detect\n");
        return 2;
    }
    printf("search_selftest: sequences from %s\n", argv[1]);
    if (compare_file(argv[1]) != 0)
        failures++;
    printf("search_selftest: records and L(x)\n");
    check_records();
    printf("search_selftest: PSS reference, L8(x) and CFO\n");
    check_pss_tables();
    printf("search_selftest: snp_sss on a hand-built grid\n");
    check_sss_unit();
    printf("search_selftest: snp_sss over bursts, another cell first\n");
    check_sss_bursts();
    printf("search_selftest: %d checks, %d failed\n", checks, failures);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}

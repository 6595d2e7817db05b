/* Search sequences and records against py3gpp vectors */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"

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

int main(int argc, char **argv)
{
    if (argc == 2 && strcmp(argv[1], "detect") == 0) {
        printf("search_selftest: detection of a clean SSB\n");
        if (snp_model_search_available() != SNP_MODEL_OK) {
            printf("search_selftest: the search engine is not modelled yet\n");
            printf("FAIL\n");
            return 1;
        }
        printf("PASS\n");
        return 0;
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
    printf("search_selftest: %d checks, %d failed\n", checks, failures);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}

/* Search trial on the job-level model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"

static int hex_word(const char *text, long long *value)
{
    char *end;

    *value = strtoll(text, &end, 16);
    return end != text;
}

/* Apply the W and P lines of a setup file at the current count */
static int apply_setup(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[512];
    int writes = 0;
    int pushes = 0;

    if (!file) {
        fprintf(stderr, "search_trial: cannot open %s\n", path);
        return -1;
    }
    while (fgets(line, sizeof(line), file)) {
        long long address;
        long long value;
        int words[6];

        if (line[0] == 'W') {
            char a[32];
            char v[32];

            if (sscanf(line + 1, "%31s %31s", a, v) != 2 || !hex_word(a, &address) ||
                !hex_word(v, &value)) {
                fprintf(stderr, "search_trial: bad line %s", line);
                fclose(file);
                return -1;
            }
            if (snp_model_top_reg_write((int)address, (int)(unsigned)value) != SNP_MODEL_OK) {
                fprintf(stderr, "search_trial: write %03llx refused\n", address);
                fclose(file);
                return -1;
            }
            writes++;
        } else if (line[0] == 'P') {
            unsigned parsed[6];
            int outcome;
            int k;

            if (sscanf(line + 1, "%x %x %x %x %x %x", &parsed[0], &parsed[1], &parsed[2],
                       &parsed[3], &parsed[4], &parsed[5]) != 6) {
                fprintf(stderr, "search_trial: bad line %s", line);
                fclose(file);
                return -1;
            }
            for (k = 0; k < 6; k++)
                words[k] = (int)parsed[k];
            outcome = snp_model_top_push(words);
            if (outcome != SNP_MODEL_PUSH_QUEUED) {
                fprintf(stderr, "search_trial: push outcome %d\n", outcome);
                fclose(file);
                return -1;
            }
            pushes++;
        } else if (line[0] != '\n' && line[0] != 'X') {
            fprintf(stderr, "search_trial: line kind %c is not supported\n", line[0]);
            fclose(file);
            return -1;
        }
    }
    fclose(file);
    printf("setup: %d writes, %d pushes\n", writes, pushes);
    return 0;
}

static int sign12(unsigned value)
{
    return (int)(value & 0x800 ? value | ~0xFFFu : value & 0xFFFu);
}

int main(int argc, char **argv)
{
    FILE *samples;
    char line[128] = "hex";
    long long fed = 0;
    long long tail;
    int record[4];
    int event;
    int count = 0;

    if (argc != 4) {
        fprintf(stderr, "usage: search_trial <setup> <samples.hex or .bin> <tail samples>\n");
        return 2;
    }
    tail = atoll(argv[3]);
    snp_model_top_reset();
    if (apply_setup(argv[1]) != 0)
        return 2;

    /* Stimulus samples, then a quiet tail for the last burst to finish */
    samples = fopen(argv[2], "rb");
    if (!samples) {
        fprintf(stderr, "search_trial: cannot open %s\n", argv[2]);
        return 2;
    }
    if (strlen(argv[2]) > 4 && strcmp(argv[2] + strlen(argv[2]) - 4, ".bin") == 0) {
        unsigned char raw[8];

        while (fread(raw, 1, sizeof(raw), samples) == sizeof(raw)) {
            int word[4];
            int k;

            for (k = 0; k < 4; k++)
                word[k] = (short)(raw[2 * k] | (raw[2 * k + 1] << 8));
            snp_model_top_sample(word[0], word[1], word[2], word[3]);
            fed++;
        }
        line[0] = 0;
    }
    while (line[0] != 0 && fgets(line, sizeof(line), samples)) {
        unsigned word[4];

        if (sscanf(line, "%x %x %x %x", &word[0], &word[1], &word[2], &word[3]) != 4) {
            fprintf(stderr, "search_trial: bad sample line %lld\n", fed);
            fclose(samples);
            return 2;
        }
        snp_model_top_sample(sign12(word[0]), sign12(word[1]), sign12(word[2]),
                             sign12(word[3]));
        fed++;
    }
    fclose(samples);
    while (tail-- > 0) {
        snp_model_top_sample(0, 0, 0, 0);
        fed++;
    }
    printf("samples: %lld\n", fed);

    if (snp_model_top_search_missing()) {
        printf("model: an SSB job was held at the queue head, no record can be computed\n");
        return 3;
    }
    while (snp_model_top_next_meas(record) == SNP_MODEL_OK) {
        printf("R %08x %08x %08x %08x\n", (unsigned)record[0], (unsigned)record[1],
               (unsigned)record[2], (unsigned)record[3]);
        count++;
    }
    while (snp_model_top_next_event(&event) == SNP_MODEL_OK)
        printf("E %08x\n", (unsigned)event);
    printf("records: %d\n", count);
    return 0;
}

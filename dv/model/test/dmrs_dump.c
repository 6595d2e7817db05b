/* DMRS dump for cross-checks */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "snp_model.h"

struct option_value {
    const char *name;
    int value;
};

static struct option_value options[] = {
    {"pdcch", 0}, {"type", 1}, {"double", 0}, {"port", 0}, {"nscid", 0},
    {"nid", 0}, {"slot", 0}, {"sym", 2}, {"second", 0}, {"rb_start", 0},
    {"rb_num", 25}, {"crb_offset", 0}, {"cdm", 2}};

#define OPTION_COUNT ((int)(sizeof(options) / sizeof(options[0])))

static int option(const char *name)
{
    int k;

    for (k = 0; k < OPTION_COUNT; k++)
        if (!strcmp(options[k].name, name))
            return options[k].value;
    return 0;
}

int main(int argc, char **argv)
{
    int desc[6] = {0};
    int sc[SNP_MODEL_SC];
    double re[SNP_MODEL_SC];
    double im[SNP_MODEL_SC];
    int count;
    int first;
    int status;
    int arg;
    int k;

    /* Parse name=value arguments */
    for (arg = 1; arg < argc; arg++) {
        char *equals = strchr(argv[arg], '=');
        int found = 0;

        if (equals) {
            *equals = '\0';
            for (k = 0; k < OPTION_COUNT; k++)
                if (!strcmp(options[k].name, argv[arg])) {
                    options[k].value = atoi(equals + 1);
                    found = 1;
                }
        }
        if (!found) {
            fprintf(stderr, "usage: %s [name=value ...], names:", argv[0]);
            for (k = 0; k < OPTION_COUNT; k++)
                fprintf(stderr, " %s", options[k].name);
            fprintf(stderr, "\n");
            return 2;
        }
    }

    /* Build a descriptor that covers the symbol */
    first = option("sym") - option("second");
    desc[0] = (option("pdcch") ? 2 : 3) | (first << 18) | ((option("double") + 1) << 22);
    desc[3] = (option("slot") << 10) | (option("rb_start") << 14) | (option("rb_num") << 19) |
              ((option("type") - 1) << 24) | (option("double") << 25) | (option("cdm") << 26) |
              ((option("port") & ~1) << 28);
    desc[4] = option("nid") | (option("nscid") << 16) | (1 << (17 + first));

    status = snp_model_rs_dmrs_port(desc, option("crb_offset") << 16, option("sym"),
                                    option("second"), option("port"), sc, re, im, &count);
    if (status != SNP_MODEL_OK) {
        fprintf(stderr, "dmrs_dump: parameters rejected (%d)\n", status);
        return 1;
    }
    for (k = 0; k < count; k++)
        printf("%d %.9f %.9f\n", sc[k], re[k], im[k]);
    return 0;
}

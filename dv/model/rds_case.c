/* Directed case reader */

#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rds_case.h"

static const char protein_letters[] = "ABCDEFGHIJKLMNOPQRSTUVWXYZ012345";

int rds_symbol_of(int alphabet, int letter)
{
    const char *found;

    letter = toupper(letter);
    if (alphabet == RDS_ALPHA_DNA2) {
        switch (letter) {
        case 'A':
            return 0;
        case 'C':
            return 1;
        case 'G':
            return 2;
        case 'T':
            return 3;
        default:
            return -1;
        }
    }
    found = strchr(protein_letters, letter);
    if (!found || letter == 0)
        return -1;
    return (int)(found - protein_letters);
}

static char *trim(char *text)
{
    char *end;

    while (isspace((unsigned char)*text))
        text++;
    end = text + strlen(text);
    while (end > text && isspace((unsigned char)end[-1]))
        *--end = 0;
    return text;
}

static int read_symbols(int alphabet, const char *text, uint8_t *out, int *length)
{
    int count = 0;

    for (; *text; text++) {
        int symbol = rds_symbol_of(alphabet, *text);

        if (symbol < 0 || count >= RDS_CASE_MAX_LEN)
            return -1;
        out[count++] = (uint8_t)symbol;
    }
    *length = count;
    return count > 0 ? 0 : -1;
}

int rds_case_read(const char *path, rds_case *test, char *error, size_t size)
{
    FILE *file = fopen(path, "r");
    static char line[2 * RDS_CASE_MAX_LEN];
    static char query_text[2 * RDS_CASE_MAX_LEN];
    static char target_text[2 * RDS_CASE_MAX_LEN];
    int match = 0;
    int mismatch = 0;
    int line_number = 0;
    int sub_count = 0;
    int sub_a[64];
    int sub_b[64];
    int sub_value[64];
    int k;

    if (!file) {
        snprintf(error, size, "cannot open %s", path);
        return -1;
    }
    memset(test, 0, sizeof(*test));
    rds_params_init(&test->params);
    strcpy(test->compare, "none");
    query_text[0] = 0;
    target_text[0] = 0;

    while (fgets(line, sizeof(line), file)) {
        char *text = trim(line);
        char *equals;
        char *key;
        char *value;

        line_number++;
        if (*text == 0 || *text == '#')
            continue;
        equals = strchr(text, '=');
        if (!equals) {
            snprintf(error, size, "%s:%d: expected key=value", path, line_number);
            fclose(file);
            return -1;
        }
        *equals = 0;
        key = trim(text);
        value = trim(equals + 1);

        if (!strcmp(key, "name")) {
            snprintf(test->name, sizeof(test->name), "%s", value);
        } else if (!strcmp(key, "mode")) {
            if (!strcmp(value, "global"))
                test->params.mode = RDS_MODE_GLOBAL;
            else if (!strcmp(value, "extension"))
                test->params.mode = RDS_MODE_EXTEND;
            else if (!strcmp(value, "local"))
                test->params.mode = RDS_MODE_LOCAL;
            else
                goto bad_value;
        } else if (!strcmp(key, "alphabet")) {
            if (!strcmp(value, "dna"))
                test->params.alphabet = RDS_ALPHA_DNA2;
            else if (!strcmp(value, "protein"))
                test->params.alphabet = RDS_ALPHA_PROT5;
            else
                goto bad_value;
        } else if (!strcmp(key, "width")) {
            test->params.width = atoi(value);
        } else if (!strcmp(key, "match")) {
            match = atoi(value);
        } else if (!strcmp(key, "mismatch")) {
            mismatch = atoi(value);
        } else if (!strcmp(key, "sub")) {
            char a;
            char b;
            int score;

            if (sub_count >= 64 || sscanf(value, "%c,%c,%d", &a, &b, &score) != 3)
                goto bad_value;
            sub_a[sub_count] = a;
            sub_b[sub_count] = b;
            sub_value[sub_count] = score;
            sub_count++;
        } else if (!strcmp(key, "q1")) {
            test->params.q1 = atoi(value);
        } else if (!strcmp(key, "e1")) {
            test->params.e1 = atoi(value);
        } else if (!strcmp(key, "q2")) {
            test->params.q2 = atoi(value);
        } else if (!strcmp(key, "e2")) {
            test->params.e2 = atoi(value);
        } else if (!strcmp(key, "zdrop")) {
            if (!strcmp(value, "off")) {
                test->params.zdrop_en = 0;
            } else {
                test->params.zdrop_en = 1;
                test->params.zdrop = atoi(value);
            }
        } else if (!strcmp(key, "bonus")) {
            test->params.bonus = atoi(value);
        } else if (!strcmp(key, "traceback")) {
            test->params.traceback = atoi(value);
        } else if (!strcmp(key, "query")) {
            snprintf(query_text, sizeof(query_text), "%s", value);
        } else if (!strcmp(key, "target")) {
            snprintf(target_text, sizeof(target_text), "%s", value);
        } else if (!strcmp(key, "compare")) {
            snprintf(test->compare, sizeof(test->compare), "%s", value);
        } else if (!strcmp(key, "expect_score")) {
            test->has_score = 1;
            test->score = atoi(value);
        } else if (!strcmp(key, "expect_end")) {
            test->has_end = sscanf(value, "%d,%d", &test->end_i, &test->end_j) == 2;
            if (!test->has_end)
                goto bad_value;
        } else if (!strcmp(key, "expect_gmax")) {
            test->has_gmax = 1;
            test->gmax = atoi(value);
        } else if (!strcmp(key, "expect_term")) {
            test->has_term = 1;
            if (!strcmp(value, "end"))
                test->term = RDS_TERM_END;
            else if (!strcmp(value, "zdrop"))
                test->term = RDS_TERM_ZDROP;
            else if (!strcmp(value, "trap"))
                test->term = RDS_TERM_TRAP;
            else
                goto bad_value;
        } else if (!strcmp(key, "expect_last_d")) {
            test->has_last_d = 1;
            test->last_d = atoi(value);
        } else if (!strcmp(key, "expect_cells")) {
            test->has_cells = 1;
            test->cells = atol(value);
        } else if (!strcmp(key, "expect_start")) {
            test->has_start = sscanf(value, "%d,%d", &test->start_i, &test->start_j) == 2;
            if (!test->has_start)
                goto bad_value;
        } else if (!strcmp(key, "expect_ops")) {
            test->has_ops = 1;
            snprintf(test->ops, sizeof(test->ops), "%s", value);
        } else {
            snprintf(error, size, "%s:%d: unknown key %s", path, line_number, key);
            fclose(file);
            return -1;
        }
        continue;

    bad_value:
        snprintf(error, size, "%s:%d: bad value for %s", path, line_number, key);
        fclose(file);
        return -1;
    }
    fclose(file);

    /* Build the table and sequences */
    rds_params_set_simple(&test->params, match, mismatch);
    for (k = 0; k < sub_count; k++) {
        int a = rds_symbol_of(test->params.alphabet, sub_a[k]);
        int b = rds_symbol_of(test->params.alphabet, sub_b[k]);

        if (a < 0 || b < 0) {
            snprintf(error, size, "%s: bad symbol in sub", path);
            return -1;
        }
        test->params.sub[a][b] = (int8_t)sub_value[k];
    }
    if (read_symbols(test->params.alphabet, query_text, test->query,
                     &test->params.query_len) != 0 ||
        read_symbols(test->params.alphabet, target_text, test->target,
                     &test->params.target_len) != 0) {
        snprintf(error, size, "%s: bad or missing query or target", path);
        return -1;
    }
    test->params.query = test->query;
    test->params.target = test->target;
    if (test->name[0] == 0)
        snprintf(test->name, sizeof(test->name), "%s", path);
    return 0;
}

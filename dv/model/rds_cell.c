/* Difference-form cell */

#include "rds_model.h"

static int max2(int a, int b)
{
    return a > b ? a : b;
}

/* Pick the first candidate that reaches the maximum */
static int pick(const int *value, const int *valid, const int *origin, int count,
                int *best)
{
    int k;
    int found = 0;
    int code = 0;

    for (k = 0; k < count; k++) {
        if (!valid[k])
            continue;
        if (!found || value[k] > *best) {
            *best = value[k];
            code = origin[k];
            found = 1;
        }
    }
    return code;
}

int rds_model_cell(int mode, int q1, int e1, int q2, int e2, int s,
                   int up_ok, int left_ok, int diag_ok,
                   int up_v, int up_x1, int up_x2, int up_u,
                   int left_u, int left_y1, int left_y2, int left_v,
                   int diag_sat, int up_base_sat, int left_base_sat,
                   int *u, int *v, int *x1, int *y1, int *x2, int *y2,
                   int *dir)
{
    int local = (mode == RDS_MODE_LOCAL);
    int value[6];
    int valid[6];
    int origin[6];
    int best = 0;
    int code;
    int byte = 0;

    /* Open a gap against a masked neighbour */
    *x1 = -q1 - e1;
    *x2 = -q2 - e2;
    *y1 = -q1 - e1;
    *y2 = -q2 - e2;
    *u = 0;
    *v = 0;

    /* Fill candidates in tie order */
    origin[0] = RDS_ORIGIN_ZERO;
    origin[1] = RDS_ORIGIN_DIAG;
    origin[2] = RDS_ORIGIN_E1;
    origin[3] = RDS_ORIGIN_F1;
    origin[4] = RDS_ORIGIN_E2;
    origin[5] = RDS_ORIGIN_F2;

    if (diag_ok && (up_ok || left_ok)) {
        int a1 = up_x1 + up_v;
        int a2 = up_x2 + up_v;
        int b1 = left_y1 + left_u;
        int b2 = left_y2 + left_u;

        value[0] = -diag_sat;
        valid[0] = local;
        value[1] = s;
        valid[1] = 1;
        value[2] = a1;
        valid[2] = up_ok;
        value[3] = b1;
        valid[3] = left_ok;
        value[4] = a2;
        valid[4] = up_ok;
        value[5] = b2;
        valid[5] = left_ok;
        code = pick(value, valid, origin, 6, &best);

        if (up_ok) {
            *u = best - up_v;
            *x1 = max2(-q1, a1 - best) - e1;
            *x2 = max2(-q2, a2 - best) - e2;
            if (a1 - best > -q1)
                byte |= RDS_DIR_EXT_X1;
            if (a2 - best > -q2)
                byte |= RDS_DIR_EXT_X2;
        }
        if (left_ok) {
            *v = best - left_u;
            *y1 = max2(-q1, b1 - best) - e1;
            *y2 = max2(-q2, b2 - best) - e2;
            if (b1 - best > -q1)
                byte |= RDS_DIR_EXT_Y1;
            if (b2 - best > -q2)
                byte |= RDS_DIR_EXT_Y2;
        }
    } else if (!diag_ok && up_ok && !left_ok) {
        /* Write the cell relative to its up neighbour */
        value[0] = -(up_base_sat + up_u);
        valid[0] = local;
        valid[1] = 0;
        value[2] = up_x1;
        valid[2] = 1;
        valid[3] = 0;
        value[4] = up_x2;
        valid[4] = 1;
        valid[5] = 0;
        value[1] = value[3] = value[5] = 0;
        code = pick(value, valid, origin, 6, &best);

        *u = best;
        *x1 = max2(-q1, up_x1 - best) - e1;
        *x2 = max2(-q2, up_x2 - best) - e2;
        if (up_x1 - best > -q1)
            byte |= RDS_DIR_EXT_X1;
        if (up_x2 - best > -q2)
            byte |= RDS_DIR_EXT_X2;
    } else if (!diag_ok && left_ok && !up_ok) {
        /* Write the cell relative to its left neighbour */
        value[0] = -(left_base_sat + left_v);
        valid[0] = local;
        valid[1] = 0;
        valid[2] = 0;
        value[3] = left_y1;
        valid[3] = 1;
        valid[4] = 0;
        value[5] = left_y2;
        valid[5] = 1;
        value[1] = value[2] = value[4] = 0;
        code = pick(value, valid, origin, 6, &best);

        *v = best;
        *y1 = max2(-q1, left_y1 - best) - e1;
        *y2 = max2(-q2, left_y2 - best) - e2;
        if (left_y1 - best > -q1)
            byte |= RDS_DIR_EXT_Y1;
        if (left_y2 - best > -q2)
            byte |= RDS_DIR_EXT_Y2;
    } else {
        *dir = 0;
        return -1;
    }

    *dir = byte | code;
    return 0;
}

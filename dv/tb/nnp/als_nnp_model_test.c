#include <stdio.h>
#include <string.h>

#include "als_model.h"

static int checks;
static int failures;

static void check(int ok, const char *what)
{
    checks++;
    if (!ok) {
        failures++;
        printf("FAIL %s\n", what);
    }
}

static unsigned long long cleaned(unsigned rec, int y1, int y2)
{
    y1 = y1 > 127 ? 127 : (y1 < -128 ? -128 : y1);
    y2 = y2 > 127 ? 127 : (y2 < -128 ? -128 : y2);
    return rec | (unsigned long long)(y1 & 0xff) << 31 | (unsigned long long)(y2 & 0xff) << 39;
}

static unsigned record(int type, int bank, int first, int last)
{
    return (unsigned)type | (unsigned)bank << 6 | (unsigned)first << 7 | (unsigned)last << 8;
}

/* values worked by hand from T = round(127 tanh(s / 4)) */
static void tanh_test(void)
{
    static const int u[] = {-128, -121, -1, 0, 4, 7, 8, 16, 120, 127};
    static const int h[] = {-127, -127, -4, 0, 16, 27, 31, 59, 127, 127};
    int errors = 0;
    int i;
    int previous = -128;

    for (i = 0; i < (int)(sizeof(u) / sizeof(u[0])); i++)
        if (als_mdl_nn_tanh(u[i]) != h[i]) {
            errors++;
            printf("tanh_pl(%d) = %d, expected %d\n", u[i], als_mdl_nn_tanh(u[i]), h[i]);
        }
    check(errors == 0, "tanh_pl known values");

    errors = 0;
    for (i = -128; i < 128; i++) {
        if (als_mdl_nn_tanh(i) < previous)
            errors++;
        previous = als_mdl_nn_tanh(i);
    }
    check(errors == 0, "tanh_pl never falls");
}

static void eval_test(void)
{
    als_mdl_nn_bank_t bank;
    int x[20];
    int est[2];
    int i;

    memset(&bank, 0, sizeof(bank));
    for (i = 0; i < 20; i++)
        x[i] = (i * 37) % 256 - 128;
    als_mdl_nn_eval(&bank, x, est);
    check(est[0] == 0 && est[1] == 0, "zero bank gives zero estimates");

    /* one path through neuron 0 of every layer: 16 -> 59 -> 7 -> 27 -> 3 -> 12 -> 2 -> 8 */
    memset(x, 0, sizeof(x));
    x[0] = 16;
    bank.w[0] = 1;
    bank.w[160] = 1;
    bank.w[224] = 1;
    bank.w[288] = 1;
    bank.w[352] = 2;
    bank.b[32] = -3;
    bank.w[360] = -128;
    bank.b[33] = 5;
    bank.shifts = 0x0300 | (15 << 12);
    als_mdl_nn_eval(&bank, x, est);
    check(est[0] == -3 && est[1] == 5, "single path, out shift 15");
    bank.shifts = 0x0300;
    als_mdl_nn_eval(&bank, x, est);
    check(est[0] == 13 && est[1] == -128, "single path, out shift 0");

    /* accumulator extremes: layers alternate between +127 and -127 */
    for (i = 0; i < 368; i++)
        bank.w[i] = -128;
    for (i = 0; i < 34; i++)
        bank.b[i] = -128;
    for (i = 0; i < 20; i++)
        x[i] = -128;
    bank.shifts = 0;
    als_mdl_nn_eval(&bank, x, est);
    check(est[0] == 127 && est[1] == 127, "all -128, shifts 0");
    bank.shifts = 15 << 12;
    als_mdl_nn_eval(&bank, x, est);
    check(est[0] == -124 && est[1] == -124, "all -128, out shift 15");
}

/* two reads: neighbours across the boundary must not count */
static void stream_test(void)
{
    static als_mdl_nn_bank_t bank[2];
    unsigned rec[16];
    int y1[16];
    int y2[16];
    int l1[16];
    int l2[16];
    int arrival[16];
    int release[16];
    unsigned long long out[16];
    int x[20];
    int est[2];
    int k;
    int errors = 0;

    memset(bank, 0, sizeof(bank));
    for (k = 0; k < 16; k++) {
        rec[k] = record(0, 0, k == 0 || k == 8, k == 3 || k == 11);
        if (k > 3 && k < 8)
            rec[k] = record(3, 0, 0, 0);
        if (k > 11)
            rec[k] = record(3, 0, 0, 0);
        y1[k] = 10 * k - 70;
        y2[k] = 60 - 9 * k;
        l1[k] = 1000 * k - 5000;
        l2[k] = 8191 - 1000 * k;
    }
    rec[2] = record(1, 0, 0, 0);
    rec[9] = record(2, 0, 0, 0);
    als_mdl_nn_stream(bank, 16, rec, y1, y2, l1, l2, out);
    for (k = 0; k < 16; k++) {
        int type = (int)(rec[k] & 3u);
        int first = k == 0 || k == 8;
        int e1 = (type == 0 || type == 2) && !first ? y1[k] : 0;
        int e2 = (type == 0 || type == 1) ? y2[k] : 0;
        if (out[k] != cleaned(rec[k], e1, e2))
            errors++;
    }
    check(errors == 0, "zero bank passes the samples");

    /* random bank 1, so that every input moves the estimates */
    for (k = 0; k < 368; k++)
        bank[1].w[k] = (int)((k * 2654435761u) >> 24) - 128;
    for (k = 0; k < 34; k++)
        bank[1].b[k] = (int)((k * 40503u + 7u) & 31u) - 16;
    bank[1].shifts = 0x7554;
    for (k = 0; k < 16; k++)
        rec[k] |= 1u << 6;
    als_mdl_nn_stream(bank, 16, rec, y1, y2, l1, l2, out);

    /* step 3 ends read A: step 2 is a track-2 slip, steps 4 and 5 padding */
    memset(x, 0, sizeof(x));
    x[0] = y1[1];
    x[2] = y1[3];
    x[5] = y2[1];
    x[6] = y2[2];
    x[7] = y2[3];
    x[10] = -128;
    x[12] = -125;
    x[15] = x[16] = x[17] = 127;
    als_mdl_nn_eval(&bank[1], x, est);
    check(out[3] == cleaned(rec[3], y1[3] - est[0], y2[3] - est[1]),
          "last real step of a read");

    /* step 8 starts read B: step 9 is a track-1 slip */
    memset(x, 0, sizeof(x));
    x[2] = y1[8];
    x[3] = y1[9];
    x[4] = y1[10];
    x[7] = y2[8];
    x[9] = y2[10];
    x[12] = x[13] = x[14] = 127;
    x[17] = 11;
    x[19] = -114;
    als_mdl_nn_eval(&bank[1], x, est);
    check(out[8] == cleaned(rec[8], 0, y2[8] - est[1]), "first step of a read");
    check(est[0] != 0 && est[1] != 0, "estimates of the random bank are not zero");

    /* release: by the arrival of step k + 2, or by an empty slot once the places ahead hold padding */
    for (k = 0; k < 16; k++)
        arrival[k] = k / 2;
    als_mdl_nn_release(16, rec, arrival, release);
    check(release[0] == 1 && release[1] == 1 && release[2] == 2 && release[5] == 3 && release[12] == 7 &&
              release[13] == 7 && release[14] == 8 && release[15] == 8,
          "release at full arrival");
    for (k = 0; k < 16; k++)
        arrival[k] = 3 * k;
    als_mdl_nn_release(16, rec, arrival, release);
    check(release[0] == 6 && release[3] == 15 && release[4] == 15 && release[5] == 16 && release[6] == 19 &&
              release[7] == 22 && release[8] == 30 && release[11] == 39 && release[12] == 39 &&
              release[13] == 40 && release[14] == 43 && release[15] == 46,
          "release at one step in three cycles");
}

static int draw(unsigned *seed)
{
    *seed = *seed * 1103515245u + 12345u;
    return (int)((*seed >> 8) & 0xffff);
}

/* the stream handle, fed cycle by cycle, against the sequence functions */
static void handle_test(void)
{
    enum { STEPS = 4000 };
    static als_mdl_nn_bank_t bank[2];
    static unsigned rec[STEPS];
    static int y1[STEPS], y2[STEPS], l1[STEPS], l2[STEPS], arrival[STEPS], release[STEPS];
    static unsigned long long out[STEPS];
    static int bytes[2][402];
    unsigned seed = 12345u;
    void *h;
    int k = 0;
    int b;
    int i;
    int cycle = 0;
    int lane = 0;
    int value_errors = 0;
    int release_errors = 0;

    for (b = 0; b < 2; b++) {
        for (i = 0; i < 402; i++)
            bytes[b][i] = draw(&seed) % 256 - 128;
        memcpy(bank[b].w, bytes[b], sizeof(bank[b].w));
        memcpy(bank[b].b, bytes[b] + 368, sizeof(bank[b].b));
        bank[b].shifts = 0x5364 + b * 0x1111;
    }
    while (k < STEPS) {
        int real = 1 + draw(&seed) % 150;
        int total = 64 * ((real - 1) / 64 + 1) + 32;
        for (i = 0; i < total && k < STEPS; i++, k++) {
            int type = i < real ? draw(&seed) % 3 : 3;
            int bank_bit = draw(&seed) & 1;
            rec[k] = record(type, bank_bit, i == 0, i == real - 1) | (unsigned)(draw(&seed) & 0x3ff) << 19;
            y1[k] = draw(&seed) % 256 - 128;
            y2[k] = draw(&seed) % 256 - 128;
            l1[k] = draw(&seed) % 16384 - 8192;
            l2[k] = draw(&seed) % 16384 - 8192;
            if (lane == 2 || draw(&seed) % 3 == 0) {
                cycle += 1 + (draw(&seed) % 4 == 0 ? draw(&seed) % 5 : 0);
                lane = 0;
            }
            arrival[k] = cycle;
            lane++;
        }
    }

    als_mdl_nn_stream(bank, STEPS, rec, y1, y2, l1, l2, out);
    als_mdl_nn_release(STEPS, rec, arrival, release);
    h = als_mdl_nn_create();
    als_mdl_nn_set_bank(h, 0, bytes[0], bank[0].shifts);
    als_mdl_nn_set_bank(h, 1, bytes[1], bank[1].shifts);
    for (k = 0; k < STEPS; k++)
        als_mdl_nn_push(h, (int)rec[k], y1[k], y2[k], l1[k], l2[k], arrival[k]);
    als_mdl_nn_advance(h, cycle + 10);
    for (k = 0; k < STEPS; k++) {
        int lo;
        int hi;
        int due;
        if (!als_mdl_nn_get(h, k, &lo, &hi, &due)) {
            /* only the real steps at the very end wait for neighbours that never come */
            if (k < STEPS - 2 || release[k] >= 0)
                release_errors++;
            continue;
        }
        if (((unsigned long long)(unsigned)hi << 32 | (unsigned)lo) != out[k])
            value_errors++;
        if (due != release[k] || due < arrival[k])
            release_errors++;
    }
    check(als_mdl_nn_errors(h) == 0, "handle: pushes in order");
    check(value_errors == 0, "handle: steps equal the sequence function");
    check(release_errors == 0, "handle: releases equal the sequence function");
    als_mdl_nn_free(h);
}

int main(void)
{
    tanh_test();
    eval_test();
    stream_test();
    handle_test();
    printf("%d checks, %d failures\n", checks, failures);
    return failures ? 1 : 0;
}

#include "als_regs.h"

/* registers without a reset macro in the header reset to zero */
static const struct {
    const char *name;
    unsigned offset;
    unsigned reset;
} als_regs_table[] = {
    {"ID", ALS_ID, ALS_ID_VALUE},
    {"CTRL", ALS_CTRL, 0u},
    {"STATUS", ALS_STATUS, ALS_STATUS_RESET},
    {"STICKY", ALS_STICKY, 0u},
    {"LATENCY", ALS_LATENCY, ALS_LATENCY_RESET},
    {"FRAME", ALS_FRAME, ALS_FRAME_RESET},
    {"SYNC1", ALS_SYNC1, ALS_SYNC_RESET},
    {"SYNC2", ALS_SYNC2, ALS_SYNC_RESET},
    {"DET", ALS_DET, ALS_DET_RESET},
    {"LOOP", ALS_LOOP, ALS_LOOP_RESET},
    {"PREEQ", ALS_PREEQ, ALS_PREEQ_RESET},
    {"LMS", ALS_LMS, ALS_LMS_RESET},
    {"LOCK", ALS_LOCK, ALS_LOCK_RESET},
    {"GEAR", ALS_GEAR, ALS_GEAR_RESET},
    {"TONE", ALS_TONE, ALS_TONE_RESET},
    {"BURST", ALS_BURST, ALS_BURST_RESET},
    {"SATCNT1", ALS_SATCNT1, 0u},
    {"SATCNT2", ALS_SATCNT2, 0u},
    {"MISSCNT1", ALS_MISSCNT1, 0u},
    {"MISSCNT2", ALS_MISSCNT2, 0u},
    {"DROPCNT1", ALS_DROPCNT1, 0u},
    {"DROPCNT2", ALS_DROPCNT2, 0u},
    {"ENDCNT1", ALS_ENDCNT1, 0u},
    {"ENDCNT2", ALS_ENDCNT2, 0u},
    {"CAPPOS", ALS_CAPPOS, 0u},
    {"HOLDCNT", ALS_HOLDCNT, 0u},
};

int als_regs_count(void)
{
    return (int)(sizeof als_regs_table / sizeof als_regs_table[0]);
}

int als_regs_offset(int index)
{
    return (int)als_regs_table[index].offset;
}

unsigned als_regs_reset(int index)
{
    return als_regs_table[index].reset;
}

const char *als_regs_name(int index)
{
    return als_regs_table[index].name;
}

int als_regs_bank_coef(int bank, int filter, int tap)
{
    return (int)ALS_BANK_COEF(bank, filter, tap);
}

unsigned als_regs_sticky_miss(int track)
{
    return track == 1 ? ALS_STICKY_MISS1 : ALS_STICKY_MISS2;
}

unsigned als_regs_sticky_under(int track)
{
    return track == 1 ? ALS_STICKY_UNDER1 : ALS_STICKY_UNDER2;
}

/* sticky bits in register order, so the testbench names each bit through the header */
static const unsigned als_regs_sticky_table[] = {
    ALS_STICKY_SAT1,    ALS_STICKY_SAT2,    ALS_STICKY_GAP,     ALS_STICKY_MISS1,  ALS_STICKY_MISS2,
    ALS_STICKY_TRUNC1,  ALS_STICKY_TRUNC2,  ALS_STICKY_LATE1,   ALS_STICKY_LATE2,  ALS_STICKY_OVERRUN,
    ALS_STICKY_OVFL1,   ALS_STICKY_OVFL2,   ALS_STICKY_UNDER1,  ALS_STICKY_UNDER2, ALS_STICKY_LOCKLOSS,
};

static const char *const als_regs_sticky_names[] = {
    "SAT1", "SAT2", "GAP", "MISS1", "MISS2", "TRUNC1", "TRUNC2", "LATE1",
    "LATE2", "OVERRUN", "OVFL1", "OVFL2", "UNDER1", "UNDER2", "LOCKLOSS",
};

int als_regs_sticky_count(void)
{
    return (int)(sizeof als_regs_sticky_table / sizeof als_regs_sticky_table[0]);
}

unsigned als_regs_sticky_mask(int index)
{
    return als_regs_sticky_table[index];
}

const char *als_regs_sticky_name(int index)
{
    return als_regs_sticky_names[index];
}

int als_regs_capture_lo(int step)
{
    return (int)ALS_CAPTURE_LO(step);
}

int als_regs_capture_hi(int step)
{
    return (int)ALS_CAPTURE_HI(step);
}

int als_regs_cappos(void)
{
    return (int)ALS_CAPPOS;
}

unsigned als_regs_ctrl_cap_arm(void)
{
    return ALS_CTRL_CAP_ARM;
}

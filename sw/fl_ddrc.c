/*
 * Flint-DDRC driver (see fl_ddrc.h and doc/registers.rst).
 */
#include "fl_ddrc.h"

static uint32_t rd(const struct fl_ddrc *d, uint32_t off)
{
    return d->rd(d->ctx, off);
}

static void wr(const struct fl_ddrc *d, uint32_t off, uint32_t v)
{
    d->wr(d->ctx, off, v);
}

static int poll(const struct fl_ddrc *d, uint32_t off, uint32_t mask, uint32_t want,
                uint32_t limit)
{
    uint32_t i;
    for (i = 0; i < limit; i++) {
        if ((rd(d, off) & mask) == want) {
            return FL_OK;
        }
    }
    return FL_ERR_TIMEOUT;
}

/* As poll, but gives up at once when a bit of err_mask is set. */
static int poll_or_fail(const struct fl_ddrc *d, uint32_t off, uint32_t mask, uint32_t err_mask,
                        uint32_t limit)
{
    uint32_t i;
    for (i = 0; i < limit; i++) {
        uint32_t v = rd(d, off);
        if (v & err_mask) {
            return FL_ERR_INIT;
        }
        if ((v & mask) == mask) {
            return FL_OK;
        }
    }
    return FL_ERR_TIMEOUT;
}

int fl_ddrc_probe(const struct fl_ddrc *d)
{
    return (rd(d, FL_REG(ID)) == FL_DDRC__ID__ID_reset) ? FL_OK : FL_ERR_ID;
}

void fl_ddrc_set_timing(const struct fl_ddrc *d, const uint16_t t[FL_T_NUM])
{
    int k;
    for (k = 0; k < FL_T_NUM; k++) {
        wr(d, FL_T_SHADOW(k), t[k]);
    }
}

/* Writes the shadow map and applies it; call before init (or with the controller idle).
 * FL_ERR_MAP: the apply was refused and the previous map stays in use. After init that can
 * also be a refusal by a refresh, ZQ calibration or low-power command of the controller's own
 * waiting in the scheduler; the caller repeats the call (an illegal map is refused every time,
 * STATUS.map_err stays set). */
int fl_ddrc_set_map(const struct fl_ddrc *d, uint32_t map0, uint32_t map1, uint32_t map2,
                    uint32_t limit)
{
    wr(d, FL_REG(MAP0), map0);
    wr(d, FL_REG(MAP1), map1);
    wr(d, FL_REG(MAP2), map2);
    wr(d, FL_REG(MAP_LIMIT), limit);
    wr(d, FL_REG(CTRL), rd(d, FL_REG(CTRL)) | FL_BM(CTRL, MAP_APPLY));
    if (rd(d, FL_REG(STATUS)) & FL_BM(STATUS, MAP_ERR)) {
        return FL_ERR_MAP;
    }
    return FL_OK;
}

/* Loads the shadow timing set, runs the initialization sequence and, if asked, the training
 * read-back. The sequence registers keep their reset values unless the caller wrote them. */
int fl_ddrc_bring_up(const struct fl_ddrc *d, int train, uint32_t poll_limit)
{
    uint32_t ctrl = rd(d, FL_REG(CTRL));
    int rc;

    if (train) {
        ctrl |= FL_BM(CTRL, TRAIN_EN);
    } else {
        ctrl &= ~FL_BM(CTRL, TRAIN_EN);
    }
    wr(d, FL_REG(CTRL), ctrl | FL_BM(CTRL, INIT_START));
    rc = poll_or_fail(d, FL_REG(STATUS), FL_BM(STATUS, INIT_DONE), FL_BM(STATUS, INIT_ERR),
                      poll_limit);
    if (rc != FL_OK) {
        return rc;
    }
    if (train) {
        uint32_t st;
        uint32_t ranks = ((rd(d, FL_REG(HW_CFG)) & FL_BM(HW_CFG, TWO_RANKS))
                          >> FL_DDRC__HW_CFG__TWO_RANKS_bp) + 1u;
        uint32_t r;
        /* TRAIN_PASS is valid only once STATUS.train_done is set, some time after init_done. */
        rc = poll(d, FL_REG(STATUS), FL_BM(STATUS, TRAIN_DONE), FL_BM(STATUS, TRAIN_DONE),
                  poll_limit);
        if (rc != FL_OK) {
            return rc;
        }
        st = rd(d, FL_REG(STATUS));
        for (r = 0; r < ranks; r++) {
            if ((st & (1u << (FL_DDRC__STATUS__TRAIN_PASS_bp + r))) == 0u) {
                return FL_ERR_TRAIN;
            }
        }
    }
    return FL_OK;
}

/* Post-apply mode-register list: up to 8 INIT_SEQ-format entries (MRS, ZQCL, WAIT, END) sent to
 * each rank as it leaves self-refresh after a timing apply. Keeps the init list length. */
int fl_ddrc_set_apply_list(const struct fl_ddrc *d, const uint32_t *entries, uint32_t n)
{
    uint32_t k;
    uint32_t ictl;

    if (n > 8u) {
        return FL_ERR_ARG;
    }
    for (k = 0; k < n; k++) {
        wr(d, FL_APPLY_SEQ(k), entries[k]);
    }
    ictl = rd(d, FL_REG(INIT_CTRL)) & FL_BM(INIT_CTRL, LEN);
    wr(d, FL_REG(INIT_CTRL), FL_FIELD(INIT_CTRL, LEN, ictl) | FL_FIELD(INIT_CTRL, APPLY_LEN, n));
    return FL_OK;
}

/* Frequency-change style update: write the shadow set, request the apply, put every rank in
 * self-refresh by software request, wait for the apply, leave self-refresh. */
int fl_ddrc_apply_timing_in_sr(const struct fl_ddrc *d, const uint16_t t[FL_T_NUM],
                               uint32_t poll_limit)
{
    uint32_t ctrl;
    int rc;

    fl_ddrc_set_timing(d, t);
    ctrl = rd(d, FL_REG(CTRL));
    wr(d, FL_REG(CTRL), ctrl | FL_BM(CTRL, TIMING_APPLY) | FL_BM(CTRL, SW_SR_REQ));
    rc = poll(d, FL_REG(STATUS), FL_BM(STATUS, TIMING_APPLY), 0u, poll_limit);
    wr(d, FL_REG(CTRL), ctrl & ~FL_BM(CTRL, SW_SR_REQ));
    if (rc != FL_OK) {
        return rc;
    }
    return (rd(d, FL_REG(IRQ_RAW)) & FL_BM(IRQ_RAW, TIMING_ERR)) ? FL_ERR_TIMEOUT : FL_OK;
}

void fl_ddrc_ecc_status(const struct fl_ddrc *d, struct fl_ecc_status *s)
{
    s->ce_count = rd(d, FL_REG(ECC_CE_CNT));
    s->ue_count = rd(d, FL_REG(ECC_UE_CNT));
    s->last_addr = rd(d, FL_REG(ECC_ADDR));
    s->last_syndrome = rd(d, FL_REG(ECC_SYND));
    s->ue_row = rd(d, FL_REG(ECC_UE_ROW));
    s->ue_loc = rd(d, FL_REG(ECC_UE_LOC));
    s->ue_syndrome = rd(d, FL_REG(ECC_UE_SYND));
    s->ce_row = rd(d, FL_REG(ECC_CE_ROW));
    s->ce_loc = rd(d, FL_REG(ECC_CE_LOC));
    s->ce_syndrome = rd(d, FL_REG(ECC_CE_SYND));
    s->poison_count = rd(d, FL_REG(POISON_CNT));
}

void fl_ddrc_ecc_clear(const struct fl_ddrc *d)
{
    wr(d, FL_REG(IRQ_RAW),
       FL_BM(IRQ_RAW, ECC_CE) | FL_BM(IRQ_RAW, ECC_UE) | FL_BM(IRQ_RAW, POISON));
}

void fl_ddrc_scrub(const struct fl_ddrc *d, int enable, uint16_t interval)
{
    uint32_t ctrl = rd(d, FL_REG(CTRL));
    wr(d, FL_REG(SCRUB), interval);
    wr(d, FL_REG(CTRL), enable ? (ctrl | FL_BM(CTRL, SCRUB_EN)) : (ctrl & ~FL_BM(CTRL, SCRUB_EN)));
}

void fl_ddrc_power(const struct fl_ddrc *d, int pd_en, uint16_t pd_idle, int sr_en,
                   uint32_t sr_idle)
{
    uint32_t ctrl = rd(d, FL_REG(CTRL)) & ~(FL_BM(CTRL, PD_EN) | FL_BM(CTRL, SR_EN));
    uint32_t pwr0 = rd(d, FL_REG(PWR0)) & ~FL_BM(PWR0, PD_IDLE);
    uint32_t pwr1 = rd(d, FL_REG(PWR1)) & ~FL_BM(PWR1, SR_IDLE);

    wr(d, FL_REG(PWR0), pwr0 | FL_FIELD(PWR0, PD_IDLE, pd_idle));
    wr(d, FL_REG(PWR1), pwr1 | FL_FIELD(PWR1, SR_IDLE, sr_idle));
    if (pd_en) {
        ctrl |= FL_BM(CTRL, PD_EN);
    }
    if (sr_en) {
        ctrl |= FL_BM(CTRL, SR_EN);
    }
    wr(d, FL_REG(CTRL), ctrl);
}

void fl_ddrc_sched_mode(const struct fl_ddrc *d, uint32_t mode)
{
    uint32_t s = rd(d, FL_REG(SCHED)) & ~FL_BM(SCHED, MODE);
    wr(d, FL_REG(SCHED), s | FL_FIELD(SCHED, MODE, mode));
}

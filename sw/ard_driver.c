/*
 * ard_driver.c - small driver for the Arbor-DDRC register block (see ard_driver.h).
 */
#include "ard_driver.h"

#include <stddef.h>

uint32_t ard_read(const ard_dev_t *dev, uint32_t offset)
{
    return dev->base[offset / 4u];
}

void ard_write(const ard_dev_t *dev, uint32_t offset, uint32_t value)
{
    dev->base[offset / 4u] = value;
}

void ard_timing_ddr4_3200(uint32_t dev_w, ard_timing_t *t)
{
    t->cl = 22u;
    t->cwl = 16u;
    t->al = 0u;
    t->pl = 6u;
    t->rcd = 22u;
    t->rp = 22u;
    t->ras = 52u;
    t->rc = 74u;
    t->rtp = 12u;
    t->wr = 24u;
    t->ccd_s = 4u;
    t->ccd_l = 8u;
    t->rrd_s = 4u;
    t->rrd_l = 8u;
    t->wtr_s = 4u;
    t->wtr_l = 12u;
    t->faw = (dev_w == 4u) ? 16u : 34u; /* 512 B page (x4) / 1 KB page (x8) */
    t->rfc = 560u;
    t->refi = 12480u;
    t->xp = 10u;
    t->xs = 576u;
    t->mrd = 10u;
    t->mod = 24u;
    t->zqcs = 128u;
    t->zqcl = 512u;
    t->cke = 8u;
    t->cksre = 16u;
    t->cksrx = 16u;
    t->rtr_rd = 2u;
    t->rtr_wr = 2u;
    t->rtw_extra = 0u;
    t->wr_crc_dm = 6u;
}

void ard_dfi_lat_test_phy(int ca_parity, ard_dfi_lat_t *lat)
{
    /* WL - 2 and RL - 2; CA parity adds PL = 6 to both latencies. */
    lat->tphy_wrlat = ca_parity ? 20u : 14u;
    lat->trddata_en = ca_parity ? 26u : 20u;
    lat->tphy_rdlat = 8u;
}

/* Timing values in register order (TIM_CL first, one register every 4 bytes). */
static void ard_write_timing(const ard_dev_t *dev, const ard_timing_t *t)
{
    const uint16_t v[] = {
        t->cl, t->cwl, t->al, t->pl, t->rcd, t->rp, t->ras, t->rc,
        t->rtp, t->wr, t->ccd_s, t->ccd_l, t->rrd_s, t->rrd_l, t->wtr_s, t->wtr_l,
        t->faw, t->rfc, t->refi, t->xp, t->xs, t->mrd, t->mod, t->zqcs,
        t->zqcl, t->cke, t->cksre, t->cksrx, t->rtr_rd, t->rtr_wr, t->rtw_extra, t->wr_crc_dm
    };
    size_t i;
    for (i = 0; i < sizeof(v) / sizeof(v[0]); i++) {
        ard_write(dev, ARD_REG_TIM_CL + 4u * (uint32_t)i, (uint32_t)v[i] & ARD_TIM_MASK);
    }
}

void ard_amap_recommended(const ard_dev_t *dev)
{
    uint32_t sel[31];
    uint32_t pos;
    uint32_t row_bits;
    uint32_t rank_bits;
    uint32_t i;
    uint32_t k;
    uint32_t word;

    /* Line offset: 64 B lines with x4 devices (72-bit channel), 32 B with x8 (40-bit). */
    pos = (dev->dev_w == 4u) ? 6u : 5u;
    row_bits = (dev->dev_w == 4u) ? 17u : 16u;
    rank_bits = 0u;
    while ((1u << rank_bits) < dev->ranks) {
        rank_bits++;
    }
    for (i = 0u; i < 31u; i++) {
        sel[i] = ARD_AMAP_SEL_ZERO;
    }
    for (i = 0u; i < 2u; i++) {
        sel[27u + i] = pos++; /* BG */
    }
    for (i = 0u; i < 7u; i++) {
        sel[i] = pos++; /* column C9..C3 */
    }
    for (i = 0u; i < 2u; i++) {
        sel[25u + i] = pos++; /* BA */
    }
    for (i = 0u; i < row_bits; i++) {
        sel[7u + i] = pos++; /* row */
    }
    for (i = 0u; i < rank_bits; i++) {
        sel[29u + i] = pos++; /* rank */
    }
    for (k = 0u; k < 7u; k++) {
        word = 0u;
        for (i = 0u; i < ARD_AMAP_SEL_PER_REG; i++) {
            if ((k * ARD_AMAP_SEL_PER_REG + i) < 31u) {
                word |= sel[k * ARD_AMAP_SEL_PER_REG + i] << (ARD_AMAP_SEL_W * i);
            }
        }
        ard_write(dev, ARD_REG_AMAP_SEL(k), word);
    }
    ard_write(dev, ARD_REG_AMAP_BG_XOR(0u), 0x2AAAAu);
    ard_write(dev, ARD_REG_AMAP_BG_XOR(1u), 0x15555u);
    ard_write(dev, ARD_REG_AMAP_BA_XOR(0u), 0x15555u);
    ard_write(dev, ARD_REG_AMAP_BA_XOR(1u), 0x2AAAAu);
    ard_write(dev, ARD_REG_AMAP_RANK_XOR(0u), 0u);
    ard_write(dev, ARD_REG_AMAP_RANK_XOR(1u), 0u);
    ard_write(dev, ARD_REG_AMAP_WIN_BASE, 0u);
    ard_write(dev, ARD_REG_AMAP_WIN_LIMIT, (1u << (pos - 20u)) - 1u);
}

int ard_init(ard_dev_t *dev, volatile uint32_t *base, const ard_timing_t *t,
             const ard_dfi_lat_t *lat, uint32_t rank_mask)
{
    uint32_t hw;
    uint32_t all_ranks;
    uint32_t dfi_ctrl;
    uint32_t i;

    if ((dev == NULL) || (base == NULL) || (t == NULL) || (lat == NULL)) {
        return ARD_ERR_PARAM;
    }
    dev->base = base;
    for (i = 0; i < ARD_NUM_IRQ; i++) {
        dev->irq_count[i] = 0u;
    }
    if (ard_read(dev, ARD_REG_ID) != ARD_ID_VALUE) {
        return ARD_ERR_ID;
    }
    hw = ard_read(dev, ARD_REG_HWCFG0);
    dev->ports = ARD_FIELD(hw, ARD_HWCFG0_PORTS);
    dev->ranks = ARD_FIELD(hw, ARD_HWCFG0_RANKS);
    dev->dev_w = ARD_FIELD(hw, ARD_HWCFG0_DEV_W);
    if ((dev->ranks == 0u) || (dev->ranks > 4u)) {
        return ARD_ERR_ID;
    }
    all_ranks = (1u << dev->ranks) - 1u;
    if (rank_mask == 0u) {
        rank_mask = all_ranks;
    }
    if ((rank_mask & ~all_ranks) != 0u) {
        return ARD_ERR_PARAM;
    }

    /* Timing and DFI latencies: programmed before any traffic is sent. */
    ard_write_timing(dev, t);
    ard_write(dev, ARD_REG_DFI_TPHY_WRLAT, lat->tphy_wrlat);
    ard_write(dev, ARD_REG_DFI_TRDDATA_EN, lat->trddata_en);
    ard_write(dev, ARD_REG_DFI_TPHY_RDLAT, lat->tphy_rdlat);
    dfi_ctrl = ard_read(dev, ARD_REG_DFI_CTRL);
    dfi_ctrl &= ~ARD_DFI_CTRL_RANK_EN_MASK;
    dfi_ctrl |= ARD_FIELD_VAL(ARD_DFI_CTRL_RANK_EN, rank_mask);
    ard_write(dev, ARD_REG_DFI_CTRL, dfi_ctrl);
    if (ard_read(dev, ARD_REG_TIM_FAW) != t->faw) {
        return ARD_ERR_CHECK;
    }

    /* Interrupts: clear what is pending from reset, enable every error event. */
    ard_write(dev, ARD_REG_IRQ_STATUS, ARD_IRQ_ALL);
    ard_write(dev, ARD_REG_IRQ_ENABLE, ARD_IRQ_ALL);

    /* Counters from zero. */
    ard_write(dev, ARD_REG_CTRL, ARD_CTRL_PERF_CLEAR);
    return ARD_OK;
}

void ard_perf_read(const ard_dev_t *dev, ard_perf_t *perf)
{
    uint32_t ctrl;
    /* Keep the freeze bit as it is; the snapshot bit acts once. */
    ctrl = ard_read(dev, ARD_REG_CTRL) & ARD_CTRL_PERF_FREEZE;
    ard_write(dev, ARD_REG_CTRL, ctrl | ARD_CTRL_PERF_SNAP);
    perf->cycles = ard_read(dev, ARD_REG_PERF_CYCLES);
    perf->rd_beats = ard_read(dev, ARD_REG_PERF_RD_BEATS);
    perf->wr_beats = ard_read(dev, ARD_REG_PERF_WR_BEATS);
    perf->act = ard_read(dev, ARD_REG_PERF_ACT);
    perf->pre = ard_read(dev, ARD_REG_PERF_PRE);
    perf->rd = ard_read(dev, ARD_REG_PERF_RD);
    perf->wr = ard_read(dev, ARD_REG_PERF_WR);
    perf->row_hit = ard_read(dev, ARD_REG_PERF_ROW_HIT);
    perf->fwd = ard_read(dev, ARD_REG_PERF_FWD);
}

uint32_t ard_perf_util_permille(const ard_perf_t *perf)
{
    uint64_t beats;
    uint64_t slots;
    beats = (uint64_t)perf->rd_beats + (uint64_t)perf->wr_beats;
    slots = 8u * (uint64_t)perf->cycles;
    if (slots == 0u) {
        return 0u;
    }
    return (uint32_t)((beats * 1000u) / slots);
}

uint32_t ard_irq_service(ard_dev_t *dev)
{
    uint32_t pending;
    uint32_t i;
    pending = ard_read(dev, ARD_REG_IRQ_STATUS) & ard_read(dev, ARD_REG_IRQ_ENABLE);
    if (pending == 0u) {
        return 0u;
    }
    /* Clear first, then count: an event that arrives after the clear raises the line again. */
    ard_write(dev, ARD_REG_IRQ_STATUS, pending);
    for (i = 0; i < ARD_NUM_IRQ; i++) {
        if ((pending & (1u << i)) != 0u) {
            dev->irq_count[i]++;
        }
    }
    return pending;
}

/* =============================================================================
 * smoke_regs.c
 * Register header access for the smoke test
 * =============================================================================
 */

#include <string.h>

#include "../../../sw/hd_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */

struct smoke_named {
    const char *name;
    unsigned    value;
};

#define SMOKE_NAMED(symbol) {#symbol, symbol}

static const struct smoke_named smoke_constants[] = {
    SMOKE_NAMED(HD_REG_ID),          SMOKE_NAMED(HD_REG_BUILD),
    SMOKE_NAMED(HD_REG_STATE),       SMOKE_NAMED(HD_REG_SUBMIT),
    SMOKE_NAMED(HD_REG_STAT_INFO),   SMOKE_NAMED(HD_REG_STAT_BYTES),
    SMOKE_NAMED(HD_REG_STAT_FLAGS),  SMOKE_NAMED(HD_REG_STAT_POP),
    SMOKE_NAMED(HD_REG_WORK_BASE),   SMOKE_NAMED(HD_REG_SLOT_SIZE),
    SMOKE_NAMED(HD_REG_IRQ_STATUS),  SMOKE_NAMED(HD_REG_IRQ_ENABLE),
    SMOKE_NAMED(HD_ID_VALUE),        SMOKE_NAMED(HD_RES_OK),
    SMOKE_NAMED(HD_FLAG_MAIN_HEADER), SMOKE_NAMED(HD_FLAG_EOC),
    SMOKE_NAMED(HD_DESC_XSIZ),       SMOKE_NAMED(HD_DESC_YSIZ),
    SMOKE_NAMED(HD_DESC_XOSIZ),      SMOKE_NAMED(HD_DESC_YOSIZ),
    SMOKE_NAMED(HD_DESC_XTSIZ),      SMOKE_NAMED(HD_DESC_YTSIZ),
    SMOKE_NAMED(HD_DESC_XTOSIZ),     SMOKE_NAMED(HD_DESC_YTOSIZ),
    SMOKE_NAMED(HD_DESC_TILE_POS),   SMOKE_NAMED(HD_DESC_TILE_GRID),
    SMOKE_NAMED(HD_DESC_JOB),        SMOKE_NAMED(HD_DESC_OUT_ADDR),
    SMOKE_NAMED(HD_DESC_OUT_CAP),    SMOKE_NAMED(HD_DESC_ROI_ENABLE),
    SMOKE_NAMED(HD_DESC_WORDS),
};

unsigned smoke_const(const char *name)
{
    for (size_t i = 0; i < sizeof(smoke_constants) / sizeof(smoke_constants[0]); i++) {
        if (strcmp(smoke_constants[i].name, name) == 0) {
            return smoke_constants[i].value;
        }
    }
    return 0xFFFFFFFFu;
}

unsigned smoke_desc_offset(unsigned word) { return hd_desc_offset(word); }

/* -----------------------------------------------------------------------------
 * Per-component descriptor words
 * -------------------------------------------------------------------------- */

unsigned smoke_comp_cfg_word(unsigned comp) { return HD_DESC_COMP_CFG(comp); }
unsigned smoke_comp_base_word(unsigned comp) { return HD_DESC_COMP_BASE(comp); }
unsigned smoke_comp_stride_word(unsigned comp) { return HD_DESC_COMP_STRIDE(comp); }
unsigned smoke_comp_prec_lo_word(unsigned comp) { return HD_DESC_COMP_PREC_LO(comp); }
unsigned smoke_comp_prec_hi_word(unsigned comp) { return HD_DESC_COMP_PREC_HI(comp); }

/* -----------------------------------------------------------------------------
 * Field packers
 * -------------------------------------------------------------------------- */

unsigned smoke_pack_pair(unsigned low, unsigned high) { return hd_pack_pair(low, high); }

unsigned smoke_pack_job(unsigned components, unsigned mct, unsigned progression, unsigned layers,
                        unsigned first_tile, unsigned last_tile)
{
    return hd_pack_job(components, mct, progression, layers, 0u, 0u, first_tile, last_tile, 0u);
}

unsigned smoke_pack_comp_cfg(unsigned precision, unsigned is_signed, unsigned levels, unsigned xcb,
                             unsigned ycb, unsigned style, unsigned guard)
{
    return hd_pack_comp_cfg(precision, is_signed, 0u, levels, xcb, ycb, style, guard);
}

unsigned smoke_pack_open_precincts_lo(void)
{
    unsigned p = hd_pack_precinct(15u, 15u);
    return hd_pack_prec_lo(p, p, p, p);
}

unsigned smoke_pack_open_precincts_hi(void)
{
    unsigned p = hd_pack_precinct(15u, 15u);
    return hd_pack_prec_hi(p, p, 0u);
}

unsigned smoke_stat_valid(unsigned info) { return hd_stat_valid(info); }
unsigned smoke_stat_result(unsigned info) { return hd_stat_result(info); }
unsigned smoke_stat_tile(unsigned info) { return hd_stat_tile(info); }

#ifdef __cplusplus
}
#endif

/* =============================================================================
 * hd_ctrl_dpi.c
 * Register header access for the hd_ctrl testbench
 * =============================================================================
 */

#include <string.h>

#include "../../../sw/hd_regs.h"

/* Verilator builds this file with the C++ compiler */
#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Named constants
 * -------------------------------------------------------------------------- */

struct hd_named {
    const char *name;
    unsigned value;
};

#define HD_NAMED(symbol) {#symbol, symbol}

static const struct hd_named hd_constants[] = {
    HD_NAMED(HD_REG_ID),          HD_NAMED(HD_REG_BUILD),         HD_NAMED(HD_REG_CTRL),
    HD_NAMED(HD_REG_STATE),       HD_NAMED(HD_REG_IRQ_STATUS),    HD_NAMED(HD_REG_IRQ_ENABLE),
    HD_NAMED(HD_REG_SUBMIT),      HD_NAMED(HD_REG_STAT_INFO),     HD_NAMED(HD_REG_STAT_BYTES),
    HD_NAMED(HD_REG_STAT_FLAGS),  HD_NAMED(HD_REG_STAT_POP),      HD_NAMED(HD_REG_WORK_BASE),
    HD_NAMED(HD_REG_SLOT_SIZE),   HD_NAMED(HD_REG_PERF_CTRL),     HD_NAMED(HD_REG_PERF_CYCLES),
    HD_NAMED(HD_REG_PERF_CODING), HD_NAMED(HD_REG_PERF_LANE_BUSY), HD_NAMED(HD_REG_PERF_MQ_ACTIVE),
    HD_NAMED(HD_REG_PERF_TILES),  HD_NAMED(HD_REG_DESC_BASE),     HD_NAMED(HD_ID_VALUE),
    HD_NAMED(HD_VERSION),         HD_NAMED(HD_CTRL_ABORT),        HD_NAMED(HD_CTRL_RESUME),
    HD_NAMED(HD_CTRL_FLUSH),      HD_NAMED(HD_STATE_BUSY),        HD_NAMED(HD_STATE_HALTED),
    HD_NAMED(HD_IRQ_DONE),        HD_NAMED(HD_IRQ_ERROR),         HD_NAMED(HD_IRQ_HALTED),
    HD_NAMED(HD_IRQ_SPACE),       HD_NAMED(HD_IRQ_ALL),           HD_NAMED(HD_STAT_INFO_VALID),
    HD_NAMED(HD_RES_OK),          HD_NAMED(HD_RES_REFUSED),       HD_NAMED(HD_RES_AXI_A_READ),
    HD_NAMED(HD_RES_AXI_A_WRITE), HD_NAMED(HD_RES_AXI_B_READ),    HD_NAMED(HD_RES_AXI_B_WRITE),
    HD_NAMED(HD_RES_OUT_FULL),    HD_NAMED(HD_RES_COEF_OVERFLOW), HD_NAMED(HD_RES_ABORTED),
    HD_NAMED(HD_FLAG_BUDGET_IMPOSSIBLE), HD_NAMED(HD_FLAG_AREA_OVERFLOW),
    HD_NAMED(HD_FLAG_MAIN_HEADER), HD_NAMED(HD_FLAG_EOC),
    HD_NAMED(HD_REF_COMPONENTS),  HD_NAMED(HD_REF_PRECISION),     HD_NAMED(HD_REF_LEVELS),
    HD_NAMED(HD_REF_CBLK_SIZE),   HD_NAMED(HD_REF_GUARD),         HD_NAMED(HD_REF_GEOMETRY),
    HD_NAMED(HD_REF_TILE_SIZE),   HD_NAMED(HD_REF_MCT),           HD_NAMED(HD_REF_PRECINCT),
    HD_NAMED(HD_REF_BLOCKS),      HD_NAMED(HD_REF_NODES),         HD_NAMED(HD_REF_PLANES),
    HD_NAMED(HD_REF_ROI_SHIFT),   HD_NAMED(HD_REF_SLOT_SIZE),     HD_NAMED(HD_REF_TILE_PARTS),
    HD_NAMED(HD_REF_SIZ_CHANGE),  HD_NAMED(HD_REF_NO_MAIN),       HD_NAMED(HD_REF_LAYERS),
    HD_NAMED(HD_REF_STEP),
};

unsigned hd_c_const(const char *name)
{
    for (unsigned i = 0; i < sizeof hd_constants / sizeof hd_constants[0]; i++) {
        if (strcmp(hd_constants[i].name, name) == 0) {
            return hd_constants[i].value;
        }
    }
    return 0xDEADBEEFu;
}

/* -----------------------------------------------------------------------------
 * Field helpers
 * -------------------------------------------------------------------------- */

unsigned hd_c_desc_offset(unsigned word) { return hd_desc_offset(word); }

unsigned hd_c_word_comp_cfg(unsigned comp) { return HD_DESC_COMP_CFG(comp); }
unsigned hd_c_word_comp_base(unsigned comp) { return HD_DESC_COMP_BASE(comp); }
unsigned hd_c_word_comp_stride(unsigned comp) { return HD_DESC_COMP_STRIDE(comp); }
unsigned hd_c_word_prec_lo(unsigned comp) { return HD_DESC_COMP_PREC_LO(comp); }
unsigned hd_c_word_prec_hi(unsigned comp) { return HD_DESC_COMP_PREC_HI(comp); }
unsigned hd_c_word_step(unsigned comp, unsigned pair) { return HD_DESC_COMP_STEP(comp, pair); }
unsigned hd_c_word_budget(unsigned layer) { return HD_DESC_BUDGET(layer); }
unsigned hd_c_word_roi_lo(unsigned rect) { return HD_DESC_ROI_RECT_LO(rect); }
unsigned hd_c_word_roi_hi(unsigned rect) { return HD_DESC_ROI_RECT_HI(rect); }

unsigned hd_c_pack_pair(unsigned low, unsigned high) { return hd_pack_pair(low, high); }

unsigned hd_c_pack_job(unsigned components, unsigned mct, unsigned progression, unsigned layers,
                       unsigned sop, unsigned eph, unsigned first_tile, unsigned last_tile,
                       unsigned tp_split)
{
    return hd_pack_job(components, mct, progression, layers, sop, eph, first_tile, last_tile,
                       tp_split);
}

unsigned hd_c_pack_comp_cfg(unsigned precision, unsigned is_signed, unsigned irreversible,
                            unsigned levels, unsigned xcb, unsigned ycb, unsigned style,
                            unsigned guard)
{
    return hd_pack_comp_cfg(precision, is_signed, irreversible, levels, xcb, ycb, style, guard);
}

unsigned hd_c_pack_prec_lo(unsigned res0, unsigned res1, unsigned res2, unsigned res3)
{
    return hd_pack_prec_lo(res0, res1, res2, res3);
}

unsigned hd_c_pack_prec_hi(unsigned res4, unsigned res5, unsigned roi_shift)
{
    return hd_pack_prec_hi(res4, res5, roi_shift);
}

unsigned hd_c_pack_precinct(unsigned ppx, unsigned ppy) { return hd_pack_precinct(ppx, ppy); }

unsigned hd_c_pack_step(unsigned exponent, unsigned mantissa)
{
    return hd_pack_step(exponent, mantissa);
}

unsigned hd_c_stat_valid(unsigned info) { return hd_stat_valid(info); }
unsigned hd_c_stat_result(unsigned info) { return hd_stat_result(info); }
unsigned hd_c_stat_tile(unsigned info) { return hd_stat_tile(info); }

#ifdef __cplusplus
}
#endif

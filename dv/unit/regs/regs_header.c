/* =============================================================================
 * regs_header.c : register header offsets for the testbench
 * ============================================================================= */

#include "../../../sw/isl_tsn_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Registers of the global window with their reset values */
static const unsigned int header_offset[] = {
    ISL_ID,
    ISL_VERSION,
    ISL_FIFO_OVERFLOW,
    ISL_CAPTURE_CTRL,
    ISL_CLOSE_TIMEOUT,
    ISL_IRQ_ENABLE,
    ISL_APPLY_STATUS,
    ISL_PORT_CTRL(0),
    ISL_PORT_MAX_LEN(1),
    ISL_PORT_LATCOMP(2),
    ISL_PORT_SNAP_LEN(3),
    ISL_PORT_FILTER_MASK(0),
    ISL_PORT_CODE(1, 0),
    ISL_PORT_CODE(2, 1),
    ISL_PORT_CODE(3, 2),
    ISL_PORT_CODE(0, 3),
    ISL_PORT_APPLIED_BASE(3) + ISL_PORT_SNAP_LEN_OFF,
    ISL_PORT_APPLIED_BASE(2) + ISL_PORT_CODE_OFF(0),
};

static const unsigned int header_reset[] = {
    ISL_ID_VALUE,
    ISL_VERSION_RESET,
    ISL_FIFO_OVERFLOW_RESET,
    ISL_CAPTURE_CTRL_RESET,
    ISL_CLOSE_TIMEOUT_RESET,
    ISL_IRQ_ENABLE_RESET,
    ISL_APPLY_STATUS_RESET,
    ISL_PORT_CTRL_RESET,
    ISL_PORT_MAX_LEN_RESET,
    ISL_PORT_LATCOMP_RESET,
    ISL_PORT_SNAP_LEN_RESET,
    ISL_PORT_FILTER_MASK_RESET,
    ISL_PORT_CODE0_RESET,
    ISL_PORT_CODE1_RESET,
    ISL_PORT_CODE2_RESET,
    ISL_PORT_CODE3_RESET,
    ISL_PORT_SNAP_LEN_RESET,
    ISL_PORT_CODE0_RESET,
};

int header_count(void)
{
    return (int)(sizeof header_offset / sizeof header_offset[0]);
}

int header_offset_of(int index)
{
    return (int)header_offset[index];
}

unsigned int header_reset_of(int index)
{
    return header_reset[index];
}

/* Counter and apply addresses, in the order the testbench asks for them */
int header_named(int index)
{
    switch (index) {
    case 0: return (int)ISL_BLD_CNT(2, ISL_BLD_CNT_TRUNCATED);
    case 1: return (int)ISL_MERGE_LATE;
    case 2: return (int)ISL_PK_MARKERS;
    case 3: return (int)ISL_APPLY_KEY_HI;
    case 4: return (int)ISL_STATUS;
    case 5: return (int)ISL_IRQ_STATUS;
    default: return -1;
    }
}

#ifdef __cplusplus
}
#endif

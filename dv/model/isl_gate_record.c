/* =============================================================================
 * isl_gate_record.c : gate bits of frame records, DPI-C
 * ========================================================================== */

#include "isl_gate_record.h"
#include "isl_anl_model.h"

#include <string.h>

#define PORTS 4

static anl_gate_sched_t schedule[PORTS];
static anl_gate_list_t  admin[PORTS];

void isl_rec_gate_reset(void)
{
    for (int p = 0; p < PORTS; p++) {
        anl_gate_sched_reset(&schedule[p]);
        memset(&admin[p], 0, sizeof(admin[p]));
    }
}

void isl_rec_gate_entry(int port, int index, int gates, double interval_ns)
{
    if (index < 0 || index >= ANL_GATE_ENTRIES) return;
    admin[port & 3].gates[index] = gates & 0xFF;
    admin[port & 3].interval_ns[index] = interval_ns;
}

void isl_rec_gate_commit(int port, int entries, double cycle_ns, double extension_ns,
                         double base_ns, double change_ns, double commit_ns, double armed_ns)
{
    admin[port & 3].entries = entries;
    admin[port & 3].cycle_ns = cycle_ns;
    anl_gate_sched_commit(&schedule[port & 3], &admin[port & 3], extension_ns, base_ns, change_ns,
                          commit_ns, armed_ns);
}

/* The offset is the whole offset of linear time from the instant on */
void isl_rec_gate_step(double instant_ns, double offset_ns, double request_ns)
{
    for (int p = 0; p < PORTS; p++)
        anl_gate_sched_step(&schedule[p], instant_ns, offset_ns, request_ns);
}

int isl_rec_gate_state(int port, double mono_ns)
{
    return anl_gate_sched_state(&schedule[port & 3], mono_ns);
}

/* GATE_FIRST, GATE_LAST, GATE_CLOSED and GUARD in bits 3:0, bit 4 set when a
   transition lies within the tolerance of a sampled octet, and the time left
   code of each of the four readings in bits 10:5, 16:11, 22:17 and 28:23 */
int isl_rec_gate_record(int port, int tc, double first_ns, int octets, double tolerance_ns)
{
    anl_gate_result_t g;
    int packed;
    anl_gate_sched_frame(&schedule[port & 3], tc & 7, first_ns, octets, tolerance_ns, &g);
    packed = g.first | g.last << 1 | g.closed << 2 | g.guard << 3 | g.uncertain << 4;
    for (int i = 0; i < 4; i++) packed |= (int)(anl_left_code(g.left[i]) & 63) << (5 + 6 * i);
    return packed;
}

/* =============================================================================
 * isl_gate_record.h : gate bits of frame records, DPI-C
 * ========================================================================== */

#ifndef ISL_GATE_RECORD_H
#define ISL_GATE_RECORD_H

#ifdef __cplusplus
extern "C" {
#endif

/* Monotonic times in ns, list times in linear ns */
void isl_rec_gate_reset(void);
void isl_rec_gate_entry(int port, int index, int gates, double interval_ns);
void isl_rec_gate_commit(int port, int entries, double cycle_ns, double extension_ns,
                         double base_ns, double change_ns, double commit_ns, double armed_ns);
void isl_rec_gate_step(double instant_ns, double offset_ns, double request_ns);
int  isl_rec_gate_state(int port, double mono_ns);
int  isl_rec_gate_record(int port, int tc, double first_ns, int octets, double tolerance_ns);

#ifdef __cplusplus
}
#endif

#endif

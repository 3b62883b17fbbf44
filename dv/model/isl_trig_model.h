/* =============================================================================
 * isl_trig_model.h : event timing and trigger sequencer model
 * ========================================================================== */

#ifndef ISL_TRIG_MODEL_H
#define ISL_TRIG_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
void   isl_trig_init(int verbose);
void   isl_trig_preempt(int port, int on);
void   isl_trig_cmp(int port, int index, int ctrl, int mask, int value);
void   isl_trig_gate_list(int port, double anchor_ns, double cycle_ns);
void   isl_trig_gate_entry(int port, int gates, double interval_ns);
void   isl_trig_stage(int seq, int stage, int match, int count, int time_ns, int sctrl);
void   isl_trig_seq_ctrl(int seq, int ctrl, int delay_ns, int width);
void   isl_trig_latcomp(double largest_ns);
void   isl_trig_step(double at_ns, double offset_ns);

/* ----------------------------------------------------------------------------
 * Stimulus
 * ------------------------------------------------------------------------- */
void   isl_trig_frame_begin(int port, double first_ns, int kind, int frame_number, int frag,
                            int check);
void   isl_trig_frame_octets(long long octets, int count);
void   isl_trig_frame_code_error(int octet);
void   isl_trig_frame_end(void);
void   isl_trig_frame_frer(int index);
void   isl_trig_tin(int inputs, double time_ns);
void   isl_trig_arm(int seq, double earliest_ns, double latest_ns);

/* ----------------------------------------------------------------------------
 * Results
 * ------------------------------------------------------------------------- */
int    isl_trig_run(void);
int    isl_trig_fires(void);
int    isl_trig_fire_seq(int index);
int    isl_trig_fire_source(int index);
double isl_trig_fire_event(int index);
double isl_trig_fire_time(int index);
double isl_trig_fire_decide(int index);
int    isl_trig_fire_on_time(int index);
int    isl_trig_fire_verdict(int index);
int    isl_trig_stage_at(int seq, double time_ns);
int    isl_trig_events(void);
int    isl_trig_errors(void);
int    isl_trig_checks(void);
unsigned int isl_trig_crc32(unsigned int crc, long long octets, int count);
int    isl_trig_selftest(void);

#ifdef __cplusplus
}
#endif

#endif

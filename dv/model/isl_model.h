/* =============================================================================
 * isl_model.h : capture path reference model, DPI entry points
 * ========================================================================== */

#ifndef ISL_MODEL_H
#define ISL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
void     isl_model_init(int verbose);
void     isl_model_port_config(int port, int enable, int preempt, int max_len, int snap,
                               long long latcomp_fs);
void     isl_model_code_entry(int index, int value);
void     isl_model_port_filter(int port, int enable, int mask);
void     isl_model_time_origin(double origin_fs, double ns_per_ns);
void     isl_model_tolerance(double tolerance_ns, double settle_ns);

/* ----------------------------------------------------------------------------
 * Stimulus: one burst of lane symbols per call sequence
 * ------------------------------------------------------------------------- */
void     isl_model_burst_begin(int port, double first_slot_fs, double slot_fs);
void     isl_model_burst_symbols(long long octets, int ctrl_mask, int count);
int      isl_model_burst_end(void);
void     isl_model_port_reset(int port, double assert_fs, double release_fs);
void     isl_model_core_reset(double assert_fs, double key_ns);
void     isl_model_clock_stop(int port, double stop_fs, double start_fs);
void     isl_model_step(double at_mono_ns, long long offset_ns, int offset_frac);
void     isl_model_gate_entry(int port, int index, int gates, double interval_ns);
void     isl_model_gate_commit(int port, int entries, double cycle_ns, double extension_ns,
                               double base_ns, double change_ns, double commit_ns,
                               double armed_ns);
void     isl_model_gate_step(double instant_ns, double offset_ns, double request_ns);
double   isl_model_gate_change_time(double base_ns, double change_ns, double cycle_ns);
void     isl_model_burst_slot(long long slot);
void     isl_model_cut_end(int port, long long slot);
int      isl_model_gate_verdict(int port, double base_ns, double change_ns, double cycle_ns,
                                double write_from_ns, double write_to_ns);
double   isl_model_gate_departure(int port, double e_ns);
int      isl_model_pt_gate_count(int port, int which);
void     isl_model_parse_class(int port, int value);
void     isl_model_parse_ip_types(int port, int value);
void     isl_model_parse_cmp(int port, int index, int enable, int anchor, int offset, int mask,
                             int value);

/* ----------------------------------------------------------------------------
 * Checking: records in ring order, one 64-bit word at a time
 * ------------------------------------------------------------------------- */
void     isl_model_record_word(long long word);
int      isl_model_record_end(void);
int      isl_model_finish(double cutoff_fs);
void     isl_model_group(int group);
void     isl_model_allow_unlocked(int allowed);
void     isl_model_absolute_check(int enable);
void     isl_model_strict_markers(int enable);
double   isl_model_pair(int port_a, int port_b, int report);
double   isl_model_port_error(int port);
int      isl_model_expected(int port);
int      isl_model_errors(void);
int      isl_model_checks(void);
double   isl_model_stat(int which);
long long isl_model_tracker_count(int port, int index);
void     isl_model_port_config_at(int port, int preempt, int snap, int filter_en,
                                  int filter_mask, int sid_method, double key_ns);
void     isl_model_port_latcomp_at(int port, long long latcomp_fs);
void     isl_model_adopt_at_key(int enable);
void     isl_model_key_frame_clear(void);
void     isl_model_key_frame_octets(long long octets, int count);
int      isl_model_key_of_frame(int port, int method, long long *key_lo, long long *key_hi);
void     isl_model_sid_add(int port, long long key_lo, long long key_hi, int handle);
void     isl_model_trigger_expect(int sequencer, double event_ns, int stops, int post_count);
int      isl_model_mode_check(void);
void     isl_model_host_time(double t_fs);
void     isl_model_marker_bound(double bound_ns);
void     isl_model_builder_markers_dropped(int possible);
double   isl_model_marker_octets(void);
double   isl_model_builder_octets(void);
double   isl_model_unseen(int type);

/* ----------------------------------------------------------------------------
 * Helpers for the stimulus
 * ------------------------------------------------------------------------- */
unsigned isl_model_crc32(unsigned crc, long long octets, int count);
int      isl_model_selftest(void);

#ifdef __cplusplus
}
#endif

#endif

/* =============================================================================
 * isl_corr_model.h : latency correlator model
 * ========================================================================== */

#ifndef ISL_CORR_MODEL_H
#define ISL_CORR_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

void      isl_corr_reset(void);
void      isl_corr_port(int port, int role, int pair);
void      isl_corr_pair(int pair, int enable, int method, int timeout, long long base,
                        int shift);
void      isl_corr_apply(long long key_ns);
int       isl_corr_run(double end_ns);
long long isl_corr_expect(int pair, int field);
int       isl_corr_bin(int pair, int bin);
double    isl_corr_margin_ns(void);
double    isl_corr_margin_latency_ns(void);
int       isl_corr_peak_live(void);
int       isl_corr_ambiguous(void);
int       isl_corr_selftest(void);

/* Fields of isl_corr_expect: the counters of the pair group in register order, then the
 * statistics */
enum {
    ISL_CX_INSERTS = 0, ISL_CX_REFUSED_FULL, ISL_CX_REFUSED_LIMIT, ISL_CX_HITS,
    ISL_CX_MISSES, ISL_CX_TIMEOUTS, ISL_CX_NEGATIVE, ISL_CX_SKIPPED, ISL_CX_OUTSTANDING,
    ISL_CX_HIST_DROPS, ISL_CX_QUEUE_DROPS,
    ISL_CX_COUNT = 16, ISL_CX_SUM, ISL_CX_MIN, ISL_CX_MAX
};

#ifdef __cplusplus
}
#endif

#endif

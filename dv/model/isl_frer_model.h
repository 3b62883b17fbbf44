/* =============================================================================
 * isl_frer_model.h : frame store, stream table and FRER model
 * ========================================================================== */

#ifndef ISL_FRER_MODEL_H
#define ISL_FRER_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Frames as sent, one entry an mPacket
 * ------------------------------------------------------------------------- */
enum { ISL_MP_EXPRESS = 0, ISL_MP_START = 1, ISL_MP_CONT = 2 };
enum { ISL_CHECK_BAD = 0, ISL_CHECK_FCS = 1, ISL_CHECK_MCRC = 2 };

typedef struct {
    int      port;
    int      kind;
    int      check;
    int      frame_end;
    int      wirelen;
    double   first_ns;      /* first data octet of this mPacket */
    double   frame_ns;      /* first data octet of the frame */
    double   last_ns;       /* last data octet, the end event time */
    int      tagged;
    int      vid;
    int      pcp;
    int      tclass;
    int      rtag;
    int      rseq;
    int      hit;
    int      handle;
    int      sig_valid;
    uint64_t sig;
    int      verdict;       /* FRER field, -1 when not analyzed */
} isl_frame_t;

int                isl_frame_count(void);
const isl_frame_t *isl_frame_at(int index);
/* Indices of frame ends and other mPackets in lane order, (time, port) */
void               isl_lane_build(void);
int                isl_lane_count(void);
int                isl_lane_at(int position);

/* ----------------------------------------------------------------------------
 * DPI: set-up, stream table mirror, stimulus, results
 * ------------------------------------------------------------------------- */
void      isl_anl_reset(int verbose);
int       isl_anl_errors(void);
unsigned  isl_anl_crc32(unsigned crc, long long octets, int count);

int       isl_sid_rows(int port, int method, unsigned k0, unsigned k1, unsigned k2);
int       isl_sid_insert(int port, int method, unsigned k0, unsigned k1, unsigned k2,
                         int handle);
int       isl_sid_last_slot(void);
int       isl_sid_plan_move(int port, int method, unsigned k0, unsigned k1, unsigned k2);
int       isl_sid_move_from(void);
int       isl_sid_move_to(void);
unsigned  isl_sid_slot_word(int slot, int word);
void      isl_sid_write_slot(int slot, int valid, int port, int method, unsigned k0,
                             unsigned k1, unsigned k2, int handle);
int       isl_sid_lookup(int port, int method, unsigned k0, unsigned k1, unsigned k2);
int       isl_sid_live(void);

void      isl_frame_begin(int port, double first_ns, double last_ns, int kind, int check);
void      isl_frame_octets(long long octets, int count);
int       isl_frame_end(void);
void      isl_frame_port_reset(int port);
void      isl_frame_truncate(int index, double last_ns);
int       isl_frame_handle(int index);
int       isl_frame_class(int index);
double    isl_frame_time(int index);

void      isl_frer_global_tmo(int units);
void      isl_frer_stream_tmo(int stream, int units);
void      isl_frer_clear(int stream, double low_ns, double high_ns);
void      isl_frer_snap_key(long long key_ns);
int       isl_frer_run(void);
int       isl_frer_candidates(int stream);
long long isl_frer_expect(int stream, int snap, int candidate, int field);
int       isl_frer_verdict(int index);
int       isl_frer_next_verdict(double after_ns, int mask);
int       isl_frer_verdict_near(double t_ns, double tol_ns, int mask);
int       isl_frer_verdict_count(double from_ns, double to_ns, int mask);
int       isl_frame_port(int index);
int       isl_frer_selftest(void);

/* Fields of isl_frer_expect */
enum {
    ISL_FX_COUNTERS = 0,    /* 0 to 7, the counter index */
    ISL_FX_SEQ      = 8,
    ISL_FX_TAKE_ANY = 9,
    ISL_FX_FILL     = 10,
    ISL_FX_HIST     = 11,   /* 11 to 14, HISTORY words */
    ISL_FX_LAST     = 15,
    ISL_FX_UPDATED  = 16,
    ISL_FX_TIMEOUT  = 17,
    ISL_FX_FIELDS   = 18
};

#ifdef __cplusplus
}
#endif

#endif

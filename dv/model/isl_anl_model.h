/* =============================================================================
 * isl_anl_model.h : frame analysis reference model
 * ========================================================================== */

#ifndef ISL_ANL_MODEL_H
#define ISL_ANL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ----------------------------------------------------------------------------
 * Header parser
 * ------------------------------------------------------------------------- */
#define ANL_COMPARATORS  16
#define ANL_L3_NONE      0
#define ANL_L3_IPV4      1
#define ANL_L3_IPV6      2

#define ANL_ANCHOR_L2    0
#define ANL_ANCHOR_L3    1
#define ANL_ANCHOR_L4    2
#define ANL_ANCHOR_PAY   3

#define ANL_SID_VID      0
#define ANL_SID_DMAC_VID 1
#define ANL_SID_SMAC_VID 2
#define ANL_SID_IP       3

typedef struct {
    int      enable;
    int      anchor;
    int      offset;
    uint32_t mask;
    uint32_t value;
} anl_cmp_t;

typedef struct {
    unsigned  tpid0;
    unsigned  tpid1;
    unsigned  rtag_type;
    unsigned  ptp_type;
    unsigned  ipv4_type;
    unsigned  ipv6_type;
    unsigned  ptp_event;
    unsigned  ptp_general;
    int       pcp_map[8];
    int       default_class;
    int       sid_method;
    int       sid_src;
    int       sid_dscp;
    int       sid_port;
    anl_cmp_t cmp[ANL_COMPARATORS];
} anl_parse_cfg_t;

typedef struct {
    int      tc;
    int      vlans;
    int      rtag;
    unsigned rseq_rtag;
    int      l2_complete;
    int      l3;
    int      udp;
    int      ptp;
    int      ptp_type;
    int      ptp_domain;
    unsigned ptp_seq;
    unsigned cmp;
    int      sig_valid;
    uint64_t sig;
    int      key_valid;
    uint64_t key_lo;        /* key bits 63:0 */
    uint64_t key_hi;        /* key bits 97:64, method in 97:96 */
} anl_parse_t;

void     anl_parse_reset(anl_parse_cfg_t *cfg);
void     anl_parse_frame(const anl_parse_cfg_t *cfg, const unsigned char *frame, int released,
                         anl_parse_t *out);
unsigned anl_record_rseq(const anl_parse_t *p);
uint64_t anl_crc64_xz(const unsigned char *data, int count);

/* ----------------------------------------------------------------------------
 * Stream table
 * ------------------------------------------------------------------------- */
unsigned anl_sid_hash(int bank, int port, uint64_t key_lo, uint64_t key_hi);
unsigned anl_sid_row(int bank, int port, uint64_t key_lo, uint64_t key_hi);
void     anl_sid_clear(void);
void     anl_sid_insert(int port, uint64_t key_lo, uint64_t key_hi, int handle);
int      anl_sid_lookup(int port, uint64_t key_lo, uint64_t key_hi, int *handle);

/* ----------------------------------------------------------------------------
 * Gate list, one operational list per port without changes
 * ------------------------------------------------------------------------- */
#define ANL_GATE_ENTRIES 1024
#define ANL_LEFT_NEVER   0xFFFFFFFFu

typedef struct {
    int      running;
    double   anchor_ns;     /* linear ns */
    double   cycle_ns;
    int      entries;
    int      gates[ANL_GATE_ENTRIES];
    double   interval_ns[ANL_GATE_ENTRIES];
} anl_gate_list_t;

typedef struct {
    int      first;
    int      last;
    int      closed;
    int      guard;
    int      open_first;
    int      open_last;
    int      closed_in;
    unsigned left;
    int      edge_near;     /* a transition lies within the tolerance of an end */
} anl_gate_t;

int      anl_gate_state(const anl_gate_list_t *list, double t_ns);
double   anl_gate_next_change(const anl_gate_list_t *list, double t_ns);
unsigned anl_gate_left(const anl_gate_list_t *list, int tc, double t_ns);
void     anl_gate_frame(const anl_gate_list_t *list, int tc, double first_ns, double last_ns,
                        double tolerance_ns, anl_gate_t *out);
int      anl_gate_closed_between(const anl_gate_list_t *list, int tc, double from_ns,
                                 double to_ns);

/* ----------------------------------------------------------------------------
 * Gate schedule of a port: lists in turn, their changes and the time steps
 * ------------------------------------------------------------------------- */
#define ANL_GATE_ERAS    24
#define ANL_GATE_STEPS   16
#define ANL_WORD_UNITS   167772     /* 2.56 ns in 2^-16 ns */

/* Monotonic times in ns, list times in linear ns */
typedef struct {
    anl_gate_list_t list;           /* anchor_ns is the change time E */
    double          extension_ns;
    double          commit_ns;      /* COMMIT write */
    double          armed_ns;       /* PENDING seen set by then */
    double          swap_ns;        /* the era begins */
    int             followed;       /* a later change is armed */
    double          last_start_ns;  /* S of the last cycle before that change */
} anl_gate_era_t;

typedef struct {
    int            eras;
    anl_gate_era_t era[ANL_GATE_ERAS];
    int            steps;
    double         step_ns[ANL_GATE_STEPS];
    double         step_offset_ns[ANL_GATE_STEPS];  /* offset from the instant on */
    double         step_request_ns[ANL_GATE_STEPS];
} anl_gate_sched_t;


typedef struct {
    int      uncertain;             /* a transition or reload lies near a sampled octet */
    int      first;
    int      last;
    int      closed;
    int      guard;
    unsigned left[4];               /* by reading of the uncertain step and change */
    int      cut[4];
    int      running;
    int      reloaded;              /* a step or swap between the first and last octet */
    int      held;                  /* an end in the held entry of an extended last cycle */
} anl_gate_result_t;

#define ANL_GATE_LEAD_NS 16384.0
#define ANL_GATE_REFUSE  0
#define ANL_GATE_ACCEPT  1
#define ANL_GATE_EITHER  2

double   anl_gate_change_time(double base_ns, double change_ns, double cycle_ns);
double   anl_gate_sched_departure(const anl_gate_sched_t *s, double e_ns);
int      anl_gate_sched_verdict(const anl_gate_sched_t *s, double e_ns, double write_from_ns,
                                double write_to_ns, double margin_ns);
void     anl_gate_sched_reset(anl_gate_sched_t *s);
void     anl_gate_sched_commit(anl_gate_sched_t *s, const anl_gate_list_t *list,
                               double extension_ns, double base_ns, double change_ns,
                               double commit_ns, double armed_ns);
void     anl_gate_sched_step(anl_gate_sched_t *s, double instant_ns, double offset_ns,
                             double request_ns);
double   anl_gate_sched_offset(const anl_gate_sched_t *s, double mono_ns);
int      anl_gate_sched_state(const anl_gate_sched_t *s, double mono_ns);
double   anl_gate_sched_next_edge(const anl_gate_sched_t *s, double mono_ns);
int      anl_gate_sched_closed_between(const anl_gate_sched_t *s, int tc, double from_ns,
                                       double to_ns, double tolerance_ns, int *uncertain);
double   anl_octet_time(double first_ns, int octet);
unsigned anl_left_code(unsigned left_ns);
void     anl_gate_sched_frame(const anl_gate_sched_t *s, int tc, double first_ns, int octets,
                              double tolerance_ns, anl_gate_result_t *out);

/* ----------------------------------------------------------------------------
 * Preemption tracker
 * ------------------------------------------------------------------------- */
#define ANL_PK_START_OPEN   0x01
#define ANL_PK_CONT_NO_OPEN 0x02
#define ANL_PK_CONT_FRAME   0x04
#define ANL_PK_FRAG_COUNT   0x08
#define ANL_PK_SHORT        0x10
#define ANL_PK_SHORT_FINAL  0x20
#define ANL_PK_GATE_CLOSE   0x40
#define ANL_PK_GATE_RESUME  0x80

#define ANL_KIND_EXPRESS    0
#define ANL_KIND_START      1
#define ANL_KIND_CONT       2
#define ANL_KIND_VERIFY     3
#define ANL_KIND_RESPOND    4
#define ANL_KIND_BAD_SMD    5

#define ANL_CHK_BAD         0
#define ANL_CHK_FCS         1
#define ANL_CHK_MCRC        2
#define ANL_CHK_NONE        3

typedef struct {
    int      preempt;
    int      min_frag;
    int      min_final;
    int      open;
    int      frame;
    int      expect;
    int      tc;
    double   last_octet_ns;  /* end of the open frame's latest fragment */
} anl_tracker_t;

typedef struct {
    int      kinds;
    int      frame_end;
    int      resuming;
} anl_track_t;

void     anl_tracker_reset(anl_tracker_t *t);
int      anl_tracker_start(anl_tracker_t *t, int kind, int frame, int frag, int *resuming);
void     anl_tracker_end(anl_tracker_t *t, int kind, int frame, int frag, int resuming,
                         int check, int length, int tc, double last_octet_ns,
                         anl_track_t *out);

/* ----------------------------------------------------------------------------
 * Record words
 * ------------------------------------------------------------------------- */
unsigned anl_word2_flags(const anl_track_t *track);
uint64_t anl_word3(const anl_parse_t *parse, int hit, int handle, const anl_gate_t *gate,
                   int pt_gate);

#ifdef __cplusplus
}
#endif

#endif

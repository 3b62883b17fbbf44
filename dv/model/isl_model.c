/* =============================================================================
 * isl_model.c : capture path reference model
 * ========================================================================== */

#include "isl_model.h"
#include "isl_anl_model.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
#define PORTS            4
#define HDR_OCTETS       32
#define MAX_SYMBOLS      16384
#define MAX_RECORD_WORDS 2048
#define SLOT_NS          0.32

/* mPackets this close to the activation key of the apply that follows a core
   reset may or may not take the new configuration. After the key the word
   still has to cross into the receive domain, and an mPacket that starts
   before it arrives takes neither word. */
#define ADOPT_MARGIN_NS  0.5
#define ADOPT_DELIVERY_NS 200.0

/* Tracker counter indices (section 17.9) */
#define ANL_PT_FRAGMENTS  8
#define ANL_PT_ASSEMBLED  9
#define ANL_PT_ABANDONED  10
#define ANL_PT_PREEMPTING 11
#define ANL_PT_COUNTERS   12

/* A commit this close to the gate lead may go either way. The testbench
   knows the core time of the COMMIT write only to a few cycles, and the
   linear time the design converts it with to the timestamp constant. */
#define GATE_LEAD_MARGIN_NS 40.0

/* Search window for records whose time is flagged unlocked */
#define LOOSE_WINDOW_NS  2000.0

#define CC_IDLE          0x07
#define CC_START         0xFB
#define CC_TERM          0xFD
#define CC_ERROR         0xFE
#define CC_SEQ           0x9C
#define PREAMBLE         0x55

/* code table entries */
#define CT_SMD_E         0
#define CT_SMD_S0        1
#define CT_SMD_C0        5
#define CT_SMD_V         9
#define CT_SMD_R         10
#define CT_FRAG0         11

/* mPacket kinds */
#define KIND_EXPRESS     0
#define KIND_START       1
#define KIND_CONT        2
#define KIND_VERIFY      3
#define KIND_RESPOND     4
#define KIND_BAD_SMD     5

/* check-octet results */
#define CHK_BAD          0
#define CHK_FCS          1
#define CHK_MCRC         2
#define CHK_NONE         3

/* line-event kinds */
#define LINE_ERROR       0
#define LINE_LOCAL_FAULT 1
#define LINE_REMOTE_FAULT 2
#define LINE_OTHER_OS    3

/* record types */
#define REC_FRAME        0
#define REC_LINE         1
#define REC_DROP         2
#define REC_STEP         3
#define REC_TRIGGER      4
#define REC_STOPPED      5
#define REC_PAD          15

/* expected-record states */
#define ST_PENDING       0
#define ST_MATCHED       1
#define ST_MISSING       2
#define ST_EXCUSED       3
#define ST_DROPPED       4
#define ST_FILTERED      5

/* ----------------------------------------------------------------------------
 * Types
 * ------------------------------------------------------------------------- */
typedef struct {
    int       type;
    int       port;
    double    mono_ns;      /* exact first-octet time, monotonic */
    int       epoch;
    double    linear_ns;
    int       excusable;    /* may be lost to a reset */
    int       state;

    /* frame fields */
    int       wirelen;
    int       caplen;
    int       chk;
    int       kind;
    int       frame;
    int       frag;
    int       code_err;
    int       giant;
    int       runt;
    int       frag_break;
    int       bad_pre;
    int       trunc;
    unsigned char *data;

    /* line-event fields */
    int       line_kind;
    unsigned  os_data;

    /* analysis fields */
    int       anl_known;    /* the analysis contexts were known at this mPacket */
    unsigned  w2_flags;     /* bits 31:29 of word 2 */
    uint64_t  w3;           /* word 3 without the gate bits */
    int       tc;
    int       resuming;     /* resumes the open preemptable frame */
    int       frame_tc;     /* class of that frame */

    /* next to an apply's key, under either apply */
    int       band;
    double    band_mono_ns; /* first-octet time under the new apply */
    int       band_caplen;
    uint64_t  band_w3;

    long      seq_index;
    double    start_fs;
    double    end_fs;
    double    first_fs;     /* exact time of the first data octet or event word */
    int       group;
    double    seen_ns;
} exp_rec_t;

typedef struct {
    exp_rec_t *rec;
    int        count;
    int        size;
    int        head;
} port_queue_t;

typedef struct {
    int       enable;
    int       preempt;
    int       max_len;
    int       snap;
    double    latcomp_ns;
    int       filter_en;
    int       filter_mask;

    long      mpackets;
    int       adopted;      /* the port has taken a configuration since its reset */

    /* preemptable context */
    int       open;
    int       frame;
    int       next_frag;
    uLong     crc;

    double    reset_assert_fs[64];
    double    reset_release_fs[64];
    int       resets;
} port_state_t;

typedef struct {
    double    at_mono_ns;
    double    offset_ns;
} step_t;

typedef struct {
    int    valid;
    double key_ns;          /* on the design's time scale */
    double latcomp_ns;
    int    preempt;
    int    snap;
    int    filter_en;
    int    filter_mask;
    int    sid_method;
} pending_cfg_t;

typedef struct {
    double event_ns;        /* trigger input edge, testbench monotonic time */
    int    sequencer;
    int    stops;
    int    post_count;
} trigger_expect_t;

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
static int          verbose;
static int          quiet;
static int          code_table[16];
static double       origin_fs;
static double       rate = 1.0;
static double       tolerance_ns = 2.0;
static double       settle_ns = 0.0;
static port_state_t port_state[PORTS];
static port_queue_t queue[PORTS];
static step_t       steps[16];
static int          step_count;
static double       core_reset_assert_fs[16];
static double       core_reset_ready_fs[16];
static int          core_resets;

/* analysis state by port */
static anl_parse_cfg_t parse_cfg[PORTS];
static anl_tracker_t   tracker[PORTS];
static anl_gate_sched_t gate_sched[PORTS];
static anl_gate_list_t  gate_admin[PORTS];
static double           frag_end_ns[PORTS];
static int              frag_end_valid[PORTS];
static double           gate_tolerance_ns = 0.01;
static unsigned         left_code[4];
static int              left_known;
static long             gate_stat[9];
static long             pt_gate_count[PORTS][3];   /* GATE_CLOSE, GATE_RESUME, either */
static unsigned char   pframe[PORTS][MAX_SYMBOLS];
static int             pframe_len[PORTS];
static int             pframe_open[PORTS];
static int             pframe_orphan[PORTS];
static int             anl_unknown[PORTS];
static long            analysis_checked;
static long            analysis_skipped;
static long            frag_break_seen;

/* ----------------------------------------------------------------------------
 * Word positions of the mPackets, for the same-word rule and the starts
 * received without data (section 5.2). Only bursts whose slot the testbench
 * gives are followed.
 * ------------------------------------------------------------------------- */
typedef struct {
    int       known;
    long long start_slot;
    long long end_slot;
    int       without_data;
    long long delivery_word;        /* first of the two delivery words */
    int       discards;             /* starts discarded in the chain */
    int       discard_record;       /* their line event in the port's queue */
} rx_words_t;

static rx_words_t rx_words[PORTS];
static long long  burst_slot = -1;
static long       without_data_seen;
static long       discarded_seen;

typedef struct {
    int    source;
    long   count;
    long   octets;
    double first_ns;
    double last_ns;
} marker_t;

static marker_t *markers;
static int       marker_count;
static int       marker_size;
static int       strict_markers;
static long      packer_dropped;
static long      builder_dropped;
static long      builder_octets;
static long      steps_seen;
static long      late_records;
static long      unlocked_records;
static long      ties_seen;
static long      truncated_seen;
static long      lines_before_adoption;
static long      filtered_count[PORTS];
static long      tracker_count[PORTS][ANL_PT_COUNTERS];
static long      last_seq[PORTS];
static long      last_seq_index[PORTS];
static int       seq_valid[PORTS];

/* builder markers may be dropped by the packer */
static int              builder_markers_hidden;

/* staging marker arrival */
static double           host_time_fs;
static double           marker_bound_ns;
static double           marker_delay_max_ns;
static long             markers_timed;

/* run-time modes */
static pending_cfg_t    pending_cfg[PORTS];
static long             adoptions;
static int              adopt_at_key;
static int              band_new_seen[PORTS];
static long             band_old;
static long             band_new;
static long             band_w3_differs;
static trigger_expect_t trigger_expect[16];
static int              trigger_expects;
static long             triggers_seen;
static long             stops_seen;
static int              stop_counting;
static long             stop_counted;
static int              stop_post_count;
static uint64_t         stop_event_ns;
static int              stop_event_epoch;

/* burst being received */
static int           burst_port;
static double        burst_first_fs;
static double        burst_slot_fs;
static unsigned char burst_octet[MAX_SYMBOLS];
static unsigned char burst_ctrl[MAX_SYMBOLS];
static int           burst_count;

/* record being checked */
static uint64_t      record_word[MAX_RECORD_WORDS];
static int           record_words;
static int           current_group = -1;
static int           calibrated;
static int           unlocked_allowed;
static int           absolute_check;
static double        calibration_ns;

/* results */
static int     errors;
static int     checks;
static long    records_seen;
static long    frames_matched;
static long    markers_seen;
static long    dropped_reported;
static double  max_time_error_ns;
static double  sum_time_error_ns;
static long    time_samples;
static int     last_valid;
static int     last_epoch;
static uint64_t last_ns;
static unsigned last_frac;
static int     last_port;

/* ----------------------------------------------------------------------------
 * Reporting
 * ------------------------------------------------------------------------- */
static void fail(const char *format, ...)
{
    va_list args;
    errors++;
    if (errors > 50 || quiet) return;
    va_start(args, format);
    fprintf(stdout, "MODEL ERROR: ");
    vfprintf(stdout, format, args);
    fprintf(stdout, "\n");
    va_end(args);
    fflush(stdout);
}

static void expect_eq(const char *what, long long seen, long long expected,
                      const exp_rec_t *rec)
{
    checks++;
    if (seen != expected && !rec)
        fail("%s is %lld, expected %lld", what, seen, expected);
    else if (seen != expected)
        fail("port %d record at %.3f ns: %s is %lld, expected %lld", rec->port,
             rec->mono_ns, what, seen, expected);
}

/* ----------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
void isl_model_init(int verbosity)
{
    static const int reset_codes[16] = {
        0xD5, 0xE6, 0x4C, 0x7F, 0xB3, 0x61, 0x52, 0x9E,
        0x2A, 0x07, 0x19, 0xE6, 0x4C, 0x7F, 0xB3, 0x00
    };
    int p;
    verbose = verbosity;
    setvbuf(stdout, NULL, _IOLBF, 0);
    memcpy(code_table, reset_codes, sizeof code_table);
    for (p = 0; p < PORTS; p++) {
        memset(&port_state[p], 0, sizeof port_state[p]);
        port_state[p].enable = 1;
        port_state[p].max_len = 9216;
        port_state[p].snap = 128;
        free(queue[p].rec);
        memset(&queue[p], 0, sizeof queue[p]);
    }
    for (p = 0; p < PORTS; p++) {
        anl_parse_reset(&parse_cfg[p]);
        memset(&tracker[p], 0, sizeof tracker[p]);
        tracker[p].min_frag = 64;
        tracker[p].min_final = 64;
        anl_gate_sched_reset(&gate_sched[p]);
        memset(&gate_admin[p], 0, sizeof gate_admin[p]);
        frag_end_valid[p] = 0;
        pframe_len[p] = pframe_open[p] = pframe_orphan[p] = anl_unknown[p] = 0;
    }
    memset(gate_stat, 0, sizeof gate_stat);
    memset(pt_gate_count, 0, sizeof pt_gate_count);
    anl_sid_clear();
    analysis_checked = analysis_skipped = 0;
    frag_break_seen = 0;
    memset(rx_words, 0, sizeof rx_words);
    without_data_seen = discarded_seen = 0;
    step_count = 0;
    core_resets = 0;
    errors = 0;
    checks = 0;
    last_valid = 0;
    current_group = -1;
    calibrated = 0;
    calibration_ns = 0.0;
    absolute_check = 0;
    memset(seq_valid, 0, sizeof seq_valid);
    marker_count = 0;
    strict_markers = 0;
    packer_dropped = builder_dropped = steps_seen = 0;
    builder_octets = 0;
    late_records = unlocked_records = ties_seen = truncated_seen = lines_before_adoption = 0;
    memset(filtered_count, 0, sizeof filtered_count);
    memset(tracker_count, 0, sizeof tracker_count);
    builder_markers_hidden = 0;
    host_time_fs = marker_bound_ns = marker_delay_max_ns = 0.0;
    markers_timed = 0;
    memset(pending_cfg, 0, sizeof pending_cfg);
    adoptions = 0;
    adopt_at_key = 0;
    memset(band_new_seen, 0, sizeof band_new_seen);
    band_old = band_new = band_w3_differs = 0;
    trigger_expects = 0;
    triggers_seen = stops_seen = stop_counted = 0;
    stop_counting = 0;
    records_seen = frames_matched = markers_seen = dropped_reported = 0;
    max_time_error_ns = sum_time_error_ns = 0.0;
    time_samples = 0;
}

/* Configuration of an apply at once, in force from its key whether or not an
   mPacket arrives (5.8) */
void isl_model_port_config(int port, int enable, int preempt, int max_len, int snap,
                           long long latcomp_fs)
{
    port_state[port].snap = snap > 16344 ? 16344 : snap;
    port_state[port].enable = enable;
    port_state[port].preempt = preempt;
    port_state[port].max_len = max_len;
    port_state[port].latcomp_ns = (double)latcomp_fs / 1e6;
    port_state[port].adopted = 1;
}

void isl_model_port_filter(int port, int enable, int mask)
{
    port_state[port].filter_en = enable;
    port_state[port].filter_mask = mask & 0xFF;
}

void isl_model_code_entry(int index, int value) { code_table[index & 15] = value & 0xFF; }

/* A core reset restarts the monotonic time, so records still pending are put
   on the new scale */
static void rescale_pending(void);

void isl_model_time_origin(double origin, double ns_per_ns)
{
    origin_fs = origin;
    rate = ns_per_ns;
    rescale_pending();
}

void isl_model_tolerance(double tolerance, double settle)
{
    tolerance_ns = tolerance;
    settle_ns = settle;
}

/* ----------------------------------------------------------------------------
 * Time
 * ------------------------------------------------------------------------- */
static double mono_of_fs(double t_fs) { return (t_fs - origin_fs) * rate / 1e6; }

static int epoch_of(double mono_ns)
{
    int epoch = 0;
    int i;
    for (i = 0; i < step_count; i++)
        if (mono_ns >= steps[i].at_mono_ns) epoch = i + 1;
    return epoch;
}

static double linear_of(double mono_ns)
{
    double linear = mono_ns;
    int i;
    for (i = 0; i < step_count; i++)
        if (mono_ns >= steps[i].at_mono_ns) linear += steps[i].offset_ns;
    return linear;
}

static double offset_of_epoch(int epoch)
{
    double offset = 0.0;
    int i;
    for (i = 0; i < epoch && i < step_count; i++) offset += steps[i].offset_ns;
    return offset;
}

void isl_model_step(double at_mono_ns, long long offset_ns, int offset_frac)
{
    steps[step_count].at_mono_ns = at_mono_ns;
    steps[step_count].offset_ns = (double)offset_ns + (double)offset_frac / 65536.0;
    step_count++;
}

/* ----------------------------------------------------------------------------
 * Gate lists: monotonic times on the design's scale, list times linear
 * ------------------------------------------------------------------------- */
void isl_model_gate_entry(int port, int index, int gates, double interval_ns)
{
    if (index < 0 || index >= ANL_GATE_ENTRIES) return;
    gate_admin[port].gates[index] = gates & 0xFF;
    gate_admin[port].interval_ns[index] = interval_ns;
}

void isl_model_gate_commit(int port, int entries, double cycle_ns, double extension_ns,
                           double base_ns, double change_ns, double commit_ns, double armed_ns)
{
    gate_admin[port].entries = entries;
    gate_admin[port].cycle_ns = cycle_ns;
    anl_gate_sched_commit(&gate_sched[port], &gate_admin[port], extension_ns, base_ns, change_ns,
                          commit_ns, armed_ns);
}

/* The step instant and the offset from it on, exactly */
void isl_model_gate_step(double instant_ns, double offset_ns, double request_ns)
{
    int p;
    for (p = 0; p < PORTS; p++)
        anl_gate_sched_step(&gate_sched[p], instant_ns, offset_ns, request_ns);
}

double isl_model_gate_change_time(double base_ns, double change_ns, double cycle_ns)
{
    return anl_gate_change_time(base_ns, change_ns, cycle_ns);
}

/* Outcome of a commit whose COMMIT write lay between two linear times:
   0 refused, 1 accepted, 2 either, within the margin of the time scale */
int isl_model_gate_verdict(int port, double base_ns, double change_ns, double cycle_ns,
                           double write_from_ns, double write_to_ns)
{
    double e_ns = anl_gate_change_time(base_ns, change_ns, cycle_ns);
    return anl_gate_sched_verdict(&gate_sched[port], e_ns, write_from_ns, write_to_ns,
                                  GATE_LEAD_MARGIN_NS);
}

double isl_model_gate_departure(int port, double e_ns)
{
    return anl_gate_sched_departure(&gate_sched[port], e_ns);
}

/* GATE_CLOSE (0) and GATE_RESUME (1) decisions of checked continuations, and
   continuations whose gates could go either way (2) */
int isl_model_pt_gate_count(int port, int which)
{
    return (int)pt_gate_count[port][which];
}

/* IPv4 and IPv6 EtherTypes of a port's parser, as the IP_TYPES register */
void isl_model_parse_ip_types(int port, int value)
{
    parse_cfg[port].ipv4_type = (unsigned)value & 0xFFFF;
    parse_cfg[port].ipv6_type = (unsigned)value >> 16 & 0xFFFF;
}

/* PCP map and default class of a port's parser, as the CLASS register */
void isl_model_parse_class(int port, int value)
{
    int pcp;
    for (pcp = 0; pcp < 8; pcp++) parse_cfg[port].pcp_map[pcp] = value >> (3 * pcp) & 7;
    parse_cfg[port].default_class = value >> 24 & 7;
}

/* Comparator settings of a port's parser, in effect from the next mPacket */
void isl_model_parse_cmp(int port, int index, int enable, int anchor, int offset, int mask,
                         int value)
{
    anl_cmp_t *cmp = &parse_cfg[port].cmp[index & (ANL_COMPARATORS - 1)];
    cmp->enable = enable;
    cmp->anchor = anchor;
    cmp->offset = offset;
    cmp->mask = (uint32_t)mask;
    cmp->value = (uint32_t)value;
}

/* ----------------------------------------------------------------------------
 * Expected records
 * ------------------------------------------------------------------------- */
static void rescale_pending(void)
{
    int p;
    int i;
    for (p = 0; p < PORTS; p++)
        for (i = 0; i < queue[p].count; i++) {
            exp_rec_t *rec = &queue[p].rec[i];
            if (rec->state != ST_PENDING) continue;
            rec->mono_ns = mono_of_fs(rec->first_fs) - port_state[p].latcomp_ns;
            rec->epoch = epoch_of(rec->mono_ns);
            rec->linear_ns = linear_of(rec->mono_ns);
        }
}

static exp_rec_t *new_record(int port, int type, double mono_ns)
{
    port_queue_t *q = &queue[port];
    exp_rec_t *rec;
    if (q->count == q->size) {
        q->size = q->size ? 2 * q->size : 1024;
        q->rec = (exp_rec_t *)realloc(q->rec, (size_t)q->size * sizeof *q->rec);
    }
    rec = &q->rec[q->count++];
    memset(rec, 0, sizeof *rec);
    rec->type = type;
    rec->port = port;
    rec->mono_ns = mono_ns;
    rec->epoch = epoch_of(mono_ns);
    rec->linear_ns = linear_of(mono_ns);
    rec->group = current_group;
    return rec;
}

/* ----------------------------------------------------------------------------
 * Burst decoding
 * ------------------------------------------------------------------------- */
void isl_model_burst_begin(int port, double first_slot_fs, double slot_fs)
{
    burst_port = port;
    burst_first_fs = first_slot_fs;
    burst_slot_fs = slot_fs;
    burst_count = 0;
    burst_slot = -1;
}

void isl_model_burst_slot(long long slot) { burst_slot = slot; }

/* A receive clock cut ends the open mPacket at the first slot of the first
   new word after the clock returns */
void isl_model_cut_end(int port, long long slot)
{
    rx_words[port].end_slot = slot;
    rx_words[port].without_data = 0;
}

static int excused_by_reset(int port, double start_fs, double end_fs);

/* A /S/ found while a start received without data waits for its delivery
   words starts nothing. The starts discarded in one chain are counted in
   one error line event, timed at the first of them. */
static int start_discarded(int port)
{
    rx_words_t *w = &rx_words[port];
    exp_rec_t *rec;
    if (burst_slot < 0 || !w->known || !w->without_data || burst_slot / 8 >= w->delivery_word)
        return 0;
    discarded_seen++;
    if (w->discards++ > 0) {
        queue[port].rec[w->discard_record].os_data++;
        return 1;
    }
    rec = new_record(port, REC_LINE, mono_of_fs(burst_first_fs) - port_state[port].latcomp_ns);
    rec->line_kind = LINE_ERROR;
    rec->os_data = 1;
    rec->start_fs = burst_first_fs;
    rec->end_fs = burst_first_fs + burst_slot_fs * burst_count;
    rec->first_fs = burst_first_fs;
    rec->excusable = excused_by_reset(port, rec->start_fs, rec->end_fs);
    w->discard_record = queue[port].count - 1;
    return 1;
}

/* Whether the mPacket of the current burst is received without data, and
   its word positions from then on. After a chain with discarded starts the
   word after its last delivery word carries their line event, and a /S/
   found there waits as well. */
static int start_without_data(int port, int end_index)
{
    rx_words_t *w = &rx_words[port];
    long long word = burst_slot / 8;
    int without = 0;
    long long delivery = word + 1;
    if (burst_slot < 0) {
        w->known = 0;
        return 0;
    }
    if (w->known && w->without_data && word >= w->delivery_word &&
        word <= w->delivery_word + 1) {
        without = 1;
        delivery = w->delivery_word + 2;
    } else if (w->known && w->without_data && w->discards && word == w->delivery_word + 2) {
        without = 1;
        delivery = w->delivery_word + 3;
        w->discards = 0;
    } else if (w->known && word == w->end_slot / 8 && w->end_slot % 8 >= w->start_slot % 8) {
        without = 1;
        w->discards = 0;
    } else {
        w->discards = 0;
    }
    w->known = 1;
    w->start_slot = burst_slot;
    w->end_slot = burst_slot + end_index;
    w->without_data = without;
    w->delivery_word = delivery;
    return without;
}

void isl_model_burst_symbols(long long octets, int ctrl_mask, int count)
{
    int i;
    for (i = 0; i < count && burst_count < MAX_SYMBOLS; i++) {
        burst_octet[burst_count] = (unsigned char)((unsigned long long)octets >> (8 * i));
        burst_ctrl[burst_count] = (unsigned char)((ctrl_mask >> i) & 1);
        burst_count++;
    }
}

static int code_index(int value, int first, int count)
{
    int i;
    for (i = 0; i < count; i++)
        if (code_table[first + i] == value) return i;
    return -1;
}

static uint32_t le32(const unsigned char *p)
{
    return (uint32_t)p[0] | (uint32_t)p[1] << 8 | (uint32_t)p[2] << 16 | (uint32_t)p[3] << 24;
}

static int excused_by_reset(int port, double start_fs, double end_fs)
{
    int i;
    for (i = 0; i < port_state[port].resets; i++)
        if (end_fs >= port_state[port].reset_assert_fs[i] - 5.0e6 &&
            start_fs <= port_state[port].reset_release_fs[i])
            return 1;
    for (i = 0; i < core_resets; i++)
        if (start_fs <= core_reset_ready_fs[i] && end_fs >= core_reset_assert_fs[i] - 5.0e6)
            return 1;
    return 0;
}

/* Tracker counters of section 17.9, for runs without truncated mPackets */
static void count_tracker(int port, const anl_track_t *track, int was_open, int kind, int chk)
{
    long *count = tracker_count[port];
    int k;
    if (!tracker[port].preempt) {
        if (was_open) count[ANL_PT_ABANDONED]++;
        return;
    }
    for (k = 0; k < 8; k++)
        if (track->kinds >> k & 1) count[k]++;
    if (kind == KIND_CONT) count[ANL_PT_FRAGMENTS]++;
    if (track->resuming && chk == CHK_FCS) count[ANL_PT_ASSEMBLED]++;
    if (was_open && (kind == KIND_START || (kind == KIND_CONT && !track->resuming)))
        count[ANL_PT_ABANDONED]++;
    if (track->resuming && chk != CHK_FCS && chk != CHK_MCRC) count[ANL_PT_ABANDONED]++;
    if (was_open && kind == KIND_EXPRESS) count[ANL_PT_PREEMPTING]++;
}

/* Word 2 bits 31:29 and word 3 of an mPacket, from the parser, the stream
   table and the preemption tracker. The gate bits depend on the record time
   and are added when the record is checked. */
static void analyse_mpacket(exp_rec_t *rec, double first_ns)
{
    int port = burst_port;
    anl_tracker_t *t = &tracker[port];
    anl_parse_t parse;
    anl_track_t track;
    anl_gate_t no_gate;
    int preemptable = rec->kind == KIND_START || rec->kind == KIND_CONT;
    int released = rec->wirelen;
    int resuming;
    int was_open;
    int hit = 0;
    int handle = 0;
    int frame_tc;
    double last_ns = first_ns + SLOT_NS * (rec->wirelen > 0 ? rec->wirelen - 1 : 0);

    t->preempt = port_state[port].preempt;
    rec->anl_known = !(anl_unknown[port] && preemptable);

    /* A truncated mPacket has no end for the units to report on, and the
       contexts after it are not followed */
    if (rec->trunc) {
        anl_unknown[port] = 1;
        pframe_open[port] = 0;
        rec->anl_known = 0;
        return;
    }
    memset(&track, 0, sizeof track);
    was_open = t->open;
    track.kinds = anl_tracker_start(t, rec->kind, rec->frame, rec->frag, &resuming);
    frame_tc = t->tc;

    /* Frame data: an mCRC of the preemptable context is not frame data */
    if (preemptable) {
        if (rec->kind == KIND_START || !pframe_open[port] || rec->frag_break) {
            pframe_len[port] = 0;
            pframe_orphan[port] = rec->kind == KIND_CONT;
        }
        pframe_open[port] = 1;
        if (rec->chk == CHK_MCRC) released = rec->wirelen >= 4 ? rec->wirelen - 4 : 0;
        if (pframe_len[port] + released <= MAX_SYMBOLS) {
            memcpy(pframe[port] + pframe_len[port], rec->data, (size_t)released);
            pframe_len[port] += released;
        }
        anl_parse_frame(&parse_cfg[port], pframe[port],
                        pframe_orphan[port] ? 0 : pframe_len[port], &parse);
        if (rec->chk != CHK_MCRC) pframe_open[port] = 0;
    } else {
        anl_parse_frame(&parse_cfg[port], rec->data, rec->wirelen, &parse);
    }
    if (parse.key_valid) hit = anl_sid_lookup(port, parse.key_lo, parse.key_hi, &handle);

    /* The gates during the preemption depend on the record times and are
       judged when the record is checked */
    rec->resuming = resuming;
    rec->frame_tc = frame_tc;
    anl_tracker_end(t, rec->kind, rec->frame, rec->frag, resuming, rec->chk, rec->wirelen,
                    parse.tc, last_ns, &track);
    count_tracker(port, &track, was_open, rec->kind, rec->chk);
    if (anl_unknown[port] && (rec->kind == KIND_START || (rec->kind == KIND_CONT &&
                                                          rec->chk != CHK_MCRC)))
        anl_unknown[port] = 0;

    memset(&no_gate, 0, sizeof no_gate);
    rec->w2_flags = anl_word2_flags(&track);
    rec->w3 = anl_word3(&parse, hit, handle, &no_gate, 0);
    rec->tc = parse.tc;
}

/* ----------------------------------------------------------------------------
 * Run-time modes
 * ------------------------------------------------------------------------- */
/* An mPacket that starts this close to an activation key may take either
   configuration, so the stimulus keeps every /S/ out of the span */
#define ADOPT_GUARD_BEFORE_NS 100.0
#define ADOPT_GUARD_AFTER_NS  400.0

static void adopt_now(int port, double t)
{
    pending_cfg_t *c = &pending_cfg[port];
    port_state_t *ps = &port_state[port];

    /* Adopting preemption handling off closes the open preemptable frame */
    if (ps->preempt && !c->preempt) ps->open = 0;
    ps->preempt = c->preempt;
    ps->snap = c->snap;
    ps->filter_en = c->filter_en;
    ps->filter_mask = c->filter_mask;
    ps->latcomp_ns = c->latcomp_ns;
    parse_cfg[port].sid_method = c->sid_method;
    c->valid = 0;
    ps->adopted = 1;
    adoptions++;
    if (verbose)
        printf("MODEL port %d adopts preempt %d snap %d filter %d/%02x method %d latcomp %.3f at %.3f ns\n",
               port, ps->preempt, ps->snap, ps->filter_en, ps->filter_mask, c->sid_method,
               ps->latcomp_ns, t);
}

/* Settings that the next apply makes active at key_ns, monotonic. An apply
   is in effect from its key whether or not an mPacket arrives, and the next
   one is made only after its settling. */
void isl_model_port_config_at(int port, int preempt, int snap, int filter_en, int filter_mask,
                              int sid_method, double key_ns)
{
    pending_cfg_t *c = &pending_cfg[port];
    if (c->valid) adopt_now(port, key_ns);
    c->valid = 1;
    c->key_ns = key_ns;
    c->latcomp_ns = port_state[port].latcomp_ns;
    c->preempt = preempt;
    c->snap = snap > 16344 ? 16344 : snap;
    c->filter_en = filter_en;
    c->filter_mask = filter_mask & 0xFF;
    c->sid_method = sid_method & 3;
}

/* Latency compensation of the apply just announced, in fs */
void isl_model_port_latcomp_at(int port, long long latcomp_fs)
{
    pending_cfg[port].latcomp_ns = (double)latcomp_fs / 1e6;
}

/* Adoption at the key. Every mPacket and line event runs under exactly one
   apply, and an apply is in force from its key whether or not an mPacket
   arrives. An mPacket whose time is at or above the key under one latency
   compensation and below it under the other may run under either apply, so
   its record is matched against both. The margin covers the servo error. */
#define ADOPT_BAND_MARGIN_NS 5.0

void isl_model_adopt_at_key(int enable) { adopt_at_key = enable; }

static int in_band(int port, double wire_ns)
{
    pending_cfg_t *c = &pending_cfg[port];
    double t_old = wire_ns - port_state[port].latcomp_ns + calibration_ns;
    double t_new = wire_ns - c->latcomp_ns + calibration_ns;
    double low = t_old < t_new ? t_old : t_new;
    double high = t_old < t_new ? t_new : t_old;
    if (!adopt_at_key || !c->valid) return 0;
    return high >= c->key_ns - ADOPT_BAND_MARGIN_NS && low < c->key_ns + ADOPT_BAND_MARGIN_NS;
}

/* Word 3 of an express mPacket under the stream method of the pending
   apply. A fragment's parse spans the frame's earlier fragments, so it keeps
   the word of the apply in force. */
static void band_analysis(exp_rec_t *rec)
{
    anl_parse_cfg_t cfg = parse_cfg[burst_port];
    anl_parse_t parse;
    anl_gate_t no_gate;
    int hit = 0;
    int handle = 0;
    rec->band_w3 = rec->w3;
    if (rec->trunc || rec->kind == KIND_START || rec->kind == KIND_CONT) return;
    cfg.sid_method = pending_cfg[burst_port].sid_method;
    anl_parse_frame(&cfg, rec->data, rec->wirelen, &parse);
    if (parse.key_valid) hit = anl_sid_lookup(burst_port, parse.key_lo, parse.key_hi, &handle);
    memset(&no_gate, 0, sizeof no_gate);
    rec->band_w3 = anl_word3(&parse, hit, handle, &no_gate, 0);
    if (rec->band_w3 != rec->w3) band_w3_differs++;
}

/* The key is compared with the time compensated by the pending apply's own
   latency compensation */
static void adopt_pending(int port, double wire_ns)
{
    pending_cfg_t *c = &pending_cfg[port];
    double t = wire_ns - c->latcomp_ns + calibration_ns;
    if (!c->valid) return;
    if (adopt_at_key) {
        double t_old = wire_ns - port_state[port].latcomp_ns + calibration_ns;
        if (t >= c->key_ns && t_old >= c->key_ns) adopt_now(port, t);
        return;
    }
    if (t > c->key_ns - ADOPT_GUARD_BEFORE_NS && t < c->key_ns + ADOPT_GUARD_AFTER_NS)
        fail("port %d: mPacket at %.3f ns inside the guard of activation key %.3f ns", port, t,
             c->key_ns);
    if (t < c->key_ns) return;
    adopt_now(port, t);
}

/* A line event takes a pending apply by its own time, as an mPacket does,
   without the stimulus guard, since line events are not kept out of it */
static void adopt_pending_line(int port, double wire_ns)
{
    pending_cfg_t *c = &pending_cfg[port];
    double t = wire_ns - c->latcomp_ns + calibration_ns;
    if (c->valid && t >= c->key_ns) adopt_now(port, t);
}

/* Stream keys of a frame, and table entries, for the stimulus */
static unsigned char key_frame[MAX_SYMBOLS];
static int           key_frame_len;

void isl_model_key_frame_clear(void) { key_frame_len = 0; }

void isl_model_key_frame_octets(long long octets, int count)
{
    int i;
    for (i = 0; i < count && key_frame_len < MAX_SYMBOLS; i++)
        key_frame[key_frame_len++] = (unsigned char)((unsigned long long)octets >> (8 * i));
}

int isl_model_key_of_frame(int port, int method, long long *key_lo, long long *key_hi)
{
    anl_parse_cfg_t cfg = parse_cfg[port];
    anl_parse_t parse;
    cfg.sid_method = method & 3;
    anl_parse_frame(&cfg, key_frame, key_frame_len, &parse);
    *key_lo = (long long)parse.key_lo;
    *key_hi = (long long)parse.key_hi;
    return parse.key_valid;
}

void isl_model_sid_add(int port, long long key_lo, long long key_hi, int handle)
{
    anl_sid_insert(port, (uint64_t)key_lo, (uint64_t)key_hi, handle);
}

static void decode_mpacket(void)
{
    port_state_t *ps = &port_state[burst_port];
    const unsigned char *s = burst_octet;
    const unsigned char *c = burst_ctrl;
    double wire_ns = mono_of_fs(burst_first_fs + 8.0 * burst_slot_fs);
    double first_ns;
    exp_rec_t *rec;
    int band;

    if (start_discarded(burst_port)) return;
    band = in_band(burst_port, wire_ns);
    if (!band) adopt_pending(burst_port, wire_ns);
    first_ns = wire_ns - ps->latcomp_ns;
    rec = new_record(burst_port, REC_FRAME, first_ns);
    if (band) {
        rec->band = 1;
        rec->band_mono_ns = wire_ns - pending_cfg[burst_port].latcomp_ns;
    }
    int preamble_octets = 6;
    int data_len = 0;
    int ended = 0;
    int i;
    unsigned char *data;

    rec->seq_index = ps->mpackets++;
    ps->adopted = 1;
    if (burst_count < 8) {
        rec->trunc = 1;
        rec->data = (unsigned char *)calloc(1, 1);
        rec->chk = CHK_NONE;
        return;
    }

    /* classification */
    rec->kind = KIND_BAD_SMD;
    if (!ps->preempt) {
        if (s[7] == code_table[CT_SMD_E]) rec->kind = KIND_EXPRESS;
    } else if (code_index(s[6], CT_SMD_C0, 4) >= 0) {
        rec->frame = code_index(s[6], CT_SMD_C0, 4);
        if (code_index(s[7], CT_FRAG0, 4) >= 0) {
            rec->kind = KIND_CONT;
            rec->frag = code_index(s[7], CT_FRAG0, 4);
        }
        preamble_octets = 5;
    } else if (s[7] == code_table[CT_SMD_E]) {
        rec->kind = KIND_EXPRESS;
    } else if (code_index(s[7], CT_SMD_S0, 4) >= 0) {
        rec->kind = KIND_START;
        rec->frame = code_index(s[7], CT_SMD_S0, 4);
    } else if (s[7] == code_table[CT_SMD_V]) {
        rec->kind = KIND_VERIFY;
    } else if (s[7] == code_table[CT_SMD_R]) {
        rec->kind = KIND_RESPOND;
    }
    if (rec->kind != KIND_START && rec->kind != KIND_CONT) rec->frame = 0;
    if (rec->kind != KIND_CONT) rec->frag = 0;
    for (i = 1; i <= preamble_octets; i++)
        if (s[i] != PREAMBLE) rec->bad_pre = 1;
    for (i = 1; i < 8; i++)
        if (c[i]) rec->code_err = 1;

    /* data up to the first /T/ or /S/, giants cut at the maximum length */
    data = (unsigned char *)malloc((size_t)burst_count + 1);
    for (i = 8; i < burst_count; i++) {
        if (c[i] && (s[i] == CC_TERM || s[i] == CC_START)) {
            if (s[i] == CC_START) rec->code_err = 1;
            ended = 1;
            break;
        }
        if (data_len >= ps->max_len) {
            rec->giant = 1;
            ended = 1;
            break;
        }
        if (c[i]) rec->code_err = 1;
        data[data_len++] = s[i];
    }

    /* A start received without data ends at once, and its octets up to the
       next /T/ or /S/ are discarded */
    if (start_without_data(burst_port, i)) {
        data_len = 0;
        rec->code_err = 1;
        rec->giant = 0;
        ended = 1;
        without_data_seen++;
    }
    rec->trunc = !ended;
    rec->wirelen = data_len;
    rec->caplen = data_len < ps->snap ? data_len : ps->snap;
    if (rec->band) {
        int snap = pending_cfg[burst_port].snap;
        rec->band_caplen = data_len < snap ? data_len : snap;
    }
    rec->data = data;
    rec->runt = data_len < 64;

    /* check octets */
    rec->chk = CHK_NONE;
    if (data_len >= 4) {
        uint32_t tail = le32(data + data_len - 4);
        uLong crc;
        if (rec->kind == KIND_CONT && ps->open && ps->frame == rec->frame &&
            ps->next_frag == rec->frag) {
            crc = crc32(ps->crc, data, (uInt)(data_len - 4));
        } else {
            if (rec->kind == KIND_CONT) rec->frag_break = 1;
            crc = crc32(0L, data, (uInt)(data_len - 4));
        }
        if (tail == (uint32_t)crc) rec->chk = CHK_FCS;
        else if (tail == ((uint32_t)crc ^ 0x0000FFFFu)) rec->chk = CHK_MCRC;
        else rec->chk = CHK_BAD;
        if (rec->kind == KIND_START || rec->kind == KIND_CONT) {
            ps->open = rec->chk == CHK_MCRC;
            ps->frame = rec->frame;
            ps->next_frag = rec->kind == KIND_START ? 0 : (rec->frag + 1) & 3;
            ps->crc = crc;
        }
    } else if (rec->kind == KIND_START || rec->kind == KIND_CONT) {
        if (rec->kind == KIND_CONT && !(ps->open && ps->frame == rec->frame &&
                                        ps->next_frag == rec->frag))
            rec->frag_break = 1;
        ps->open = 0;
    }
    if (rec->trunc) {
        rec->chk = CHK_NONE;
        rec->code_err = 0;
        rec->giant = 0;
        rec->runt = 0;
    }

    analyse_mpacket(rec, first_ns);
    if (rec->band) band_analysis(rec);

    /* The capture filter keeps only mPackets with an error class in the mask */
    if (ps->filter_en) {
        int classes = (rec->chk == CHK_BAD) | rec->code_err << 1 | rec->giant << 2 |
                      rec->runt << 3 | rec->frag_break << 4 | rec->bad_pre << 5 |
                      rec->trunc << 6 | (rec->kind == KIND_BAD_SMD) << 7;
        if (!(classes & ps->filter_mask)) {
            rec->state = ST_FILTERED;
            filtered_count[burst_port]++;
        }
    }

    rec->start_fs = burst_first_fs;
    rec->end_fs = burst_first_fs + burst_slot_fs * burst_count;
    rec->first_fs = burst_first_fs + 8.0 * burst_slot_fs;
    rec->excusable = excused_by_reset(burst_port, rec->start_fs, rec->end_fs);
    if (verbose > 1)
        printf("MODEL mpacket port %d at %.3f ns kind %d len %d chk %d\n", burst_port,
               first_ns, rec->kind, data_len, rec->chk);
}

static void decode_line_event(void)
{
    port_state_t *ps = &port_state[burst_port];
    double start_ns;
    double release_fs = ps->resets ? ps->reset_release_fs[ps->resets - 1] : 0.0;
    int replay = 0;
    exp_rec_t *rec;

    /* The event is compensated with, and reported under, the apply its own
       time selects. A port reset leaves the port disabled until the word in
       force is delivered again, soon after the release. */
    if (adopt_at_key) adopt_pending(burst_port, mono_of_fs(burst_first_fs));
    else adopt_pending_line(burst_port, mono_of_fs(burst_first_fs));
    if (!ps->adopted && ps->resets && burst_first_fs > release_fs &&
        burst_first_fs < release_fs + ADOPT_DELIVERY_NS * 1e6) {
        replay = 1;
    } else if (!ps->adopted && ps->resets && burst_first_fs >= release_fs + ADOPT_DELIVERY_NS * 1e6 &&
               !(core_resets && burst_first_fs < core_reset_ready_fs[core_resets - 1])) {
        ps->adopted = 1;
    }
    if (!ps->adopted && !replay) {
        lines_before_adoption++;
        return;
    }
    start_ns = mono_of_fs(burst_first_fs) - ps->latcomp_ns;
    rec = new_record(burst_port, REC_LINE, start_ns);
    rec->line_kind = LINE_ERROR;
    if (burst_ctrl[0] && burst_octet[0] == CC_SEQ && burst_count >= 4) {
        unsigned os = (unsigned)burst_octet[1] | (unsigned)burst_octet[2] << 8 |
                      (unsigned)burst_octet[3] << 16;
        rec->os_data = os;
        if (os == 0x010000) rec->line_kind = LINE_LOCAL_FAULT;
        else if (os == 0x020000) rec->line_kind = LINE_REMOTE_FAULT;
        else rec->line_kind = LINE_OTHER_OS;
    }
    rec->start_fs = burst_first_fs;
    rec->end_fs = burst_first_fs + burst_slot_fs * burst_count;
    rec->first_fs = burst_first_fs;
    rec->excusable = replay || excused_by_reset(burst_port, rec->start_fs, rec->end_fs);
}

int isl_model_burst_end(void)
{
    int i;
    int neutral = 1;
    if (!port_state[burst_port].enable || burst_count == 0) return 0;

    /* A lone /T/ or idles end nothing that the model tracks */
    for (i = 0; i < burst_count; i++)
        if (!burst_ctrl[i] || (burst_octet[i] != CC_TERM && burst_octet[i] != CC_IDLE)) neutral = 0;
    if (neutral) return -1;
    if (burst_ctrl[0] && burst_octet[0] == CC_START) decode_mpacket();
    else decode_line_event();
    return queue[burst_port].count - 1;
}

void isl_model_port_reset(int port, double assert_fs, double release_fs)
{
    port_state_t *ps = &port_state[port];
    port_queue_t *q = &queue[port];
    int n = ps->resets++;
    int i;
    ps->reset_assert_fs[n] = assert_fs;
    ps->reset_release_fs[n] = release_fs;
    ps->open = 0;
    ps->adopted = 0;
    rx_words[port].known = 0;
    anl_unknown[port] = 1;
    for (i = 0; i < q->count; i++)
        if (q->rec[i].state == ST_PENDING &&
            excused_by_reset(port, q->rec[i].start_fs, q->rec[i].end_fs))
            q->rec[i].excusable = 1;
}

/* A receive clock that stops cuts the mPacket in progress, which the core
   closes as truncated */
void isl_model_clock_stop(int port, double stop_fs, double start_fs)
{
    port_state_t *ps = &port_state[port];
    port_queue_t *q = &queue[port];
    int n = ps->resets++;
    int i;
    ps->reset_assert_fs[n] = stop_fs;
    ps->reset_release_fs[n] = start_fs;
    for (i = 0; i < q->count; i++)
        if (q->rec[i].state == ST_PENDING &&
            excused_by_reset(port, q->rec[i].start_fs, q->rec[i].end_fs))
            q->rec[i].excusable = 1;
}

/* Everything not yet in the ring, or sent before the ports take their
   configuration again, is lost to a core reset. A port takes the new
   configuration with its first mPacket whose timestamp is at or above the
   activation key, which is on the design's own time scale. */
void isl_model_core_reset(double assert_fs, double key_ns)
{
    int p;
    int i;
    double adopt_ns = key_ns - calibration_ns;
    core_reset_assert_fs[core_resets] = assert_fs;
    core_reset_ready_fs[core_resets] = origin_fs + (adopt_ns + ADOPT_DELIVERY_NS) * 1e6 / rate;
    core_resets++;
    for (p = 0; p < PORTS; p++) {
        port_state[p].open = 0;
        port_state[p].adopted = 0;
        anl_unknown[p] = 1;
        pframe_open[p] = 0;
        anl_tracker_reset(&tracker[p]);
        seq_valid[p] = 0;
        for (i = 0; i < queue[p].count; i++) {
            exp_rec_t *rec = &queue[p].rec[i];
            if (rec->state != ST_PENDING || rec->mono_ns >= adopt_ns + ADOPT_DELIVERY_NS) continue;
            rec->excusable = 1;
            if (rec->mono_ns < adopt_ns - ADOPT_MARGIN_NS) rec->state = ST_EXCUSED;
            if (verbose && rec->mono_ns > adopt_ns - 100.0)
                printf("MODEL before the key: port %d %s at %.3f ns, key %.3f ns\n", p,
                       rec->type == REC_FRAME ? "mPacket" : "line", rec->mono_ns + calibration_ns,
                       key_ns);
        }
    }
    last_valid = 0;
}

/* ----------------------------------------------------------------------------
 * Record layout
 * ------------------------------------------------------------------------- */
#define FIELD(word, hi, lo) ((int)(((word) >> (lo)) & ((1ULL << ((hi) - (lo) + 1)) - 1)))

typedef struct {
    int      len;
    int      type;
    int      port;
    int      epoch;
    int      late;
    int      unlocked;
    int      source;
    int      caplen;
    unsigned frac;
    uint64_t ns;
} rec_head_t;

static void parse_head(rec_head_t *h)
{
    uint64_t w0 = record_word[0];
    h->len = FIELD(w0, 15, 0);
    h->type = FIELD(w0, 19, 16);
    h->port = FIELD(w0, 21, 20);
    h->epoch = FIELD(w0, 25, 22);
    h->late = FIELD(w0, 26, 26);
    h->unlocked = FIELD(w0, 27, 27);
    h->source = FIELD(w0, 31, 28);
    h->caplen = FIELD(w0, 45, 32);
    h->frac = (unsigned)FIELD(w0, 63, 48);
    h->ns = record_word[1];
}

/* ----------------------------------------------------------------------------
 * Record checking
 * ------------------------------------------------------------------------- */

void isl_model_record_word(long long word)
{
    if (record_words < MAX_RECORD_WORDS) record_word[record_words] = (uint64_t)word;
    record_words++;
}

void isl_model_group(int group) { current_group = group; }
void isl_model_allow_unlocked(int allowed) { unlocked_allowed = allowed; }
void isl_model_absolute_check(int enable) { absolute_check = enable; }

static double head_time(const rec_head_t *h) { return (double)h->ns + (double)h->frac / 65536.0; }

static void check_order(const rec_head_t *h)
{
    checks++;
    if (last_valid) {
        int distance = (h->epoch - last_epoch) & 15;
        if (distance == 0) {
            if (h->ns < last_ns || (h->ns == last_ns && h->frac < last_frac))
                fail("ring order: %llu.%05u ns after %llu.%05u ns (epoch %d)",
                     (unsigned long long)h->ns, h->frac, (unsigned long long)last_ns, last_frac,
                     h->epoch);
            else if (h->ns == last_ns && h->frac == last_frac && h->type != REC_STEP &&
                     h->type != REC_TRIGGER && h->type != REC_STOPPED) {
                /* A late item takes the lane's last key, whatever its port */
                ties_seen++;
                if (h->port <= last_port && !h->late)
                    fail("tie order: port %d after port %d at %llu ns", h->port, last_port,
                         (unsigned long long)h->ns);
            }
        } else if (distance >= 8) {
            fail("ring order: epoch %d after epoch %d", h->epoch, last_epoch);
        }
    }
    last_valid = 1;
    last_epoch = h->epoch;
    last_ns = h->ns;
    last_frac = h->frac;
    last_port = h->port;
}

/* Gate bits of word 3 against the gate schedule, at the first-octet time the
   record carries */
static void check_gates(const rec_head_t *h, exp_rec_t *rec, uint64_t *expected,
                        uint64_t *compare)
{
    anl_gate_sched_t *s = &gate_sched[h->port];
    anl_gate_result_t g;
    double first_ns = rec->seen_ns;
    int preemptable = rec->kind == KIND_START || rec->kind == KIND_CONT;
    int i;

    anl_gate_sched_frame(s, rec->tc, first_ns, rec->wirelen, gate_tolerance_ns, &g);
    *expected |= (uint64_t)g.first << 59 | (uint64_t)g.last << 60 | (uint64_t)g.closed << 61 |
                 (uint64_t)g.guard << 62;
    gate_stat[0]++;
    if (g.uncertain) {
        *compare &= ~(15ULL << 59);
        gate_stat[1]++;
    } else {
        if (!g.first) gate_stat[2]++;
        if (g.first && g.closed) gate_stat[3]++;
        if (g.guard) gate_stat[4]++;
        if (g.reloaded) gate_stat[7]++;
        if (g.held) gate_stat[8]++;
    }
    if (g.cut[0] && g.cut[3]) gate_stat[6]++;
    for (i = 0; i < 4; i++) left_code[i] = anl_left_code(g.left[i]);
    left_known = 1;

    /* Gates of the frame's class during the preemption */
    if (rec->resuming && frag_end_valid[h->port]) {
        int uncertain;
        int gate_close = anl_gate_sched_closed_between(s, rec->frame_tc, frag_end_ns[h->port],
                                                       first_ns, gate_tolerance_ns, &uncertain);
        int gate_resume = !(anl_gate_sched_state(s, first_ns) >> rec->frame_tc & 1);
        *expected |= (uint64_t)(gate_close || gate_resume) << 63;
        if (uncertain) {
            *compare &= ~(1ULL << 63);
            pt_gate_count[h->port][2]++;
        } else {
            if (gate_close || gate_resume) gate_stat[5]++;
            pt_gate_count[h->port][0] += gate_close;
            pt_gate_count[h->port][1] += gate_resume;
        }
    } else if (rec->resuming) {
        *compare &= ~(1ULL << 63);
        pt_gate_count[h->port][2]++;
    }
    if (preemptable) {
        frag_end_valid[h->port] = rec->chk == CHK_MCRC;
        frag_end_ns[h->port] = anl_octet_time(first_ns, rec->wirelen > 0 ? rec->wirelen - 1 : 0);
    }
}

/* Word 2 bits 31:29 and word 3 against the analysis model */
static void check_analysis(const rec_head_t *h, exp_rec_t *rec, int trunc_seen)
{
    uint64_t w2 = record_word[2];
    uint64_t w3 = record_word[3];
    uint64_t expected = rec->w3;
    uint64_t compare = ~0ULL;

    left_known = 0;
    if (trunc_seen) {
        expect_eq("analysis bits of word 2 in a truncated record", FIELD(w2, 31, 29), 0, rec);
        expect_eq("word 3 of a truncated record", (long long)w3, 0, rec);
        frag_end_valid[h->port] = 0;
        return;
    }
    if (!rec->anl_known || rec->excusable) {
        analysis_skipped++;
        frag_end_valid[h->port] = 0;
        return;
    }
    analysis_checked++;

    /* A replaced time is not the first-octet time the gate mirror looked up */
    if (h->unlocked) {
        compare &= ~(31ULL << 59);
        frag_end_valid[h->port] = 0;
    } else {
        check_gates(h, rec, &expected, &compare);
    }
    expect_eq("analysis bits of word 2 (PT_SEQ, PT_SHORT, FRAME_END)", FIELD(w2, 31, 29),
              rec->w2_flags >> 29, rec);
    checks++;
    if ((w3 & compare) != (expected & compare))
        fail("port %d record at %.3f ns: word 3 is %016llx, expected %016llx (differing bits "
             "%016llx)", rec->port, rec->seen_ns, (unsigned long long)w3,
             (unsigned long long)expected, (unsigned long long)((w3 ^ expected) & compare));
}

/* Time left in LEFT_EXP (the SOURCE bits) and LEFT_MAN of word 0, which are
   0 in a truncated record. A pending step or change near its request may
   be seen either way. */
static void check_left(const rec_head_t *h, const exp_rec_t *rec, int trunc_seen)
{
    unsigned code = (unsigned)h->source << 2 | (unsigned)FIELD(record_word[0], 47, 46);
    int i;
    if (trunc_seen) {
        expect_eq("time left of a truncated record", code, 0, rec);
        return;
    }
    if (!left_known) return;
    checks++;
    for (i = 0; i < 4; i++)
        if (code == left_code[i]) return;
    fail("port %d record at %.3f ns: time left code %u.%u, expected %u.%u (class %d)", rec->port,
         rec->seen_ns, code >> 2, code & 3, left_code[0] >> 2, left_code[0] & 3, rec->tc);
}

static void check_frame_fields(const rec_head_t *h, exp_rec_t *rec)
{
    uint64_t w2 = record_word[2];
    const unsigned char *octet = (const unsigned char *)&record_word[4];
    int trunc_seen = FIELD(w2, 28, 28);
    int caplen = rec->caplen;
    int i;

    /* An mPacket cut by a reset is checked as a prefix of what was sent */
    if (trunc_seen && rec->excusable && !rec->trunc) {
        truncated_seen++;
        checks++;
        if (FIELD(w2, 13, 0) > rec->wirelen || h->caplen > rec->caplen)
            fail("port %d record at %.3f ns: truncated record longer than the mPacket",
                 rec->port, rec->mono_ns);
        expect_eq("check result of a truncated record", FIELD(w2, 15, 14), CHK_NONE, rec);
        caplen = h->caplen;
    } else {
        expect_eq("caplen", h->caplen, rec->caplen, rec);
        expect_eq("wire length", FIELD(w2, 13, 0), rec->wirelen, rec);
        expect_eq("check result", FIELD(w2, 15, 14), rec->chk, rec);
        expect_eq("kind", FIELD(w2, 18, 16), rec->kind, rec);
        expect_eq("frame number", FIELD(w2, 20, 19), rec->frame, rec);
        expect_eq("fragment count", FIELD(w2, 22, 21), rec->frag, rec);
        expect_eq("code error", FIELD(w2, 23, 23), rec->code_err, rec);
        expect_eq("giant", FIELD(w2, 24, 24), rec->giant, rec);
        expect_eq("runt", FIELD(w2, 25, 25), rec->runt, rec);
        expect_eq("fragment break", FIELD(w2, 26, 26), rec->frag_break, rec);
        if (rec->frag_break) frag_break_seen++;
        expect_eq("bad preamble", FIELD(w2, 27, 27), rec->bad_pre, rec);
        expect_eq("truncated", trunc_seen, rec->trunc, rec);
    }
    expect_eq("record length", h->len, HDR_OCTETS + ((h->caplen + 7) & ~7), rec);
    check_analysis(h, rec, trunc_seen);
    check_left(h, rec, trunc_seen);

    checks++;
    for (i = 0; i < caplen && HDR_OCTETS + i < record_words * 8; i++)
        if (octet[i] != rec->data[i]) {
            fail("port %d record at %.3f ns: octet %d is %02x, expected %02x", rec->port,
                 rec->mono_ns, i, octet[i], rec->data[i]);
            break;
        }
    checks++;
    for (i = caplen; HDR_OCTETS + i < h->len && HDR_OCTETS + i < record_words * 8; i++)
        if (octet[i] != 0) {
            fail("port %d record at %.3f ns: padding octet %d is %02x", rec->port, rec->mono_ns,
                 i, octet[i]);
            break;
        }

    /* SEQ advances by one for every mPacket the port delivered */
    {
        long seq = (long)(w2 >> 32);
        if (seq_valid[h->port]) {
            long gap = (seq - last_seq[h->port]) & 0xFFFFFFFFL;
            long sent = rec->seq_index - last_seq_index[h->port];
            long excused = 0;
            long k;
            port_queue_t *q = &queue[h->port];
            for (k = 0; k < q->count; k++)
                if (q->rec[k].type == REC_FRAME && q->rec[k].seq_index > last_seq_index[h->port] &&
                    q->rec[k].seq_index < rec->seq_index && q->rec[k].excusable)
                    excused++;
            checks++;
            if (gap > sent || gap < sent - excused)
                fail("port %d record at %.3f ns: SEQ %ld after %ld, %ld mPackets sent between "
                     "(%ld may be lost to a reset)", h->port, rec->mono_ns, seq,
                     last_seq[h->port], sent - 1, excused);
        }
        seq_valid[h->port] = 1;
        last_seq[h->port] = seq;
        last_seq_index[h->port] = rec->seq_index;
    }
}

/* Epoch and linear time that the design should give, on its own time scale.
   Within the tolerance of a step instant either epoch is right. */
static double expected_linear(const exp_rec_t *rec, int seen_epoch, int *epoch)
{
    double mono = rec->mono_ns + calibration_ns;
    int e = epoch_of(mono);
    int i;
    *epoch = e;
    if ((e & 15) != (seen_epoch & 15))
        for (i = 0; i < step_count; i++)
            if (fabs(mono - steps[i].at_mono_ns) <= tolerance_ns &&
                ((i & 15) == (seen_epoch & 15) || ((i + 1) & 15) == (seen_epoch & 15)))
                *epoch = (i & 15) == (seen_epoch & 15) ? i : i + 1;
    return mono + offset_of_epoch(*epoch);
}

static void check_time(const rec_head_t *h, exp_rec_t *rec)
{
    double seen = head_time(h);
    double expected;
    int epoch;

    if (h->unlocked) unlocked_records++;
    if (h->late) late_records++;
    if (rec->mono_ns >= settle_ns && !rec->excusable && !unlocked_allowed) {
        expect_eq("unlocked flag after settling", h->unlocked, 0, rec);
        expect_eq("late flag after settling", h->late, 0, rec);
    }
    if (h->unlocked || h->late || rec->mono_ns < settle_ns) {
        expected_linear(rec, h->epoch, &epoch);
        expect_eq("epoch", h->epoch, epoch & 15, rec);
        rec->seen_ns = seen - offset_of_epoch(epoch);
        return;
    }

    /* The instant that a time counter value stands for is defined only to within one cycle, so
       the first locked record sets a constant that every later one must keep */
    if (!calibrated) {
        calibrated = 1;
        calibration_ns = seen - offset_of_epoch(epoch_of(rec->mono_ns)) - rec->mono_ns;
        checks++;
        printf("MEASURE timestamp constant: %.4f ns against the exact first-octet time\n",
               calibration_ns);
        if (fabs(calibration_ns) > 3.0 && absolute_check)
            fail("timestamp constant %.4f ns is more than one core cycle from the first-octet "
                 "time", calibration_ns);
    }
    expected = expected_linear(rec, h->epoch, &epoch);
    expect_eq("epoch", h->epoch, epoch & 15, rec);
    rec->seen_ns = seen - offset_of_epoch(epoch);
    checks++;
    if (fabs(seen - expected) > max_time_error_ns) max_time_error_ns = fabs(seen - expected);
    sum_time_error_ns += seen - expected;
    time_samples++;
    if (fabs(seen - expected) > tolerance_ns)
        fail("port %d record at %.3f ns: time %.4f ns is off by %.4f ns", rec->port,
             rec->mono_ns, seen, seen - expected);
}

static int content_matches(const rec_head_t *h, const exp_rec_t *rec)
{
    const unsigned char *octet = (const unsigned char *)&record_word[4];
    int n = h->caplen < rec->caplen ? h->caplen : rec->caplen;
    int i;
    if (rec->type != h->type) return 0;
    if (h->type != REC_FRAME) return FIELD(record_word[2], 1, 0) == rec->line_kind;
    for (i = 0; i < n && HDR_OCTETS + i < record_words * 8; i++)
        if (octet[i] != rec->data[i]) return 0;
    return 1;
}

static void note_missing(const exp_rec_t *rec, const rec_head_t *h);

static int wirelen_matches(const rec_head_t *h, const exp_rec_t *rec)
{
    return h->type != REC_FRAME || FIELD(record_word[2], 28, 28) ||
           FIELD(record_word[2], 13, 0) == rec->wirelen;
}

/* A record in the band of an apply runs wholly under the apply its time
   shows, and once one has run under the new apply no later one runs under
   the old */
static void take_band(exp_rec_t *rec, int new_apply)
{
    checks++;
    if (new_apply) {
        rec->mono_ns = rec->band_mono_ns;
        rec->epoch = epoch_of(rec->mono_ns);
        rec->linear_ns = linear_of(rec->mono_ns);
        rec->caplen = rec->band_caplen;
        rec->w3 = rec->band_w3;
        band_new_seen[rec->port] = 1;
        band_new++;
    } else {
        band_old++;
        if (band_new_seen[rec->port])
            fail("port %d record at %.3f ns: stamped under the old apply after an earlier "
                 "mPacket ran under the new one", rec->port, rec->mono_ns);
    }
    if (verbose)
        printf("MODEL port %d mPacket at %.3f ns next to the key runs under the %s apply\n",
               rec->port, rec->mono_ns, new_apply ? "new" : "old");
}

/* The port's next expected record that this one can be, skipping what was lost */
static exp_rec_t *match_record(const rec_head_t *h)
{
    port_queue_t *q = &queue[h->port];
    double seen = head_time(h);
    int loose = h->unlocked || h->late;
    int k;

    /* Unlocked or late times are not trusted, so match on content among the
       next few records */
    if (loose) {
        int candidates = 0;
        int pick = -1;
        int j;

        /* An unlocked time is still near the truth once the servo has
           acquired, so look there first, then at the next few records */
        for (k = q->head; k < q->count && pick < 0; k++) {
            exp_rec_t *rec = &q->rec[k];
            int epoch;
            double expected;
            if (rec->state != ST_PENDING) continue;
            expected = expected_linear(rec, h->epoch, &epoch);
            if (expected > seen + LOOSE_WINDOW_NS) break;
            if (fabs(expected - seen) <= LOOSE_WINDOW_NS && content_matches(h, rec) &&
                wirelen_matches(h, rec))
                pick = k;
        }
        for (k = q->head; k < q->count && candidates < 8 && pick < 0; k++) {
            exp_rec_t *rec = &q->rec[k];
            if (rec->state != ST_PENDING) continue;
            if (!rec->excusable) candidates++;
            if (content_matches(h, rec) && wirelen_matches(h, rec)) pick = k;
        }
        if (pick < 0) return NULL;
        for (j = q->head; j < pick; j++)
            if (q->rec[j].state == ST_PENDING) {
                q->rec[j].state = q->rec[j].excusable ? ST_EXCUSED : ST_MISSING;
                if (q->rec[j].state == ST_MISSING) {
                    note_missing(&q->rec[j], h);
                }
            }
        q->head = pick + 1;
        return &q->rec[pick];
    }

    /* Before the constant is known the window is wide */
    while (q->head < q->count) {
        exp_rec_t *rec = &q->rec[q->head];
        double window = calibrated ? tolerance_ns + 1.0 : 100.0;
        int epoch;
        double expected;
        if (rec->state != ST_PENDING) {
            q->head++;
            continue;
        }
        expected = expected_linear(rec, h->epoch, &epoch);
        if (rec->band && rec->type == h->type) {
            exp_rec_t alt = *rec;
            double alt_expected;
            int alt_epoch;
            alt.mono_ns = rec->band_mono_ns;
            alt_expected = expected_linear(&alt, h->epoch, &alt_epoch);
            if ((alt_epoch & 15) == (h->epoch & 15) && fabs(seen - alt_expected) <= window &&
                fabs(seen - expected) > window && content_matches(h, rec)) {
                take_band(rec, 1);
                q->head++;
                return rec;
            }
            if (fabs(seen - expected) <= window && (epoch & 15) == (h->epoch & 15) &&
                content_matches(h, rec))
                take_band(rec, 0);
        }
        if (rec->type == h->type && (epoch & 15) == (h->epoch & 15) &&
            fabs(seen - expected) <= window && content_matches(h, rec)) {
            q->head++;
            return rec;
        }
        if (expected > seen + window && (epoch & 15) == (h->epoch & 15)) return NULL;
        rec->state = rec->excusable ? ST_EXCUSED : ST_MISSING;
        if (rec->state == ST_MISSING) {
            note_missing(rec, h);
        }
        q->head++;
    }
    return NULL;
}

static void note_missing(const exp_rec_t *rec, const rec_head_t *h)
{
    if (verbose)
        printf("MODEL skipped: port %d %s at %.3f ns (kind %d, length %d, seq index %ld), at "
               "record %llu.%05u ns\n", rec->port, rec->type == REC_FRAME ? "mPacket" : "line",
               rec->mono_ns, rec->kind, rec->wirelen, rec->seq_index,
               (unsigned long long)h->ns, h->frac);
}

static void add_marker(int source, long count, long octets, double first_ns, double last_ns)
{
    if (marker_count == marker_size) {
        marker_size = marker_size ? 2 * marker_size : 64;
        markers = (marker_t *)realloc(markers, (size_t)marker_size * sizeof *markers);
    }
    markers[marker_count].source = source;
    markers[marker_count].count = count;
    markers[marker_count].octets = octets;
    markers[marker_count].first_ns = first_ns;
    markers[marker_count].last_ns = last_ns;
    marker_count++;
}

/* A builder marker stands for the port's records from its time less its span
   up to its time. Records of the port before that span were lost elsewhere. */
static void take_builder_marker(const rec_head_t *h)
{
    port_queue_t *q = &queue[h->port];
    long count = FIELD(record_word[2], 31, 0);
    long octets = (long)(record_word[2] >> 32);
    double window = tolerance_ns + 1.0;
    double last_ns = head_time(h) - calibration_ns;
    double first_ns = last_ns - (double)(record_word[3] >> 32);
    long taken = 0;
    long wirelen = 0;
    double last = 0.0;
    checks++;
    while (q->head < q->count && taken < count) {
        exp_rec_t *rec = &q->rec[q->head];
        if (rec->state != ST_PENDING) {
            q->head++;
            continue;
        }
        if (!h->unlocked && rec->linear_ns < first_ns - window) {
            rec->state = rec->excusable ? ST_EXCUSED : ST_MISSING;
            q->head++;
            continue;
        }
        if (!h->unlocked && rec->linear_ns > last_ns + window) break;
        q->head++;
        if (rec->excusable) {
            rec->state = ST_EXCUSED;
            continue;
        }
        rec->state = ST_DROPPED;
        taken++;
        wirelen += rec->wirelen;
        last = rec->linear_ns;
    }
    builder_dropped += count;
    builder_octets += wirelen;
    if (verbose)
        printf("MODEL builder marker port %d: %ld records, last at %.3f ns\n", h->port, count,
               head_time(h));
    if (taken != count)
        fail("port %d: builder marker counts %ld records, %ld were pending", h->port, count, taken);
    expect_eq("octets of a builder marker", octets, wirelen, &q->rec[q->head ? q->head - 1 : 0]);
    if (fabs(head_time(h) - calibration_ns - last) > tolerance_ns + 1.0 && !h->unlocked)
        fail("port %d: builder marker time %.3f ns, last dropped record at %.3f ns", h->port,
             head_time(h), last);
}

static void take_step_marker(const rec_head_t *h)
{
    int k = (int)steps_seen++;
    checks++;
    if (k >= step_count) {
        fail("time-step marker with no step");
        return;
    }
    if ((h->epoch & 15) != ((k + 1) & 15))
        fail("step marker %d: epoch %d", k, h->epoch);
    {
        double expected = linear_of(steps[k].at_mono_ns);
        if (fabs(head_time(h) - expected) > 0.01)
            fail("step marker %d: time %.4f ns, step instant %.4f ns", k, head_time(h), expected);
        if ((long long)record_word[2] != (long long)floor(steps[k].offset_ns))
            fail("step marker %d: offset change %lld, expected %.0f", k,
                 (long long)record_word[2], steps[k].offset_ns);
    }
}

/* A staging marker reaches the host within the bound from its first counted
   record's time. The host time is that of the completion being parsed. */
void isl_model_host_time(double t_fs) { host_time_fs = t_fs; }
void isl_model_marker_bound(double bound_ns) { marker_bound_ns = bound_ns; }

static void check_marker_delay(const rec_head_t *h)
{
    double first_mono = (double)record_word[3] - offset_of_epoch(h->epoch) - calibration_ns;
    double delay = mono_of_fs(host_time_fs) - first_mono;
    markers_timed++;
    if (delay > marker_delay_max_ns) marker_delay_max_ns = delay;
    checks++;
    if (marker_bound_ns > 0.0 && delay > marker_bound_ns)
        fail("staging marker counting %lld records from %.3f ns reached the host %.3f ns later, "
             "bound %.3f ns", (long long)FIELD(record_word[2], 31, 0), first_mono, delay,
             marker_bound_ns);
}

/* TRIGGER and STOPPED records of a triggered stop */
void isl_model_trigger_expect(int sequencer, double event_ns, int stops, int post_count)
{
    trigger_expect_t *e;
    if (trigger_expects == 16) return;
    e = &trigger_expect[trigger_expects++];
    e->event_ns = event_ns;
    e->sequencer = sequencer;
    e->stops = stops;
    e->post_count = post_count;
}

/* A trigger input edge at e is stamped s with s - 2.56 <= e < s + 2.56 ns */
static void take_trigger(const rec_head_t *h)
{
    trigger_expect_t *e;
    double seen = head_time(h) - calibration_ns;
    checks++;
    if (triggers_seen >= trigger_expects) {
        fail("TRIGGER record at %.3f ns with no firing expected", head_time(h));
        return;
    }
    e = &trigger_expect[triggers_seen++];
    expect_eq("TRIGGER sequencer", h->port, e->sequencer, NULL);
    expect_eq("TRIGGER length", h->len, HDR_OCTETS, NULL);
    expect_eq("TRIGGER started a stop", FIELD(record_word[3], 1, 1), e->stops, NULL);
    expect_eq("TRIGGER word 3 reserved bits 3:2", FIELD(record_word[3], 3, 2), 0, NULL);
    expect_eq("TRIGGER word 3 reserved bits 15:8", FIELD(record_word[3], 15, 8), 0, NULL);
    if (!h->late) {
        /* Not late: the event epoch and time are the record's own */
        expect_eq("TRIGGER event epoch", FIELD(record_word[3], 7, 4), h->epoch, NULL);
        expect_eq("TRIGGER event FRAC", FIELD(record_word[3], 31, 16), (long long)h->frac, NULL);
        expect_eq("TRIGGER fire time less DELAY",
                  (long long)(record_word[2] - (record_word[3] >> 32)), (long long)record_word[1], NULL);
    }
    if (fabs(seen - e->event_ns) > 2.56 + tolerance_ns)
        fail("TRIGGER event time %.3f ns, input edge at %.3f ns", seen, e->event_ns);
    if (e->stops) {
        stop_counting = 1;
        stop_counted = 0;
        stop_post_count = e->post_count;
        stop_event_ns = record_word[2] - (record_word[3] >> 32);
        stop_event_epoch = FIELD(record_word[3], 7, 4);
    }
}

static void take_stopped(const rec_head_t *h)
{
    checks++;
    stops_seen++;
    if (!stop_counting) {
        fail("STOPPED record at %.3f ns with no stopping TRIGGER before it", head_time(h));
        return;
    }
    stop_counting = 0;
    expect_eq("STOPPED POST_COUNT", FIELD(record_word[2], 31, 0), stop_post_count, NULL);
    expect_eq("lane records between TRIGGER and STOPPED", stop_counted, stop_post_count, NULL);
    expect_eq("STOPPED event time", (long long)record_word[3], (long long)stop_event_ns, NULL);
    expect_eq("STOPPED event epoch", FIELD(record_word[2], 35, 32), stop_event_epoch, NULL);
    expect_eq("STOPPED length", h->len, HDR_OCTETS, NULL);
}

int isl_model_mode_check(void)
{
    int before = errors;
    checks++;
    if (triggers_seen != trigger_expects)
        fail("%ld TRIGGER records, %d firings expected", triggers_seen, trigger_expects);
    if (stop_counting) fail("a triggered stop never wrote its STOPPED record");
    printf("MEASURE model: %ld configuration adoptions, %ld TRIGGER and %ld STOPPED records\n",
           adoptions, triggers_seen, stops_seen);
    if (adopt_at_key)
        printf("MEASURE model: %ld mPackets next to a key ran under the old apply, %ld under "
               "the new\n", band_old, band_new);
    return errors - before;
}

int isl_model_record_end(void)
{
    rec_head_t h;
    exp_rec_t *rec;
    int errors_before = errors;

    if (record_words < 4) {
        fail("record of %d words", record_words);
        record_words = 0;
        return 1;
    }
    parse_head(&h);
    records_seen++;
    if (h.type == REC_PAD) {
        record_words = 0;
        return 0;
    }
    check_order(&h);

    switch (h.type) {
    case REC_FRAME:
    case REC_LINE:
        rec = match_record(&h);
        if (!rec) {
            port_queue_t *q = &queue[h.port];
            fail("port %d: record of type %d at %llu.%05u ns (epoch %d, unlocked %d, late %d, "
                 "wire length %d) matches no mPacket, next expected at %.3f ns", h.port, h.type,
                 (unsigned long long)h.ns, h.frac, h.epoch, h.unlocked, h.late,
                 FIELD(record_word[2], 13, 0),
                 q->head < q->count ? q->rec[q->head].linear_ns + calibration_ns : -1.0);
            if (verbose) {
                int k;
                for (k = q->head; k < q->count; k++)
                    if (q->rec[k].state == ST_PENDING || (q->rec[k].wirelen == FIELD(record_word[2], 13, 0) &&
                                                          content_matches(&h, &q->rec[k]))) {
                        printf("MODEL   candidate %d: state %d at %.3f ns, length %d, excusable %d\n",
                               k, q->rec[k].state, q->rec[k].linear_ns + calibration_ns,
                               q->rec[k].wirelen, q->rec[k].excusable);
                        if (q->rec[k].state == ST_PENDING) break;
                    }
            }
            break;
        }
        rec->state = ST_MATCHED;
        frames_matched++;
        if (stop_counting) stop_counted++;
        check_time(&h, rec);
        if (h.type == REC_FRAME) {
            check_frame_fields(&h, rec);
        } else {
            expect_eq("line kind", FIELD(record_word[2], 1, 0), rec->line_kind, rec);
            expect_eq("ordered-set data", (long long)((record_word[2] >> 8) & 0xFFFFFF),
                      rec->os_data, rec);
            expect_eq("line record length", h.len, HDR_OCTETS, rec);
            expect_eq("line record caplen", h.caplen, 0, rec);
            expect_eq("unused bits of line word 2", (long long)(record_word[2] & ~0xFFFFFF03ULL),
                      0, rec);
            expect_eq("line word 3", (long long)record_word[3], 0, rec);
        }
        break;
    case REC_DROP:
        markers_seen++;
        checks++;
        if (h.len != HDR_OCTETS) fail("drop marker of %d octets", h.len);
        if (stop_counting) stop_counted += h.source == 0 ? 1 : FIELD(record_word[2], 31, 0);
        if (h.source == 0) {
            take_builder_marker(&h);
        } else {
            long count = FIELD(record_word[2], 31, 0);
            packer_dropped += count;
            if (h.port != 0) fail("packer drop marker with port %d", h.port);
            add_marker(h.source, count, (long)(record_word[2] >> 32), (double)record_word[3],
                       head_time(&h));
            if (h.source == 1) check_marker_delay(&h);
            if (verbose)
                printf("MODEL drop marker source %d: %ld records from %llu to %llu ns\n",
                       h.source, count, (unsigned long long)record_word[3],
                       (unsigned long long)h.ns);
        }
        dropped_reported += FIELD(record_word[2], 31, 0);
        break;
    case REC_STEP:
        markers_seen++;
        take_step_marker(&h);
        break;
    case REC_TRIGGER:
        markers_seen++;
        take_trigger(&h);
        break;
    case REC_STOPPED:
        markers_seen++;
        take_stopped(&h);
        break;
    default:
        markers_seen++;
        fail("record of type %d", h.type);
        break;
    }
    record_words = 0;
    return errors - errors_before;
}

/* A builder marker that the packer drops counts with its own time, the last
   of the records it stands for, so a packer marker can count records from
   before its first time. Where that can happen, a missing record is covered
   by a marker whose span, extended back to the end of the marker before it,
   holds it. */
void isl_model_builder_markers_dropped(int possible) { builder_markers_hidden = possible; }

static int covered_by_marker(const exp_rec_t *rec)
{
    double t = rec->linear_ns + calibration_ns;
    double margin = tolerance_ns + 1.0;
    int m;
    int k;
    for (m = 0; m < marker_count; m++) {
        double from = markers[m].first_ns;
        if (builder_markers_hidden) {
            from = -1.0e30;
            for (k = 0; k < marker_count; k++)
                if (markers[k].last_ns < markers[m].first_ns && markers[k].last_ns > from)
                    from = markers[k].last_ns;
        }
        if (t >= from - margin && t <= markers[m].last_ns + margin) return 1;
    }
    return 0;
}

void isl_model_strict_markers(int enable) { strict_markers = enable; }

static int record_octets_of(const exp_rec_t *rec)
{
    return HDR_OCTETS + (rec->type == REC_FRAME ? (rec->caplen + 7) & ~7 : 0);
}

static int by_time(const void *a, const void *b)
{
    const exp_rec_t *x = *(const exp_rec_t *const *)a;
    const exp_rec_t *y = *(const exp_rec_t *const *)b;
    if (x->linear_ns != y->linear_ns) return x->linear_ns < y->linear_ns ? -1 : 1;
    return x->port - y->port;
}

/* Each staging marker counts the records missing from the ring since the
   previous marker, in lane order. With no resets, steps or late records in the
   run, lane order is time order, so the missing records are dealt out to the
   markers in turn and each marker's count, octets and first and last times
   must match its share exactly. */
static void check_markers_exactly(double cutoff_ns)
{
    exp_rec_t **missing = NULL;
    long count = 0;
    long next = 0;
    int p;
    int i;
    int m;
    for (p = 0; p < PORTS; p++)
        for (i = 0; i < queue[p].count; i++)
            if (queue[p].rec[i].state == ST_MISSING && queue[p].rec[i].mono_ns <= cutoff_ns) {
                missing = (exp_rec_t **)realloc(missing, (size_t)(count + 1) * sizeof *missing);
                missing[count++] = &queue[p].rec[i];
            }
    if (count) qsort(missing, (size_t)count, sizeof *missing, by_time);
    checks++;
    if (step_count || late_records || core_resets)
        fail("exact marker accounting needs a run without steps, late records or resets");
    for (m = 0; m < marker_count; m++) {
        marker_t *mk = &markers[m];
        long octets = 0;
        long k;
        checks++;
        if (mk->source != 1) fail("marker %d has source %d in a run without stops", m, mk->source);
        if (next + mk->count > count) {
            fail("marker %d counts %ld records, only %ld missing records are left", m, mk->count,
                 count - next);
            break;
        }
        for (k = next; k < next + mk->count; k++) octets += record_octets_of(missing[k]);
        expect_eq("octets counted by a staging marker", octets, mk->octets, missing[next]);
        if (mk->count > 0) {
            double first = missing[next]->linear_ns + calibration_ns;
            double last = missing[next + mk->count - 1]->linear_ns + calibration_ns;
            checks++;
            if (fabs(first - mk->first_ns) > tolerance_ns + 1.0 ||
                fabs(last - mk->last_ns) > tolerance_ns + 1.0)
                fail("marker %d: %ld records from %.3f to %.3f ns, missing records from %.3f to "
                     "%.3f ns", m, mk->count, mk->first_ns, mk->last_ns, first, last);
        }
        next += mk->count;
    }
    checks++;
    if (next != count)
        fail("markers count %ld records, %ld are missing from the ring", next, count);
    printf("MEASURE model: %d staging markers account for %ld missing records one by one\n",
           marker_count, count);
    free(missing);
}

int isl_model_finish(double cutoff_fs)
{
    double cutoff_ns = mono_of_fs(cutoff_fs);
    long total = 0;
    long excused = 0;
    long missing = 0;
    long uncovered = 0;
    long excused_in_markers = 0;
    int p;
    for (p = 0; p < PORTS; p++) {
        port_queue_t *q = &queue[p];
        int i;
        for (i = 0; i < q->count; i++) {
            exp_rec_t *rec = &q->rec[i];
            if (rec->mono_ns > cutoff_ns || rec->state == ST_FILTERED) continue;
            total++;
            if (rec->state == ST_PENDING) {
                rec->state = rec->excusable ? ST_EXCUSED : ST_MISSING;
                if (rec->state == ST_MISSING && verbose)
                    printf("MODEL never seen: port %d at %.3f ns\n", p, rec->mono_ns);
            }
            if (rec->state == ST_EXCUSED) {
                excused++;
                if (covered_by_marker(rec)) excused_in_markers++;
            }
            if (rec->state == ST_MISSING) {
                missing++;
                if (!covered_by_marker(rec)) {
                    uncovered++;
                    if (uncovered <= 10)
                        fail("port %d %s at %.3f ns (kind %d, length %d, check %d, flags %d%d%d%d%d%d) "
                             "is neither recorded nor in a drop marker", p,
                             rec->type == REC_FRAME ? "mPacket" : "line event", rec->mono_ns,
                             rec->type == REC_FRAME ? rec->kind : rec->line_kind, rec->wirelen,
                             rec->chk, rec->code_err, rec->giant, rec->runt, rec->frag_break,
                             rec->bad_pre, rec->trunc);
                }
            }
        }
    }

    if (strict_markers) check_markers_exactly(cutoff_ns);

    /* What a reset may have taken can also have gone into a marker */
    checks++;
    missing += step_count - steps_seen;
    if (packer_dropped < missing || packer_dropped > missing + excused_in_markers)
        fail("exactly once: %ld records and step markers missing (%ld more may be lost to a "
             "reset), packer markers count %ld", missing, excused_in_markers, packer_dropped);
    printf("MEASURE model: %ld mPackets and line events sent, %ld records matched, %ld lost to "
           "resets, %ld dropped by builders, %ld missing and %ld counted by packer markers, "
           "%ld markers, %ld steps\n", total, frames_matched, excused, builder_dropped, missing,
           packer_dropped, markers_seen, steps_seen);
    printf("MEASURE model: analysis fields checked in %ld frame records, %ld skipped after "
           "resets and truncations\n", analysis_checked, analysis_skipped);
    printf("MEASURE model: %ld ties, %ld unlocked, %ld late, %ld truncated by resets, %ld line "
           "events before a port took its configuration\n", ties_seen, unlocked_records,
           late_records, truncated_seen, lines_before_adoption);
    if (markers_timed)
        printf("MEASURE model: %ld staging markers, longest from first counted record to the "
               "host %.1f ns (bound %.1f ns)\n", markers_timed, marker_delay_max_ns,
               marker_bound_ns);
    if (time_samples)
        printf("MEASURE timestamp error against model: max %.4f ns, mean %.4f ns over %ld\n",
               max_time_error_ns, sum_time_error_ns / (double)time_samples, time_samples);
    return errors;
}

/* Largest timestamp difference of frames sent at one instant on two ports */
double isl_model_pair(int port_a, int port_b, int report)
{
    double worst = 0.0;
    double worst_raw = 0.0;
    double sum = 0.0;
    long n = 0;
    int i;
    int j;
    port_queue_t *qa = &queue[port_a];
    port_queue_t *qb = &queue[port_b];
    for (i = 0, j = 0; i < qa->count; i++) {
        exp_rec_t *a = &qa->rec[i];
        if (a->group < 0 || a->state != ST_MATCHED) continue;
        while (j < qb->count && (qb->rec[j].group < a->group || qb->rec[j].group < 0)) j++;
        if (j < qb->count && qb->rec[j].group == a->group && qb->rec[j].state == ST_MATCHED) {
            exp_rec_t *b = &qb->rec[j];
            /* the errors against the exact arrival, so lane placement does not count */
            double d = (a->seen_ns - a->mono_ns) - (b->seen_ns - b->mono_ns);
            double raw = a->seen_ns - b->seen_ns;
            if (fabs(d) > worst) worst = fabs(d);
            if (fabs(raw) > worst_raw) worst_raw = fabs(raw);
            sum += d;
            n++;
        }
    }
    if (report)
        printf("MEASURE timestamp agreement ports %d and %d: max %.4f ns (raw difference max "
               "%.4f ns), mean %.4f ns over %ld frames\n", port_a, port_b, worst, worst_raw,
               n ? sum / (double)n : 0.0, n);
    return n ? worst : 1.0e9;
}

/* Largest error of one port's grouped frames against the exact time */
double isl_model_port_error(int port)
{
    double worst = 0.0;
    int i;
    port_queue_t *q = &queue[port];
    for (i = 0; i < q->count; i++)
        if (q->rec[i].group >= 0 && q->rec[i].state == ST_MATCHED &&
            fabs(q->rec[i].seen_ns - calibration_ns - q->rec[i].mono_ns) > worst)
            worst = fabs(q->rec[i].seen_ns - calibration_ns - q->rec[i].mono_ns);
    return worst;
}

long long isl_model_tracker_count(int port, int index)
{
    if (port < 0 || port >= PORTS || index < 0 || index >= ANL_PT_COUNTERS) return -1;
    return tracker_count[port][index];
}

/* WIRELEN of the records that builder markers in the ring account for */
double isl_model_builder_octets(void) { return (double)builder_octets; }

/* Records of one type sent up to now that neither reached the ring nor were
   counted by a builder marker in it */
double isl_model_unseen(int type)
{
    long count = 0;
    int p;
    int i;
    for (p = 0; p < PORTS; p++)
        for (i = 0; i < queue[p].count; i++)
            if (queue[p].rec[i].type == type && (queue[p].rec[i].state == ST_PENDING ||
                                                 queue[p].rec[i].state == ST_MISSING))
                count++;
    return (double)count;
}

/* Octets counted by the packer's drop markers */
double isl_model_marker_octets(void)
{
    double octets = 0.0;
    int m;
    for (m = 0; m < marker_count; m++) octets += (double)markers[m].octets;
    return octets;
}

/* Records the model expects of a port, filtered ones left out */
int isl_model_expected(int port)
{
    int count = 0;
    int i;
    for (i = 0; i < queue[port].count; i++)
        if (queue[port].rec[i].state != ST_FILTERED) count++;
    return count;
}

int isl_model_errors(void) { return errors; }
int isl_model_checks(void) { return checks; }

double isl_model_stat(int which)
{
    switch (which) {
    case 0: return (double)records_seen;
    case 1: return (double)frames_matched;
    case 2: return (double)dropped_reported;
    case 3: return max_time_error_ns;
    case 4: return (double)markers_seen;
    case 5: return (double)ties_seen;
    case 6: return (double)steps_seen;
    case 7: return (double)truncated_seen;
    case 8: return (double)filtered_count[0];
    case 9: return (double)filtered_count[1];
    case 10: return (double)filtered_count[2];
    case 11: return (double)filtered_count[3];
    case 12: return (double)builder_dropped;
    case 13: case 14: case 15: case 16: case 17: case 18: case 19: case 20: case 21:
        return (double)gate_stat[which - 13];
    case 22: return (double)frag_break_seen;
    case 23: return (double)analysis_checked;
    case 24: return (double)analysis_skipped;
    case 25: return (double)without_data_seen;
    case 26: return (double)discarded_seen;
    case 27: return (double)band_old;
    case 28: return (double)band_new;
    case 29: return (double)band_w3_differs;
    default: return 0.0;
    }
}

/* ----------------------------------------------------------------------------
 * Helpers
 * ------------------------------------------------------------------------- */
unsigned isl_model_crc32(unsigned crc, long long octets, int count)
{
    unsigned char buf[8];
    int i;
    for (i = 0; i < count && i < 8; i++) buf[i] = (unsigned char)((unsigned long long)octets >> (8 * i));
    return (unsigned)crc32(crc, buf, (uInt)count);
}

/* ----------------------------------------------------------------------------
 * Self-test
 * ------------------------------------------------------------------------- */
static int selftest_failures;

static void self_expect(int condition, const char *what)
{
    if (!condition) {
        selftest_failures++;
        printf("MODEL SELFTEST FAILED: %s\n", what);
    }
}

/* Burst of an mPacket: header, octets, check value, terminate */
static void self_burst(int port, double t_fs, int kind, int frame, int frag,
                       const unsigned char *octets, int count, uint32_t check)
{
    unsigned char symbols[MAX_SYMBOLS];
    unsigned char ctrl[MAX_SYMBOLS];
    int n = 0;
    int i;
    symbols[n] = CC_START;
    ctrl[n++] = 1;
    for (i = 0; i < (kind == KIND_CONT ? 5 : 6); i++) {
        symbols[n] = PREAMBLE;
        ctrl[n++] = 0;
    }
    if (kind == KIND_EXPRESS) symbols[n] = (unsigned char)code_table[CT_SMD_E];
    else if (kind == KIND_START) symbols[n] = (unsigned char)code_table[CT_SMD_S0 + frame];
    else symbols[n] = (unsigned char)code_table[CT_SMD_C0 + frame];
    ctrl[n++] = 0;
    if (kind == KIND_CONT) {
        symbols[n] = (unsigned char)code_table[CT_FRAG0 + frag];
        ctrl[n++] = 0;
    }
    for (i = 0; i < count; i++) {
        symbols[n] = octets[i];
        ctrl[n++] = 0;
    }
    for (i = 0; i < 4; i++) {
        symbols[n] = (unsigned char)(check >> (8 * i));
        ctrl[n++] = 0;
    }
    symbols[n] = CC_TERM;
    ctrl[n++] = 1;

    isl_model_burst_begin(port, t_fs, 320000.0);
    for (i = 0; i < n; i += 8) {
        long long chunk = 0;
        int mask = 0;
        int j;
        int m = n - i < 8 ? n - i : 8;
        for (j = 0; j < m; j++) {
            chunk |= (long long)symbols[i + j] << (8 * j);
            mask |= ctrl[i + j] << j;
        }
        isl_model_burst_symbols(chunk, mask, m);
    }
    isl_model_burst_end();
}

/* Record as the layout gives it, from an expected entry */
static int encode_record(const exp_rec_t *rec, uint64_t *word)
{
    double linear = rec->linear_ns;
    uint64_t ns = (uint64_t)floor(linear);
    uint64_t frac = (uint64_t)floor((linear - floor(linear)) * 65536.0 + 0.5) & 0xFFFF;
    int caplen = rec->type == REC_FRAME ? rec->caplen : 0;
    int len = HDR_OCTETS + ((caplen + 7) & ~7);
    int i;
    memset(word, 0, (size_t)len);
    word[0] = (uint64_t)len | (uint64_t)rec->type << 16 | (uint64_t)rec->port << 20 |
              (uint64_t)(rec->epoch & 15) << 22 | (uint64_t)caplen << 32 | frac << 48;
    word[1] = ns;
    if (rec->type == REC_FRAME) {
        word[2] = (uint64_t)rec->wirelen | (uint64_t)rec->chk << 14 | (uint64_t)rec->kind << 16 |
                  (uint64_t)rec->frame << 19 | (uint64_t)rec->frag << 21 |
                  (uint64_t)rec->code_err << 23 | (uint64_t)rec->giant << 24 |
                  (uint64_t)rec->runt << 25 | (uint64_t)rec->frag_break << 26 |
                  (uint64_t)rec->bad_pre << 27 | (uint64_t)rec->trunc << 28 |
                  (uint64_t)rec->seq_index << 32 | rec->w2_flags;

        /* no gate list runs here, so every gate is open and never closes */
        if (!rec->trunc) {
            word[3] = rec->w3 | 3ULL << 59;
            word[0] |= 15ULL << 28 | 3ULL << 46;
        }
        for (i = 0; i < caplen; i++) ((unsigned char *)&word[4])[i] = rec->data[i];
    } else {
        word[2] = (uint64_t)rec->line_kind;
    }
    return len / 8;
}

static void feed_record(const uint64_t *word, int words)
{
    int i;
    for (i = 0; i < words; i++) isl_model_record_word((long long)word[i]);
    isl_model_record_end();
}

int isl_model_selftest(void)
{
    unsigned char frame[1600];
    uint64_t word[256];
    uLong crc;
    int i;
    int errors_before;

    selftest_failures = 0;
    isl_model_init(0);
    isl_model_time_origin(0.0, 1.0);
    isl_model_tolerance(0.5, 0.0);
    for (i = 0; i < (int)sizeof frame; i++) frame[i] = (unsigned char)(i * 7 + 3);

    /* express frames, good and bad FCS */
    crc = crc32(0L, frame, 60);
    self_burst(0, 1.0e6, KIND_EXPRESS, 0, 0, frame, 60, (uint32_t)crc);
    self_burst(1, 1.0e6, KIND_EXPRESS, 0, 0, frame, 60, (uint32_t)crc ^ 1u);
    self_expect(queue[0].rec[0].chk == CHK_FCS && queue[0].rec[0].wirelen == 64, "express FCS");
    self_expect(queue[1].rec[0].chk == CHK_BAD, "bad FCS");
    self_expect(fabs(queue[0].rec[0].mono_ns - (1.0 + 8 * 0.32)) < 1e-6, "first-octet time");

    /* preempted frame of three fragments with an express frame between */
    isl_model_port_config(2, 1, 1, 9216, 128, 0);
    crc = crc32(0L, frame, 300);
    self_burst(2, 2.0e6, KIND_START, 1, 0, frame, 300, (uint32_t)crc ^ 0xFFFFu);
    self_burst(2, 3.0e6, KIND_EXPRESS, 0, 0, frame, 60, (uint32_t)crc32(0L, frame, 60));
    crc = crc32(0L, frame, 700);
    self_burst(2, 4.0e6, KIND_CONT, 1, 0, frame + 300, 400, (uint32_t)crc ^ 0xFFFFu);
    crc = crc32(0L, frame, 1000);
    self_burst(2, 5.0e6, KIND_CONT, 1, 1, frame + 700, 300, (uint32_t)crc);
    self_expect(queue[2].rec[0].kind == KIND_START && queue[2].rec[0].chk == CHK_MCRC,
                "start fragment mCRC");
    self_expect(queue[2].rec[1].kind == KIND_EXPRESS && queue[2].rec[1].chk == CHK_FCS,
                "express between fragments");
    self_expect(queue[2].rec[2].kind == KIND_CONT && queue[2].rec[2].chk == CHK_MCRC &&
                    queue[2].rec[2].frame == 1 && !queue[2].rec[2].frag_break,
                "continuation mCRC");
    self_expect(queue[2].rec[3].chk == CHK_FCS && queue[2].rec[3].frag == 1, "final FCS");

    /* fragment count break: a continuation with count 2 after none */
    isl_model_port_config(3, 1, 1, 9216, 128, 0);
    crc = crc32(0L, frame, 200);
    self_burst(3, 2.0e6, KIND_START, 0, 0, frame, 200, (uint32_t)crc ^ 0xFFFFu);
    self_burst(3, 3.0e6, KIND_CONT, 0, 2, frame + 200, 100, 0);
    self_expect(queue[3].rec[1].frag_break == 1, "fragment-count break");
    self_burst(1, 2.0e6, KIND_START, 0, 0, frame, 200, (uint32_t)crc ^ 0xFFFFu);
    self_expect(queue[1].rec[1].kind == KIND_BAD_SMD, "start with preemption off");

    /* records in key order pass, wrong ones fail */
    errors_before = errors;
    feed_record(word, encode_record(&queue[0].rec[0], word));
    feed_record(word, encode_record(&queue[1].rec[0], word));
    for (i = 0; i < 4; i++) feed_record(word, encode_record(&queue[2].rec[i], word));
    self_expect(errors == errors_before, "matching records raise no error");
    self_expect(frames_matched == 6, "six records matched");

    quiet = 1;
    encode_record(&queue[3].rec[0], word);
    word[2] ^= 1;
    feed_record(word, 4 + ((queue[3].rec[0].caplen + 7) >> 3));
    quiet = 0;
    self_expect(errors == errors_before + 2, "wrong wire length and order are reported");

    /* An mPacket between an apply's key and the key plus its new latency
       compensation, on ports 0 to 2: the whole record under the new apply
       passes, time and snap length of different applies fail */
    isl_model_init(0);
    isl_model_time_origin(0.0, 1.0);
    isl_model_tolerance(0.5, 0.0);
    isl_model_adopt_at_key(1);
    crc = crc32(0L, frame, 296);
    for (i = 0; i < 3; i++) {
        self_burst(i, 1.0e9 + 1.0e6 * i, KIND_EXPRESS, 0, 0, frame, 296, (uint32_t)crc);
        isl_model_port_config_at(i, 0, 224, 0, 0, parse_cfg[i].sid_method, 2000.0);
        isl_model_port_latcomp_at(i, 150000000LL);
        self_burst(i, 2.05e9 + 1.0e6 * i, KIND_EXPRESS, 0, 0, frame, 296, (uint32_t)crc);
        self_burst(i, 3.0e9 + 1.0e6 * i, KIND_EXPRESS, 0, 0, frame, 296, (uint32_t)crc);
    }
    self_expect(queue[0].rec[1].band && !queue[0].rec[0].band && !queue[0].rec[2].band &&
                    queue[0].rec[2].caplen == 224 && queue[0].rec[1].caplen == 128,
                "mPackets around the key");
    for (i = 0; i < 3; i++) feed_record(word, encode_record(&queue[i].rec[0], word));
    errors_before = errors;
    {
        exp_rec_t band = queue[0].rec[1];
        band.mono_ns = band.band_mono_ns;
        band.linear_ns = linear_of(band.mono_ns);
        band.caplen = band.band_caplen;
        feed_record(word, encode_record(&band, word));
    }
    self_expect(errors == errors_before && band_new == 1, "record wholly under the new apply");
    quiet = 1;
    {
        exp_rec_t band = queue[2].rec[1];
        band.mono_ns = band.band_mono_ns;
        band.linear_ns = linear_of(band.mono_ns);
        feed_record(word, encode_record(&band, word));
    }
    self_expect(errors > errors_before && band_new == 2,
                "new time with the old snap length is reported");
    errors_before = errors;
    {
        exp_rec_t band = queue[1].rec[1];
        band.caplen = band.band_caplen;
        feed_record(word, encode_record(&band, word));
    }
    quiet = 0;
    self_expect(errors > errors_before && band_old == 1,
                "old time with the new snap length is reported");

    isl_model_init(0);
    return selftest_failures;
}

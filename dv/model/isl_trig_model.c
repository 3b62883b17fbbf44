/* =============================================================================
 * isl_trig_model.c : event timing and trigger sequencer model
 * ========================================================================== */

#include "isl_trig_model.h"
#include "isl_frer_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Constants
 * ------------------------------------------------------------------------- */
#define PORTS          4
#define SOURCES        5
#define TIN_SOURCE     4
#define SEQS           4
#define STAGES         8
#define CMPS           16
#define MAX_OCTETS     16400
#define GATE_ENTRIES   64
#define OCTET_NS       0.32
#define MIN_FRAG       64

#define KIND_EXPRESS   0
#define KIND_START     1
#define KIND_CONT      2

#define CHECK_BAD      0
#define CHECK_FCS      1
#define CHECK_MCRC     2

#define CLASS_CMP      0
#define CLASS_PRE      1
#define CLASS_GATE     2
#define CLASS_FRER     3
#define CLASS_ERR      4
#define CLASS_TIN      5

#define MODE_WINDOW    1
#define MODE_TIMER     2

/* Error classes, in the bit order of the capture filter */
#define ERR_CHK_BAD    0x01
#define ERR_CODE       0x02
#define ERR_RUNT       0x08
#define ERR_FRAG_BREAK 0x10

#define GK_CLOSED      0x1
#define GK_GUARD       0x2

#define PK_START_OPEN   0x01
#define PK_CONT_NO_OPEN 0x02
#define PK_CONT_FRAME   0x04
#define PK_FRAG_COUNT   0x08
#define PK_SHORT        0x10
#define PK_SHORT_FINAL  0x20

/* Arm visibility. An event is presented to the sequencers at least 75 ns
 * after its time and at most 130 ns after it, so an arm written between
 * earliest and latest sees every event from latest - 75 ns on and none
 * before earliest - 130 ns. */
#define ARM_SEEN_NS    75.0
#define ARM_UNSEEN_NS  130.0

/* Decision rule of every event class, FRER verdicts included: the decision
 * cycle comes at most L_evt + LATCOMP + 2.56 x (cycles + wait) ns after the
 * event time, with LATCOMP the largest of the four ports. */
#define L_EVT_NS        68.0
#define DECIDE_CYCLES   9
#define DECIDE_WAIT     1
#define PERIOD_NS       2.56

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
typedef struct {
    double   time;
    int      source;
    long     order;
    int      end;
    unsigned cmp;
    unsigned err;
    unsigned gate;
    unsigned pre;
    unsigned tin;
    int      frer_index;
} event_t;

typedef struct {
    int seq;
    double earliest;
    double latest;
} arm_t;

typedef struct {
    int    seq;
    int    source;
    double event;
    double fire;
    double decide;
    int    verdict;
} fire_t;

typedef struct {
    unsigned ctrl;
    unsigned mask;
    unsigned value;
} cmp_t;

typedef struct {
    int    running;
    double anchor;
    double cycle;
    int    entries;
    int    gates[GATE_ENTRIES];
    double interval[GATE_ENTRIES];
} gate_t;

typedef struct {
    int           preempt;
    cmp_t         cmp[CMPS];
    gate_t        gate;

    /* preemptable context, shared by the tracker and the parser */
    int           open;
    int           open_frame;
    int           expect;
    int           orphan;
    int           frame_len;
    unsigned char frame[MAX_OCTETS];
} port_t;

typedef struct {
    unsigned match;
    unsigned count;
    unsigned time;
    unsigned sctrl;
} stage_cfg_t;

typedef struct {
    stage_cfg_t stage[STAGES];
    unsigned    ctrl;
    unsigned    delay;
    unsigned    width;
} seq_cfg_t;

typedef struct {
    int      armed;
    int      stage;
    unsigned count;
    int      has_ref;
    double   ref;
    unsigned threshold;
    unsigned length;
    unsigned mode;
} seq_state_t;

static int         verbose;
static int         errors;
static int         checks;
static port_t      ports[PORTS];
static seq_cfg_t   config[SEQS];
static seq_state_t state[SEQS];

static event_t    *events;
static long        event_count;
static long        event_room;
static int         sorted;

static arm_t      *arms;
static int         arm_count;
static int         arm_room;

static fire_t     *fires;
static int         fire_count;
static int         fire_room;

static double      step_at = INFINITY;
static double      step_offset;
static double      latcomp_max;
static int         frer_used;

/* Frame being described */
static int           frame_port;
static double        frame_first;
static int           frame_kind;
static int           frame_number;
static int           frame_frag;
static int           frame_check;
static int           frame_octets;
static unsigned char frame_data[MAX_OCTETS];
static int           frame_code[MAX_OCTETS / 8 + 1];

static void model_error(const char *text)
{
    errors++;
    if (errors <= 40) printf("TRIG MODEL ERROR: %s\n", text);
}

/* ----------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
void isl_trig_init(int verbose_level)
{
    verbose = verbose_level;
    errors = 0;
    checks = 0;
    memset(ports, 0, sizeof(ports));
    memset(state, 0, sizeof(state));
    for (int q = 0; q < SEQS; q++) {
        memset(&config[q], 0, sizeof(config[q]));
        config[q].delay = 100;
        config[q].width = 16;
        for (int s = 0; s < STAGES; s++) config[q].stage[s].count = 1;
    }
    event_count = 0;
    arm_count = 0;
    fire_count = 0;
    sorted = 1;
    latcomp_max = 0.0;
    step_at = INFINITY;
    step_offset = 0.0;
    frer_used = 0;
}

void isl_trig_latcomp(double largest_ns)
{
    latcomp_max = largest_ns;
}

/* One step of PTP time at a monotonic instant; gate lists run on PTP time */
void isl_trig_step(double at_ns, double offset_ns)
{
    step_at = at_ns;
    step_offset = offset_ns;
}

void isl_trig_preempt(int port, int on)
{
    ports[port & 3].preempt = on;
}

void isl_trig_cmp(int port, int index, int ctrl, int mask, int value)
{
    cmp_t *c = &ports[port & 3].cmp[index & 15];
    c->ctrl = (unsigned)ctrl;
    c->mask = (unsigned)mask;
    c->value = (unsigned)value;
    if ((c->ctrl >> 31) && ((c->ctrl >> 16) & 3) != 0)
        model_error("only comparators anchored at layer 2 are modelled");
}

void isl_trig_gate_list(int port, double anchor_ns, double cycle_ns)
{
    gate_t *g = &ports[port & 3].gate;
    g->running = 1;
    g->anchor = anchor_ns;
    g->cycle = cycle_ns;
    g->entries = 0;
}

void isl_trig_gate_entry(int port, int gates, double interval_ns)
{
    gate_t *g = &ports[port & 3].gate;
    if (g->entries >= GATE_ENTRIES) {
        model_error("gate list too long for the model");
        return;
    }
    g->gates[g->entries] = gates;
    g->interval[g->entries] = interval_ns;
    g->entries++;
}

void isl_trig_stage(int seq, int stage, int match, int count, int time_ns, int sctrl)
{
    stage_cfg_t *s = &config[seq & 3].stage[stage & 7];
    s->match = (unsigned)match;
    s->count = (unsigned)count;
    s->time = (unsigned)time_ns;
    s->sctrl = (unsigned)sctrl;
}

void isl_trig_seq_ctrl(int seq, int ctrl, int delay_ns, int width)
{
    config[seq & 3].ctrl = (unsigned)ctrl;
    config[seq & 3].delay = (unsigned)delay_ns;
    config[seq & 3].width = (unsigned)width;
}

/* ----------------------------------------------------------------------------
 * Events
 * ------------------------------------------------------------------------- */
static event_t *new_event(double time, int source)
{
    event_t *e;
    if (event_count == event_room) {
        event_room = event_room ? 2 * event_room : 65536;
        events = realloc(events, (size_t)event_room * sizeof(event_t));
        if (!events) {
            fprintf(stderr, "trig model: out of memory\n");
            exit(1);
        }
    }
    e = &events[event_count];
    memset(e, 0, sizeof(*e));
    e->time = time;
    e->source = source;
    e->order = event_count;
    e->frer_index = -1;
    event_count++;
    sorted = 0;
    return e;
}

/* Class 0 gate state at a monotonic time, from the PTP time of that instant */
static int gate_closed(const gate_t *g, double t)
{
    double phase;
    double start = 0.0;
    if (t >= step_at) t += step_offset;
    if (!g->running || t < g->anchor) return 0;
    phase = fmod(t - g->anchor, g->cycle);
    for (int k = 0; k < g->entries; k++) {
        if (phase < start + g->interval[k]) return !(g->gates[k] & 1);
        start += g->interval[k];
    }
    return g->entries ? !(g->gates[g->entries - 1] & 1) : 0;
}

typedef struct {
    int      has;
    int      octet;
    unsigned cmp;
    unsigned err;
    unsigned gate;
    unsigned pre;
} decision_t;

static void decide(decision_t *d, int octet)
{
    if (!d->has || octet > d->octet) d->octet = octet;
    d->has = 1;
}

void isl_trig_frame_begin(int port, double first_ns, int kind, int number, int frag, int check)
{
    frame_port = port & 3;
    frame_first = first_ns;
    frame_kind = kind;
    frame_number = number;
    frame_frag = frag;
    frame_check = check;
    frame_octets = 0;
    memset(frame_code, 0xFF, sizeof(frame_code));
}

void isl_trig_frame_octets(long long octets, int count)
{
    for (int i = 0; i < count && frame_octets < MAX_OCTETS; i++)
        frame_data[frame_octets++] = (unsigned char)((unsigned long long)octets >> (8 * i));
}

void isl_trig_frame_code_error(int octet)
{
    int entry = octet / 8;
    if (octet < 0 || octet >= MAX_OCTETS) return;
    if (frame_code[entry] < 0 || octet % 8 < frame_code[entry]) frame_code[entry] = octet % 8;
}

void isl_trig_frame_end(void)
{
    port_t     *p = &ports[frame_port];
    int         length = frame_octets;
    int         entries = (length + 7) / 8;
    int         last = entries - 1;
    decision_t  start;
    decision_t *entry;
    unsigned    end_err = 0;
    int         resuming = 0;
    int         frame_base = 0;
    int         frame_data_end;
    int         parse = 1;

    entry = calloc((size_t)(entries + 1), sizeof(decision_t));
    memset(&start, 0, sizeof(start));

    /* Tracker and parser contexts at the START entry */
    if (p->preempt && frame_kind == KIND_START) {
        if (p->open) start.pre |= PK_START_OPEN;
        p->open = 0;
        p->orphan = 0;
        p->frame_len = 0;
    } else if (p->preempt && frame_kind == KIND_CONT) {
        if (!p->open) start.pre |= PK_CONT_NO_OPEN;
        else if (p->open_frame != frame_number) start.pre |= PK_CONT_FRAME;
        else if (p->expect != frame_frag) start.pre |= PK_FRAG_COUNT;
        else resuming = 1;
        if (!resuming) {
            p->open = 0;
            p->orphan = 1;
            end_err |= ERR_FRAG_BREAK;
        }
        parse = resuming && !p->orphan;
        frame_base = p->frame_len;
    }
    if (start.pre) decide(&start, 0);

    /* Frame data of this mPacket */
    frame_data_end = frame_base + length;
    if (p->preempt && frame_kind != KIND_EXPRESS && frame_check == CHECK_MCRC)
        frame_data_end -= 4;
    if (frame_data_end < frame_base) frame_data_end = frame_base;
    if (p->preempt && frame_kind != KIND_EXPRESS) {
        for (int i = frame_base; i < frame_data_end && i < MAX_OCTETS; i++)
            p->frame[i] = frame_data[i - frame_base];
    }

    /* Comparators, decided where the field's last octet is released */
    for (int c = 0; parse && c < CMPS; c++) {
        const cmp_t *cmp = &p->cmp[c];
        int offset = (int)(cmp->ctrl & 0x3FFF);
        int field_last = offset + 3;
        unsigned value = 0;
        int index;
        int k;
        int j;
        if (!(cmp->ctrl >> 31) || ((cmp->ctrl >> 16) & 3) != 0) continue;
        if (field_last < frame_base || field_last >= frame_data_end) continue;
        for (int i = 0; i < 4; i++) {
            int at = offset + i;
            unsigned char octet;
            if (p->preempt && frame_kind != KIND_EXPRESS) octet = p->frame[at];
            else octet = frame_data[at];
            value = (value << 8) | octet;
        }
        if ((value & cmp->mask) != (cmp->value & cmp->mask)) continue;
        index = field_last - frame_base;
        k = index / 8;
        j = index % 8;
        if (k != last && j >= 4) {
            k++;
            j = 0;
        }
        entry[k].cmp |= 1u << c;
        decide(&entry[k], j);
    }

    /* Code errors of the DATA entries */
    for (int k = 0; k < entries; k++)
        if (frame_code[k] >= 0) {
            entry[k].err |= ERR_CODE;
            decide(&entry[k], frame_code[k]);
        }

    /* Gate of class 0: CLOSED at the first octet sent while it is closed, and
     * GUARD as well when the list closed it inside the mPacket. Gate decisions
     * belong to DATA entries, so a gate closed at the first data octet is
     * decided at octet 0 of the first DATA entry. */
    if (p->gate.running && length > 0) {
        if (gate_closed(&p->gate, frame_first)) {
            entry[0].gate |= GK_CLOSED;
            decide(&entry[0], 0);
        } else {
            for (int i = 1; i < length; i++)
                if (gate_closed(&p->gate, frame_first + OCTET_NS * i)) {
                    entry[i / 8].gate |= GK_CLOSED | GK_GUARD;
                    decide(&entry[i / 8], i % 8);
                    break;
                }
        }
    }

    /* Tracker decisions on the END entry */
    if (p->preempt && entries > 0) {
        int end_octet = (length - 1) % 8;
        if ((frame_kind == KIND_START || frame_kind == KIND_CONT) && frame_check == CHECK_MCRC &&
            length < MIN_FRAG) {
            entry[last].pre |= PK_SHORT;
            decide(&entry[last], end_octet);
        }
        if (frame_kind == KIND_CONT && frame_check == CHECK_FCS && length < MIN_FRAG) {
            entry[last].pre |= PK_SHORT_FINAL;
            decide(&entry[last], end_octet);
        }
    }

    /* Context after the END entry */
    if (p->preempt && frame_kind == KIND_START) {
        if (frame_check == CHECK_MCRC) {
            p->open = 1;
            p->open_frame = frame_number;
            p->expect = 0;
            p->frame_len = frame_data_end;
        } else {
            p->open = 0;
        }
    } else if (p->preempt && frame_kind == KIND_CONT) {
        if (frame_check == CHECK_MCRC) {
            p->open = 1;
            p->open_frame = frame_number;
            p->expect = (frame_frag + 1) & 3;
            p->frame_len = frame_data_end;
        } else {
            p->open = 0;
        }
    }

    /* Entry events in entry order, then the end event */
    if (start.has) {
        event_t *e = new_event(frame_first, frame_port);
        e->gate = start.gate;
        e->pre = start.pre;
    }
    for (int k = 0; k < entries; k++)
        if (entry[k].has) {
            event_t *e = new_event(frame_first + OCTET_NS * (8 * k + entry[k].octet), frame_port);
            e->cmp = entry[k].cmp;
            e->err = entry[k].err;
            e->gate = entry[k].gate;
            e->pre = entry[k].pre;
        }
    if (frame_check == CHECK_BAD) end_err |= ERR_CHK_BAD;
    if (length < 64) end_err |= ERR_RUNT;
    {
        event_t *e = new_event(frame_first + OCTET_NS * (length > 0 ? length - 1 : 0), frame_port);
        e->end = 1;
        e->err = end_err;
    }
    free(entry);
}

/* The frame store entry of the FRER model for the last end event */
void isl_trig_frame_frer(int index)
{
    for (long i = event_count - 1; i >= 0; i--)
        if (events[i].end) {
            events[i].frer_index = index;
            frer_used = 1;
            return;
        }
    model_error("FRER entry given before any end event");
}

void isl_trig_tin(int inputs, double time_ns)
{
    event_t *e = new_event(time_ns, TIN_SOURCE);
    e->tin = (unsigned)inputs & 0xF;
}

void isl_trig_arm(int seq, double earliest_ns, double latest_ns)
{
    if (arm_count == arm_room) {
        arm_room = arm_room ? 2 * arm_room : 256;
        arms = realloc(arms, (size_t)arm_room * sizeof(arm_t));
    }
    arms[arm_count].seq = seq & 3;
    arms[arm_count].earliest = earliest_ns;
    arms[arm_count].latest = latest_ns;
    arm_count++;
}

/* ----------------------------------------------------------------------------
 * Sequencers
 * ------------------------------------------------------------------------- */
static int event_cmp(const void *a, const void *b)
{
    const event_t *x = a;
    const event_t *y = b;
    if (x->time != y->time) return x->time < y->time ? -1 : 1;
    if (x->source != y->source) return x->source - y->source;
    return x->order < y->order ? -1 : (x->order > y->order);
}

static int arm_cmp(const void *a, const void *b)
{
    const arm_t *x = a;
    const arm_t *y = b;
    if (x->latest != y->latest) return x->latest < y->latest ? -1 : 1;
    return x->seq - y->seq;
}

static void sort_all(void)
{
    if (sorted) return;
    qsort(events, (size_t)event_count, sizeof(event_t), event_cmp);
    qsort(arms, (size_t)arm_count, sizeof(arm_t), arm_cmp);
    sorted = 1;
}

/* FRER field of an event: the verdict of an analyzed frame end, else 0 */
static unsigned frer_field(const event_t *e)
{
    int verdict;
    if (e->frer_index < 0) return 0;
    verdict = isl_frer_verdict(e->frer_index);
    return verdict > 0 ? (unsigned)verdict : 0u;
}

static int stage_matches(const stage_cfg_t *s, const event_t *e)
{
    unsigned cls = s->match & 7;
    unsigned ports_mask = (s->match >> 4) & 0xF;
    unsigned mask = s->match >> 16;
    unsigned field = 0;
    if (cls != CLASS_TIN && (e->source >= PORTS || !((ports_mask >> e->source) & 1))) return 0;
    switch (cls) {
    case CLASS_CMP:  field = e->cmp;  break;
    case CLASS_PRE:  field = e->pre;  break;
    case CLASS_GATE: field = e->gate; break;
    case CLASS_FRER: field = frer_field(e); break;
    case CLASS_ERR:  field = e->err;  break;
    case CLASS_TIN:  field = e->tin;  break;
    default:         field = 0;       break;
    }
    return (field & mask) != 0;
}

static void enter(int q, int stage, int has_ref, double ref)
{
    const stage_cfg_t *s = &config[q].stage[stage];
    state[q].stage = stage;
    state[q].count = 0;
    state[q].has_ref = has_ref;
    state[q].ref = ref;
    state[q].threshold = (s->count & 0xFFFF) ? (s->count & 0xFFFF) : 1;
    state[q].length = s->time;
    state[q].mode = s->sctrl & 3;
}

/* A window judged against a time (event or token) */
static void expire(int q, double t)
{
    seq_state_t *st = &state[q];
    if (st->armed && st->has_ref && st->mode == MODE_WINDOW && t > st->ref + st->length)
        enter(q, (int)((config[q].stage[st->stage].sctrl >> 4) & 7), 0, 0.0);
}

static void judge(int q, const event_t *e)
{
    seq_state_t *st = &state[q];
    if (!st->armed) return;
    expire(q, e->time);
    if (st->has_ref && st->mode == MODE_TIMER && e->time < st->ref + st->length) return;
    if (!stage_matches(&config[q].stage[st->stage], e)) return;
    st->count++;
    if (st->count < st->threshold) return;
    if (st->stage == (int)(config[q].ctrl & 7)) {
        if (fire_count == fire_room) {
            fire_room = fire_room ? 2 * fire_room : 256;
            fires = realloc(fires, (size_t)fire_room * sizeof(fire_t));
        }
        fires[fire_count].seq = q;
        fires[fire_count].source = e->source;
        fires[fire_count].event = e->time;
        fires[fire_count].fire = e->time + config[q].delay;
        fires[fire_count].decide =
            e->time + L_EVT_NS + latcomp_max + PERIOD_NS * (DECIDE_CYCLES + DECIDE_WAIT);
        fires[fire_count].verdict = (int)frer_field(e);
        fire_count++;
        st->armed = 0;
        if (verbose)
            printf("TRIG MODEL: sequencer %d fires on source %d at %.3f ns, fire %.3f ns\n", q,
                   e->source, e->time, e->time + config[q].delay);
    } else {
        enter(q, (st->stage + 1) & 7, 1, e->time);
    }
}

static void apply_arm(const arm_t *a)
{
    double seen = a->latest - ARM_SEEN_NS;
    double unseen = a->earliest - ARM_UNSEEN_NS;
    char text[200];

    /* An event the arm may or may not see must not matter. The sequencer's
     * own last firing event was presented before that decision. */
    for (int f = 0; f < fire_count; f++)
        if (fires[f].seq == a->seq && fires[f].event >= unseen) unseen = fires[f].event + 1e-6;
    for (long i = 0; i < event_count; i++) {
        if (events[i].time < unseen) continue;
        if (events[i].time >= seen) break;
        if (stage_matches(&config[a->seq].stage[0], &events[i])) {
            snprintf(text, sizeof(text),
                     "arm of sequencer %d at %.1f ns has a matching event at %.3f ns in its "
                     "uncertain span", a->seq, a->latest, events[i].time);
            model_error(text);
            break;
        }
    }
    state[a->seq].armed = 1;
    enter(a->seq, 0, 0, 0.0);
}

/* Every event up to limit, then a token at limit */
static void process(double limit)
{
    int next_arm = 0;
    sort_all();
    memset(state, 0, sizeof(state));
    fire_count = 0;
    for (long i = 0; i < event_count && events[i].time <= limit; i++) {
        while (next_arm < arm_count && arms[next_arm].latest - ARM_SEEN_NS <= events[i].time)
            apply_arm(&arms[next_arm++]);
        for (int q = 0; q < SEQS; q++) judge(q, &events[i]);
    }
    while (next_arm < arm_count && arms[next_arm].latest - ARM_SEEN_NS <= limit)
        apply_arm(&arms[next_arm++]);
    for (int q = 0; q < SEQS; q++) expire(q, limit);
}

int isl_trig_run(void)
{
    if (frer_used) isl_frer_run();
    process(INFINITY);
    checks += fire_count;
    return fire_count;
}

int isl_trig_fires(void)
{
    return fire_count;
}

int isl_trig_fire_seq(int index)
{
    return (index >= 0 && index < fire_count) ? fires[index].seq : -1;
}

int isl_trig_fire_source(int index)
{
    return (index >= 0 && index < fire_count) ? fires[index].source : -1;
}

double isl_trig_fire_event(int index)
{
    return (index >= 0 && index < fire_count) ? fires[index].event : 0.0;
}

double isl_trig_fire_time(int index)
{
    return (index >= 0 && index < fire_count) ? fires[index].fire : 0.0;
}

/* Latest time of the decision cycle's start for a firing */
double isl_trig_fire_decide(int index)
{
    return (index >= 0 && index < fire_count) ? fires[index].decide : 0.0;
}

/* 1 when the firing must assert trig_out in the first cycle whose core time
 * is at or after its fire time, because its decision comes before that time */
int isl_trig_fire_on_time(int index)
{
    if (index < 0 || index >= fire_count) return 0;
    return fires[index].decide < fires[index].fire;
}

int isl_trig_fire_verdict(int index)
{
    return (index >= 0 && index < fire_count) ? fires[index].verdict : 0;
}

/* STATE as the register shows it once the tokens have reached time_ns */
int isl_trig_stage_at(int seq, double time_ns)
{
    int errors_before = errors;
    int value;
    if (frer_used) isl_frer_run();
    process(time_ns);
    value = state[seq & 3].stage | (state[seq & 3].armed << 4);
    errors = errors_before;
    return value;
}

int isl_trig_events(void)
{
    return (int)event_count;
}

int isl_trig_errors(void)
{
    return errors;
}

int isl_trig_checks(void)
{
    return checks;
}

/* ----------------------------------------------------------------------------
 * CRC-32 of IEEE 802.3, reflected, as zlib's crc32()
 * ------------------------------------------------------------------------- */
unsigned int isl_trig_crc32(unsigned int crc, long long octets, int count)
{
    crc = ~crc;
    for (int i = 0; i < count; i++) {
        crc ^= (unsigned)((unsigned long long)octets >> (8 * i)) & 0xFFu;
        for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
    return ~crc;
}

/* ----------------------------------------------------------------------------
 * Self-test of the model against hand-worked cases
 * ------------------------------------------------------------------------- */
static void expect_near(double seen, double want, const char *what, int *failures)
{
    if (fabs(seen - want) > 1e-6) {
        printf("TRIG MODEL SELFTEST: %s is %.4f, expected %.4f\n", what, seen, want);
        (*failures)++;
    }
}

int isl_trig_selftest(void)
{
    int failures = 0;
    unsigned char octets[64];

    if (isl_trig_crc32(0, 0x3837363534333231LL, 8) != 0x9AE0DAAFu ||
        isl_trig_crc32(isl_trig_crc32(0, 0x3837363534333231LL, 8), 0x39, 1) != 0xCBF43926u) {
        printf("TRIG MODEL SELFTEST: CRC-32 check value wrong\n");
        failures++;
    }

    /* Comparator ending at octet 15 is released at octet 16, one ending at 400
     * at octet 400, a code error at 1000 at its own octet */
    isl_trig_init(0);
    isl_trig_cmp(0, 0, (int)(0x80000000u | 12u), 0, 0);
    isl_trig_cmp(0, 1, (int)(0x80000000u | 397u), 0, 0);
    isl_trig_stage(0, 0, (int)(CLASS_CMP | (0xF << 4) | (1u << 16)), 1, 0, 0);
    isl_trig_stage(1, 0, (int)(CLASS_CMP | (0xF << 4) | (2u << 16)), 1, 0, 0);
    isl_trig_stage(2, 0, (int)(CLASS_ERR | (0xF << 4) | (ERR_CODE << 16)), 1, 0, 0);
    isl_trig_seq_ctrl(0, 0, 100, 1);
    isl_trig_seq_ctrl(1, 0, 250, 1);
    isl_trig_seq_ctrl(2, 0, 7, 1);
    isl_trig_arm(0, 0.0, 0.0);
    isl_trig_arm(1, 0.0, 0.0);
    isl_trig_arm(2, 0.0, 0.0);
    isl_trig_frame_begin(0, 1000.0, KIND_EXPRESS, 0, 0, CHECK_BAD);
    memset(octets, 0, sizeof(octets));
    for (int i = 0; i < 9216; i += 8) isl_trig_frame_octets(0, 8);
    isl_trig_frame_code_error(1000);
    isl_trig_frame_end();
    isl_trig_run();
    if (fire_count != 3) {
        printf("TRIG MODEL SELFTEST: %d firings, expected 3\n", fire_count);
        failures++;
    } else {
        expect_near(fires[0].event, 1000.0 + 16 * OCTET_NS, "octet 15 comparator", &failures);
        expect_near(fires[1].event, 1000.0 + 400 * OCTET_NS, "octet 400 comparator", &failures);
        expect_near(fires[1].fire, 1000.0 + 400 * OCTET_NS + 250, "octet 400 fire", &failures);
        expect_near(fires[2].event, 1000.0 + 1000 * OCTET_NS, "code error", &failures);
    }

    /* Window of 50 ns after stage 0: an event 60 ns later jumps to stage 3 */
    isl_trig_init(0);
    isl_trig_cmp(1, 0, (int)0x80000000u, 0, 0);
    isl_trig_stage(0, 0, (int)(CLASS_CMP | (0x2 << 4) | (1u << 16)), 1, 0, 0);
    isl_trig_stage(0, 1, (int)(CLASS_ERR | (0x2 << 4) | (1u << 16)), 1, 50, MODE_WINDOW | (3 << 4));
    isl_trig_stage(0, 3, (int)(CLASS_CMP | (0x2 << 4) | (1u << 16)), 2, 0, 0);
    isl_trig_seq_ctrl(0, 1, 100, 1);
    isl_trig_arm(0, 0.0, 0.0);
    for (int n = 0; n < 4; n++) {
        isl_trig_frame_begin(1, 500.0 + 60.0 * n, KIND_EXPRESS, 0, 0, CHECK_FCS);
        for (int i = 0; i < 8; i++) isl_trig_frame_octets(0, 8);
        isl_trig_frame_end();
    }
    if (isl_trig_stage_at(0, 540.0) != (1 | 16)) {
        printf("TRIG MODEL SELFTEST: stage before the window ends\n");
        failures++;
    }
    if (isl_trig_stage_at(0, 552.0) != (3 | 16)) {
        printf("TRIG MODEL SELFTEST: stage after a token past the window\n");
        failures++;
    }
    isl_trig_run();
    if (fire_count != 0) {
        printf("TRIG MODEL SELFTEST: window case fired %d times\n", fire_count);
        failures++;
    }

    /* START_OPEN at the first octet of a second start fragment */
    isl_trig_init(0);
    isl_trig_preempt(2, 1);
    isl_trig_stage(3, 0, (int)(CLASS_PRE | (0x4 << 4) | (PK_START_OPEN << 16)), 1, 0, 0);
    isl_trig_seq_ctrl(3, 0, 100, 1);
    isl_trig_arm(3, 0.0, 0.0);
    for (int n = 0; n < 2; n++) {
        isl_trig_frame_begin(2, 2000.0 + 300.0 * n, KIND_START, n, 0, CHECK_MCRC);
        for (int i = 0; i < 16; i++) isl_trig_frame_octets(0, 8);
        isl_trig_frame_end();
    }
    isl_trig_run();
    if (fire_count != 1) {
        printf("TRIG MODEL SELFTEST: START_OPEN fired %d times\n", fire_count);
        failures++;
    } else {
        expect_near(fires[0].event, 2300.0, "START_OPEN time", &failures);
    }

    /* Replicas of stream 9 on ports 0 and 1 with ends 0.5 ns apart: the copy on
     * port 1 is the duplicate. At LATCOMP 0 a delay of 100 ns must be met and
     * one of 90 ns may be late. */
    isl_trig_init(0);
    isl_anl_reset(0);
    isl_sid_insert(0, 0, 9, 0, 0, 9);
    isl_sid_insert(1, 0, 9, 0, 0, 9);
    isl_trig_stage(0, 0, (int)(CLASS_FRER | (0xF << 4) | (1u << 16)), 1, 0, 0);
    isl_trig_stage(1, 0, (int)(CLASS_FRER | (0xF << 4) | (0xEu << 16)), 1, 0, 0);
    isl_trig_seq_ctrl(0, 0, 100, 1);
    isl_trig_seq_ctrl(1, 0, 90, 1);
    isl_trig_arm(0, 0.0, 0.0);
    isl_trig_arm(1, 0.0, 0.0);
    memset(octets, 0, sizeof(octets));
    octets[0] = 0x02;
    octets[6] = 0x02;
    octets[12] = 0x81;
    octets[14] = 0x20;
    octets[15] = 9;
    octets[16] = 0xF1;
    octets[17] = 0xC1;
    octets[21] = 5;
    octets[22] = 0x88;
    octets[23] = 0xB5;
    for (int n = 0; n < 3; n++) {
        int port = n == 2 ? 0 : n;
        double first = 3000.0 + 0.5 * n + (n == 2 ? 200.0 : 0.0);
        long long chunk;
        if (n == 2) octets[21] = 7;
        isl_trig_frame_begin(port, first, KIND_EXPRESS, 0, 0, CHECK_FCS);
        isl_frame_begin(port, first, first + 63 * OCTET_NS, ISL_MP_EXPRESS, ISL_CHECK_FCS);
        for (int i = 0; i < 64; i += 8) {
            memcpy(&chunk, &octets[i], 8);
            isl_trig_frame_octets(chunk, 8);
            isl_frame_octets(chunk, 8);
        }
        isl_trig_frame_end();
        isl_trig_frame_frer(isl_frame_end());
    }
    isl_trig_run();
    if (fire_count != 1) {
        printf("TRIG MODEL SELFTEST: FRER stages fired %d times, expected 1\n", fire_count);
        failures++;
    } else {
        expect_near(fires[0].event, 3000.5 + 63 * OCTET_NS, "duplicate end time", &failures);
        if (fires[0].seq != 0 || fires[0].source != 1 || fires[0].verdict != 1) {
            printf("TRIG MODEL SELFTEST: duplicate fired sequencer %d on source %d, verdict %d\n",
                   fires[0].seq, fires[0].source, fires[0].verdict);
            failures++;
        }
        if (!isl_trig_fire_on_time(0)) {
            printf("TRIG MODEL SELFTEST: a delay of 100 ns is not required on time\n");
            failures++;
        }
    }
    isl_trig_seq_ctrl(0, 0, 90, 1);
    isl_trig_run();
    if (fire_count != 1 || isl_trig_fire_on_time(0)) {
        printf("TRIG MODEL SELFTEST: a delay of 90 ns is required on time\n");
        failures++;
    }

    isl_anl_reset(0);
    isl_trig_init(0);
    return failures;
}

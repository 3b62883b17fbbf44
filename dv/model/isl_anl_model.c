/* =============================================================================
 * isl_anl_model.c : frame analysis reference model
 * ========================================================================== */

#include "isl_anl_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Header parser
 * ------------------------------------------------------------------------- */
void anl_parse_reset(anl_parse_cfg_t *cfg)
{
    int i;
    memset(cfg, 0, sizeof *cfg);
    cfg->tpid0 = 0x8100;
    cfg->tpid1 = 0x88A8;
    cfg->rtag_type = 0xF1C1;
    cfg->ptp_type = 0x88F7;
    cfg->ipv4_type = 0x0800;
    cfg->ipv6_type = 0x86DD;
    cfg->ptp_event = 319;
    cfg->ptp_general = 320;
    for (i = 0; i < 8; i++) cfg->pcp_map[i] = i;
    cfg->default_class = 0;
    cfg->sid_method = ANL_SID_VID;
    cfg->sid_port = 1;
}

static unsigned be16(const unsigned char *p) { return (unsigned)p[0] << 8 | p[1]; }

static uint32_t be32(const unsigned char *p)
{
    return (uint32_t)p[0] << 24 | (uint32_t)p[1] << 16 | (uint32_t)p[2] << 8 | p[3];
}

static uint64_t be_bytes(const unsigned char *p, int count)
{
    uint64_t value = 0;
    int i;
    for (i = 0; i < count; i++) value = value << 8 | p[i];
    return value;
}

uint64_t anl_crc64_xz(const unsigned char *data, int count)
{
    uint64_t crc = ~0ULL;
    int i;
    int b;
    for (i = 0; i < count; i++) {
        crc ^= data[i];
        for (b = 0; b < 8; b++) crc = (crc & 1) ? (crc >> 1) ^ 0xC96C5795D7870F42ULL : crc >> 1;
    }
    return ~crc;
}

void anl_parse_frame(const anl_parse_cfg_t *cfg, const unsigned char *f, int n, anl_parse_t *out)
{
    int pos = 12;
    int l3 = -1;
    int l4 = -1;
    int ip_known = 0;       /* version and IHL read, so L4 is known */
    int ip_present = 0;
    int udp_known = 0;      /* the IP header says UDP */
    int ethertype = -1;
    int ptp_at = -1;
    int tagged = 0;
    int i;

    memset(out, 0, sizeof *out);

    /* Tags and R-TAG */
    if (n >= 16 && (be16(f + 12) == cfg->tpid0 || be16(f + 12) == cfg->tpid1)) {
        out->vlans = 1;
        pos = 16;
        if (n >= 20 && (be16(f + 16) == cfg->tpid0 || be16(f + 16) == cfg->tpid1)) {
            out->vlans = 2;
            pos = 20;
        }
    }
    tagged = out->vlans > 0;
    if (n >= pos + 6 && be16(f + pos) == cfg->rtag_type) {
        out->rtag = 1;
        out->rseq_rtag = be16(f + pos + 4);
        pos += 6;
    }
    if (n >= pos + 2) {
        ethertype = (int)be16(f + pos);
        out->l2_complete = 1;
        l3 = pos + 2;
    }

    /* Layer 3 and 4 */
    if (ethertype == (int)cfg->ipv4_type && n > l3 && f[l3] >> 4 == 4 && (f[l3] & 15) >= 5) {
        ip_known = 1;
        l4 = l3 + 4 * (f[l3] & 15);
        if (n >= l4) {
            ip_present = 1;
            out->l3 = ANL_L3_IPV4;
        }
        if (n > l3 + 9 && f[l3 + 9] == 17 && (be16(f + l3 + 6) & 0x1FFF) == 0) udp_known = 1;
    } else if (ethertype == (int)cfg->ipv6_type && n > l3 && f[l3] >> 4 == 6) {
        ip_known = 1;
        l4 = l3 + 40;
        if (n >= l4) {
            ip_present = 1;
            out->l3 = ANL_L3_IPV6;
        }
        if (n > l3 + 6 && f[l3 + 6] == 17) udp_known = 1;
    }
    if (ip_present && udp_known && n >= l4 + 8) out->udp = 1;

    /* PTP */
    if (ethertype >= 0 && (unsigned)ethertype == cfg->ptp_type) ptp_at = l3;
    else if (out->udp && (be16(f + l4 + 2) == cfg->ptp_event || be16(f + l4 + 2) == cfg->ptp_general))
        ptp_at = l4 + 8;
    if (ptp_at >= 0 && n >= ptp_at + 34) {
        out->ptp = 1;
        out->ptp_type = f[ptp_at] & 15;
        out->ptp_domain = f[ptp_at + 4];
        out->ptp_seq = be16(f + ptp_at + 30);
    }

    /* Traffic class */
    out->tc = tagged ? cfg->pcp_map[f[14] >> 5] : cfg->default_class;

    /* Comparators */
    for (i = 0; i < ANL_COMPARATORS; i++) {
        const anl_cmp_t *c = &cfg->cmp[i];
        int anchor = -1;
        int at;
        if (!c->enable) continue;
        switch (c->anchor) {
        case ANL_ANCHOR_L2: anchor = 0; break;
        case ANL_ANCHOR_L3: anchor = out->l2_complete ? l3 : -1; break;
        case ANL_ANCHOR_L4: anchor = ip_known ? l4 : -1; break;
        default: anchor = ip_known && udp_known ? l4 + 8 : -1; break;
        }
        if (anchor < 0) continue;
        at = anchor + c->offset;
        if (at + 4 <= n && ((be32(f + at) ^ c->value) & c->mask) == 0) out->cmp |= 1u << i;
    }

    /* Signature */
    if (n >= 64) {
        out->sig_valid = 1;
        out->sig = anl_crc64_xz(f, 64);
    }

    /* Stream key */
    switch (cfg->sid_method) {
    case ANL_SID_VID:
        if (tagged) {
            out->key_valid = 1;
            out->key_lo = be16(f + 14) & 0xFFF;
        }
        break;
    case ANL_SID_DMAC_VID:
    case ANL_SID_SMAC_VID:
        if (tagged || n >= 14) {
            out->key_valid = 1;
            out->key_lo = be_bytes(f + (cfg->sid_method == ANL_SID_SMAC_VID ? 6 : 0), 6);
            if (tagged) out->key_lo |= (uint64_t)(be16(f + 14) & 0xFFF) << 48 | 1ULL << 60;
        }
        break;
    default:
        if (ip_present && (!cfg->sid_port || !udp_known || out->udp)) {
            out->key_valid = 1;
            if (out->l3 == ANL_L3_IPV4) {
                out->key_hi = 1ULL << 30 | (uint64_t)f[l3 + 9] << 16;
                if (cfg->sid_dscp) out->key_hi |= (uint64_t)(f[l3 + 1] >> 2) << 24;
                out->key_lo = be32(f + l3 + (cfg->sid_src ? 12 : 16));
            } else {
                out->key_hi = 2ULL << 30 | (uint64_t)f[l3 + 6] << 16;
                if (cfg->sid_dscp)
                    out->key_hi |= (uint64_t)((((f[l3] & 15) << 4) | f[l3 + 1] >> 4) >> 2) << 24;
                out->key_lo = be_bytes(f + l3 + (cfg->sid_src ? 16 : 32), 8);
            }
            if (cfg->sid_port && out->udp) out->key_hi |= be16(f + l4 + 2);
        }
        break;
    }
    out->key_hi |= (uint64_t)(cfg->sid_method & 3) << 32;
}

unsigned anl_record_rseq(const anl_parse_t *p)
{
    return p->rtag ? p->rseq_rtag : p->ptp ? p->ptp_seq : 0;
}

/* ----------------------------------------------------------------------------
 * Stream table
 * ------------------------------------------------------------------------- */
typedef struct {
    int      port;
    uint64_t key_lo;
    uint64_t key_hi;
    int      handle;
} sid_entry_t;

static sid_entry_t *sid_table;
static int          sid_count;

static int table_bit(int port, uint64_t key_lo, uint64_t key_hi, int bit)
{
    if (bit >= 98) return (port >> (bit - 98)) & 1;
    if (bit >= 64) return (int)((key_hi >> (bit - 64)) & 1);
    return (int)((key_lo >> bit) & 1);
}

unsigned anl_sid_hash(int bank, int port, uint64_t key_lo, uint64_t key_hi)
{
    unsigned poly = bank ? 0x8005u : 0x1021u;
    unsigned h = 0;
    int i;
    for (i = 99; i >= 0; i--) {
        unsigned feed = ((h >> 15) & 1u) ^ (unsigned)table_bit(port, key_lo, key_hi, i);
        h = (h << 1) & 0xFFFFu;
        if (feed) h ^= poly;
    }
    return h;
}

unsigned anl_sid_row(int bank, int port, uint64_t key_lo, uint64_t key_hi)
{
    return (anl_sid_hash(bank, port, key_lo, key_hi) * 5u) >> 7;
}

void anl_sid_clear(void) { sid_count = 0; }

void anl_sid_insert(int port, uint64_t key_lo, uint64_t key_hi, int handle)
{
    int i;
    for (i = 0; i < sid_count; i++)
        if (sid_table[i].port == port && sid_table[i].key_lo == key_lo &&
            sid_table[i].key_hi == key_hi) {
            sid_table[i].handle = handle;
            return;
        }
    sid_table = (sid_entry_t *)realloc(sid_table, (size_t)(sid_count + 1) * sizeof *sid_table);
    sid_table[sid_count].port = port;
    sid_table[sid_count].key_lo = key_lo;
    sid_table[sid_count].key_hi = key_hi;
    sid_table[sid_count].handle = handle & 0xFFF;
    sid_count++;
}

int anl_sid_lookup(int port, uint64_t key_lo, uint64_t key_hi, int *handle)
{
    int i;
    *handle = 0;
    for (i = 0; i < sid_count; i++)
        if (sid_table[i].port == port && sid_table[i].key_lo == key_lo &&
            sid_table[i].key_hi == key_hi) {
            *handle = sid_table[i].handle;
            return 1;
        }
    return 0;
}

/* ----------------------------------------------------------------------------
 * Gate list
 * ------------------------------------------------------------------------- */

/* Entry in effect at cycle phase p, and the phase at which it ends */
static int gate_entry(const anl_gate_list_t *list, double p, double *end)
{
    double start = 0.0;
    int k;
    for (k = 0; k < list->entries; k++) {
        double stop = start + list->interval_ns[k];
        if (k == list->entries - 1 || stop > list->cycle_ns) stop = list->cycle_ns;
        if (p < stop) {
            *end = stop;
            return k;
        }
        start = stop;
    }
    *end = list->cycle_ns;
    return list->entries - 1;
}

static double cycle_phase(const anl_gate_list_t *list, double t_ns, double *cycle_start)
{
    double cycles = floor((t_ns - list->anchor_ns) / list->cycle_ns);
    *cycle_start = list->anchor_ns + cycles * list->cycle_ns;
    return t_ns - *cycle_start;
}

int anl_gate_state(const anl_gate_list_t *list, double t_ns)
{
    double base;
    double end;
    if (!list || !list->running || list->entries == 0) return 0xFF;
    return list->gates[gate_entry(list, cycle_phase(list, t_ns, &base), &end)];
}

double anl_gate_next_change(const anl_gate_list_t *list, double t_ns)
{
    double base;
    double end;
    if (!list || !list->running || list->entries == 0) return INFINITY;
    gate_entry(list, cycle_phase(list, t_ns, &base), &end);
    return base + end;
}

unsigned anl_gate_left(const anl_gate_list_t *list, int tc, double t_ns)
{
    double t = t_ns;
    int step;
    if (!list || !list->running || list->entries == 0) return ANL_LEFT_NEVER;
    if (!(anl_gate_state(list, t_ns) >> tc & 1)) return 0;
    for (step = 0; step <= 2 * list->entries + 2; step++) {
        t = anl_gate_next_change(list, t);
        if (!(anl_gate_state(list, t) >> tc & 1)) {
            double d = floor(t - t_ns);
            return d >= 4294967295.0 ? ANL_LEFT_NEVER : (unsigned)d;
        }
    }
    return ANL_LEFT_NEVER;
}

int anl_gate_closed_between(const anl_gate_list_t *list, int tc, double from_ns, double to_ns)
{
    double t = from_ns;
    int guard = 0;
    while (t <= to_ns && guard++ < 4 * ANL_GATE_ENTRIES) {
        if (!(anl_gate_state(list, t) >> tc & 1)) return 1;
        t = anl_gate_next_change(list, t);
    }
    return 0;
}

void anl_gate_frame(const anl_gate_list_t *list, int tc, double first_ns, double last_ns,
                    double tolerance_ns, anl_gate_t *out)
{
    double t = first_ns;
    int guard = 0;
    memset(out, 0, sizeof *out);
    out->open_first = anl_gate_state(list, first_ns);
    out->open_last = anl_gate_state(list, last_ns);
    out->first = out->open_first >> tc & 1;
    out->last = out->open_last >> tc & 1;
    while (t <= last_ns && guard++ < 4 * ANL_GATE_ENTRIES) {
        out->closed_in |= ~anl_gate_state(list, t) & 0xFF;
        t = anl_gate_next_change(list, t);
    }
    out->closed = out->closed_in >> tc & 1;
    out->guard = out->first && out->closed;
    out->left = anl_gate_left(list, tc, first_ns);
    out->edge_near =
        anl_gate_next_change(list, first_ns - tolerance_ns) <= first_ns + tolerance_ns ||
        anl_gate_next_change(list, last_ns - tolerance_ns) <= last_ns + tolerance_ns;
}

/* ----------------------------------------------------------------------------
 * Gate schedule
 * ------------------------------------------------------------------------- */
static const int lane_units[8] = {0, 20972, 41943, 62915, 83886, 104858, 125829, 146801};

double anl_octet_time(double first_ns, int octet)
{
    return first_ns + ((double)(octet >> 3) * ANL_WORD_UNITS + lane_units[octet & 7]) / 65536.0;
}

/* Record code of the time left, LEFT_EXP in bits 5:2 and LEFT_MAN in bits
   1:0, rounded down and saturating */
unsigned anl_left_code(unsigned left_ns)
{
    unsigned units = left_ns / 8;
    int lead = 0;
    if (left_ns >= 917504u) return 15u << 2 | 3u;
    if (units < 4) return units;
    while (units >> (lead + 1)) lead++;
    return (unsigned)(lead - 1) << 2 | (units >> (lead - 2) & 3u);
}

/* First cycle start of the new list at or after the change time */
double anl_gate_change_time(double base_ns, double change_ns, double cycle_ns)
{
    double cycles;
    if (base_ns >= change_ns) return base_ns;
    cycles = ceil((change_ns - base_ns) / cycle_ns);
    return base_ns + cycles * cycle_ns;
}

void anl_gate_sched_reset(anl_gate_sched_t *s)
{
    memset(s, 0, sizeof *s);
    s->eras = 1;
    s->era[0].swap_ns = -INFINITY;
}

double anl_gate_sched_offset(const anl_gate_sched_t *s, double mono_ns)
{
    double offset = 0.0;
    int i;
    for (i = 0; i < s->steps; i++)
        if (mono_ns >= s->step_ns[i]) offset = s->step_offset_ns[i];
    return offset;
}

/* Next step instant after t */
static double next_step(const anl_gate_sched_t *s, double t)
{
    double next = INFINITY;
    int i;
    for (i = 0; i < s->steps; i++)
        if (s->step_ns[i] > t && s->step_ns[i] < next) next = s->step_ns[i];
    return next;
}

/* First monotonic instant from t on whose linear time reaches E */
static double reach_linear(const anl_gate_sched_t *s, double e_ns, double t)
{
    double from = t;
    int guard;
    for (guard = 0; guard <= ANL_GATE_STEPS; guard++) {
        double until = next_step(s, from);
        double candidate = e_ns - anl_gate_sched_offset(s, from);
        if (candidate < from) candidate = from;
        if (candidate < until) return candidate;
        from = until;
    }
    return INFINITY;
}

static void place_swaps(anl_gate_sched_t *s)
{
    int i;
    for (i = 1; i < s->eras; i++)
        s->era[i].swap_ns = reach_linear(s, s->era[i].list.anchor_ns, s->era[i].commit_ns);
}

void anl_gate_sched_commit(anl_gate_sched_t *s, const anl_gate_list_t *list, double extension_ns,
                           double base_ns, double change_ns, double commit_ns, double armed_ns)
{
    anl_gate_era_t *prev = &s->era[s->eras - 1];
    anl_gate_era_t *next;
    double e_ns = anl_gate_change_time(base_ns, change_ns, list->cycle_ns);
    if (s->eras == ANL_GATE_ERAS) {
        fprintf(stderr, "analysis model: more than %d gate lists on a port\n", ANL_GATE_ERAS);
        abort();
    }
    next = &s->era[s->eras++];
    next->list = *list;
    next->list.running = 1;
    next->list.anchor_ns = e_ns;
    next->extension_ns = extension_ns;
    next->commit_ns = commit_ns;
    next->armed_ns = armed_ns;
    next->followed = 0;

    /* Last cycle of the old list: truncated, or extended by one cycle */
    prev->followed = 1;
    if (prev->list.running) {
        double c0 = prev->list.cycle_ns;
        double r = e_ns - prev->list.anchor_ns - floor((e_ns - prev->list.anchor_ns) / c0) * c0;
        double length = r > prev->extension_ns ? r : r + c0;
        prev->last_start_ns = e_ns - length;
    }
    place_swaps(s);
}

/* First linear instant at which the operational list leaves its normal
   cycles for a change at E. An extended last cycle leaves them where its held
   entry begins, E - r. */
double anl_gate_sched_departure(const anl_gate_sched_t *s, double e_ns)
{
    const anl_gate_era_t *oper = &s->era[s->eras - 1];
    double c0 = oper->list.cycle_ns;
    double r;
    if (!oper->list.running) return e_ns;
    r = e_ns - oper->list.anchor_ns - floor((e_ns - oper->list.anchor_ns) / c0) * c0;
    return r > oper->extension_ns ? e_ns : e_ns - r;
}

/* Commit outcome by the lead rule, for a COMMIT write whose core time lies
   between two linear times */
int anl_gate_sched_verdict(const anl_gate_sched_t *s, double e_ns, double write_from_ns,
                           double write_to_ns, double margin_ns)
{
    double departure = anl_gate_sched_departure(s, e_ns);
    if (departure - write_to_ns >= ANL_GATE_LEAD_NS + margin_ns) return ANL_GATE_ACCEPT;
    if (departure - write_from_ns < ANL_GATE_LEAD_NS - margin_ns) return ANL_GATE_REFUSE;
    return ANL_GATE_EITHER;
}

void anl_gate_sched_step(anl_gate_sched_t *s, double instant_ns, double offset_ns,
                         double request_ns)
{
    if (s->steps == ANL_GATE_STEPS) {
        fprintf(stderr, "analysis model: more than %d steps\n", ANL_GATE_STEPS);
        abort();
    }
    s->step_ns[s->steps] = instant_ns;
    s->step_offset_ns[s->steps] = offset_ns;
    s->step_request_ns[s->steps] = request_ns;
    s->steps++;
    place_swaps(s);
}

static int era_at(const anl_gate_sched_t *s, double mono_ns)
{
    int era = 0;
    int i;
    for (i = 1; i < s->eras; i++)
        if (s->era[i].swap_ns <= mono_ns) era = i;
    return era;
}

/* Entry, phase and cycle start of an era's list at linear time P. The held
   part of an extended last cycle shows the last entry run. */
static int era_entry(const anl_gate_sched_t *s, int era, double linear_ns, double *phase,
                     double *cycle_start, double *entry_end)
{
    const anl_gate_era_t *r = &s->era[era];
    const anl_gate_list_t *l = &r->list;
    double end;
    int k;
    if (r->followed && era + 1 < s->eras && linear_ns >= r->last_start_ns &&
        linear_ns < s->era[era + 1].list.anchor_ns) {
        *cycle_start = r->last_start_ns;
        *phase = linear_ns - r->last_start_ns;
        if (*phase < l->cycle_ns) {
            k = gate_entry(l, *phase, &end);
        } else {
            k = gate_entry(l, nextafter(l->cycle_ns, 0.0), &end);
            end = INFINITY;
        }
    } else {
        *phase = cycle_phase(l, linear_ns, cycle_start);
        k = gate_entry(l, *phase, &end);
    }
    *entry_end = end;
    return k;
}

int anl_gate_sched_state(const anl_gate_sched_t *s, double mono_ns)
{
    int era = era_at(s, mono_ns);
    double phase;
    double start;
    double end;
    if (!s->era[era].list.running) return 0xFF;
    return s->era[era].list.gates[era_entry(s, era, mono_ns + anl_gate_sched_offset(s, mono_ns),
                                            &phase, &start, &end)];
}

/* Next instant after t at which the gates can change: an entry or cycle
   boundary, a step or a swap */
double anl_gate_sched_next_edge(const anl_gate_sched_t *s, double mono_ns)
{
    double next = next_step(s, mono_ns);
    int era = era_at(s, mono_ns);
    int i;
    for (i = era + 1; i < s->eras; i++)
        if (s->era[i].swap_ns > mono_ns && s->era[i].swap_ns < next) next = s->era[i].swap_ns;
    if (s->era[era].list.running) {
        double offset = anl_gate_sched_offset(s, mono_ns);
        double phase;
        double start;
        double end;
        double boundary;
        era_entry(s, era, mono_ns + offset, &phase, &start, &end);
        boundary = start + end - offset;
        if (boundary > mono_ns && boundary < next) next = boundary;
    }
    return next;
}

/* A step or swap in (from, to] */
static int reload_between(const anl_gate_sched_t *s, double from_ns, double to_ns)
{
    int i;
    for (i = 0; i < s->steps; i++)
        if (s->step_ns[i] > from_ns && s->step_ns[i] <= to_ns) return 1;
    for (i = 1; i < s->eras; i++)
        if (s->era[i].swap_ns > from_ns && s->era[i].swap_ns <= to_ns) return 1;
    return 0;
}

static int in_held_entry(const anl_gate_sched_t *s, double mono_ns)
{
    int era = era_at(s, mono_ns);
    const anl_gate_era_t *r = &s->era[era];
    double linear_ns = mono_ns + anl_gate_sched_offset(s, mono_ns);
    return r->list.running && r->followed && era + 1 < s->eras &&
           linear_ns >= r->last_start_ns + r->list.cycle_ns &&
           linear_ns < s->era[era + 1].list.anchor_ns;
}

static int edge_near(const anl_gate_sched_t *s, double t_ns, double tolerance_ns)
{
    return anl_gate_sched_next_edge(s, t_ns - tolerance_ns) <= t_ns + tolerance_ns;
}

/* Class closed at any instant strictly between two times */
int anl_gate_sched_closed_between(const anl_gate_sched_t *s, int tc, double from_ns,
                                  double to_ns, double tolerance_ns, int *uncertain)
{
    double t = from_ns;
    int guard;
    *uncertain = edge_near(s, from_ns, tolerance_ns) || edge_near(s, to_ns, tolerance_ns);
    for (guard = 0; guard < 1000000 && t < to_ns; guard++) {
        if (!(anl_gate_sched_state(s, t) >> tc & 1)) return 1;
        t = anl_gate_sched_next_edge(s, t);
    }
    return 0;
}

/* Distance from the start of entry k to the next start of an entry with
   class c closed, in the steady run of cycles */
static double close_distance(const anl_gate_list_t *l, int k, int tc)
{
    double start = 0.0;
    double start_k = 0.0;
    double first_close = -1.0;
    int j;
    for (j = 0; j < l->entries && start < l->cycle_ns; j++) {
        if (j == k) start_k = start;
        if (!(l->gates[j] >> tc & 1)) {
            if (first_close < 0.0) first_close = start;
            if (j > k) return start - start_k;
        }
        start += l->interval_ns[j];
    }
    if (first_close < 0.0) return INFINITY;
    return l->cycle_ns - start_k + first_close;
}

static double start_phase(const anl_gate_list_t *l, int k)
{
    double start = 0.0;
    int j;
    for (j = 0; j < k; j++) start += l->interval_ns[j];
    return start;
}

static unsigned whole_ns(double ns)
{
    if (ns < 0.0) ns = 0.0;
    return ns >= 4294967295.0 ? ANL_LEFT_NEVER : (unsigned)floor(ns);
}

/* Step or change pending for a first octet at t: 0 no, 1 yes, 2 either */
static int step_pending(const anl_gate_sched_t *s, int i, double t)
{
    if (t >= s->step_ns[i] || t < s->step_request_ns[i] - 100.0) return 0;
    if (t < s->step_request_ns[i] + 2000.0 || t > s->step_ns[i] - 100.0) return 2;
    return 1;
}

static int change_pending(const anl_gate_sched_t *s, int i, double t)
{
    const anl_gate_era_t *r = &s->era[i];
    if (t >= r->swap_ns || t < r->commit_ns - 100.0) return 0;
    if (t < r->armed_ns + 100.0) return 2;
    return 1;
}

/* Time left for class c at the first octet, under one reading of the
   uncertain pending step (bit 0) and change (bit 1) */
static unsigned time_left(const anl_gate_sched_t *s, int tc, double t, int reading, int *cut)
{
    int era = era_at(s, t);
    const anl_gate_list_t *l = &s->era[era].list;
    double offset = anl_gate_sched_offset(s, t);
    double d = INFINITY;
    double limit = INFINITY;
    double cut_at = INFINITY;
    int i;

    *cut = 0;
    if (!(anl_gate_sched_state(s, t) >> tc & 1)) return 0;
    if (l->running) {
        double phase;
        double start;
        double end;
        int k = era_entry(s, era, t + offset, &phase, &start, &end);
        double distance = close_distance(l, k, tc);
        if (distance < 4294967295.0) {
            d = start_phase(l, k) + distance - phase;
            if (d < 0.0) d = 0.0;
        }
    }

    for (i = 0; i < s->steps; i++) {
        int pending = step_pending(s, i, t);
        if (pending == 1 || (pending == 2 && (reading & 1))) {
            if (s->step_ns[i] < limit) limit = s->step_ns[i];
            if (s->step_ns[i] < cut_at) cut_at = s->step_ns[i];
        }
    }
    for (i = 1; i < s->eras; i++) {
        int pending = change_pending(s, i, t);
        if (pending == 1 || (pending == 2 && (reading & 2))) {
            const anl_gate_era_t *prev = &s->era[i - 1];
            double e_ns = s->era[i].list.anchor_ns;
            double m_ns = e_ns;
            if (prev->list.running && prev->last_start_ns + prev->list.cycle_ns < e_ns)
                m_ns = prev->last_start_ns + prev->list.cycle_ns;
            if (m_ns - offset < limit) limit = m_ns - offset;
            if (e_ns - offset < cut_at) cut_at = e_ns - offset;
        }
    }

    if (limit == INFINITY) return d == INFINITY ? ANL_LEFT_NEVER : whole_ns(d);
    if (d != INFINITY && t + d < limit) return whole_ns(d);
    *cut = 1;
    return whole_ns(cut_at - t);
}

void anl_gate_sched_frame(const anl_gate_sched_t *s, int tc, double first_ns, int octets,
                          double tolerance_ns, anl_gate_result_t *out)
{
    double valid_until = -INFINITY;
    double last_ns = anl_octet_time(first_ns, octets > 0 ? octets - 1 : 0);
    double closed_ns = 0.0;
    int state = 0xFF;
    int i;
    int reading;

    memset(out, 0, sizeof *out);
    out->running = s->era[era_at(s, first_ns)].list.running;
    for (i = 0; i < (octets > 0 ? octets : 1); i++) {
        double t = anl_octet_time(first_ns, i);
        if (t >= valid_until) {
            state = anl_gate_sched_state(s, t);
            valid_until = anl_gate_sched_next_edge(s, t);
        }
        if (i == 0) out->first = state >> tc & 1;
        if (!out->closed && !(state >> tc & 1)) {
            out->closed = 1;
            closed_ns = t;
        }
    }
    out->last = state >> tc & 1;
    out->guard = out->first && out->closed && !reload_between(s, first_ns, closed_ns);
    out->reloaded = reload_between(s, first_ns, last_ns);
    out->held = in_held_entry(s, first_ns) || in_held_entry(s, last_ns);
    out->uncertain = edge_near(s, first_ns, tolerance_ns) || edge_near(s, last_ns, tolerance_ns) ||
                     (out->closed && edge_near(s, closed_ns, tolerance_ns));
    for (reading = 0; reading < 4; reading++)
        out->left[reading] = time_left(s, tc, first_ns, reading, &out->cut[reading]);
}

/* ----------------------------------------------------------------------------
 * Preemption tracker
 * ------------------------------------------------------------------------- */
void anl_tracker_reset(anl_tracker_t *t)
{
    int preempt = t->preempt;
    int min_frag = t->min_frag;
    int min_final = t->min_final;
    memset(t, 0, sizeof *t);
    t->preempt = preempt;
    t->min_frag = min_frag;
    t->min_final = min_final;
}

int anl_tracker_start(anl_tracker_t *t, int kind, int frame, int frag, int *resuming)
{
    int kinds = 0;
    *resuming = 0;
    if (!t->preempt) {
        t->open = 0;
        return 0;
    }
    if (kind == ANL_KIND_START) {
        if (t->open) kinds = ANL_PK_START_OPEN;
        t->open = 0;
    } else if (kind == ANL_KIND_CONT) {
        if (!t->open) kinds = ANL_PK_CONT_NO_OPEN;
        else if (frame != t->frame) kinds = ANL_PK_CONT_FRAME;
        else if (frag != t->expect) kinds = ANL_PK_FRAG_COUNT;
        else *resuming = 1;
        if (!*resuming) t->open = 0;
    }
    return kinds;
}

void anl_tracker_end(anl_tracker_t *t, int kind, int frame, int frag, int resuming, int check,
                     int length, int tc, double last_octet_ns, anl_track_t *out)
{
    int fragment = kind == ANL_KIND_START || kind == ANL_KIND_CONT;
    out->resuming = resuming;
    if (!t->preempt) {
        out->frame_end = kind == ANL_KIND_EXPRESS;
        return;
    }
    if (fragment && check == ANL_CHK_MCRC && t->min_frag && length < t->min_frag)
        out->kinds |= ANL_PK_SHORT;
    if (kind == ANL_KIND_CONT && check == ANL_CHK_FCS && t->min_final && length < t->min_final)
        out->kinds |= ANL_PK_SHORT_FINAL;
    switch (kind) {
    case ANL_KIND_EXPRESS:
    case ANL_KIND_VERIFY:
    case ANL_KIND_RESPOND:
        out->frame_end = 1;
        break;
    case ANL_KIND_START:
    case ANL_KIND_CONT:
        if (check == ANL_CHK_MCRC) {
            t->open = 1;
            t->frame = frame;
            t->expect = kind == ANL_KIND_START ? 0 : (frag + 1) & 3;
            t->tc = tc;
            t->last_octet_ns = last_octet_ns;
        } else {
            t->open = 0;
            out->frame_end = kind == ANL_KIND_START || resuming;
        }
        break;
    default:
        break;
    }
}

/* ----------------------------------------------------------------------------
 * Record words
 * ------------------------------------------------------------------------- */
unsigned anl_word2_flags(const anl_track_t *track)
{
    unsigned flags = 0;
    if (track->kinds & (ANL_PK_START_OPEN | ANL_PK_CONT_NO_OPEN | ANL_PK_CONT_FRAME))
        flags |= 1u << 29;
    if (track->kinds & (ANL_PK_SHORT | ANL_PK_SHORT_FINAL)) flags |= 1u << 30;
    if (track->frame_end) flags |= 1u << 31;
    return flags;
}

uint64_t anl_word3(const anl_parse_t *parse, int hit, int handle, const anl_gate_t *gate,
                   int pt_gate)
{
    uint64_t w = 0;
    w |= (uint64_t)(parse->cmp & 0xFFFF);
    w |= (uint64_t)(hit ? handle & 0xFFF : 0) << 16;
    w |= (uint64_t)(hit & 1) << 28;
    w |= (uint64_t)(parse->tc & 7) << 29;
    w |= (uint64_t)(anl_record_rseq(parse) & 0xFFFF) << 32;
    w |= (uint64_t)(parse->rtag & 1) << 48;
    w |= (uint64_t)(parse->vlans & 3) << 49;
    w |= (uint64_t)(parse->l3 & 3) << 51;
    w |= (uint64_t)(parse->udp & 1) << 53;
    w |= (uint64_t)(parse->ptp & 1) << 54;
    w |= (uint64_t)(parse->ptp_type & 15) << 55;
    w |= (uint64_t)(gate->first & 1) << 59;
    w |= (uint64_t)(gate->last & 1) << 60;
    w |= (uint64_t)(gate->closed & 1) << 61;
    w |= (uint64_t)(gate->guard & 1) << 62;
    w |= (uint64_t)(pt_gate & 1) << 63;
    return w;
}

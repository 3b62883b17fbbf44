/* =============================================================================
 * isl_corr_model.c : latency correlator model
 * ========================================================================== */

#include "isl_corr_model.h"
#include "isl_frer_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Settings and state
 * ------------------------------------------------------------------------- */
#define PORTS      4
#define PAIRS      2
#define LANES      2
#define ROWS       128
#define WAYS       4
#define LANE_LIMIT 512
#define BINS       1026
#define TIME_MASK  ((1ull << 48) - 1)
#define TICK_MASK  ((1u << 24) - 1)
#define SLACK_NS   2.0

typedef struct {
    int      valid;
    int      pair;
    int      method;
    uint64_t key;
    uint64_t first;      /* 2^-8 ns, 48 bits */
    uint32_t deadline;   /* ticks of 1,024 ns, 24 bits */
    double   first_ns;
} way_t;

typedef struct {
    int      enable;
    int      method;
    uint32_t timeout;
    uint64_t base;
    int      shift;
} pair_cfg_t;

static int        role[PORTS];
static int        role_pair[PORTS];
static pair_cfg_t cfg[PAIRS];

/* Settings taken by an apply and in force from its key on (section 22.7) */
#define APPLIES 16

typedef struct {
    double     key_ns;
    int        role[PORTS];
    int        role_pair[PORTS];
    pair_cfg_t cfg[PAIRS];
} settings_t;

static settings_t reset_settings;
static settings_t applied[APPLIES];
static int        applied_total;
static way_t      table[LANES][2][ROWS][WAYS];
static uint64_t   count[PAIRS][11];
static uint64_t   samples[PAIRS];
static uint64_t   sum[PAIRS];
static uint64_t   minimum[PAIRS];
static uint64_t   maximum[PAIRS];
static uint32_t   bins[PAIRS][BINS];
static double     bin_margin_ns;
static double     bin_margin_latency_ns;
static int        ambiguous;
static int        peak_live;

void isl_corr_reset(void)
{
    for (int p = 0; p < PORTS; p++) role[p] = 0;
    for (int q = 0; q < PAIRS; q++) {
        cfg[q].enable = 1;
        cfg[q].method = 0;
        cfg[q].timeout = 0x3D1;
        cfg[q].base = 0;
        cfg[q].shift = 12;
    }
    for (int p = 0; p < PORTS; p++) role_pair[p] = 0;
    memcpy(reset_settings.role, role, sizeof role);
    memcpy(reset_settings.role_pair, role_pair, sizeof role_pair);
    memcpy(reset_settings.cfg, cfg, sizeof cfg);
    applied_total = 0;
}

static void save_settings(settings_t *to)
{
    memcpy(to->role, role, sizeof role);
    memcpy(to->role_pair, role_pair, sizeof role_pair);
    memcpy(to->cfg, cfg, sizeof cfg);
}

static void load_settings(const settings_t *from)
{
    memcpy(role, from->role, sizeof role);
    memcpy(role_pair, from->role_pair, sizeof role_pair);
    memcpy(cfg, from->cfg, sizeof cfg);
}

/* The roles and pair settings given so far, in force for every frame end whose
   mPacket's first data octet is at or above the key in ns. Without any apply
   the settings given hold for the whole run. */
void isl_corr_apply(long long key_ns)
{
    if (applied_total == APPLIES) {
        fprintf(stderr, "correlator model: more than %d applies\n", APPLIES);
        abort();
    }
    save_settings(&applied[applied_total]);
    applied[applied_total].key_ns = (double)key_ns;
    applied_total++;
}

void isl_corr_port(int port, int port_role, int pair)
{
    role[port & 3] = port_role;
    role_pair[port & 3] = pair & 1;
}

void isl_corr_pair(int pair, int enable, int method, int timeout, long long base, int shift)
{
    cfg[pair & 1].enable = enable;
    cfg[pair & 1].method = method & 1;
    cfg[pair & 1].timeout = (uint32_t)timeout & 0x3FFFFFu;
    cfg[pair & 1].base = (uint64_t)base & TIME_MASK;
    cfg[pair & 1].shift = shift & 63;
}

/* A pair is valid with exactly one ingress and one egress (section 10.5) */
static int pair_valid(int pair)
{
    int in = 0, out = 0;
    for (int p = 0; p < PORTS; p++) {
        if (role_pair[p] != pair) continue;
        in += role[p] == 1;
        out += role[p] == 2;
    }
    return in == 1 && out == 1;
}

/* ----------------------------------------------------------------------------
 * Hashes over {pair, method, key}, 66 bits, most significant first
 * ------------------------------------------------------------------------- */
static unsigned crc16_66(int pair, int method, uint64_t key, unsigned poly)
{
    unsigned h = 0;
    for (int i = 65; i >= 0; i--) {
        unsigned bit;
        if (i == 65) bit = (unsigned)pair & 1u;
        else if (i == 64) bit = (unsigned)method & 1u;
        else bit = (unsigned)(key >> i) & 1u;
        unsigned feed = ((h >> 15) & 1u) ^ bit;
        h = (h << 1) & 0xFFFFu;
        if (feed) h ^= poly;
    }
    return h;
}

static uint32_t tick_of(double ns) { return (uint32_t)((uint64_t)floor(ns) >> 10) & TICK_MASK; }

/* Expired when the tick of t lies above the deadline, modulo 2^24 */
static int expired_at(const way_t *w, double t_ns)
{
    uint32_t diff = (tick_of(t_ns) - w->deadline) & TICK_MASK;
    return diff != 0 && diff < (1u << 23);
}

/* The same decision with both times moved by the servo allowance */
static int expiry_certain(const way_t *w, double t_ns, uint32_t timeout)
{
    int decision = expired_at(w, t_ns);
    for (int a = -1; a <= 1; a += 2)
        for (int b = -1; b <= 1; b += 2) {
            way_t moved = *w;
            moved.deadline = (tick_of(w->first_ns + a * SLACK_NS) + timeout) & TICK_MASK;
            if (expired_at(&moved, t_ns + b * SLACK_NS) != decision) return 0;
        }
    return 1;
}

/* ----------------------------------------------------------------------------
 * Samples and histogram (section 22.5)
 * ------------------------------------------------------------------------- */
static void sample(int pair, uint64_t latency)
{
    const pair_cfg_t *c = &cfg[pair];
    int bin;
    double margin;
    samples[pair]++;
    sum[pair] += latency;
    if (latency < minimum[pair]) minimum[pair] = latency;
    if (latency > maximum[pair]) maximum[pair] = latency;
    if (latency < c->base) {
        bin = 1024;
        margin = (double)(c->base - latency) / 256.0;
    } else {
        uint64_t offset = (latency - c->base) >> c->shift;
        uint64_t width = 1ull << c->shift;
        uint64_t inside = (latency - c->base) & (width - 1);
        bin = offset >= 1024 ? 1025 : (int)offset;
        margin = (double)(inside < width - inside ? inside : width - inside) / 256.0;
        if (bin == 1025 && offset > 1024) margin = 1.0e9;
    }
    if (margin < bin_margin_ns) {
        bin_margin_ns = margin;
        bin_margin_latency_ns = (double)latency / 256.0;
    }
    bins[pair][bin]++;
}

/* ----------------------------------------------------------------------------
 * Table operations in lane order (sections 22.2 to 22.4)
 * ------------------------------------------------------------------------- */
/* An uncertain expiry matters only where it can change a hit or a refusal */
static void retire_rows(int lane, const int rows[2], double t_ns, int pair, int method,
                        uint64_t key, int ingress)
{
    int uncertain = 0;
    int used = 0;
    for (int b = 0; b < 2; b++)
        for (int w = 0; w < WAYS; w++) used += table[lane][b][rows[b]][w].valid;
    for (int b = 0; b < 2; b++)
        for (int w = 0; w < WAYS; w++) {
            way_t *e = &table[lane][b][rows[b]][w];
            if (!e->valid) continue;
            if (!expiry_certain(e, t_ns, cfg[e->pair].timeout)) {
                int matches = e->pair == pair && e->method == method && e->key == key;
                if ((!ingress && matches) || (ingress && used >= 2 * WAYS - 1)) uncertain = 1;
            }
            if (expired_at(e, t_ns)) {
                e->valid = 0;
                count[e->pair][ISL_CX_TIMEOUTS]++;
            }
        }
    ambiguous += uncertain;
}

/* Entries that may still hold a place: live, and not long expired */
static int lane_live(int lane, double t_ns)
{
    int n = 0;
    for (int b = 0; b < 2; b++)
        for (int r = 0; r < ROWS; r++)
            for (int w = 0; w < WAYS; w++) {
                const way_t *e = &table[lane][b][r][w];
                if (e->valid && ((tick_of(t_ns) - e->deadline) & TICK_MASK) >= (1u << 23)) n++;
                else if (e->valid && ((tick_of(t_ns) - e->deadline) & TICK_MASK) <= 3) n++;
            }
    return n;
}

static void operate(const isl_frame_t *f)
{
    int pair = role_pair[f->port];
    int ingress = role[f->port] == 1;
    const pair_cfg_t *c = &cfg[pair];
    uint64_t key;
    unsigned h0, h1;
    int rows[2], lane;

    if (c->method == 0) {
        if (!(f->hit && f->rtag)) {
            count[pair][ISL_CX_SKIPPED]++;
            return;
        }
        key = ((uint64_t)(f->handle & 0xFFF) << 16) | (uint64_t)(f->rseq & 0xFFFF);
    } else {
        if (!f->sig_valid) {
            count[pair][ISL_CX_SKIPPED]++;
            return;
        }
        key = f->sig;
    }
    h0 = crc16_66(pair, c->method, key, 0x1021u);
    h1 = crc16_66(pair, c->method, key, 0x8005u);
    rows[0] = (int)(h0 & 0x7F);
    rows[1] = (int)(h1 & 0x7F);
    lane = (pair_valid(0) && pair_valid(1)) ? pair : (int)((h1 >> 15) & 1u);

    retire_rows(lane, rows, f->last_ns, pair, c->method, key, ingress);
    if (!ingress) {
        for (int b = 0; b < 2; b++)
            for (int w = 0; w < WAYS; w++) {
                way_t *e = &table[lane][b][rows[b]][w];
                if (e->valid && e->pair == pair && e->method == c->method && e->key == key) {
                    uint64_t egress = ((uint64_t)floor(f->frame_ns * 256.0)) & TIME_MASK;
                    uint64_t latency = (egress - e->first) & TIME_MASK;
                    e->valid = 0;
                    count[pair][ISL_CX_HITS]++;
                    if (latency >> 47) count[pair][ISL_CX_NEGATIVE]++;
                    else sample(pair, latency);
                    return;
                }
            }
        count[pair][ISL_CX_MISSES]++;
        return;
    }
    {
        int live = lane_live(lane, f->last_ns);
        int free_ways[2] = {0, 0};
        int bank, way;
        if (live > peak_live) peak_live = live;
        if (live >= LANE_LIMIT) {
            count[pair][ISL_CX_REFUSED_LIMIT]++;
            return;
        }
        for (int b = 0; b < 2; b++)
            for (int w = 0; w < WAYS; w++) free_ways[b] += !table[lane][b][rows[b]][w].valid;
        if (free_ways[0] == 0 && free_ways[1] == 0) {
            count[pair][ISL_CX_REFUSED_FULL]++;
            return;
        }
        bank = free_ways[1] > free_ways[0] ? 1 : 0;
        for (way = 0; table[lane][bank][rows[bank]][way].valid; way++) {
        }
        {
            way_t *e = &table[lane][bank][rows[bank]][way];
            e->valid = 1;
            e->pair = pair;
            e->method = c->method;
            e->key = key;
            e->first = ((uint64_t)floor(f->frame_ns * 256.0)) & TIME_MASK;
            e->first_ns = f->frame_ns;
            e->deadline = (tick_of(f->frame_ns) + c->timeout) & TICK_MASK;
        }
        count[pair][ISL_CX_INSERTS]++;
    }
}

/* Every frame end of the store, then the scrubber up to end_ns */
int isl_corr_run(double end_ns)
{
    int operations = 0;
    settings_t given;
    memset(table, 0, sizeof table);
    memset(count, 0, sizeof count);
    memset(bins, 0, sizeof bins);
    memset(samples, 0, sizeof samples);
    memset(sum, 0, sizeof sum);
    memset(maximum, 0, sizeof maximum);
    for (int q = 0; q < PAIRS; q++) minimum[q] = TIME_MASK;
    bin_margin_ns = 1.0e9;
    ambiguous = 0;
    peak_live = 0;
    save_settings(&given);
    if (applied_total) load_settings(&reset_settings);
    isl_lane_build();
    for (int i = 0; i < isl_lane_count(); i++) {
        const isl_frame_t *f = isl_frame_at(isl_lane_at(i));
        int pair;
        /* Each frame end is judged wholly under the apply that its mPacket's
           START took in the receiver (section 22.7) */
        if (applied_total) {
            int k = applied_total;
            while (k > 0 && floor(f->first_ns) < applied[k - 1].key_ns) k--;
            load_settings(k ? &applied[k - 1] : &reset_settings);
        }
        pair = role_pair[f->port];
        if (!f->frame_end || f->check != ISL_CHECK_FCS) continue;
        if (role[f->port] != 1 && role[f->port] != 2) continue;
        if (!pair_valid(pair) || !cfg[pair].enable) continue;
        operate(f);
        operations++;
    }
    for (int l = 0; l < LANES; l++)
        for (int b = 0; b < 2; b++)
            for (int r = 0; r < ROWS; r++)
                for (int w = 0; w < WAYS; w++) {
                    way_t *e = &table[l][b][r][w];
                    if (!e->valid) continue;
                    if (expired_at(e, end_ns)) {
                        e->valid = 0;
                        count[e->pair][ISL_CX_TIMEOUTS]++;
                    } else {
                        count[e->pair][ISL_CX_OUTSTANDING]++;
                    }
                }
    load_settings(&given);
    return operations;
}

long long isl_corr_expect(int pair, int field)
{
    pair &= 1;
    if (field < 11) return (long long)count[pair][field];
    switch (field) {
    case ISL_CX_COUNT: return (long long)samples[pair];
    case ISL_CX_SUM: return (long long)sum[pair];
    case ISL_CX_MIN: return (long long)minimum[pair];
    case ISL_CX_MAX: return (long long)maximum[pair];
    default: return 0;
    }
}

int isl_corr_bin(int pair, int bin) { return (int)bins[pair & 1][bin]; }
double isl_corr_margin_ns(void) { return bin_margin_ns; }
double isl_corr_margin_latency_ns(void) { return bin_margin_latency_ns; }
int isl_corr_peak_live(void) { return peak_live; }
int isl_corr_ambiguous(void) { return ambiguous; }

/* ----------------------------------------------------------------------------
 * Hand-computed cases
 * ------------------------------------------------------------------------- */
int isl_corr_selftest(void)
{
    int bad = 0;
    way_t w;
    /* CRC-16 with zero start, 0x1021 (XMODEM) over 0x31..0x39 is 0x31C3 */
    {
        unsigned h = 0;
        const char *text = "123456789";
        for (int i = 0; i < 9; i++)
            for (int b = 7; b >= 0; b--) {
                unsigned feed = ((h >> 15) & 1u) ^ (((unsigned)text[i] >> b) & 1u);
                h = (h << 1) & 0xFFFFu;
                if (feed) h ^= 0x1021u;
            }
        if (h != 0x31C3u) {
            fprintf(stderr, "ERROR corr selftest: CRC-16 %04x\n", h);
            bad++;
        }
    }
    /* Inserted at 5,000 ns with TIMEOUT 2: deadline tick 6, expired from 7,168 ns */
    memset(&w, 0, sizeof w);
    w.deadline = tick_of(5000.0) + 2;
    if (expired_at(&w, 7167.0) || !expired_at(&w, 7168.0)) {
        fprintf(stderr, "ERROR corr selftest: expiry tick\n");
        bad++;
    }
    return bad;
}

/* =============================================================================
 * isl_frer_model.c : frame store, stream table and FRER model
 * ========================================================================== */

#include "isl_frer_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Model state
 * ------------------------------------------------------------------------- */
#define PORTS         4
#define STREAMS       4096
#define SID_ROWS      2560
#define SID_WAYS      4
#define MAX_OCTETS    16384
#define TPID0         0x8100
#define TPID1         0x88A8
#define RTAG_TYPE     0xF1C1
#define WINDOW        128
#define MAX_COMBOS    4096

static int verbose;
static int errors;

static isl_frame_t *frames;
static int          frame_total;
static int          frame_room;
static int         *lane;
static int          lane_total;

/* mPacket being built, and each port's open preemptable frame */
static isl_frame_t   building;
static uint8_t       octets[MAX_OCTETS];
static int           octet_count;
static uint8_t       context[PORTS][MAX_OCTETS];
static int           context_len[PORTS];
static int           context_open[PORTS];
static double        context_first[PORTS];

static void fail(const char *text)
{
    errors++;
    if (errors <= 20) fprintf(stderr, "ERROR frer model: %s\n", text);
}

int isl_anl_errors(void) { return errors; }

/* ----------------------------------------------------------------------------
 * CRC-32 of IEEE 802.3, reflected
 * ------------------------------------------------------------------------- */
unsigned isl_anl_crc32(unsigned crc, long long chunk, int count)
{
    uint32_t c = ~crc;
    for (int i = 0; i < count; i++) {
        c ^= (uint32_t)((unsigned long long)chunk >> (8 * i)) & 0xFFu;
        for (int b = 0; b < 8; b++) c = (c >> 1) ^ ((c & 1u) ? 0xEDB88320u : 0u);
    }
    return ~c;
}

/* CRC-64/XZ, the frame signature */
static uint64_t crc64_xz(const uint8_t *data, int length)
{
    uint64_t c = ~0ull;
    for (int i = 0; i < length; i++) {
        c ^= data[i];
        for (int b = 0; b < 8; b++) c = (c >> 1) ^ ((c & 1u) ? 0xC96C5795D7870F42ull : 0ull);
    }
    return ~c;
}

/* ----------------------------------------------------------------------------
 * Stream table mirror
 * ------------------------------------------------------------------------- */
typedef struct {
    int      valid;
    int      port;
    int      method;
    uint32_t key[3];
    int      handle;
} sid_entry_t;

static sid_entry_t sid[2][SID_ROWS][SID_WAYS];
static int         sid_slot_result;
static int         move_from;
static int         move_to;

static unsigned crc16_key(int port, int method, const uint32_t key[3], unsigned poly)
{
    unsigned h = 0;
    for (int i = 99; i >= 0; i--) {
        unsigned bit;
        if (i >= 98) bit = ((unsigned)port >> (i - 98)) & 1u;
        else if (i >= 96) bit = ((unsigned)method >> (i - 96)) & 1u;
        else bit = (key[i / 32] >> (i % 32)) & 1u;
        unsigned feed = ((h >> 15) & 1u) ^ bit;
        h = (h << 1) & 0xFFFFu;
        if (feed) h ^= poly;
    }
    return h;
}

static void sid_rows_of(int port, int method, const uint32_t key[3], int rows[2])
{
    rows[0] = (int)((crc16_key(port, method, key, 0x1021u) * 5u) >> 7);
    rows[1] = (int)((crc16_key(port, method, key, 0x8005u) * 5u) >> 7);
}

static int slot_value(int bank, int row, int way)
{
    return (way & 3) | ((bank & 1) << 4) | ((row & 0xFFF) << 16);
}

static int entry_matches(const sid_entry_t *e, int port, int method, const uint32_t key[3])
{
    return e->valid && e->port == port && e->method == method && e->key[0] == key[0] &&
           e->key[1] == key[1] && e->key[2] == key[2];
}

/* First match in the order bank 0 ways 0 to 3, bank 1 ways 0 to 3 */
static int sid_find(int port, int method, const uint32_t key[3], int *bank, int *way,
                    const int rows[2])
{
    for (int b = 0; b < 2; b++)
        for (int w = 0; w < SID_WAYS; w++)
            if (entry_matches(&sid[b][rows[b]][w], port, method, key)) {
                *bank = b;
                *way = w;
                return 1;
            }
    return 0;
}

int isl_sid_rows(int port, int method, unsigned k0, unsigned k1, unsigned k2)
{
    uint32_t key[3] = {k0, k1, k2};
    int rows[2];
    sid_rows_of(port, method, key, rows);
    return rows[0] | (rows[1] << 16);
}

static int free_ways(int bank, int row)
{
    int n = 0;
    for (int w = 0; w < SID_WAYS; w++) n += !sid[bank][row][w].valid;
    return n;
}

/* STATUS bits the insert gives: DONE 0x2, FULL 0x4, EXISTS 0x8, FOUND 0x20 */
int isl_sid_insert(int port, int method, unsigned k0, unsigned k1, unsigned k2, int handle)
{
    uint32_t key[3] = {k0, k1, k2};
    int rows[2], bank, way, free0, free1;
    sid_rows_of(port, method, key, rows);
    if (sid_find(port, method, key, &bank, &way, rows)) {
        sid[bank][rows[bank]][way].handle = handle & 0xFFF;
        sid_slot_result = slot_value(bank, rows[bank], way);
        return 0x2 | 0x8 | 0x20;
    }
    free0 = free_ways(0, rows[0]);
    free1 = free_ways(1, rows[1]);
    if (free1 > free0) bank = 1;
    else if (free0 > 0) bank = 0;
    else return 0x2 | 0x4;
    for (way = 0; way < SID_WAYS && sid[bank][rows[bank]][way].valid; way++) {
    }
    sid[bank][rows[bank]][way].valid = 1;
    sid[bank][rows[bank]][way].port = port;
    sid[bank][rows[bank]][way].method = method;
    memcpy(sid[bank][rows[bank]][way].key, key, sizeof key);
    sid[bank][rows[bank]][way].handle = handle & 0xFFF;
    sid_slot_result = slot_value(bank, rows[bank], way);
    return 0x2 | 0x20;
}

int isl_sid_last_slot(void) { return sid_slot_result; }

/* One move that frees a way in either bucket of a refused key */
int isl_sid_plan_move(int port, int method, unsigned k0, unsigned k1, unsigned k2)
{
    uint32_t key[3] = {k0, k1, k2};
    int rows[2];
    sid_rows_of(port, method, key, rows);
    for (int b = 0; b < 2; b++)
        for (int w = 0; w < SID_WAYS; w++) {
            const sid_entry_t *e = &sid[b][rows[b]][w];
            int other[2];
            sid_rows_of(e->port, e->method, e->key, other);
            if (other[b] != rows[b]) continue;
            for (int v = 0; v < SID_WAYS; v++)
                if (!sid[1 - b][other[1 - b]][v].valid) {
                    move_from = slot_value(b, rows[b], w);
                    move_to = slot_value(1 - b, other[1 - b], v);
                    return 1;
                }
        }
    return 0;
}

int isl_sid_move_from(void) { return move_from; }
int isl_sid_move_to(void) { return move_to; }

/* Words of a slot: 0 to 2 key, 3 KEY_CTRL form, 4 handle */
unsigned isl_sid_slot_word(int slot, int word)
{
    const sid_entry_t *e = &sid[(slot >> 4) & 1][(slot >> 16) & 0xFFF][slot & 3];
    if (word < 3) return e->key[word];
    if (word == 3) return (unsigned)(e->method | (e->port << 4) | (e->valid << 8));
    return (unsigned)e->handle;
}

void isl_sid_write_slot(int slot, int valid, int port, int method, unsigned k0, unsigned k1,
                        unsigned k2, int handle)
{
    sid_entry_t *e = &sid[(slot >> 4) & 1][(slot >> 16) & 0xFFF][slot & 3];
    e->valid = valid;
    e->port = port;
    e->method = method;
    e->key[0] = k0;
    e->key[1] = k1;
    e->key[2] = k2;
    e->handle = handle & 0xFFF;
}

int isl_sid_lookup(int port, int method, unsigned k0, unsigned k1, unsigned k2)
{
    uint32_t key[3] = {k0, k1, k2};
    int rows[2], bank, way;
    sid_rows_of(port, method, key, rows);
    if (!sid_find(port, method, key, &bank, &way, rows)) return 0;
    return 0x1000 | sid[bank][rows[bank]][way].handle;
}

int isl_sid_live(void)
{
    int n = 0;
    for (int b = 0; b < 2; b++)
        for (int r = 0; r < SID_ROWS; r++)
            for (int w = 0; w < SID_WAYS; w++) n += sid[b][r][w].valid;
    return n;
}

/* ----------------------------------------------------------------------------
 * Frame store and header parsing
 * ------------------------------------------------------------------------- */
static int pcp_class[8] = {0, 1, 2, 3, 4, 5, 6, 7};

void isl_anl_reset(int verbose_level)
{
    verbose = verbose_level;
    errors = 0;
    free(frames);
    free(lane);
    frames = NULL;
    lane = NULL;
    frame_total = frame_room = lane_total = 0;
    memset(sid, 0, sizeof sid);
    memset(context_open, 0, sizeof context_open);
    memset(context_len, 0, sizeof context_len);
}

int isl_frame_count(void) { return frame_total; }
const isl_frame_t *isl_frame_at(int index) { return &frames[index]; }

void isl_frame_begin(int port, double first_ns, double last_ns, int kind, int check)
{
    memset(&building, 0, sizeof building);
    building.port = port;
    building.kind = kind;
    building.check = check;
    building.first_ns = first_ns;
    building.last_ns = last_ns;
    building.verdict = -1;
    octet_count = 0;
}

void isl_frame_octets(long long chunk, int count)
{
    for (int i = 0; i < count && octet_count < MAX_OCTETS; i++)
        octets[octet_count++] = (uint8_t)((unsigned long long)chunk >> (8 * i));
}

static int field16(const uint8_t *data, int length, int at)
{
    if (at + 2 > length) return -1;
    return (data[at] << 8) | data[at + 1];
}

/* Headers of the frame data released so far (section 14.2.3) */
static void parse(isl_frame_t *f, const uint8_t *data, int length)
{
    int at = 12;
    int type = field16(data, length, at);
    f->tclass = 0;
    if ((type == TPID0 || type == TPID1) && length >= 16) {
        f->tagged = 1;
        f->pcp = data[14] >> 5;
        f->vid = ((data[14] & 0x0F) << 8) | data[15];
        f->tclass = pcp_class[f->pcp];
        at = 16;
        type = field16(data, length, at);
        if ((type == TPID0 || type == TPID1) && length >= 20) {
            at = 20;
            type = field16(data, length, at);
        }
    }
    if (type == RTAG_TYPE && at + 6 <= length) {
        f->rtag = 1;
        f->rseq = field16(data, length, at + 4);
    }
    if (f->tagged) {
        int found = isl_sid_lookup(f->port, 0, (unsigned)f->vid, 0, 0);
        f->hit = (found >> 12) & 1;
        f->handle = found & 0xFFF;
    }
    f->sig_valid = length >= 64;
    f->sig = f->sig_valid ? crc64_xz(data, 64) : 0;
}

int isl_frame_end(void)
{
    isl_frame_t *f = &building;
    int p = f->port;
    f->wirelen = octet_count;
    f->frame_ns = f->first_ns;
    switch (f->kind) {
    case ISL_MP_START:
    case ISL_MP_CONT: {
        int keep = octet_count;

        /* A continuation with no open frame never completes one (section 17.10) */
        if (f->kind == ISL_MP_CONT && !context_open[p]) {
            parse(f, octets, octet_count);
            break;
        }
        if (f->kind == ISL_MP_START) {
            context_len[p] = 0;
            context_first[p] = f->first_ns;
            context_open[p] = 1;
        }
        if (f->check == ISL_CHECK_MCRC) keep -= 4;
        if (keep < 0) keep = 0;
        for (int i = 0; i < keep && context_len[p] < MAX_OCTETS; i++)
            context[p][context_len[p]++] = octets[i];
        f->frame_ns = context_first[p];
        parse(f, context[p], context_len[p]);
        if (f->check != ISL_CHECK_MCRC) {
            f->frame_end = 1;
            context_open[p] = 0;
        }
        break;
    }
    default:
        f->frame_end = 1;
        parse(f, octets, octet_count);
        break;
    }
    if (frame_total == frame_room) {
        frame_room = frame_room ? 2 * frame_room : 4096;
        frames = realloc(frames, sizeof *frames * (size_t)frame_room);
    }
    frames[frame_total] = *f;
    return frame_total++;
}

/* An mPacket cut by a port reset: closed as truncated (CHECK 3), and with no
 * tracker result it completes no frame (section 17.10) */
void isl_frame_truncate(int index, double last_ns)
{
    if (index < 0 || index >= frame_total) return;
    frames[index].check = 3;
    frames[index].frame_end = 0;
    frames[index].last_ns = last_ns;
}

/* A port reset closes the port's open preemptable frame */
void isl_frame_port_reset(int port)
{
    context_open[port & 3] = 0;
}

int isl_frame_handle(int index)
{
    return frames[index].hit ? frames[index].handle : -1;
}

int isl_frame_class(int index) { return frames[index].tclass; }
double isl_frame_time(int index) { return frames[index].last_ns; }

/* ----------------------------------------------------------------------------
 * Lane order
 * ------------------------------------------------------------------------- */
static int lane_compare(const void *a, const void *b)
{
    const isl_frame_t *x = &frames[*(const int *)a];
    const isl_frame_t *y = &frames[*(const int *)b];
    if (x->last_ns != y->last_ns) return x->last_ns < y->last_ns ? -1 : 1;
    if (x->port != y->port) return x->port - y->port;
    return *(const int *)a - *(const int *)b;
}

void isl_lane_build(void)
{
    free(lane);
    lane = malloc(sizeof *lane * (size_t)(frame_total + 1));
    for (int i = 0; i < frame_total; i++) lane[i] = i;
    lane_total = frame_total;
    qsort(lane, (size_t)lane_total, sizeof *lane, lane_compare);
}

int isl_lane_count(void) { return lane_total; }
int isl_lane_at(int position) { return lane[position]; }

/* ----------------------------------------------------------------------------
 * Recovery (section 20.3)
 * ------------------------------------------------------------------------- */
typedef struct {
    uint16_t seq;
    uint64_t hist[2];
    int      take_any;
    int      fill;
    uint64_t last;
    uint32_t timeout;
    uint64_t counter[8];
    uint64_t copy[8];
    uint64_t updated;
} stream_t;

typedef struct {
    int    stream;
    double low_ns;
    double high_ns;
} clear_t;

static uint32_t global_tmo = 0x001DCD65u;
static uint32_t stream_tmo[STREAMS];
static clear_t *clears;
static int      clear_total;
static int      key_valid;
static uint64_t snap_key;

/* Results per stream: one row per candidate order of its clears */
static stream_t *result[STREAMS];
static int       result_count[STREAMS];

void isl_frer_global_tmo(int units) { global_tmo = (uint32_t)units; }
void isl_frer_stream_tmo(int stream, int units) { stream_tmo[stream & 0xFFF] = (uint32_t)units; }

void isl_frer_clear(int stream, double low_ns, double high_ns)
{
    clears = realloc(clears, sizeof *clears * (size_t)(clear_total + 1));
    clears[clear_total].stream = stream & 0xFFF;
    clears[clear_total].low_ns = low_ns;
    clears[clear_total].high_ns = high_ns;
    clear_total++;
}

void isl_frer_snap_key(long long key_ns)
{
    key_valid = 1;
    snap_key = (uint64_t)key_ns;
}

static int hist_bit(const stream_t *s, int i) { return (int)((s->hist[i >> 6] >> (i & 63)) & 1u); }

static void hist_set(stream_t *s, int i) { s->hist[i >> 6] |= 1ull << (i & 63); }

static void clear_stream(stream_t *s)
{
    uint32_t keep = s->timeout;
    memset(s, 0, sizeof *s);
    s->take_any = 1;
    s->timeout = keep;
}

/* One counted frame end; returns the verdict, or -1 when only counted */
static int frame_step(stream_t *s, const isl_frame_t *f)
{
    uint64_t t = (uint64_t)floor(f->last_ns);
    int verdict = -1;

    if (key_valid && t >= snap_key && s->updated < snap_key)
        memcpy(s->copy, s->counter, sizeof s->copy);

    if (f->rtag && f->check == ISL_CHECK_FCS) {
        uint32_t tmo = s->timeout ? s->timeout : global_tmo;
        int d = (int16_t)(uint16_t)(f->rseq - s->seq);
        verdict = 0;
        if (!s->take_any && tmo != 0 && t - s->last >= (uint64_t)tmo * 1024u) {
            s->counter[5]++;
            s->take_any = 1;
        }
        if (s->take_any) {
            s->counter[0]++;
            s->last = t;
            s->seq = (uint16_t)f->rseq;
            s->hist[0] = 1;
            s->hist[1] = 0;
            s->fill = 1;
            s->take_any = 0;
        } else if (d >= WINDOW || d <= -WINDOW) {
            s->counter[4]++;
            verdict = 0x8;
        } else if (d == 0 || (d < 0 && hist_bit(s, -d))) {
            s->counter[1]++;
            verdict = 0x1;
        } else if (d < 0) {
            s->counter[0]++;
            s->counter[3]++;
            s->last = t;
            hist_set(s, -d);
            verdict = 0x4;
        } else {
            int lost = 0;
            for (int i = WINDOW - d; i < WINDOW; i++)
                if (!hist_bit(s, i) && i < s->fill) lost++;
            if (d >= 64) {
                s->hist[1] = s->hist[0] << (d - 64);
                s->hist[0] = 0;
            } else {
                s->hist[1] = (s->hist[1] << d) | (d ? s->hist[0] >> (64 - d) : 0);
                s->hist[0] <<= d;
            }
            s->hist[0] |= 1;
            s->seq = (uint16_t)f->rseq;
            s->fill = s->fill + d > WINDOW ? WINDOW : s->fill + d;
            s->counter[0]++;
            s->counter[2] += (uint64_t)lost;
            s->last = t;
            if (lost) verdict = 0x2;
        }
    }
    s->counter[6]++;
    s->counter[7] += (uint64_t)f->wirelen;
    s->updated = t;
    return verdict;
}

/* Stream frame ends of one stream in lane order */
static int *stream_frames;
static int  stream_frame_total;

static void run_one(int stream, const int *split, const int *which, int clears_here,
                    stream_t *out, int set_verdicts)
{
    stream_t s;
    int next = 0;
    memset(&s, 0, sizeof s);
    clear_stream(&s);
    s.timeout = stream_tmo[stream];
    for (int k = 0; k <= stream_frame_total; k++) {
        while (next < clears_here && split[next] == k) {
            clear_stream(&s);
            next++;
        }
        if (k == stream_frame_total) break;
        {
            isl_frame_t *f = &frames[stream_frames[k]];
            int verdict = frame_step(&s, f);
            if (set_verdicts) f->verdict = verdict;
        }
    }
    (void)which;
    *out = s;
}

int isl_frer_run(void)
{
    int analyzed = 0;
    isl_lane_build();
    stream_frames = malloc(sizeof *stream_frames * (size_t)(frame_total + 1));
    for (int stream = 0; stream < STREAMS; stream++) {
        int index[64];
        int low[64], high[64], split[64];
        int clears_here = 0;
        int combos = 1;
        stream_frame_total = 0;
        for (int i = 0; i < lane_total; i++) {
            const isl_frame_t *f = &frames[lane[i]];
            if (f->frame_end && f->hit && f->handle == stream) stream_frames[stream_frame_total++] = lane[i];
        }
        for (int c = 0; c < clear_total && clears_here < 64; c++)
            if (clears[c].stream == stream) index[clears_here++] = c;
        free(result[stream]);
        result[stream] = NULL;
        result_count[stream] = 0;
        if (stream_frame_total == 0 && clears_here == 0 && stream_tmo[stream] == 0) continue;

        /* Each clear falls between the frames ending before its window and those after */
        for (int c = 0; c < clears_here; c++) {
            low[c] = high[c] = 0;
            for (int k = 0; k < stream_frame_total; k++) {
                double t = frames[stream_frames[k]].last_ns;
                if (t < clears[index[c]].low_ns) low[c] = k + 1;
                if (t < clears[index[c]].high_ns) high[c] = k + 1;
            }
            if (combos * (high[c] - low[c] + 1) > MAX_COMBOS) {
                fail("too many clear positions");
                high[c] = low[c];
            }
            combos *= high[c] - low[c] + 1;
        }
        result[stream] = malloc(sizeof(stream_t) * (size_t)combos);
        result_count[stream] = combos;
        for (int n = 0; n < combos; n++) {
            int rest = n;
            for (int c = 0; c < clears_here; c++) {
                int span = high[c] - low[c] + 1;
                split[c] = low[c] + rest % span;
                rest /= span;
            }
            /* Clears in their own order, a later one never ahead of an earlier one */
            for (int c = 1; c < clears_here; c++)
                if (split[c] < split[c - 1]) split[c] = split[c - 1];
            run_one(stream, split, index, clears_here, &result[stream][n], n == 0);
        }
        for (int k = 0; k < stream_frame_total; k++)
            analyzed += frames[stream_frames[k]].verdict >= 0;
    }
    free(stream_frames);
    stream_frames = NULL;
    if (verbose) fprintf(stderr, "frer model: %d frames, %d analyzed\n", frame_total, analyzed);
    return analyzed;
}

int isl_frer_candidates(int stream) { return result_count[stream & 0xFFF]; }

long long isl_frer_expect(int stream, int snap, int candidate, int field)
{
    const stream_t *s;
    int use_copy;
    stream &= 0xFFF;
    if (candidate >= result_count[stream]) {
        stream_t fresh;
        memset(&fresh, 0, sizeof fresh);
        clear_stream(&fresh);
        fresh.timeout = stream_tmo[stream];
        if (field == ISL_FX_TAKE_ANY) return 1;
        if (field == ISL_FX_TIMEOUT) return fresh.timeout;
        return 0;
    }
    s = &result[stream][candidate];
    use_copy = snap && key_valid && s->updated >= snap_key;
    if (field < 8) return (long long)(use_copy ? s->copy[field] : s->counter[field]);
    switch (field) {
    case ISL_FX_SEQ: return s->seq;
    case ISL_FX_TAKE_ANY: return s->take_any;
    case ISL_FX_FILL: return s->fill;
    case ISL_FX_HIST + 0: return (long long)(s->hist[0] & 0xFFFFFFFFu);
    case ISL_FX_HIST + 1: return (long long)(s->hist[0] >> 32);
    case ISL_FX_HIST + 2: return (long long)(s->hist[1] & 0xFFFFFFFFu);
    case ISL_FX_HIST + 3: return (long long)(s->hist[1] >> 32);
    case ISL_FX_LAST: return (long long)s->last;
    case ISL_FX_UPDATED: return (long long)s->updated;
    case ISL_FX_TIMEOUT: return s->timeout;
    default: return 0;
    }
}

int isl_frer_verdict(int index) { return frames[index].verdict; }

/* First frame end in lane order at or after a time whose verdict has a bit of mask */
int isl_frer_next_verdict(double after_ns, int mask)
{
    for (int i = 0; i < lane_total; i++) {
        const isl_frame_t *f = &frames[lane[i]];
        if (f->last_ns >= after_ns && f->verdict > 0 && (f->verdict & mask)) return lane[i];
    }
    return -1;
}

/* Frame end nearest a time, within tol_ns, whose verdict has a bit of mask */
int isl_frer_verdict_near(double t_ns, double tol_ns, int mask)
{
    int best = -1;
    for (int i = 0; i < lane_total; i++) {
        const isl_frame_t *f = &frames[lane[i]];
        if (f->verdict <= 0 || !(f->verdict & mask) || fabs(f->last_ns - t_ns) > tol_ns) continue;
        if (best < 0 || fabs(f->last_ns - t_ns) < fabs(frames[best].last_ns - t_ns)) best = lane[i];
    }
    return best;
}

/* Frame ends with a verdict bit of mask whose time lies in [from_ns, to_ns) */
int isl_frer_verdict_count(double from_ns, double to_ns, int mask)
{
    int count = 0;
    for (int i = 0; i < lane_total; i++) {
        const isl_frame_t *f = &frames[lane[i]];
        if (f->verdict > 0 && (f->verdict & mask) && f->last_ns >= from_ns && f->last_ns < to_ns)
            count++;
    }
    return count;
}

int isl_frame_port(int index) { return frames[index].port; }

/* ----------------------------------------------------------------------------
 * Hand-computed cases
 * ------------------------------------------------------------------------- */
static isl_frame_t case_frame(int seq, double t)
{
    isl_frame_t f;
    memset(&f, 0, sizeof f);
    f.rtag = 1;
    f.rseq = seq;
    f.check = ISL_CHECK_FCS;
    f.last_ns = t;
    f.wirelen = 64;
    f.frame_end = 1;
    return f;
}

int isl_frer_selftest(void)
{
    stream_t s;
    isl_frame_t f;
    int bad = 0;
    static const int seqs[] = {65530, 65531, 65533, 2, 65532, 65532, 200, 1};
    static const int verdicts[] = {0, 0, 0, 0, 4, 1, 8, 4};
    uint8_t check[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
    memset(&s, 0, sizeof s);
    clear_stream(&s);
    global_tmo = 0;
    key_valid = 0;
    /* Wrap: 65533 to 2 advances by 5, and the skipped numbers count only when they leave */
    for (int i = 0; i < 8; i++) {
        int v;
        f = case_frame(seqs[i], 100.0 * i);
        v = frame_step(&s, &f);
        if (v != verdicts[i]) {
            fprintf(stderr, "ERROR frer selftest: frame %d seq %d verdict %d, expected %d\n", i,
                    seqs[i], v, verdicts[i]);
            bad++;
        }
    }
    /* Passed 65530, 65531, 65533, 2, 65532, 1; duplicate 65532; rogue 200 */
    if (s.counter[0] != 6 || s.counter[1] != 1 || s.counter[4] != 1 || s.counter[3] != 2 ||
        s.counter[2] != 0 || s.fill != 9 || s.seq != 2) {
        fprintf(stderr, "ERROR frer selftest: counts %llu %llu %llu %llu %llu fill %d seq %u\n",
                (unsigned long long)s.counter[0], (unsigned long long)s.counter[1],
                (unsigned long long)s.counter[2], (unsigned long long)s.counter[3],
                (unsigned long long)s.counter[4], s.fill, s.seq);
        bad++;
    }
    /* Advance by 127: 65534, 65535 and 0 leave unseen inside the fill */
    f = case_frame(129, 1000.0);
    if (frame_step(&s, &f) != 2 || s.counter[2] != 3) {
        fprintf(stderr, "ERROR frer selftest: LOST %llu after the advance, expected 3\n",
                (unsigned long long)s.counter[2]);
        bad++;
    }
    if (crc64_xz(check, 9) != 0x995DC9BBDF1939FAull) {
        fprintf(stderr, "ERROR frer selftest: CRC-64/XZ check value\n");
        bad++;
    }
    global_tmo = 0x001DCD65u;
    return bad;
}

/* =============================================================================
 * frer_model.c : FRER vector recovery reference model
 * ============================================================================= */

#include <stdint.h>
#include <string.h>

#define STREAMS     4096
#define WINDOW      128
#define COUNTS      8
#define TMO_UNIT_NS 1024u
#define TMO_RESET   1953125u

enum { PASSED, DUPLICATE, LOST, OUT_OF_ORDER, ROGUE, RESETS, FRAMES, OCTETS };

/* Verdict bits of an event's FRER field */
#define FK_DUPLICATE    1
#define FK_LOST         2
#define FK_OUT_OF_ORDER 4
#define FK_ROGUE        8

typedef struct {
    uint16_t rec_seq;
    uint8_t  seen[WINDOW];  /* seen[i]: sequence number rec_seq - i received */
    int      take_any;
    int      fill;          /* positions at or after the take-any frame */
    uint64_t last_ns;
    uint32_t timeout;
    uint64_t live[COUNTS];
    uint64_t snap[COUNTS];
    uint64_t updated_ns;
} stream_t;

static stream_t streams[STREAMS];
static uint32_t global_timeout = TMO_RESET;
static int      key_valid;
static uint64_t key_ns;

static void clear_stream(stream_t *s, int keep_timeout)
{
    uint32_t timeout = s->timeout;
    memset(s, 0, sizeof(*s));
    s->take_any = 1;
    if (keep_timeout)
        s->timeout = timeout;
}

void frer_model_reset(void)
{
    for (int h = 0; h < STREAMS; h++)
        clear_stream(&streams[h], 0);
    global_timeout = TMO_RESET;
    key_valid = 0;
    key_ns = 0;
}

void frer_model_global_timeout(unsigned int value) { global_timeout = value; }

void frer_model_key(uint64_t key)
{
    key_valid = 1;
    key_ns = key;
}

void frer_model_clear(int handle) { clear_stream(&streams[handle & 0xFFF], 1); }

void frer_model_set_timeout(int handle, unsigned int value)
{
    streams[handle & 0xFFF].timeout = value;
}

/* Counters, with the snapshot copy taken before the update */
static void count(stream_t *s, uint64_t inc[COUNTS], int wirelen, uint64_t time_ns)
{
    inc[FRAMES] = 1;
    inc[OCTETS] = (uint64_t)wirelen;
    if (key_valid && s->updated_ns < key_ns && time_ns >= key_ns)
        memcpy(s->snap, s->live, sizeof(s->live));
    for (int k = 0; k < COUNTS; k++)
        s->live[k] += inc[k];
    s->updated_ns = time_ns;
}

/* A frame end with a handle that is not analyzed: no R-TAG or FCS not good */
void frer_model_tally(int handle, int wirelen, uint64_t time_ns)
{
    uint64_t inc[COUNTS] = {0};
    count(&streams[handle & 0xFFF], inc, wirelen, time_ns);
}

/* One frame end with an R-TAG and a good FCS; returns the verdict bits */
int frer_model_frame(int handle, int seq, int wirelen, uint64_t time_ns)
{
    stream_t *s = &streams[handle & 0xFFF];
    uint64_t inc[COUNTS] = {0};
    int verdict = 0;
    uint16_t sn = (uint16_t)seq;

    /* Reset timeout, judged on arrival */
    uint32_t timeout = s->timeout ? s->timeout : global_timeout;
    if (!s->take_any && timeout != 0 &&
        time_ns - s->last_ns >= (uint64_t)timeout * TMO_UNIT_NS) {
        s->take_any = 1;
        inc[RESETS] = 1;
    }

    if (s->take_any) {
        s->take_any = 0;
        s->rec_seq = sn;
        memset(s->seen, 0, sizeof(s->seen));
        s->seen[0] = 1;
        s->fill = 1;
        s->last_ns = time_ns;
        inc[PASSED] = 1;
    } else {
        int delta = (int16_t)(uint16_t)(sn - s->rec_seq);
        if (delta >= WINDOW || delta <= -WINDOW) {
            inc[ROGUE] = 1;
            verdict |= FK_ROGUE;
        } else if (delta <= 0) {
            if (s->seen[-delta]) {
                inc[DUPLICATE] = 1;
                verdict |= FK_DUPLICATE;
            } else {
                s->seen[-delta] = 1;
                inc[OUT_OF_ORDER] = 1;
                inc[PASSED] = 1;
                verdict |= FK_OUT_OF_ORDER;
                s->last_ns = time_ns;
            }
        } else {
            /* Advance one sequence number at a time */
            for (int step = 0; step < delta; step++) {
                if (!s->seen[WINDOW - 1] && s->fill >= WINDOW)
                    inc[LOST]++;
                memmove(&s->seen[1], &s->seen[0], WINDOW - 1);
                s->seen[0] = 0;
                if (s->fill < WINDOW)
                    s->fill++;
            }
            s->seen[0] = 1;
            s->rec_seq = sn;
            s->last_ns = time_ns;
            inc[PASSED] = 1;
            if (inc[LOST])
                verdict |= FK_LOST;
        }
    }

    count(s, inc, wirelen, time_ns);
    return verdict;
}

/* Counter k as a READ command returns it */
uint64_t frer_model_count(int handle, int snapshot, int k)
{
    stream_t *s = &streams[handle & 0xFFF];
    if (snapshot && key_valid && s->updated_ns >= key_ns)
        return s->snap[k];
    return s->live[k];
}

uint64_t frer_model_updated(int handle) { return streams[handle & 0xFFF].updated_ns; }

void frer_model_state(int handle, int *rec_seq, int *take_any, int *fill, uint64_t *last_ns,
                      unsigned int *timeout, uint64_t *history_lo, uint64_t *history_hi)
{
    stream_t *s = &streams[handle & 0xFFF];
    *rec_seq = s->rec_seq;
    *take_any = s->take_any;
    *fill = s->fill;
    *last_ns = s->last_ns;
    *timeout = s->timeout;
    *history_lo = 0;
    *history_hi = 0;
    for (int i = 0; i < 64; i++) {
        *history_lo |= (uint64_t)s->seen[i] << i;
        *history_hi |= (uint64_t)s->seen[64 + i] << i;
    }
}

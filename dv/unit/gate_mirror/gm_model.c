/* =============================================================================
 * gm_model.c : gate list reference model
 * =============================================================================
 */
#include <stdint.h>
#include <string.h>

#define ENTRIES   1024
#define NEVER     0xFFFFFFFFull
#define MIN_IVL   64
#define MAX_ERAS  64
#define MAX_STEPS 64
#define INF       INT64_MAX

typedef struct {
    int      len;
    uint8_t  gates[ENTRIES];
    uint32_t ivl[ENTRIES];
    uint64_t start[ENTRIES];
    uint64_t cycle;
    uint64_t ext;
    int      err;
    int      first_valid[8];
    uint64_t first_close[8];
} list_t;

/* An era runs one list from its activation on; the next era's change
   shapes its last cycle */
typedef struct {
    int     idle;
    list_t  list;
    int64_t anchor;
    int64_t act;
    int     armed_next;
    int64_t e, sf, lim;
    int     final;
} era_t;

static list_t  admin;
static era_t   eras[MAX_ERAS];
static int     n_eras;
static int64_t step_ts[MAX_STEPS];
static int64_t step_off[MAX_STEPS];
static int     n_steps;
static int64_t reload_at[4 * MAX_STEPS];
static int     n_reloads;

static int64_t floor_mod(int64_t a, int64_t m) {
    int64_t r = a % m;
    return r < 0 ? r + m : r;
}

static int64_t offset_at(int64_t t) {
    int64_t off = 0;
    for (int i = 0; i < n_steps; i++)
        if (t >= step_ts[i]) off = step_off[i];
    return off;
}

static int era_at(int64_t t) {
    int e = 0;
    for (int i = 0; i < n_eras; i++)
        if (eras[i].act <= t) e = i;
    return e;
}

void gm_init(void) {
    memset(&admin, 0, sizeof(admin));
    memset(eras, 0, sizeof(eras));
    eras[0].idle = 1;
    eras[0].act  = INT64_MIN;
    n_eras    = 1;
    n_steps   = 0;
    n_reloads = 0;
}

void gm_entry(int k, int gates, int ivl) {
    admin.gates[k] = (uint8_t)gates;
    admin.ivl[k]   = (uint32_t)ivl;
}

/* Start phases, first closes and the interval rules of a list */
static void build(list_t *l) {
    uint64_t sum = 0;
    l->err = 0;
    for (int c = 0; c < 8; c++) l->first_valid[c] = 0;
    for (int k = 0; k < l->len; k++) {
        l->start[k] = sum;
        int eff = sum < l->cycle;
        if (eff)
            for (int c = 0; c < 8; c++)
                if (!((l->gates[k] >> c) & 1) && !l->first_valid[c]) {
                    l->first_valid[c] = 1;
                    l->first_close[c] = sum;
                }
        sum += l->ivl[k];
        if (eff) {
            uint64_t end = (k == l->len - 1) ? l->cycle : (sum < l->cycle ? sum : l->cycle);
            if (end < l->start[k] + MIN_IVL) l->err = 1;
        }
    }
}

/* Time from the start of entry k to the next close of class c, or NEVER */
static uint64_t close_dist(const list_t *l, int k, int c) {
    if (!((l->gates[k] >> c) & 1)) return 0;
    for (int j = k + 1; j < l->len && l->start[j] < l->cycle; j++)
        if (!((l->gates[j] >> c) & 1)) {
            uint64_t d = l->start[j] - l->start[k];
            return d >= NEVER ? NEVER : d;
        }
    if (!l->first_valid[c]) return NEVER;
    uint64_t d = l->cycle - l->start[k] + l->first_close[c];
    return d >= NEVER ? NEVER : d;
}

static int find_entry(const list_t *l, uint64_t key) {
    int k = 0;
    for (int j = 0; j < l->len; j++)
        if (l->start[j] <= key) k = j;
    return k;
}

/* Era, entry and phase at monotonic ns t */
static int locate(int64_t t, int *era_out, int *k_out, int64_t *phase_out) {
    int e = era_at(t);
    era_t *r = &eras[e];
    *era_out = e;
    if (r->idle) return 0;
    int64_t p = t + offset_at(t);
    int64_t phase;
    uint64_t key;
    if (r->armed_next && r->final && p >= r->sf) {
        phase = p - r->sf;
        key = (uint64_t)phase < r->list.cycle ? (uint64_t)phase : r->list.cycle - 1;
    } else {
        phase = floor_mod(p - r->anchor, (int64_t)r->list.cycle);
        key = (uint64_t)phase;
    }
    *k_out = find_entry(&r->list, key);
    *phase_out = phase;
    return 1;
}

int gm_gates(int64_t t) {
    int e, k;
    int64_t ph;
    if (!locate(t, &e, &k, &ph)) return 0xFF;
    return eras[e].list.gates[k];
}

int gm_idle(int64_t t) {
    return eras[era_at(t)].idle;
}

int gm_list_err(int64_t t) {
    era_t *r = &eras[era_at(t)];
    return r->idle ? 0 : r->list.err;
}

/* Any step, change or stop in (a, b] */
int gm_reload_between(int64_t a, int64_t b) {
    for (int i = 0; i < n_reloads; i++)
        if (reload_at[i] > a && reload_at[i] <= b) return 1;
    return 0;
}

/* Next instant after t at which the state can change */
static int64_t next_edge(int64_t t) {
    int64_t best = INF;
    for (int i = 0; i < n_reloads; i++)
        if (reload_at[i] > t && reload_at[i] < best) best = reload_at[i];
    int e, k;
    int64_t ph;
    if (locate(t, &e, &k, &ph)) {
        era_t *r = &eras[e];
        int64_t p = t + offset_at(t);
        int64_t cs = p - ph;
        int64_t len_cycle = (r->armed_next && r->final && p >= r->sf) ? r->e - r->sf
                                                                       : (int64_t)r->list.cycle;
        int64_t nb = cs + len_cycle;
        if (k + 1 < r->list.len && r->list.start[k + 1] < r->list.cycle &&
            cs + (int64_t)r->list.start[k + 1] < nb)
            nb = cs + (int64_t)r->list.start[k + 1];
        int64_t m = nb - offset_at(t);
        if (m > t && m < best) best = m;
    }
    return best;
}

/* Classes closed at any instant in the open interval (a, b), times in
   2^-16 ns, a transition at an integer ns counted when strictly inside */
int gm_closed_between(int64_t a_units, int64_t b_units) {
    int64_t a = a_units >> 16;
    int out = (~gm_gates(a)) & 0xFF;
    int64_t t = a;
    for (int guard = 0; guard < 200000; guard++) {
        int64_t n = next_edge(t);
        if (n == INF || (n << 16) >= b_units) break;
        out |= (~gm_gates(n)) & 0xFF;
        t = n;
    }
    return out;
}

/* Commit: returns 1 when accepted */
int gm_commit(int len, int64_t cycle, int64_t ext, int64_t base, int64_t change, int64_t now) {
    list_t l = admin;
    l.len = len;
    l.cycle = (uint64_t)cycle;
    l.ext = (uint64_t)ext;
    build(&l);
    if (len < 1) l.err = 1;
    int64_t e;
    if (change < base) {
        e = base;
    } else {
        int64_t r = (change - base) % cycle;
        e = r == 0 ? change : change + (cycle - r);
    }
    era_t *cur = &eras[n_eras - 1];
    int64_t sf = e, lim = e;
    int fin = 0;
    if (!cur->idle) {
        int64_t r2 = (e - cur->anchor) % (int64_t)cur->list.cycle;
        int64_t last = r2 > (int64_t)cur->list.ext ? r2 : r2 + (int64_t)cur->list.cycle;
        sf = e - last;
        lim = last >= (int64_t)cur->list.cycle ? sf + (int64_t)cur->list.cycle : e;
        fin = 1;
    }
    /* The lead runs to the first departure from the old list's cycles: the
       hold start of an extended last cycle, else the change */
    int64_t off = offset_at(now);
    if (lim - off < now + 16384) return 0;
    cur->armed_next = 1;
    cur->e = e;
    cur->sf = sf;
    cur->lim = lim;
    cur->final = fin;
    era_t *nx = &eras[n_eras++];
    memset(nx, 0, sizeof(*nx));
    nx->list = l;
    nx->anchor = e;
    nx->act = e - off;
    reload_at[n_reloads++] = nx->act;
    return 1;
}

/* Change time and limit of the latest change, monotonic for time t */
void gm_change_limits(int64_t t, int64_t *e_mono, int64_t *lim_mono, int64_t *act) {
    era_t *prev = &eras[n_eras - 2];
    era_t *last = &eras[n_eras - 1];
    int64_t off = offset_at(t);
    *e_mono = prev->e - off;
    *lim_mono = prev->lim - off;
    *act = last->act;
}

/* A step at monotonic ts to the new offset; a pending change moves with it */
void gm_step(int64_t ts, int64_t new_off) {
    step_ts[n_steps] = ts;
    step_off[n_steps] = new_off;
    n_steps++;
    reload_at[n_reloads++] = ts;
    era_t *last = &eras[n_eras - 1];
    if (n_eras > 1 && last->act > ts) {
        int64_t e = eras[n_eras - 2].e;
        for (int i = 0; i < n_reloads; i++)
            if (reload_at[i] == last->act) reload_at[i] = INT64_MIN;
        last->act = (ts + new_off >= e) ? ts : e - new_off;
        reload_at[n_reloads++] = last->act;
    }
}

void gm_disable(int64_t t) {
    era_t *nx = &eras[n_eras++];
    memset(nx, 0, sizeof(*nx));
    nx->idle = 1;
    nx->act = t;
    eras[n_eras - 2].armed_next = 0;
    reload_at[n_reloads++] = t;
}

/* Time left of class c at the first octet (2^-16 ns), with the limits that
   apply; returns the ns value and sets *cut */
int64_t gm_left(int64_t t_units, int c, int step_on, int64_t step_mono, int chg_on, int *cut) {
    int64_t t = t_units >> 16;
    int64_t frac = t_units & 0xFFFF;
    int e, k;
    int64_t ph;
    int inf = 0;
    int64_t d = 0;
    *cut = 0;
    int listed = locate(t, &e, &k, &ph);
    if (!((gm_gates(t) >> c) & 1)) return 0;
    if (!listed) {
        inf = 1;
    } else {
        list_t *l = &eras[e].list;
        uint64_t ct = close_dist(l, k, c);
        if (ct == NEVER) {
            inf = 1;
        } else {
            d = ((int64_t)l->start[k] + (int64_t)ct - ph) * 65536 - frac;
            if (d < 0) d = 0;
        }
    }
    int lim_on = 0;
    int64_t lim = INF, cut_at = INF;
    if (step_on && t < step_mono) {
        lim_on = 1;
        lim = step_mono;
        cut_at = step_mono;
    }
    if (chg_on && n_eras > 1) {
        int64_t em, lm, act;
        gm_change_limits(t, &em, &lm, &act);
        if (t < em && t < act) {
            lim_on = 1;
            if (lm < lim) lim = lm;
            if (em < cut_at) cut_at = em;
        }
    }
    int64_t lim_rel = 0, cut_rel = 0;
    if (lim_on) {
        lim_rel = lim * 65536 - t_units;
        if (lim_rel < 0) lim_rel = 0;
        cut_rel = cut_at * 65536 - t_units;
        if (cut_rel < 0) cut_rel = 0;
    }
    int64_t left;
    if (lim_on && (inf || d >= lim_rel)) {
        *cut = 1;
        left = cut_rel;
    } else if (inf) {
        return (int64_t)NEVER;
    } else {
        left = d;
    }
    if (left >= (int64_t)(NEVER << 16)) return (int64_t)NEVER;
    return left >> 16;
}

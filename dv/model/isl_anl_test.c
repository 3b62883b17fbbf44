/* =============================================================================
 * isl_anl_test.c : self-test of the frame analysis model
 * ========================================================================== */

#include "isl_anl_model.h"

#include <stdio.h>
#include <string.h>

static int failures;
static int checks;

static void expect(const char *what, unsigned long long seen, unsigned long long expected)
{
    checks++;
    if (seen != expected) {
        failures++;
        printf("FAIL %s: 0x%llx, expected 0x%llx\n", what, seen, expected);
    }
}

/* ----------------------------------------------------------------------------
 * Frame builder
 * ------------------------------------------------------------------------- */
static unsigned char frame[256];
static int length;

static void put8(unsigned value) { frame[length++] = (unsigned char)value; }

static void put16(unsigned value)
{
    put8(value >> 8);
    put8(value & 0xFF);
}

static void put_bytes(int count, unsigned value)
{
    while (count--) put8(value);
}

static void begin(void)
{
    memset(frame, 0, sizeof frame);
    length = 0;
    put8(0x01); put8(0x1B); put8(0x19); put8(0x00); put8(0x00); put8(0x00);
    put8(0x02); put8(0x00); put8(0x00); put8(0x00); put8(0x00); put8(0x07);
}

static void pad_to(int total) { while (length < total) put8(0); }

static void ipv4_udp(unsigned dst_port, int payload)
{
    put16(0x0800);
    put8(0x45); put8(0xB8); put16(20 + 8 + payload);
    put16(0x0001); put16(0x0000);
    put8(64); put8(17); put16(0);
    put8(10); put8(0); put8(0); put8(1);
    put8(192); put8(168); put8(7); put8(9);
    put16(5000); put16(dst_port); put16(8 + payload); put16(0);
}

static void ptp_header(unsigned type, unsigned domain, unsigned sequence)
{
    int start = length;
    put8(type); put8(0x02); put16(44); put8(domain);
    while (length < start + 30) put8(0);
    put16(sequence);
    put8(0); put8(0);
}

/* ----------------------------------------------------------------------------
 * Parser cases
 * ------------------------------------------------------------------------- */
static void test_parser(void)
{
    anl_parse_cfg_t cfg;
    anl_parse_t r;
    anl_gate_t open_gate;
    const char *check_text = "123456789";

    anl_parse_reset(&cfg);
    memset(&open_gate, 0, sizeof open_gate);
    open_gate.first = open_gate.last = 1;

    /* CRC-64/XZ check value */
    expect("signature check value", anl_crc64_xz((const unsigned char *)check_text, 9),
           0x995DC9BBDF1939FAULL);

    /* Untagged frame of 64 octets: default class, no headers, gates open */
    begin();
    put16(0x88B5);
    pad_to(64);
    anl_parse_frame(&cfg, frame, 64, &r);
    expect("untagged class", r.tc, 0);
    expect("untagged tags", r.vlans, 0);
    expect("untagged signature valid", r.sig_valid, 1);
    expect("untagged key valid under VID", r.key_valid, 0);
    expect("untagged word 3", anl_word3(&r, 0, 0, &open_gate, 0), 0x1800000000000000ULL);
    anl_parse_frame(&cfg, frame, 63, &r);
    expect("63 octets give no signature", r.sig_valid, 0);

    /* C-tag with PCP 5 and VID 0x123 */
    begin();
    put16(0x8100); put16(0xA123); put16(0x88B5);
    pad_to(64);
    anl_parse_frame(&cfg, frame, 64, &r);
    expect("tagged class", r.tc, 5);
    expect("tagged tags", r.vlans, 1);
    expect("VID key", r.key_lo, 0x123);
    expect("VID key method", r.key_hi, 0);
    expect("tagged word 3", anl_word3(&r, 1, 0x456, &open_gate, 0),
           0x1800000000000000ULL | 1ULL << 49 | 5ULL << 29 | 1ULL << 28 | 0x456ULL << 16);
    anl_parse_frame(&cfg, frame, 15, &r);
    expect("tag not yet released", r.vlans, 0);
    expect("default class before the tag", r.tc, 0);

    /* PCP map from CLASS: PCP 5 to class 2 */
    cfg.pcp_map[5] = 2;
    anl_parse_frame(&cfg, frame, 64, &r);
    expect("mapped class", r.tc, 2);
    anl_parse_reset(&cfg);

    /* S-tag, C-tag, and a third tag that is read as the EtherType */
    begin();
    put16(0x88A8); put16(0x2001); put16(0x8100); put16(0x6002); put16(0x8100); put16(0x0003);
    pad_to(64);
    anl_parse_frame(&cfg, frame, 64, &r);
    expect("two tags", r.vlans, 2);
    expect("class of the outer tag", r.tc, 1);
    expect("layer 2 complete", r.l2_complete, 1);
    expect("no layer 3", r.l3, ANL_L3_NONE);

    /* R-TAG after one tag, then IPv4 UDP */
    begin();
    put16(0x8100); put16(0x3064); put16(0xF1C1); put16(0); put16(0xBEEF);
    ipv4_udp(7000, 26);
    pad_to(96);
    anl_parse_frame(&cfg, frame, 96, &r);
    expect("R-TAG", r.rtag, 1);
    expect("R-TAG sequence in RSEQ", anl_record_rseq(&r), 0xBEEF);
    expect("IPv4 after the R-TAG", r.l3, ANL_L3_IPV4);
    expect("UDP after the R-TAG", r.udp, 1);
    expect("no PTP on port 7000", r.ptp, 0);

    /* IP EtherTypes from IP_TYPES: the standard IPv4 value refused when
       moved, and one value for both versions decided by the version */
    cfg.ipv4_type = 0x88B5;
    anl_parse_frame(&cfg, frame, 96, &r);
    expect("IPv4 under a moved EtherType", r.l3, ANL_L3_NONE);
    frame[22] = 0x88; frame[23] = 0xB5;
    anl_parse_frame(&cfg, frame, 96, &r);
    expect("IPv4 at the moved EtherType", r.l3, ANL_L3_IPV4);
    cfg.ipv6_type = 0x88B5;
    anl_parse_frame(&cfg, frame, 96, &r);
    expect("one EtherType, version 4", r.l3, ANL_L3_IPV4);
    anl_parse_reset(&cfg);

    /* PTP Sync over IPv4 UDP 319: RSEQ is the sequence id */
    begin();
    ipv4_udp(319, 44);
    ptp_header(0x00, 24, 0x1234);
    pad_to(90);
    anl_parse_frame(&cfg, frame, 90, &r);
    expect("UDP PTP", r.ptp, 1);
    expect("UDP PTP type", r.ptp_type, 0);
    expect("UDP PTP domain", r.ptp_domain, 24);
    expect("UDP PTP sequence in RSEQ", anl_record_rseq(&r), 0x1234);
    anl_parse_frame(&cfg, frame, 14 + 28 + 33, &r);
    expect("PTP header one octet short", r.ptp, 0);

    /* PTP over Ethernet, Pdelay_Req, tagged */
    begin();
    put16(0x8100); put16(0xE005); put16(0x88F7);
    ptp_header(0x12, 0, 0x0042);
    pad_to(64);
    anl_parse_frame(&cfg, frame, 64, &r);
    expect("layer 2 PTP", r.ptp, 1);
    expect("layer 2 PTP type", r.ptp_type, 2);
    expect("layer 2 PTP class", r.tc, 7);
    expect("layer 2 PTP word 3", anl_word3(&r, 0, 0, &open_gate, 0),
           0x1800000000000000ULL | 2ULL << 55 | 1ULL << 54 | 1ULL << 49 | 0x42ULL << 32 |
               7ULL << 29);

    /* IPv6 UDP */
    begin();
    put16(0x86DD);
    put8(0x6B); put8(0x80); put16(0); put16(8 + 10); put8(17); put8(64);
    put_bytes(16, 0x20);
    put16(0xFE80); put16(0); put16(0); put16(0); put16(0x0011); put16(0x2233); put16(0x4455);
    put16(0x6677);
    put16(1000); put16(320); put16(18); put16(0);
    pad_to(80);
    anl_parse_frame(&cfg, frame, 80, &r);
    expect("IPv6", r.l3, ANL_L3_IPV6);
    expect("IPv6 UDP", r.udp, 1);

    /* IP key of the IPv6 frame: destination low 64 bits, next header, UDP port */
    cfg.sid_method = ANL_SID_IP;
    cfg.sid_dscp = 1;
    anl_parse_frame(&cfg, frame, 80, &r);
    expect("IPv6 key valid", r.key_valid, 1);
    expect("IPv6 key low", r.key_lo, 0x0011223344556677ULL);
    expect("IPv6 key high", r.key_hi, 3ULL << 32 | 2ULL << 30 | 0x2EULL << 24 | 17ULL << 16 | 320);
    anl_parse_frame(&cfg, frame, 14 + 40 + 7, &r);
    expect("IPv6 key waits for the UDP header", r.key_valid, 0);
    anl_parse_reset(&cfg);

    /* Comparators: IPv4 version at L3, and a field past the end */
    begin();
    ipv4_udp(7000, 26);
    pad_to(68);
    cfg.cmp[0].enable = 1;
    cfg.cmp[0].anchor = ANL_ANCHOR_L3;
    cfg.cmp[0].mask = 0xF0000000u;
    cfg.cmp[0].value = 0x40000000u;
    cfg.cmp[3].enable = 1;
    cfg.cmp[3].anchor = ANL_ANCHOR_PAY;
    cfg.cmp[3].offset = 0;
    cfg.cmp[3].mask = 0xFFFFFFFFu;
    cfg.cmp[3].value = 0;
    cfg.cmp[7].enable = 1;
    cfg.cmp[7].anchor = ANL_ANCHOR_L2;
    cfg.cmp[7].offset = 65;
    cfg.cmp[7].mask = 0;
    cfg.cmp[9].enable = 0;
    cfg.cmp[9].mask = 0;
    anl_parse_frame(&cfg, frame, 68, &r);
    expect("comparators", r.cmp, 0x0009);
    anl_parse_frame(&cfg, frame, 69, &r);
    expect("comparator released by the last octet", r.cmp, 0x0089);
    anl_parse_reset(&cfg);

    /* DMAC+VID key of an untagged frame */
    begin();
    put16(0x88B5);
    pad_to(64);
    cfg.sid_method = ANL_SID_DMAC_VID;
    anl_parse_frame(&cfg, frame, 64, &r);
    expect("DMAC key valid", r.key_valid, 1);
    expect("DMAC key", r.key_lo, 0x011B19000000ULL);
    expect("DMAC key method", r.key_hi, 1ULL << 32);
}

/* ----------------------------------------------------------------------------
 * Stream table hashes
 * ------------------------------------------------------------------------- */
static void test_hashes(void)
{
    int handle;

    /* A key of one bit at bit 0 leaves the generator in the register */
    expect("H0 of bit 0", anl_sid_hash(0, 0, 1, 0), 0x1021);
    expect("H1 of bit 0", anl_sid_hash(1, 0, 1, 0), 0x8005);
    expect("bank 0 row of bit 0", anl_sid_row(0, 0, 1, 0), 161);
    expect("bank 1 row of bit 0", anl_sid_row(1, 0, 1, 0), 1280);
    expect("hash of the zero key", anl_sid_hash(0, 0, 0, 0), 0);

    /* Bit 1 is bit 0 shifted once more */
    expect("H0 of bit 1", anl_sid_hash(0, 0, 2, 0), 0x2042);

    anl_sid_clear();
    anl_sid_insert(2, 0x123, 0, 0xABC);
    expect("lookup on the port of the entry", anl_sid_lookup(2, 0x123, 0, &handle), 1);
    expect("handle", (unsigned)handle, 0xABC);
    expect("lookup on another port", anl_sid_lookup(1, 0x123, 0, &handle), 0);
    expect("handle on a miss", (unsigned)handle, 0);
    anl_sid_clear();
}

/* ----------------------------------------------------------------------------
 * Gate list
 * ------------------------------------------------------------------------- */
static void test_gates(void)
{
    static anl_gate_list_t list;
    anl_gate_t g;

    memset(&list, 0, sizeof list);
    expect("no list: open", anl_gate_state(&list, 123.0), 0xFF);
    expect("no list: time left", anl_gate_left(&list, 0, 123.0), ANL_LEFT_NEVER);

    /* Cycle of 1,000 ns from 0: class 0 closed from 300 to 500 */
    list.running = 1;
    list.anchor_ns = 0.0;
    list.cycle_ns = 1000.0;
    list.entries = 3;
    list.gates[0] = 0xFF; list.interval_ns[0] = 300.0;
    list.gates[1] = 0xFE; list.interval_ns[1] = 200.0;
    list.gates[2] = 0xFF; list.interval_ns[2] = 500.0;
    expect("open at 100", anl_gate_state(&list, 100.0), 0xFF);
    expect("closed at 300", anl_gate_state(&list, 300.0), 0xFE);
    expect("open again at 500", anl_gate_state(&list, 500.0), 0xFF);
    expect("left at 100", anl_gate_left(&list, 0, 100.0), 200);
    expect("left at 100.7", anl_gate_left(&list, 0, 100.7), 199);
    expect("left while closed", anl_gate_left(&list, 0, 350.0), 0);
    expect("left after the window", anl_gate_left(&list, 0, 600.0), 700);
    expect("left in the next cycle", anl_gate_left(&list, 0, 2100.0), 200);
    expect("left before the anchor", anl_gate_left(&list, 0, -900.0), 200);
    expect("never closed class", anl_gate_left(&list, 1, 100.0), ANL_LEFT_NEVER);

    /* A frame from 250 to 320 runs into the close */
    anl_gate_frame(&list, 0, 250.0, 320.0, 1.0, &g);
    expect("guard frame first", g.first, 1);
    expect("guard frame last", g.last, 0);
    expect("guard frame closed", g.closed, 1);
    expect("guard frame guard", g.guard, 1);
    expect("guard frame closed classes", g.closed_in, 0x01);
    anl_gate_frame(&list, 0, 320.0, 450.0, 1.0, &g);
    expect("closed frame first", g.first, 0);
    expect("closed frame guard", g.guard, 0);
    expect("closed frame closed", g.closed, 1);
    anl_gate_frame(&list, 0, 400.0, 560.0, 1.0, &g);
    expect("frame leaving the window last", g.last, 1);
    anl_gate_frame(&list, 1, 250.0, 320.0, 1.0, &g);
    expect("other class not closed", g.closed, 0);
    anl_gate_frame(&list, 0, 299.5, 310.0, 1.0, &g);
    expect("edge within tolerance", g.edge_near, 1);
    expect("gap 520 to 1,350 closed", anl_gate_closed_between(&list, 0, 520.0, 1350.0), 1);
    expect("gap 520 to 1,250 open", anl_gate_closed_between(&list, 0, 520.0, 1250.0), 0);

    /* A list longer than its cycle is cut at the cycle end */
    list.cycle_ns = 400.0;
    list.entries = 2;
    expect("cut entry at 350", anl_gate_state(&list, 350.0), 0xFE);
    expect("next cycle at 420", anl_gate_state(&list, 420.0), 0xFF);
    expect("left at 0 of a cut list", anl_gate_left(&list, 0, 0.0), 300);

    /* The last entry of a short list is held to the cycle end */
    list.cycle_ns = 1000.0;
    list.entries = 1;
    list.gates[0] = 0xFE; list.interval_ns[0] = 100.0;
    expect("held entry at 900", anl_gate_state(&list, 900.0), 0xFE);
}

/* ----------------------------------------------------------------------------
 * Gate schedule: changes, last cycles, steps and the time left
 * ------------------------------------------------------------------------- */
static void list_of(anl_gate_list_t *list, double cycle_ns, int entries, const int *gates,
                    const double *interval_ns)
{
    int k;
    memset(list, 0, sizeof *list);
    list->cycle_ns = cycle_ns;
    list->entries = entries;
    for (k = 0; k < entries; k++) {
        list->gates[k] = gates[k];
        list->interval_ns[k] = interval_ns[k];
    }
}

static void expect_left(const char *what, const anl_gate_sched_t *s, int tc, double t,
                        unsigned left, int cut)
{
    anl_gate_result_t r;
    anl_gate_sched_frame(s, tc, t, 64, 0.001, &r);
    expect(what, r.left[0], left);
    checks++;
    if (r.cut[0] != cut) {
        failures++;
        printf("FAIL %s: CUT %d, expected %d\n", what, r.cut[0], cut);
    }
}

static void test_schedule(void)
{
    static anl_gate_sched_t s;
    static anl_gate_list_t list;
    static const int    gates_a[3] = {0xFF, 0xFE, 0xFF};
    static const double ivl_a[3] = {300.0, 200.0, 500.0};
    static const int    gates_b[2] = {0x0F, 0xFF};
    static const double ivl_b[2] = {100.0, 500.0};
    static const int    gates_c[2] = {0x00, 0xFF};
    static const double ivl_c[2] = {100.0, 900.0};
    static const int    gates_d[2] = {0xF0, 0xFF};
    static const double ivl_d[2] = {250.0, 250.0};
    anl_gate_result_t r;
    int uncertain;

    expect("code of 7 ns", anl_left_code(7), 0);
    expect("code of 8 ns", anl_left_code(8), 1);
    expect("code of 31 ns", anl_left_code(31), 3);
    expect("code of 32 ns", anl_left_code(32), 1u << 2);
    expect("code of 47 ns", anl_left_code(47), 1u << 2 | 1u);
    expect("code of 917,503 ns", anl_left_code(917503), 15u << 2 | 2u);
    expect("code of 917,504 ns", anl_left_code(917504), 15u << 2 | 3u);
    expect("code of never", anl_left_code(ANL_LEFT_NEVER), 15u << 2 | 3u);
    expect("change time, base ahead", (unsigned)anl_gate_change_time(5000.0, 100.0, 300.0), 5000);
    expect("change time on a cycle start", (unsigned)anl_gate_change_time(100.0, 1000.0, 300.0),
           1000);
    expect("change time rounded up", (unsigned)anl_gate_change_time(100.0, 1001.0, 300.0), 1300);
    checks++;
    if (anl_octet_time(0.0, 9) != 188744.0 / 65536.0) {
        failures++;
        printf("FAIL octet 9 at %.9f ns\n", anl_octet_time(0.0, 9));
    }

    /* List A from 0: class 0 closed from 300 to 500 of every 1,000 ns */
    anl_gate_sched_reset(&s);
    expect("no list", anl_gate_sched_state(&s, 100.0), 0xFF);
    list_of(&list, 1000.0, 3, gates_a, ivl_a);
    anl_gate_sched_commit(&s, &list, 100.0, 0.0, 0.0, -100000.0, -99000.0);
    expect("open before the first change time", anl_gate_sched_state(&s, -650.0), 0xFF);
    expect("list A at 100", anl_gate_sched_state(&s, 100.0), 0xFF);
    expect("list A at 350", anl_gate_sched_state(&s, 350.0), 0xFE);
    expect_left("list A, left at 100", &s, 0, 100.0, 200, 0);
    expect_left("list A, left at 100.5", &s, 0, 100.5, 199, 0);
    expect_left("list A, left while closed", &s, 0, 350.0, 0, 0);
    expect_left("list A, class never closed", &s, 1, 100.0, ANL_LEFT_NEVER, 0);

    /* List B at 7,800 truncates the cycle of A that starts at 7,000 */
    list_of(&list, 600.0, 2, gates_b, ivl_b);
    anl_gate_sched_commit(&s, &list, 450.0, 0.0, 7300.0, 5000.0, 5100.0);
    expect("truncated cycle at 7,350", anl_gate_sched_state(&s, 7350.0), 0xFE);
    expect("truncated cycle at 7,790", anl_gate_sched_state(&s, 7790.0), 0xFF);
    expect("list B at 7,800", anl_gate_sched_state(&s, 7800.0), 0x0F);
    expect("list B at 7,900", anl_gate_sched_state(&s, 7900.0), 0xFF);
    expect_left("window inside the last cycle", &s, 0, 7100.0, 200, 0);
    expect_left("window cut at the change", &s, 0, 7600.0, 200, 1);
    expect_left("never closed, cut at the change", &s, 4, 7100.0, 700, 1);
    expect_left("after the change, never", &s, 0, 7850.0, ANL_LEFT_NEVER, 0);
    expect_left("list B, left at 7,900", &s, 4, 7900.0, 500, 0);

    /* Change inside a frame of class 4, and a close by the list of class 0 */
    anl_gate_sched_frame(&s, 4, 7700.0, 400, 0.001, &r);
    expect("frame over the change, first", r.first, 1);
    expect("frame over the change, closed", r.closed, 1);
    expect("frame over the change, last", r.last, 0);
    expect("frame over the change, guard", r.guard, 0);
    anl_gate_sched_frame(&s, 0, 7250.0, 300, 0.001, &r);
    expect("frame into the close, guard", r.guard, 1);
    expect("frame into the close, last", r.last, 0);
    anl_gate_sched_frame(&s, 0, 7250.0, 100, 0.001, &r);
    expect("frame before the close, closed", r.closed, 0);
    expect("open gap", anl_gate_sched_closed_between(&s, 0, 7150.0, 7290.0, 0.001, &uncertain), 0);
    expect("gap over the close", anl_gate_sched_closed_between(&s, 0, 7290.0, 7310.0, 0.001,
                                                               &uncertain), 1);

    /* List C at 31,000 extends the cycle of B that starts at 30,000 */
    list_of(&list, 1000.0, 2, gates_c, ivl_c);
    anl_gate_sched_commit(&s, &list, 0.0, 0.0, 30050.0, 20000.0, 20100.0);
    expect("extended cycle at 30,050", anl_gate_sched_state(&s, 30050.0), 0x0F);
    expect("held entry at 30,650", anl_gate_sched_state(&s, 30650.0), 0xFF);
    anl_gate_sched_frame(&s, 0, 30650.0, 64, 0.001, &r);
    expect("frame in the held entry", r.held, 1);
    anl_gate_sched_frame(&s, 0, 30500.0, 64, 0.001, &r);
    expect("frame before the held entry", r.held, 0);
    expect("list C at 31,050", anl_gate_sched_state(&s, 31050.0), 0x00);
    expect_left("held entry, cut at the change", &s, 4, 30650.0, 350, 1);
    expect_left("window reaching the limit", &s, 4, 30200.0, 800, 1);

    /* Backward step at 40,000 by 3,000 ns */
    anl_gate_sched_step(&s, 40000.0, -3000.0, 35000.0);
    expect("before the step", anl_gate_sched_state(&s, 39950.0), 0xFF);
    expect("after the step", anl_gate_sched_state(&s, 40050.0), 0x00);
    anl_gate_sched_frame(&s, 0, 39900.0, 400, 0.001, &r);
    expect("frame over the step, closed", r.closed, 1);
    expect("frame over the step, guard", r.guard, 0);
    expect_left("window cut at the step", &s, 0, 39500.0, 500, 1);
    expect_left("window before the step", &s, 0, 38200.0, 800, 0);
    expect_left("closed before the step", &s, 0, 38000.0, 0, 0);

    /* A forward step jumps past the change time of list D */
    list_of(&list, 500.0, 2, gates_d, ivl_d);
    anl_gate_sched_commit(&s, &list, 0.0, 0.0, 60000.0, 50000.0, 50100.0);
    anl_gate_sched_step(&s, 55000.0, 7000.0, 52000.0);
    expect("swap at the step", (unsigned)s.era[4].swap_ns, 55000);
    expect("old list before the step", anl_gate_sched_state(&s, 54990.0), 0xFF);
    expect("list D after the step", anl_gate_sched_state(&s, 55010.0), 0xF0);
}

/* ----------------------------------------------------------------------------
 * Preemption tracker
 * ------------------------------------------------------------------------- */
static void tracker_packet(anl_tracker_t *t, int kind, int frame, int frag, int check, int len,
                           anl_track_t *out)
{
    int resuming;
    memset(out, 0, sizeof *out);
    out->kinds = anl_tracker_start(t, kind, frame, frag, &resuming);
    anl_tracker_end(t, kind, frame, frag, resuming, check, len, 0, 0.0, out);
}

static void test_tracker(void)
{
    anl_tracker_t t;
    anl_track_t r;

    memset(&t, 0, sizeof t);
    t.preempt = 1;
    t.min_frag = 64;
    t.min_final = 64;

    /* Start, two continuations with the wrap of the count, final */
    tracker_packet(&t, ANL_KIND_START, 1, 0, ANL_CHK_MCRC, 200, &r);
    expect("start decisions", r.kinds, 0);
    expect("start frame end", r.frame_end, 0);
    tracker_packet(&t, ANL_KIND_EXPRESS, 0, 0, ANL_CHK_FCS, 64, &r);
    expect("express in a preemption", r.frame_end, 1);
    tracker_packet(&t, ANL_KIND_CONT, 1, 0, ANL_CHK_MCRC, 100, &r);
    expect("continuation 0 decisions", r.kinds, 0);
    tracker_packet(&t, ANL_KIND_CONT, 1, 1, ANL_CHK_MCRC, 100, &r);
    tracker_packet(&t, ANL_KIND_CONT, 1, 2, ANL_CHK_MCRC, 100, &r);
    tracker_packet(&t, ANL_KIND_CONT, 1, 3, ANL_CHK_MCRC, 100, &r);
    tracker_packet(&t, ANL_KIND_CONT, 1, 0, ANL_CHK_FCS, 100, &r);
    expect("wrap from 3 to 0", r.kinds, 0);
    expect("final fragment frame end", r.frame_end, 1);
    expect("final fragment word 2", anl_word2_flags(&r), 1u << 31);

    /* Continuation with no open frame */
    tracker_packet(&t, ANL_KIND_CONT, 2, 0, ANL_CHK_FCS, 100, &r);
    expect("no open frame", r.kinds, ANL_PK_CONT_NO_OPEN);
    expect("no open frame frame end", r.frame_end, 0);
    expect("no open frame word 2", anl_word2_flags(&r), 1u << 29);

    /* Start while open, then a continuation of another frame */
    tracker_packet(&t, ANL_KIND_START, 2, 0, ANL_CHK_MCRC, 100, &r);
    tracker_packet(&t, ANL_KIND_START, 3, 0, ANL_CHK_MCRC, 100, &r);
    expect("start while open", r.kinds, ANL_PK_START_OPEN);
    tracker_packet(&t, ANL_KIND_CONT, 2, 0, ANL_CHK_MCRC, 100, &r);
    expect("continuation of another frame", r.kinds, ANL_PK_CONT_FRAME);

    /* The breaking continuation opened frame 2 expecting count 1, and 3
       followed by 1 misses the wrap */
    tracker_packet(&t, ANL_KIND_CONT, 2, 1, ANL_CHK_MCRC, 100, &r);
    expect("resumes the opened frame", r.kinds, 0);
    tracker_packet(&t, ANL_KIND_CONT, 2, 3, ANL_CHK_MCRC, 100, &r);
    expect("skipped count", r.kinds, ANL_PK_FRAG_COUNT);
    expect("skipped count word 2", anl_word2_flags(&r), 0);
    tracker_packet(&t, ANL_KIND_CONT, 2, 0, ANL_CHK_MCRC, 100, &r);
    tracker_packet(&t, ANL_KIND_CONT, 2, 2, ANL_CHK_FCS, 100, &r);
    expect("count 0 followed by 2", r.kinds, ANL_PK_FRAG_COUNT);
    expect("breaking final is no frame end", r.frame_end, 0);

    /* Short fragments */
    tracker_packet(&t, ANL_KIND_START, 0, 0, ANL_CHK_MCRC, 63, &r);
    expect("short start", r.kinds, ANL_PK_SHORT);
    expect("short start word 2", anl_word2_flags(&r), 1u << 30);
    tracker_packet(&t, ANL_KIND_CONT, 0, 0, ANL_CHK_FCS, 63, &r);
    expect("short final", r.kinds, ANL_PK_SHORT_FINAL);
    expect("short final frame end", r.frame_end, 1);
    tracker_packet(&t, ANL_KIND_START, 0, 0, ANL_CHK_FCS, 63, &r);
    expect("unfragmented short start", r.kinds, 0);
    expect("unfragmented start frame end", r.frame_end, 1);

    /* Verify, respond and bad SMD */
    tracker_packet(&t, ANL_KIND_VERIFY, 0, 0, ANL_CHK_MCRC, 64, &r);
    expect("verify frame end", r.frame_end, 1);
    tracker_packet(&t, ANL_KIND_BAD_SMD, 0, 0, ANL_CHK_FCS, 64, &r);
    expect("bad SMD frame end", r.frame_end, 0);

    /* Preemption handling off */
    t.preempt = 0;
    tracker_packet(&t, ANL_KIND_EXPRESS, 0, 0, ANL_CHK_FCS, 64, &r);
    expect("express frame end, handling off", r.frame_end, 1);
    tracker_packet(&t, ANL_KIND_BAD_SMD, 0, 0, ANL_CHK_FCS, 20, &r);
    expect("no decision, handling off", r.kinds, 0);
    expect("bad SMD, handling off", r.frame_end, 0);
}

int main(void)
{
    test_parser();
    test_hashes();
    test_gates();
    test_schedule();
    test_tracker();
    printf("analysis model self-test: %d checks, %d failures\n", checks, failures);
    if (failures == 0) printf("TEST PASSED\n");
    return failures != 0;
}

==========================
Islander-TSN Verification
==========================

1 Testbench
===========

Three top-level testbenches drive the four receive ports, the register slave,
the trigger pins and the host write master of ``isl_tsn_analyzer``. ``tb_top``
checks every record that reaches host memory against a transaction-level
reference model written in C from the interface specification. ``tb_trig``
checks every trigger output edge, TRIGGER and STOPPED record against a model
of the event timing and the trigger sequencers. ``tb_anl`` checks the FRER
counts, the statistics with their snapshot, the latency correlator and the
stream table against models of those units. The models and the tests were
written without reading the RTL. The hardest units also have testbenches of
their own (section 2.3).

The following table lists the parts of the testbench.

=======================  ===================================  ===============================================
Part                     File                                 Function
=======================  ===================================  ===============================================
PCS model                ``dv/top/isl_pcs_model.sv``          one per port, own receive clock at a set ppm
                                                              offset and phase, lane placement from exact times
host memory              ``dv/top/isl_axi_mem.sv``            AXI4 write slave, random ``wready`` and
                                                              ``awready``, responses after a random delay,
                                                              error injection on a chosen burst
testbench                ``dv/top/tb_top.sv``                 register driver, host software, ring reader,
                                                              stimulus and tests
gate tests               ``dv/top/tb_top_gate.svh``           gate lists, steps, comparators and the gate
                                                              tests of ``tb_top``
gate list registers      ``dv/top/tb_gate_regs.svh``          admin list and commit sequences, shared by
                                                              ``tb_top`` and ``tb_trig``
reference model          ``dv/model/isl_model.c``             receiver, record and ring model, DPI-C
analysis model           ``dv/model/isl_anl_model.c``         parser fields, comparators, signature, stream
                                                              keys and hashes, gate list, tracker decisions
trigger model            ``dv/model/isl_trig_model.c``        event timing and the four sequencers
FRER, statistics and     ``dv/model/isl_frer_model.c``,       vector recovery, counters and snapshot,
correlator models        ``isl_stats_model.c``,               pairing, timeouts and histograms
                         ``isl_corr_model.c``
event and trigger        ``dv/top_trig/tb_trig.sv``           trigger tests (``make test-trig-*``)
testbench
analysis testbench       ``dv/top_anl/tb_anl.sv``             FRER, statistics, correlator and stream
                                                              table tests (``make test-anl-*``)
frame templates          ``dv/tests/cases/frames.hex``        written by ``dv/tests/gen_frames.py``
ring to pcapng           ``dv/scripts/ring2pcapng.py``        converts a ring dump and runs tshark on it
register macros          ``dv/scripts/regs2svh.py``           turns the C register header into SystemVerilog
                                                              macros at build time
=======================  ===================================  ===============================================

1.1 Stimulus
------------

Each PCS model keeps a queue of bursts of lane symbols, each with its start
slot. A slot is one lane of one word, and slot ``8w + i`` is lane ``i`` of the
word sampled at rising edge ``w`` of the port clock, so its time is the edge
time plus ``i`` eighths of the port period. Edge times are computed in real
numbers in a 1 fs time unit, so a clock at +100 ppm keeps its exact period over
any run. A test either appends mPackets back to back (11 idle slots after each
``/T/``, which is line rate) or asks for a first data octet at an exact time,
and the mPacket is then placed on the nearest lane.

Frames come from the templates (Ethernet II, single and stacked VLAN, IPv4,
IPv6, UDP, PTP over Ethernet and UDP, R-TAG) padded with random octets to the
wanted length, and the FCS is computed with zlib's CRC-32 through the model.
Preempted frames are cut into a start fragment and up to three continuations,
each of at least 64 octets with its mCRC, and express frames are placed between
the fragments. Errors are bad check octets, ``/E/`` among the data octets,
``/E/`` before ``/T/``, bad preamble, runts, giants, error runs and fault
ordered sets.

1.2 Reference model
-------------------

Every burst that a PCS model queues is also handed to the model with the exact
time of its first slot. The model delineates and classifies it as section 5 of
the interface specification gives (code table, preamble, check octets with the
running CRC of the open preemptable frame, runt, giant, code error, fragment
break), and computes the expected record with its monotonic and linear time,
epoch and captured data. Line events are decoded from error and ordered-set
bursts.

Records are checked in ring order. A frame or line record is matched with the
next expected record of its port within the time tolerance, and every header
field, the captured octets, the zero padding and the advance of SEQ are
compared. Records whose time is flagged unlocked or late are matched on their
content among the next expected records of the port. The ring is checked to be
non-decreasing in (epoch, time), with equal keys in ascending port order.
Builder drop markers take the port's next expected records, packer drop markers
are collected, and at the end every expected record that is neither matched
nor lost to a reset must lie within a packer marker, and the counts must agree.
Time-step markers are checked for epoch, instant and offset change. A
staging marker is also timed from its first counted record to the completion
that brings it to the host, against the bound of section 8.4 of the interface
specification plus the lane wait of section 7.3 and an allowance for the host
memory's responses and the completion poll.

Port settings applied at a key take effect in the model at the first mPacket
of the port whose first-octet time is at or above the key, and the stimulus
keeps every ``/S/`` out of the span from 150 ns before the key to 450 ns after
it. TRIGGER and STOPPED records are matched with the trigger input edges that
the test made, and the lane records between a stopping TRIGGER record and its
STOPPED record must number POST_COUNT.

The model keeps the gate lists of each port in the order they were
committed. A list takes over at the first monotonic instant whose linear time
reaches its change time ``E``, so a step moves the swap with it, and the list
before it runs its last cycle truncated or extended as section 16.3.2 of the
interface specification gives. GATE_FIRST, GATE_LAST, GATE_CLOSED and GUARD
are evaluated at the octet times of the record itself, from its time and
epoch and the octet time rule of the microarchitecture (section 6.2), because
the gate mirror looks up the times that the receiver stamped. GUARD is
expected when the class was open at the first octet and its first closed
octet follows with no step or swap in between. PT_GATE is expected when the
class of the open frame was closed at some instant between the last octet of
its previous fragment and the first octet of the continuation, or at that
first octet. Gate bits are not compared when a transition lies within 0.01 ns
of a sampled octet, or when the record's time was replaced (UNLOCKED).

The time left code (LEFT_EXP and LEFT_MAN in word 0) is compared on every
frame record whose gate bits are compared. The model takes the close distance
of the steady run of cycles and the limits of a step or change pending for the
first octet (16.5.1), and codes the result as section 6.3.1 gives. Whether a
step or change is pending at the START entry is fixed by the test's timing
except in the first 2,000 ns after a step request, within 100 ns of the step
instant and from the COMMIT write until PENDING has been read, and there
either reading is accepted. A truncated record must carry code 0.

The interface specification fixes the time that a counter value stands for
only to within one core cycle. The model therefore takes the difference between
the first locked record and its exact first-octet time as a constant and holds
every later record to it within 2 ns (1.5 ns in the timing tests). The abstime
test requires the constant itself to be within 3 ns.

1.3 Host software
-----------------

The testbench sets up the ring as software would: CLEAR, BUF_SIZE, the
completion ring of 256 entries at ``0x1_0000_0000``, 256 descriptors at
``0x2_0000_0000 + 1 MiB x i``, DESC_PROD, RUN and CAPTURE_EN. It polls the
completion ring in host memory by PHASE, parses each buffer up to OCTETS, checks
RECORDS, FIRST, LAST, the descriptor order, the PAD rules and that no line
after OCTETS was written, hands every record to the model, clears the buffer
and posts its descriptor again. After an error completion it waits for HALTED
and restarts the DMA, and the first record of the next buffer must then be a
DMA error drop marker.

2 Tests
=======

Every test is a make target with a fixed seed and passes only when the
simulator exits 0 and the log holds ``TEST PASSED``, which the testbench prints
only with no mismatch and more checks than the test's minimum.

The following table lists the tests.

============================  ==================================================  ==================
Target                        What it checks                                      Covers
============================  ==================================================  ==================
``test-top-selftest``         model decoding of known mPackets, record matching   environment
                              that fails on a wrong field, PCS lane placement at
                              four clock offsets against a wire monitor, memory
                              model with an error burst (no design)
``test-top-smoke``            one frame per port, every field against the model   capture path
``test-top-throughput``       four ports at line rate for 20 us, 64 to 9,216      line-rate target,
                              octets with 65-octet frames in half the traffic,    DR-13
                              preempted frames with express frames between
                              fragments, snap 128, 80 % acceptance, responses
                              within 2 us, 4 KiB buffers, no drop
``test-top-timing``           identical frames at one instant on four ports at    timestamp target,
                              +100, -100, +50 and +25 ppm after 100 us, the       DR-12
                              +/-100 ppm pair within 1.0 ns
``test-top-timing-sweep``     the same at +10, 0, -10 and -25 ppm, every pair     DR-12
                              within 1.0 ns
``test-top-silent``           three ports at line rate and one silent, no stall   corner case,
                              and no loss                                         DR-06 watermarks
``test-top-tie``              identical frames at one instant on ports with       DR-06
                              identical clocks, ring order of equal keys
``test-top-step``             a backward and a forward step with line-rate        DR-08
                              traffic, markers, epochs and linear times
``test-top-bufends``          record sizes from 40 to 160 octets meeting every    DR-04
                              buffer end, every pad length seen
``test-top-timer``            timer close of a nearly empty 1 MiB buffer, then    DR-04
                              line rate with no loss
``test-top-axierr``           SLVERR on a middle data burst under load, error     DR-07
                              completion, restart, marker first, exactly once
``test-top-reset-port``       each port reset alone in mid-frame, an mPacket in   DR-10
                              the first cycle after each reset, exactly once
``test-top-reset-core``       core reset alone under traffic, a register read in  DR-10
                              the first cycle after it, exactly once afterwards
``test-top-abstime``          monotonic time against the end of the core reset,   time base
                              through ``pps_out`` and the timestamp constant
``test-top-bigrec``           records longer than a 4 KiB buffer dropped with     staging drops
                              staging markers
``test-top-lines``            line events of every kind, and none reported        line events
                              before a port has taken its configuration
``test-top-stall``            host memory stops taking beats for 25.6 us at line  staging drops,
                              rate, drops counted by the packer and not by the    exactly once
                              builders
``test-top-clockloss``        a receive clock stops for 10 us in mid-frame three  truncation,
                              times, the frame is closed as truncated, the PCS    exactly once
                              resumes with idles and the next ``/S/`` on three
                              lanes relative to the cut frame's, every frame
                              that starts after the stop recorded
``test-top-config``           capture filter with two masks, latency              capture filter,
                              compensation of 0.5 to 1,000 ns, maximum length     timestamps
                              1,000 with giants, 20 % errors, BLD_FILTERED
``test-top-random``           random traffic, errors, line events, clock          all
                              offsets, snap, buffer size and backpressure,
                              random comparators, class maps and IP
                              EtherTypes, and a random gate list on every port
                              that takes over under traffic, on three seeds
``test-top-gate``             line rate with preemption on four ports, random     gate mirror,
                              lists of up to 1,024 entries with intervals of 64   comparators,
                              to 6,000 ns, cycles above and below the sum of the  PT_GATE
                              intervals, base times long past and ahead, random
                              comparators, class maps and IP EtherTypes (moved,
                              swapped and shared), a second list on every port
                              committed under traffic, the tracker's gate
                              counters, the time left code of every record
``test-top-gate-change``      a change time inside a 1,518-octet frame on every   R2-2
                              port at once, the operational list registers, a
                              commit refused for its lead with the old list
                              still checked, admin writes refused
                              while a change is pending, an extended last cycle
                              with traffic in its held entry
``test-top-gate-step``        a backward step 500 ns before a change time and a   R2-2, DR-08
                              forward step past it under line-rate traffic, then
                              a port reset while its list runs
``test-top-pcapng``           every template frame captured whole, the ring       capture format
                              converted to pcapng and every frame decoded by
                              tshark, every record's header as a packet comment
``test-top-closetable``       4 KiB buffers closed by a 40-cycle timer at line    close table full,
                              rate, completion responses held back 12 us so the   timer close under
                              close table fills, every staging drop accounted     load
                              to its marker
``test-top-preempt-errors``   verify, respond and bad SMD mPackets, a fragment-   tracker decisions,
                              count break, a start while a frame is open, a       mPacket kinds
                              continuation with none open and a short fragment,
                              on three ports with preemption handling and one
                              without
``test-top-verilator``        the testbench built with Verilator and run on       second simulator
                              smoke, bufends, timer, closetable and config, the
                              timer ring decoded by tshark
``test-top-fragwrap``         fragment counts wrapping from 3 to 0 on every       corner case,
                              port between line-rate traffic, whole, with the     preemption tracker
                              continuation after or before the wrap missing,
                              with two wraps and with the final fragment
                              missing, FRAG_BREAK and the tracker bits of every
                              record and the tracker counters against the model
``test-top-modes``            three applies at keys 10 us ahead of line-rate      run-time modes,
                              traffic, each setting every port's role,            adoption
                              preemption handling, snap length, filter and
                              stream method (with keys of every method in the
                              stream table), APPLY_KEY and ROLE_STATUS after
                              each, capture mode from continuous to filtered to
                              a triggered stop on a trigger input with
                              POST_COUNT and back to continuous
``test-top-dropend``          records longer than a 4 KiB buffer dropped with     staging drops,
                              nothing after them, with a buffer open or none,     exactly once
                              every staging marker counted exactly and at the
                              host within the bound, no frame after the last
``test-top-reset-open``       each port reset alone inside an express frame       DR-10, R3-4
                              while a preempted frame is open, its continuation
                              at the first word after the reset, FRAG_BREAK,
                              CONT_NO_OPEN and ABANDONED each rising by one
``test-top-dropmix``          line events every third word on four ports while    builder markers
                              the host memory takes nothing for 50 us, so the     dropped in staging,
                              builders drop and the packer drops their markers,   exactly once
                              each counted as the records it stands for,
                              PK_DROPS and PK_DROP_OCTETS against the markers
``test-model``                the analysis model against hand-computed cases      environment
                              (CRC-64 check value, hashes, fragment-count wrap,
                              truncated and extended last cycles, changes and
                              steps inside frames, time left cut at a change,
                              time left codes)
============================  ==================================================  ==================

Every frame record's word 2 bits 31:29, word 3 and time left code are compared
with the analysis model in every top-level test. Records that depend on a preemptable
context lost to a reset are skipped until the context is known again. The gate
bits are compared with the lists that the test committed, and with every gate
open where it committed none.

The following table lists the event and trigger tests of ``tb_trig``.

==============================  =====================================================
Target                          What it checks
==============================  =====================================================
``test-trig-selftest``          the trigger model against hand-computed cases
``test-trig-ontime``            80 trigger edges at delays of 100, 115, 250 and
                                1,000 ns with four ports deciding in one batch,
                                every edge in its exact cycle
``test-trig-latency``           decision latency per event class at full load,
                                64-octet frames with a decision in every entry and
                                64 to 9,216-octet frames
``test-trig-midframe``          a code error at octet 1,000 of a 9,216-octet frame
                                and comparators deciding at octets 15 and 400, each
                                firing at its own time plus the delay
``test-trig-window``            a stage window expiring with every port idle
``test-trig-tin``               triggers on the trigger inputs
``test-trig-late``              a delay shorter than the latency, late count, one
                                firing per arm
``test-trig-step``              a backward step between two stage events
``test-trig-stop``              triggered stop with the post-trigger count ending
                                across buffer boundaries, STOPPED and drops after it
``test-trig-stop-axierr``       triggered stop with an AXI error in flight
``test-trig-latcomp-lane``      latency compensation at the event lane's limit
``test-trig-latcomp-marker``    latency compensation at the TRIGGER marker's limit
``test-trig-reset-core``        a core reset alone with a gate list running, closed-gate
                                events counted by one armed sequencer and a trigger
                                input edge by another; a read in the first cycle after
                                it, no firing from either arm, no gate list running,
                                the trigger and event lane counters at 0; then one
                                firing for one arm against a model started at the reset
==============================  =====================================================

The following table lists the analysis tests of ``tb_anl``.

==============================  =====================================================
Target                          What it checks
==============================  =====================================================
``test-anl-selftest``           the FRER, statistics and correlator models against
                                hand-computed cases
``test-anl-frer``               replicas on two ports at line rate, a sequence number
                                wrapping while the window straddles it, losses,
                                reordering, rogue frames, the reset timeout, one
                                stream from four ports, a clear meeting updates,
                                all eight counters of every stream
``test-anl-frer-trig``          a sequencer stage on FRER verdicts with bunched frame
                                ends on four ports, decision latency
``test-anl-stats``              a snapshot at a PTP time with four ports at line
                                rate, a backward step before a second snapshot
``test-anl-corr``               two tap pairs, by stream and sequence and by
                                signature, at line rate, lost, late and preempted
                                frames, a backward step, histograms and statistics
``test-anl-sid``                16,384 keys, 4,096 streams on all four ports, every
                                frame record's handle
``test-anl-sid-full``           a bucket pair filled to refusal
``test-anl-step-all``           a backward step of 3 us with frames between the tap
                                ports, FRER replicas and losses, a sequencer armed
                                before the step and fired on a loss after it, and a
                                snapshot behind it; FRER, statistics and the
                                correlator against their models, the firing on
                                monotonic time and its TRIGGER record in the new epoch
``test-anl-reset-core``         a core reset alone with FRER verdicts in flight,
                                two sequencers armed and counting, 55 frames
                                outstanding in the correlator and a snapshot
                                scheduled; a read and an mPacket at the first
                                cycle after it; no firing, every counter of the
                                statistics, FRER, correlator, tracker, builders,
                                packer and sequencers at 0; then statistics with a
                                snapshot, FRER and the correlator against models
                                started at the reset, one firing for one arm
==============================  =====================================================

The worst-case phase of ``test-top-throughput`` sends 60 us of 65-octet express
frames and short preempted frames (two fragments with a 65-octet express frame
between them) on every port at line rate, and then 20 us of frames from 64 to
9,216 octets. The timing tests settle for 100 us after the core reset and then
send 40 identical frames at one instant on all four ports, 500 ns apart.

2.1 Environment checks
----------------------

``test-top-selftest`` runs without the design. It decodes known mPackets in
the model (FCS, bad FCS, a preempted frame with mCRC and an express frame
between fragments, a fragment-count break, a start with preemption off),
feeds encoded records through the checker and requires that a record with a
wrong field raises errors, compares 240 mPackets of the four PCS models with a
wire monitor at +100, -100, +37.5 and 0 ppm to within 2 fs of their slot times,
and drives 40 bursts into the memory model with an error on burst 17.

2.2 Spec questions and assumptions
----------------------------------

The following table lists where the interface specification left a choice and
what the model assumes.

====================================================  ====================================================
Question                                              Assumption
====================================================  ====================================================
Which instant a time counter value stands for         the rising edge that samples the word, as 5.5
(sections 4.1 and 5.5)                                now states; the abstime test holds the constant
                                                      within 3 ns
Runt threshold per kind (5.6 says below 64, 6.3 says  below 64 octets for every kind, as 5.6 gives
the minimum for its kind)
Does STEP_OFFSET hold the change or the new offset    the change D of section 4.2
Which mPackets take the old configuration right       those before the reset apply reaches the receiver
after a core reset                                    may be captured, so they may be lost or counted.
                                                      ``test-anl-reset-core`` withdraws every burst not
                                                      yet at the pins when the reset starts
How long an applied word takes to reach the receive   up to 200 ns, so mPackets that start in that time
domain after its key (an mPacket that starts before   after the key may miss it. ``test-top-modes`` starts
it arrives takes neither word, 5.8)                   no mPacket from 150 ns before a key to 450 ns after
Which entry an extended last cycle holds from         the last entry run before ``S + C0``
``S + C0`` to ``E`` (16.3.2)
Does a swap or step between the first octet and the   yes, such a close gives GATE_CLOSED without GUARD,
first closed octet rule GUARD out                     as the microarchitecture's gate outputs state
Which gaps PT_GATE gathers (17.5)                     every instant strictly between the last octet of
                                                      the previous fragment and the continuation's first
                                                      octet, and that first octet
How long after a step request ``step_pending`` may    up to 2,000 ns, and either reading is accepted in
still be low (16.5.1)                                 that time
Which records a dropped builder marker stands for in  the port's records from its time less its span
time, for the model's check that a missing record     (word 3) to its time. A packer marker that counted
lies in a drop marker                                 one may hold records from before its first time, so
                                                      in ``test-top-dropmix`` a marker's span reaches back
                                                      to the end of the marker before it
====================================================  ====================================================

2.3 Unit testbenches
--------------------

The following table lists the unit testbenches (``make test-unit-<name>``).
Each checks its unit against a model written from the specification, on fixed
seeds, with the unit's bound checker.

====================  ==============================================================
Unit                  What it checks
====================  ==============================================================
rx_port               delineation, code table, CRC and mCRC, errors, per-entry code
                      errors, line events, timestamps, cuts ended by an idle or a
                      ``/S/`` on every pair of lanes, starts received without data
async_fifo            crossing under traffic, each reset alone, pointer clears
time_base             PTP time, set, steps with the step lead, slew, 1PPS, servo
bus_sync, ram         configuration crossing, RAM wrappers against their macros
record_builder        records, drops, filter with comparators, analysis fields, the
                      time left code over every exponent and at saturation,
                      adoption at the take cycle, time replacement
event_merger          record lane order, ties, steps, late items, D_rec
capture_packer        packing, buffer ends, timer, staging drops, steps, TRIGGER and
                      STOPPED records, triggered stop, notice queue, staging markers
                      with no record after them within the stated bound, a timer
                      close held back by a full close table, dropped builder drop
                      markers counted by their content
dma                   descriptors, bursts, completions, errors, throughput
regs                  every register, apply, unit windows, first cycle after reset
hdr_parser            every header form from scapy cases, comparators at every
                      anchor, signature, stream keys, fragments with express frames
                      between, early class, adoption, moved TPIDs, R-TAG, PTP and
                      IP EtherTypes and PTP ports
stream_id             hashes, fill order, refusal, moves, four ports at full rate
gate_mirror           lists against a C model of the schedule on every entry, changes,
                      steps, refusals, long windows, mixed classes, swap hold
preempt_tracker       every decision kind, fragment-count wrap, gates during a
                      preemption, port reset between fragments
event_builder         event times, kinds and payload, mid-frame decisions
trig_in               edges on the four inputs against the stated resolution
event_lane            order, two releases per source, late events, tokens, LATCOMP
trigger_seq           every trig_out edge to the cycle, windows, timers, thresholds,
                      late firings, one firing per arm
frer                  vector recovery against a C model, forwarding at every spacing,
                      token order, count-only frame ends, snapshot
frer_verdict          verdict stages alone: every verdict, outcome, lost count and
                      row after a batch against the sequential C model, replicas in
                      one and in consecutive batches, holes filled by the batch
                      ahead, wraps, timeouts, commands between batches, reset
frer_verdict_global   the same testbench with GLOBAL_TMO written between batches,
                      the model taking each batch with the value in force when it
                      was presented
frer_counts           counter pipeline alone against a serial model: claimed batches
                      with commands, back-to-back updates of one stream at every
                      spacing, a write-back buffer that holds issues back, a nearly
                      full queue, batches beyond the room, snapshot keys in traffic
                      and at quiet points, a key pulse one cycle before and in the
                      cycle of a frame end's stage C, issue rates at saturation,
                      every stream read at the end, reset in mid-traffic
stats                 snapshot at a PTP time with five events a cycle, steps,
                      consistent 64-bit reads
lat_corr              pairing, timeouts, scrubber, refusals, histograms, snapshot
====================  ==============================================================

2.4 Formal proofs
-----------------

SymbiYosys proves, at small sizes, the properties that simulation reaches least
easily. Each harness in ``dv/formal/<unit>/`` drives the unit at its ports from
free inputs, keeps its own record of what went in, and states every property as
an immediate assertion, which the proof tools take. The same properties are
written as concurrent assertions in the unit's bound checker, so every unit and
top-level test checks them in simulation as well. ``make formal`` runs every
``.sby`` file (``make formal-<unit>-<proof>`` runs one), and a proof passes
only when the tool reports PASS, so a counterexample, an undecided result or a
tool that cannot run fails the target.

The following table lists the proofs.

=========================  ===============================================  ==========================
Proof                      Property                                         Sizes and method
=========================  ===============================================  ==========================
``async_fifo-fifo_order``  every word read is the next word of its write    depth 4, words of 8 bits
                           epoch, so none is lost, read twice or read out   (3-bit epoch, 5-bit index),
                           of order, and a new epoch starts at its first    bounded to 50 steps
                           word, under each side's reset alone; a word
                           taken is presented within three read edges
                           once both sides are out of reset
``event_merger-``          items leave in non-decreasing time, non-late     queue depth 4 per port,
``merger_order``           items in non-decreasing key, late items at the   8-bit keys, bounded to
                           last key; the n-th descriptor of any port        12 cycles
                           leaves as the n-th record item of that port
                           with its address, length and time; no port has
                           more items out than descriptors in; no more
                           STEP items than steps
``event_merger-``          the depth of ``merger_order`` reaches a STEP     cover, 12 cycles
``merger_reach``           item, a late record and the third record of
                           one port
``trigger_seq-``           every firing follows its own accepted arm;       one sequencer, free
``chain_fire``             the trigger edge comes in the first cycle after  stage terms, bounded to
                           the decision cycle whose core time is at or      14 cycles
                           after the fire time, and in no other cycle
``trigger_seq-``           the depth of ``chain_fire`` reaches an edge, a   cover, 10 cycles
``chain_reach``            late edge and a second firing after a new arm
``frer_counts-``           under the counter pipeline's issue rule the      8 streams, rows of 4 bits,
``cwb_youngest``           counter write-back buffer never holds more than  bounded to 14 cycles
                           seven rows; the lookup of a stream hits exactly
                           while a row of it waits and gives the last row
                           inserted for it; a drain of a stream writes that
                           row
``frer_counts-``           the depth of ``cwb_youngest`` reaches seven      cover, 14 cycles
``cwb_reach``              rows, an insert of the stream whose row drains
                           in that cycle, and a merge
``frer_counts-``           with six writes a cycle in any pattern of        4 entries, requests of 2
``cq_order``               slots, and never more than the room that the     bits, bounded to 13
                           claims leave, the count request queue drops      cycles
                           nothing, and the n-th request written in slot
                           and cycle order leaves as the n-th with its
                           data; none leaves that was not written
``frer_counts-``           the depth of ``cq_order`` reaches a full queue   cover, 13 cycles
``cq_reach``               and the sixth request leaving after the
                           pointers wrap
=========================  ===============================================  ==========================

The counter write-back buffer harness issues a writing request when a free
input asks for one and the rule of the counter pipeline allows it, inserts it
three cycles later with a free stream and row, and drains in every cycle with
no issue, as the unit does. Under that rule the buffer holds at most seven
rows, because the request inserted in a cycle counts against the limit in
that cycle. With the merge exclusion of the draining head removed, the proof
fails at step 6. The queue proof fails with the write offsets of the slots
replaced by the slot numbers, and with a queue that refuses requests that
would fill it exactly.

The FIFO harness runs the write clock at one toggle per step and the read
clock free, with one limit that the block's clocks meet: the numbers of rising
edges of the two clocks never differ by more than one. Every order of their
edges is reached, and at the specification's 100 ppm a drift of a whole cycle
takes at least 5,000 cycles, far longer than any trace here. Either reset may
be requested at any time, and each passes a reset synchronizer first, as every
reset of the block does. With the rate limit loosened so that one clock may
run at twice the other's rate, the proof finds a read side that reopens before
the write side has cleared its pointer and then reads stale words. The reset
handshake therefore relies on the two clocks running at the same nominal rate,
as the block's clocks do.

The 50 steps of the FIFO proof hold 25 write clock edges. A run of the same
harness with the reach conditions as assertions, and with reset requests held
eight edges apart, found the first word after a write-side reset alone in
traffic read back at step 47, and after a read-side reset alone at step 49.
The proof allows every trace of that run. Both proofs are bounded. k-induction
fails on the record lane harness, whose state is not inductive without
invariants on the unit's internals, and PDR did not finish on an earlier form
of the FIFO harness within ten minutes.

The record lane harness places its eight free key bits four on each side of the
split between the halves that the lane compares in separate stages, at a grain
of 16 ns, so ``D_rec`` and the lag are exact multiples. Descriptors, watermarks,
steps, LATCOMP and the packer's ready are otherwise free, so order and
exactly-once release are proved without relying on the ports' bounds, which the
late rule covers. The core reset is asserted in the first cycle only, so a
reset in mid-traffic is left to the unit test. ``event_merger-merger_reach``
first reaches a STEP item at cycle 7, a late record at cycle 9 and the third
record of one port at cycle 11. The wait bound of the record lane is not
proved.

The trigger sequencer proof ``trigger_seq-chain_fire`` drives one sequencer's
stage chain (``isl_trg_chain``) at its ports. The batch, the precomputed match
terms, both configuration views, arm, disarm and the notice take are free in
every cycle, so a firing can come from any path through the stages. The core
time starts at a free value and advances by the nominal period in every cycle,
the condition under which the specification places the edge in an exact
cycle, and every time keeps its top bit clear so that a fire time never wraps.
The harness proves that every firing spends the token of one accepted arm, so
there is at most one firing per arm, and that the output's rising edge comes
exactly in the first cycle after the decision cycle whose core time is at or
after the fire time. The fire time itself is taken from the notice at the
decision cycle and is checked only to lie at or after the event time with the
same fraction. That it equals the event time plus the delay of the right
configuration view is left to the unit test. ``trigger_seq-chain_reach``
reaches the first edge at cycle 4, a late edge at cycle 4 and the decision of
a second firing after a new arm at cycle 7, so the 14 cycles hold two whole
firings. The solver takes about five minutes of processor time for the 14
cycles and 4 minutes for the cover, because every stage term and both 660-bit
configuration views are free.

No proof is written yet for the event lane, FRER or the capture packer.

2.5 Mutants
-----------

``dv/mutants/table.csv`` holds 64 one-line faults drawn by script across the
units, each with the test that must fail on it (``make mutants``). A row that
no test kills is either proved equivalent or waived, and ``waivers.txt`` gives
the reason for each. A proved row has an equivalence run with every input
free, committed in ``equiv.csv`` and run by ``make mutants-equiv``, which fails
unless the checker proves the mutated module equal to the original. Such a
row is not a waiver.

A fault in a reset value cannot be proved with free register state, so its run
starts from reset instead. Both versions are placed in a miter and start in one
arbitrary state, as the two versions of one chip would, the reset is asserted
in the first cycle, and every input is free after it. The proof asserts every
output equal in every later cycle. The reset that the specification requires
is the run's only assumption. A RAM wrapper inside such a module is read as a
black box, whose outputs are free and equal in both versions while its inputs,
which the run asserts equal, are. Undefined values, such as a read beyond an
array, are taken as zero in both versions.

The following table gives the state of the rows.

==============================  =====  ==========================================
State                           Rows   Rows by number
==============================  =====  ==========================================
killed by their test            56
proved equivalent               4      34, 35, 47, 55
waived                          4      16, 18, 61, 64
==============================  =====  ==========================================

Rows 70 to 73 are drawn in the FRER counter pipeline, which is not yet part of
the block, so ``make mutants`` does not run them. Each was applied to a copy
and run against ``test-unit-frer_counts`` (``mutants.py run --ids``), and all
four are killed. Row 72, a wrong reset value of the write-back buffer
occupancy, survived the first run, and the testbench now checks both
occupancies in reset.

2.6 Coverage
------------

Line, branch and cover point coverage is measured under Verilator
(``make coverage``), because the simulator counts none. The three top-level
testbenches and a set of unit testbenches are built with line and user
coverage and with assertions on, so the bound checkers of ``dv/checkers`` stay
active. Each runs the tests and seeds of its simulator targets, up to
``COV_JOBS`` at a time, and a run counts only when it prints ``TEST PASSED``.
The random start state of the simulator targets is not applied, because
Verilator randomizes the testbench's variables with the design's.
``verilator_coverage`` merges the data, and ``dv/cover/cover_report.py``
judges it.

Only files under ``rtl/`` are measured. A line or branch point is the
coverage tool's own point, summed over every instance and testbench, and the
totals must agree with the tool's summary of the same points. Line and branch
coverage must each reach 90 %. Exclusions are made only in
``dv/cover/exclusions.vlt``, each with its reason.

The cover points are covergroups and cover properties in ``dv/cover``, bound
into the units whose interfaces they observe, so every testbench that holds a
unit also counts its points. They are compiled into the coverage builds only.
``dv/cover/points.txt`` lists every point, and each must be hit. A point that
is missing from the data, a point in the data that is not listed, an unparsed
line of the data or a failed build or run fails the target.

The following table gives the groups of cover points.

=======================  ==================================================
Group                    Points
=======================  ==================================================
record types             every record type, from the record builders and
                         the packer, and every drop source
mPackets                 every KIND, every CHECK value, every line-event
                         kind and every error flag of a frame record, and
                         GATE_CLOSED, GUARD and PT_GATE
gate states              gate open or closed at the first and at the last
                         octet, without and with a list change whose time
                         falls inside the mPacket, and a close between an
                         open first and last octet
trigger sequencers       arm, disarm, count, stage completion, timer hold,
                         window expiry by an event and by a token, jumps
                         back and to the same or a later stage, firing,
                         firing with capture stop, late firing
FRER                     each verdict, take-any, reset timeout, the window
                         advanced across the sequence number wrap and a
                         frame passed behind it
latency correlator       insert, match, miss, late lookup, timeout by an
                         operation and by the scrubber, negative latency,
                         both refusals
capture modes, roles     a lane item taken in each capture mode, a filtered
                         mPacket, frame ends on ports of each role
resets                   the core reset and each port reset alone, with
                         data on the lanes
=======================  ==================================================

3 Results
=========

The results below are from ``make test`` on the integrated design of this
release. Every run used the simulator with the checkers of ``dv/checkers``
bound.

The following table gives the outcome of each test.

============================  ======  ==========================================================
Target                        Result  Figures
============================  ======  ==========================================================
``test-top-selftest``         pass    240 wire runs, AXI model 82 % of beats accepted
``test-top-smoke``            pass    4 frames, every field, interrupt raised
``test-top-abstime``          pass    ``pps_out`` on time to the cycle, timestamp constant -0.027 to
                                      0.032 ns against the exact first-octet time
``test-top-throughput``       pass    124.6 M mPackets/s at 100.0 Gb/s of wire for 60 us, AXI
                                      data 112.8 Gb/s (56.4 % of cycles), 8,084 records, no drop
``test-top-timing``           pass    worst port error 0.016 ns, worst pair 0.016 ns
``test-top-timing-sweep``     fail    +10 and -10 ppm disagree by 1.11 ns
``test-top-silent``           pass    93.3 M records/s on three ports, longest completion gap
                                      1.67 us
``test-top-tie``              pass    120 equal keys, all in port order
``test-top-step``             pass    2 markers, 741 records with epoch and linear time checked
``test-top-bufends``          pass    pads of 0 to 56 octets all seen within 20 us
``test-top-timer``            pass    timer close 12.5 us after the frame (timeout 10.24 us),
                                      then 123.6 M records/s with no drop
``test-top-axierr``           pass    159 records lost to the error, all counted by the marker
``test-top-reset-port``       pass    four resets, four truncated records, first mPackets kept
``test-top-reset-core``       pass    first-cycle read accepted, 609 records in a stop marker
                                      (601 expected, 8 within 200 ns of the key)
``test-top-bigrec``           pass    4 records counted by staging markers
``test-top-lines``            pass    32 line events, 4 before configuration not reported
``test-top-stall``            pass    2,656 records dropped by the packer, none by the builders
``test-top-clockloss``        pass    three truncated records, BLD_TRUNCATED 3, no other loss
``test-top-config``           pass    136 and 175 mPackets filtered as the model counts
``test-top-random``           pass    seeds 21, 22 and 23, design from a random start state, gate
                                      bits and time left code of 435 to 677 records checked
``test-top-gate``             pass    gate bits and time left code of 1,386 records checked (37
                                      distinct codes), 480 frames in a closed gate, 21 closing
                                      inside them (GUARD), 141 with PT_GATE, 106 in a held entry,
                                      the tracker's GATE_CLOSE and GATE_RESUME counts as the
                                      model's
``test-top-gate-change``      pass    gate bits and time left code of 2,528 records checked, 8
                                      frames across a change, 636 time left values cut at a change,
                                      32 in the held entry of an extended last cycle, four commits
                                      refused for their lead and four admin writes refused while a
                                      change was pending
``test-top-gate-step``        pass    gate bits and time left code of 1,215 records checked, 8
                                      frames across a step or change, two step markers
``test-top-pcapng``           pass    154 frames written, 154 decoded by tshark
``test-top-closetable``       pass    64 bursts outstanding at most, 105 of 105 buffers closed by
                                      the timer, 2,237 drops all in 3 staging markers
``test-top-preempt-errors``   pass    177 records, every field and the analysis fields checked
``test-top-verilator``        pass    smoke, bufends, timer, closetable and config under Verilator
``test-top-fragwrap``         pass    4 FRAG_COUNT decisions a port, 1,160 records, the tracker
                                      counters of every port equal to the model's
``test-top-modes``            pass    12 adoptions across 3 applies, 1,176 records checked, 465
                                      of them with a stream table hit under all four methods,
                                      POST_COUNT 114 between TRIGGER and STOPPED, 71 records in
                                      the stop marker
``test-top-dropend``          pass    8 staging markers with no record after them, at the host
                                      at most 9.9 us after their first record (18.2 us allowed)
``test-top-dropmix``          pass    4,154 records dropped by the builders, all in 4 builder
                                      markers dropped in staging, 9,814 records in the packer
                                      marker, PK_DROPS and PK_DROP_OCTETS equal
``test-top-reset-open``       pass    four resets, each with one CONT_NO_OPEN and one ABANDONED,
                                      1,307 records, no loss
``test-trig-ontime``          pass    80 edges, each in its exact cycle
``test-trig-latency``         pass    worst decision 88.5 ns in every class; a gate closed at the
                                      first data octet is timed with its DATA entry's other decisions
``test-trig-midframe``        pass    octets 15 (released at 16), 400, 1,000 and 9,215 on time
``test-trig-window``          pass    windows expire on tokens with every port idle
``test-trig-tin``             pass    worst decision 87.0 ns
``test-trig-late``            pass    late firings counted, one firing per arm
``test-trig-step``            pass    a -40 us step between stage events
``test-trig-stop``            pass    23 stops, 17 across a buffer boundary
``test-trig-stop-axierr``     pass    5 DMA restarts with their markers
``test-trig-latcomp-lane``    pass    worst decision 89.3 ns at the lane's LATCOMP limit
``test-trig-latcomp-marker``    pass    TRIGGER marker ahead of every later record at 89 ns
``test-anl-frer``             pass    7,425 analyzed frame ends, eight counters of every stream
``test-anl-frer-trig``        fail    worst FRER decision 106.0 ns, mean 101.0 ns (3.2)
``test-anl-stats``            pass    snapshot rows 0 to 127 at two keys around a step
``test-anl-corr``             pass    1,585 and 1,600 latency samples, 198 timeouts
``test-anl-sid``              pass    16,384 keys, every frame record's handle
``test-anl-sid-full``         pass    ninth key of a bucket pair refused with FULL
``test-trig-reset-core``      pass    no firing and counters at 0 after the reset, then one
                                      TRIGGER record for one arm
``test-anl-step-all``         pass    4,738 analyzed frame ends, 1,176 latency samples, the
                                      deciding loss 7.1 us after the step, one firing on time
``test-anl-reset-core``       pass    55 frames outstanding at the reset, every counter 0 after
                                      it, then 3,554 analyzed frame ends and 882 latency samples
                                      against the models, one firing
============================  ======  ==========================================================

The following table gives the timestamp agreement of identical frames, as the
difference of each port's error against the exact arrival time. The raw
difference also holds the lane placement, up to 0.32 ns.

==============  ==============  ==============  ===================
Port clocks     Worst pair      Raw worst       Ports unlocked
==============  ==============  ==============  ===================
+100 / -100     0.016 ns        0.285 ns        none
+50 / +25       0.010 ns        0.298 ns        none
+10 / 0         1.250 ns        0.960 ns        both
0 / -10         1.151 ns        0.960 ns        both
-10 / -25       0.529 ns        0.640 ns        -10 ppm
==============  ==============  ==============  ===================

3.1 Coverage
------------

The figures below are from ``make coverage`` in a full ``.ci/run`` from a
fresh clone, on the design as it now stands, except that ``test-top-step``
failed there on a model check of the time left that has since been corrected
in the testbench. They count the line and branch points of ``rtl/`` over
every run that passed.

The following table gives the coverage figures.

=====================  =========================  ===========
Figure                 Result                     Target
=====================  =========================  ===========
line points            96.6 % (1,601 of 1,658)    90 %
branch points          95.7 % (2,759 of 2,884)    90 %
cover points hit       83 of 89                   every one
=====================  =========================  ===========

The run holds 20 tests of ``tb_top``, 8 of ``tb_trig`` and 4 of ``tb_anl`` on
the seeds of their targets, and 19 unit testbenches on each of their seeds.
Left out are the self-tests, which run without the design, the timing tests,
the LATCOMP limit tests and ``test-anl-sid`` for their length,
``test-trig-latency`` and ``test-anl-frer-trig``, and the gate, drop, mode,
fragment-wrap and reset tests added with the gate and exactly-once work, which
are not yet in the runs. ``test-top-gate``, run once by hand in the coverage
build, fails under Verilator with 444 model errors on port 3 from 178 us on,
where it passes in the simulator. The following runs also fail under Verilator
alone (section 3.3), so their data is not counted and the target fails: the
unit testbenches of the record builder, the event lane and the event merger on
each of their seeds, and seed 3 of the receive FIFO's. The capture packer's
unit testbench does not build, because Verilator refuses its blocking and
non-blocking assignments to ``item_valid``. No point is excluded. The target
took 25 minutes inside ``make ci`` on eight cores, 73 runs passing. The six
cover points not hit are the builder drop record and its RECBUF source,
PT_GATE in a frame record, the two gate states with a change inside an
mPacket whose gate is closed or open at both octets, and filtered capture,
each of which the tests not yet in the runs are expected to reach.

The following table lists the files with the most points not reached and the
tests that would reach them.

=============================  ======  ========  ======================================================
File                           Lines   Branches  Test that would reach the points left
=============================  ======  ========  ======================================================
``isl_gate_step.v``            22/28   24/38     a step into the last cycle before a change, and one to
                                                 or past the change time, with a list running
``isl_capture_packer.v``       40/42   84/96     the capture packer's unit testbench, which does not
                                                 build under Verilator
``isl_gate_mirror.v``          43/49   33/40     a row access held while the list bank is busy, an
                                                 INTERVAL write refused during a commit
``isl_shadow_regs.v``          38/44   24/30     the registers' unit testbench (byte strobes, timed
                                                 apply, refused GO), which fails under Verilator
``isl_rx_delineate.v``         16/22   25/30     the receiver's unit testbench, not yet in the
                                                 coverage runs
``isl_record_builder.v``       3/5     31/38     builder drops and a full descriptor queue, in the
                                                 record builder's unit testbench
=============================  ======  ========  ======================================================

The following table lists the cover points that no run hit and the test that
must reach each.

================================================  ================================================
Cover point                                       Test that must reach it
================================================  ================================================
``cg_builder_record.cp_type.drop``,               a record buffer overrun at the top level, or the
``cg_builder_record.cp_drop_source.recbuf``       record builder's unit testbench under Verilator
``cg_builder_flags.cp_giant.set``,                ``test-top-config``, which stops under Verilator
``cg_capture_mode.cp_mode.filtered``,
``c_rec_filtered``
``cg_builder_flags.cp_gate_closed.set``,          a ``tb_top`` test that programs gate lists
``cg_builder_flags.cp_guard.set``,
``cg_builder_flags.cp_pt_gate.set``
``cg_gate_state.cp_state.change_closed_closed``   a list change inside an mPacket whose gate is
``cg_gate_state.cp_state.change_open_open``       closed, or open, at both octets
================================================  ================================================

3.2 Known issues
----------------

The following table lists the failing tests and the open findings.

=========================  ================================================================
Test                       Issue
=========================  ================================================================
``test-top-timing-sweep``  below about 25 ppm the servo has no beat flip within 100 us, so
                           ports keep their acquisition error of up to 0.64 ns
``test-anl-frer-trig``     an event held in FRER behind four bunched analyzed frame ends
                           takes up to 8 cycles there, so the decision comes up to
                           106 ns after the deciding octet
``coverage``               10 of 89 cover points are not hit, and 15 runs fail under
                           Verilator alone (3.1, 3.3)
=========================  ================================================================

3.3 Verilator and random start state
------------------------------------

The top-level testbench also builds under Verilator with ``--binary --timing``
(``make test-top-verilator``). The build had taken about 40 minutes because
Verilator copied every task and function body into each place it is called,
and the testbench's helpers call each other in layers. With inlining turned
off and the generated code split into smaller functions the build takes about
two minutes on two cores, and ``make test`` runs smoke, bufends, timer,
closetable and config under it.

The config test had stopped under Verilator at 282.88 ns on the register
checker's ``a_lag_never_rises``, in the cycle after an apply that raises port
1's LATCOMP. The lag had not risen outside the apply. The property read
``$past`` of a wire declared inside the checker's per-port generate loop, and
Verilator 5.052 gave that ``$past`` the history of port 0's wire, which a
small module with the same loop shows as well. The two lag properties now
compare against last cycle's lag held in flops of the loop, and both
simulators agree.

The unit testbench of the registers stops under Verilator on its own check
of the unit valid signals, and the unit testbenches of the record builder,
the event lane and the event merger report errors on each of their seeds, and
the receive FIFO's on seed 3. Each of these runs passes in the simulator. They
are in ``make coverage``, which fails for them, and none is yet explained.

The coverage builds also showed three testbench constructs that Verilator
handles differently. A comparison with ``1'bx`` is true for a 0 in its
two-state model, so ``tb_trig`` tests its trigger outputs with ``$isunknown``.
The FRER unit testbench increments a sequence number in a statement of its
own, and the trigger sequencer unit testbench packs its stage settings.
Covergroups in ``dv/cover`` are sampled with arguments from an ``always``
block, because a covergroup that read its module's signals counted the
signals of one record builder in all four copies.

The random start state of the design comes from the simulator option that
``SIM_RANDOM_INIT`` in ``tools/tools.mk`` passes. The random test, the
integration test and several unit tests run from it.

3.4 Layout
----------

``make pnr-unit UNIT=name`` synthesizes one unit alone, places and routes it
with the stock flow on ASAP7 under the block's constraints, proves the routed
netlist equal to the unit's RTL, and then judges the flow's reports. A unit
passes only with every net routed, no routing violation, no antenna net, and
no negative setup or hold slack at either corner (WC and BC). A missing
report, metric or path section, or a line of the worst-path sections that
cannot be read, fails the run. The unit's clock is 2,560 ps, its inputs
carry 800 ps maximum and 100 ps minimum delay, and its outputs 800 ps maximum
and -100 ps minimum.

The following table lists the units laid out so far. Slack is the worst over
both corners, with the corner of the worst path.

======================  ========  ==========  ===========  ===========  ============  ======
Unit                    Cells     Routing     Setup (ps)   Hold (ps)    Equivalence   Result
                                  violations
======================  ========  ==========  ===========  ===========  ============  ======
``isl_rx_port``         14,182    0           240.9 (WC)   14.7 (BC)    proved        closed
``isl_port_time``       3,851     0           361.6 (WC)   16.4 (BC)    proved        closed
``isl_stream_id``       80,825    0           69.0 (WC)    12.6 (BC)    proved        closed
``isl_time_base``       55,988    0           122.5 (WC)   10.7 (BC)    proved        closed
``isl_dma``             91,346    0           133.8 (WC)   8.5 (BC)     proved        closed
``isl_regs``            21,044    0           340.6 (WC)   10.5 (BC)    proved        closed
``isl_event_merger``    60,266    7,871       414.6 (WC)   16.6 (BC)    not run       open
``isl_frer_counts``     203,735   0           304.9 (WC)   4.0 (BC)     proved        closed
======================  ========  ==========  ===========  ===========  ============  ======

``isl_frer_counts`` is not yet part of the block and is not in the make
variable ``PNR_UNITS``, so ``make pnr`` does not lay it out. Its row comes
from ``make pnr-unit UNIT=isl_frer_counts`` on the current RTL.

``isl_rx_port`` and ``isl_time_base`` were laid out before the receiver's
split CRC step and the servo's split pair sum were merged, so their rows are
of the earlier RTL and must be taken again. The other rows are of the current
RTL.

The first attempt at ``isl_port_time`` missed hold by 38.4 ps at BC. Its
outputs leave flops directly, and the stock repair stopped at its buffer limit
short of the 100 ps output hold. The hold repair after the clock tree
(``pnr/hold_repair.tcl``) closed it in the second attempt. The first attempt
at ``isl_regs`` stopped at pin placement, because its 2,716 ports did not fit
the die edge at every second track. With pins on every track the second
attempt closed. ``isl_event_merger`` places 64 macros in a core of
53,000 um2, and its global route left 1,759 tracks of overflow. Its first
attempt was stopped in detailed routing with 6,135 violations after five
passes. The second attempt, at 25 % core utilization (``PNR_SETTINGS``), cut
the overflow to 407 tracks but still had 7,871 violations after three passes,
when it was stopped. Its row gives that attempt, with the slack after global
routing. The unit is listed as not closed. The cell counts are those placed, with tap cells
and the buffers of timing repair, with 40 macros in ``isl_stream_id`` and one
in ``isl_dma``. The
other units of the list in the README were not laid out yet.

3.5 Netlist simulation
----------------------

``make test-gate-reset`` runs the whole-design netlist of ``make synth`` in
the simulator with the PDK's cell models and no timing checks. Every flop
starts unknown. The resets are held for 16 core cycles and released, and
after 64 more cycles the control outputs are sampled on each of 256 cycles.
The AXI-Lite ready signals, ``m_axi_bready`` and ``pps_out`` must be known,
and ``m_axi_awvalid``, ``m_axi_wvalid``, ``s_axil_bvalid``,
``s_axil_rvalid``, ``trig_out`` and ``irq`` must be low, because nothing is
enabled. An ID register read must then return the ID. The test passed on a
netlist of 1,633,674 cells. The same testbench with the resets never asserted
fails on unknown outputs, which shows that the check can fail.

``make test-gate-smoke`` runs the top-level smoke test on the same netlist,
without the bound checkers, which name RTL signals. It passed with 1,532
checks and 5 records in 14 minutes. Both tests ran on a
netlist synthesized before the latest changes to the record lane, the parser
and the record builder, so they must be repeated on a new ``make synth``.

4 Not Run
=========

The following checks are not run in this release.

=====================================  ==========================================================
Check                                  State
=====================================  ==========================================================
Coverage with a random start state     the coverage runs start from zeros, because Verilator
                                       would randomize the testbench's variables as well
Coverage of failing runs               runs that fail under Verilator alone add no data (3.1)
Formal proofs                          the receive FIFO and the record lane only, both bounded
                                       (2.4); none for the event lane, FRER, the trigger
                                       sequencers or the capture packer
Layout of most units                   ``make pnr`` is set up, and only the units of section
                                       3.4 were laid out
Timing of the clock crossings          the one-period bounds of the crossings are in the
                                       constraints, but the top level, where the crossings
                                       are, has not been laid out or timed against them
Gate list stop (ENABLE cleared)        checked at unit level only, ``tb_top`` never clears
                                       ENABLE under traffic
A port reset alone in mid-frame with   checked for the capture path and the tracker
gate lists and FRER streams on that    (``test-top-reset-port``, ``test-top-reset-open``),
port                                   with no gate list or FRER stream on the port
A backward step with frames in flight  ``test-top-gate-step`` runs gate lists across a
while gate lists, triggers and FRER    backward step and ``test-anl-step-all`` runs FRER, a
run                                    trigger, the correlator and a snapshot across one,
                                       but no test runs them together
Octets of dropped builder markers      ``test-top-dropmix`` checks the counts and the total
                                       octets, but its builder markers count line events,
                                       whose WIRELEN is 0
The changed FRER plan beyond its       not built. The verdict stages are tested alone by
verdict stages (row table, stage G,    ``test-unit-frer_verdict`` and the counter pipeline by
lane hold, verdict join)               ``test-unit-frer_counts``, and neither is part of the design
=====================================  ==========================================================

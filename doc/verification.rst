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

The testbench gives the model the slot of every burst it queues, and the
model follows the word and lane of every ``/S/`` and of the end of its
mPacket. It applies the same-word rule of section 5.2 of the interface
specification and expects a refused start as a record of length 0 with a code
error. A ``/S/`` in one of the two delivery words of such a start is received
without data as well, and a ``/S/`` found while such a start waits for its
delivery words starts nothing and is counted in an error line event at its
own time. After a receive clock cut the testbench gives the first
slot of the first word that the PCS model sends when the clock returns, where
the cut mPacket ends.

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

The model also decides every commit by the lead rule of section 16.3.1. The
old list departs from its normal cycles at ``E`` when its last cycle is
truncated or unchanged, and at ``E - r``, where the held entry begins, when it
is extended. A commit whose departure lies less than 16,384 ns after the core
time of the COMMIT write is refused. The testbench brackets that time by the
simulation times before and after the write, and within 40 ns of the limit
either outcome is accepted, because the design converts the time with its own
offset. A refused commit must set REFUSED and add one to REFUSALS, and the
model keeps the old list.

The time left code (LEFT_EXP and LEFT_MAN in word 0) is compared on every
frame record whose gate bits are compared. The model takes the close distance
of the steady run of cycles and the limits of a step or change pending for the
first octet (16.5.1), and codes the result as section 6.3.1 gives. Whether a
step or change is pending at the START entry is fixed by the test's timing
except in the first 2,000 ns after a step request, within 100 ns of the step
instant and from the COMMIT write until PENDING has been read, and there
either reading is accepted. A truncated record must carry code 0.

The trigger model orders the events of every port and the trigger inputs by
time and port, runs the four sequencers over them and gives every firing its
event time, its fire time and the latest start of its decision cycle. That is
the event time plus ``L_evt``, the largest LATCOMP and 2.56 ns x (9 + W) with a
lane wait W of one cycle, the same for every event class, because the decision
comes in the fifth cycle after the lane presents the event
(Islander-TSN Microarchitecture, section 8.2). A firing whose fire time lies
after that bound must assert ``trig_out`` on time, and ``tb_trig`` checks its
edge against the first cycle whose core time is at or after the fire time in
its TRIGGER record. The FRER field of an end event is the FRER model's verdict
for that frame end, and the gate lists of the trigger model run on PTP time
across a step. Where a test sets the time base's increment, the testbench
computes the core time of every cycle itself, from the reset increment and the
cycle count since monotonic time 0, or from a trigger input event's time and a
whole increment of 2^-16 ns units, and checks the edge against it exactly. The
PTP time of a firing is found from its TRIGGER record by walking the time-step
markers after it, and compared with the fire time plus the offset of the steps
the test made.

The correlator model takes the port roles and pair settings of each apply from
the first event whose time in ns is at or above the apply's key, and the
stimulus keeps every ``/S/`` out of the span from 700 ns before a key to 600 ns
after it.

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

``make ci`` runs lint, the elaboration check, every test target, the mutants,
their equivalence runs, the proofs and coverage, the longest first. The checks
are the targets of one make with as many job slots as the machine has cores
(``CI_JOBS``), and the coverage builds and runs, the compiler jobs of each
coverage build, the proofs and the mutant runs take their slots from that
make's job server as well. A core freed by a short check therefore goes to
whatever coverage run or proof is waiting, and no check holds a fixed share.
``test-top-verilator`` starts last, because it runs on the coverage build of
``tb_top`` and would otherwise hold a slot while that build runs. The summary
gives each check's result, wall time and processor time (user and system time
of the check and every process it started), and the totals. The simulator
runs one thread per test, because the checks side by side already fill the
cores.

The following table lists the tests.

==============================  ==================================================  ==================
Target                          What it checks                                      Covers
==============================  ==================================================  ==================
``test-top-selftest``           model decoding of known mPackets, record matching   environment
                                that fails on a wrong field, PCS lane placement at
                                four clock offsets against a wire monitor, memory
                                model with an error burst (no design)
``test-top-smoke``              one frame per port, every field against the model   capture path
``test-top-throughput``         four ports at line rate for 20 us, 64 to 9,216      line-rate target,
                                octets with 65-octet frames in half the traffic,    DR-13
                                preempted frames with express frames between
                                fragments, snap 128, 80 % acceptance, responses
                                within 2 us, 4 KiB buffers, no drop
``test-top-timing``             identical frames at one instant on four ports at    timestamp target,
                                +100, -100, +50 and +25 ppm after 100 us, the       DR-12
                                +/-100 ppm pair within 1.0 ns
``test-top-timing-sweep``       the same at +10, 0, -10 and -25 ppm, every pair     DR-12
                                within 1.0 ns
``test-top-silent``             three ports at line rate and one silent, no stall   corner case,
                                and no loss                                         DR-06 watermarks
``test-top-tie``                identical frames at one instant on ports with       DR-06
                                identical clocks, ring order of equal keys
``test-top-step``               a backward and a forward step with line-rate        DR-08
                                traffic, markers, epochs and linear times
``test-top-bufends``            record sizes from 40 to 160 octets meeting every    DR-04
                                buffer end, every pad length seen
``test-top-timer``              timer close of a nearly empty 1 MiB buffer, then    DR-04
                                line rate with no loss
``test-top-axierr``             SLVERR on a middle data burst under load, error     DR-07
                                completion, restart, marker first, exactly once
``test-top-reset-port``         each port reset alone in mid-frame, an mPacket in   DR-10
                                the first cycle after each reset, exactly once
``test-top-reset-core``         core reset alone under traffic, a register read in  DR-10
                                the first cycle after it, exactly once afterwards
``test-top-abstime``            monotonic time against the end of the core reset,   time base
                                through ``pps_out`` and the timestamp constant
``test-top-bigrec``             records longer than a 4 KiB buffer dropped with     staging drops
                                staging markers
``test-top-lines``              line events of every kind, the first of each port   line events
                                before any mPacket and reported under the
                                configuration in force from its key
``test-top-stall``              host memory stops taking beats for 25.6 us at line  staging drops,
                                rate, drops counted by the packer and not by the    exactly once
                                builders
``test-top-clockloss``          a receive clock stops for 10 us in mid-frame three  truncation,
                                times, the cut frame has no ``/T/`` and is closed   exactly once
                                as truncated, the next ``/S/`` in the first word
                                after the clock returns, refused by the same-word
                                rule twice (recorded without data) and accepted
                                once, every ``/S/`` after the stop recorded with
                                its SEQ
``test-top-config``             capture filter with two masks, latency              capture filter,
                                compensation of 0.5 to 1,000 ns, maximum length     timestamps
                                1,000 with giants, 20 % errors, BLD_FILTERED
``test-top-random``             random traffic, errors, line events, clock          all
                                offsets, snap, buffer size and backpressure,
                                random comparators, class maps and IP
                                EtherTypes, and a random gate list on every port
                                that takes over under traffic, on three seeds
``test-top-gate``               line rate with preemption on four ports, random     gate mirror,
                                lists of up to 1,024 entries with intervals of 64   comparators,
                                to 6,000 ns, cycles above and below the sum of the  PT_GATE
                                intervals, base times long past and ahead, random
                                comparators, class maps and IP EtherTypes (moved,
                                swapped and shared), a second list on every port
                                committed under traffic, the tracker's gate
                                counters, the time left code of every record
``test-top-gate-change``        a change time inside a 1,518-octet frame on every   R2-2
                                port at once, the operational list registers, a
                                commit refused for its lead with the old list
                                still checked, admin writes refused
                                while a change is pending, an extended last cycle
                                with traffic in its held entry
``test-top-gate-step``          a backward step 500 ns before a change time and a   R2-2, DR-08
                                forward step past it under line-rate traffic, then
                                a port reset while its list runs
``test-top-gate-late-base``     a list of 396 entries on port 3 whose base time     gate mirror,
                                follows its change time by 2,368 ns, with a cycle   commit lead
                                of 96,710 ns and an extension of 67,755 ns, and a
                                second list committed under traffic whose change
                                falls in the first cycle within the extension, so
                                its hold would start before the commit, then the
                                commit refused with REFUSED and REFUSALS, the
                                operational registers and every record's gate bits
                                after it from the long list, no record in a held
                                entry
``test-top-gate-late-accept``   list A with an extension of 1,800 ns on every       gate mirror,
                                port, then on each port a commit whose hold would   commit lead
                                start 300 ns inside the lead (refused) and one
                                whose hold starts 200 to 1,400 ns after it
                                (accepted), every record through the holds and
                                the changes checked, the operational registers
``test-top-pcapng``             every template frame captured whole, the ring       capture format
                                converted to pcapng and every frame decoded by
                                tshark, every record's header as a packet comment
``test-top-closetable``         4 KiB buffers closed by a 40-cycle timer at line    close table full,
                                rate, completion responses held back 12 us so the   timer close under
                                close table fills, every staging drop accounted     load
                                to its marker
``test-top-preempt-errors``     verify, respond and bad SMD mPackets, a fragment-   tracker decisions,
                                count break, a start while a frame is open, a       mPacket kinds
                                continuation with none open and a short fragment,
                                on three ports with preemption handling and one
                                without
``test-top-verilator``          the testbench built with Verilator and run on       second simulator
                                smoke, bufends, timer, closetable and config, the
                                timer ring decoded by tshark
``test-top-fragwrap``           fragment counts wrapping from 3 to 0 on every       corner case,
                                port between line-rate traffic, whole, with the     preemption tracker
                                continuation after or before the wrap missing,
                                with two wraps and with the final fragment
                                missing, FRAG_BREAK and the tracker bits of every
                                record and the tracker counters against the model,
                                FRAG_BREAK on exactly the continuations after a
                                missing one, no record skipped and no drop
``test-top-modes``              three applies at keys 10 us ahead of line-rate      run-time modes,
                                traffic, each changing every port's role,           adoption
                                preemption handling and stream method (with keys
                                of every method in the stream table) and setting
                                its snap length and filter, APPLY_KEY and
                                ROLE_STATUS after each, capture mode from
                                continuous to filtered to
                                a triggered stop on a trigger input with
                                POST_COUNT and back to continuous
``test-top-dropend``            records longer than a 4 KiB buffer dropped with     staging drops,
                                nothing after them, with a buffer open or none,     exactly once
                                every staging marker counted exactly and at the
                                host within the bound, no frame after the last
``test-top-reset-open``         each port reset alone inside an express frame       DR-10, R3-4
                                while a preempted frame is open, its continuation
                                at the first word after the reset, FRAG_BREAK,
                                CONT_NO_OPEN and ABANDONED each rising by one
``test-top-adopt-pending``      two applies on idle ports 0 and 1, the first with   AD-03, rule of
                                another snap length, preemption handling, stream    adoption
                                method and on port 0 a LATCOMP of 60,000 ns, then
                                on each port an mPacket stamped 10 us before the
                                second key and taken after its pulse, which runs
                                under the first apply, and one 20 us after the key
``test-top-adopt-restart``      an apply with preemption handling on and its key    AD-02, receiver
                                1 ms ahead made during a receive-domain reset of    restart
                                port 0, a start fragment 512 ns after the reset
                                that is bad SMD under the word in use, and one
                                after the key that is a start
``test-top-line-idle``          ten line-event runs on each port 1,000 cycles       rule of adoption,
                                after the apply of the bring-up, ten once the       line events
                                ports lock, and ten each 10 us before and 2 us
                                after the key of a timed apply that changes every
                                LATCOMP, with no mPacket before them, each a LINE
                                record compensated by the LATCOMP in force
``test-top-adopt-split``        a timed apply that raises LATCOMP to 60 to 150 ns,  rule of adoption
                                the snap length to 224 and the stream method by
                                one, with 300-octet mPackets 260 ns apart across
                                the key, one of each port between the key and the
                                key plus its new LATCOMP, every record's time,
                                CAPLEN and stream handle under one apply, the new
                                one from the first that takes it
``test-top-port-ctrl-bits``     0xFFFFFFFF written to every PORT_CTRL, which reads  register access
                                0x77 in the shadow and the applied view
``test-top-step-zero``          a step of offset 0 at the present time plus 3 us    DR-08
                                with the four ports at line rate, EPOCH 1, one
                                marker and no assertion
``test-top-dropmix``            line events every third word on four ports while    builder markers
                                the host memory takes nothing for 50 us, so the     dropped in staging,
                                builders drop and the packer drops their markers,   exactly once
                                each counted as the records it stands for,
                                PK_DROPS and PK_DROP_OCTETS against the markers
``test-top-dropwire``           the storm of ``test-top-dropmix`` with a 64-octet   builder markers
                                frame as every 16th item, so the builder markers    dropped in staging,
                                dropped in staging count frames' WIRELEN,           drop octets
                                PK_DROPS and PK_DROP_OCTETS against the records
                                missing from the ring, split by the builder
                                counters into packer drops (LEN) and dropped
                                builder markers (WIRELEN)
``test-top-dropstall``          the storm with frames while the host memory runs,   builder markers
                                stopped for 25.6 us in its middle as in             dropped in staging,
                                ``test-top-stall``, builder markers that count      drop octets
                                frames both in the ring, each checked against the
                                records it stands for, and dropped in staging,
                                PK_DROPS and PK_DROP_OCTETS as in
                                ``test-top-dropwire``
``test-top-axierr-markers``     SLVERR on a data burst late in the storm with       DMA error marker,
                                frames while the host memory runs, so the lost      builder markers
                                buffers hold builder markers that count frames,
                                then error completion, restart, marker first,
                                and the DMA error marker, PK_DROPS and
                                PK_DROP_OCTETS counting the records and octets
                                those markers stood for, 64-octet frames over
                                10 us after the restart
``test-top-hidden-start``       on every port between line-rate traffic, a short    receiver,
                                mPacket B whose ``/S/`` shares a word with the      exactly once
                                ``/T/`` before it and is refused, an mPacket C
                                with its ``/S/`` in the first or second word after
                                B's, short or not, and a frame D after C's
                                delivery words, B and C recorded without data, D
                                with its data, no drop, and in a third of the
                                rounds B and C of their headers alone and a
                                third ``/S/`` while C waits, counted in an error
                                line event
``test-top-longmix``            four ports at line rate, 5% long frames, no drop    record buffer
``test-top-longmix-ideal``      the same against a host that takes every beat       record buffer
``test-top-cut-reset``          core reset while a receive clock is stopped         receive FIFO
``test-top-cut-apply``          receive clock of port 2 stopped 2 to 10 core        receiver,
                                cycles after the W handshake of the first apply     configuration
                                after reset, a core reset during the cut and port   crossing
                                2 set up disabled, after which port 2 has no
                                record, the other ports have every frame once with
                                no drop, and port 2 records again once enabled
``test-top-stop-idle``          RUN cleared with one record or whole lines in the   DMA stop,
                                open buffer, STATUS read 1 to 30 cycles later and   STATUS.IDLE
                                CLEAR written once a read says stopped (or with
                                its data 9 cycles after the CTRL write), after
                                which no AXI write follows and CLEAR is obeyed
``test-top-tb-status``          eight rounds that set REFUSED by a SET or STEP      time base STATUS,
                                while a step is pending and PPS_IN by ``pps_in``    IRQ_STATUS, W1C
                                edges (none captured with PPS_IN_EN clear, none     access rules
                                flagged with PPS_IN_IRQ_EN clear), then write
                                every writable time base register, read-only
                                words and holes, COMMAND with the SET or STEP
                                refused, and the word at 0x004 of every other
                                window and of the reserved ranges, all with bits 1
                                and 2 set, each followed by reads, after which
                                both flags, IRQ_STATUS.TIME and ``irq`` are
                                unchanged, then STATUS writes of 0, of read-only
                                bits and with a partial strobe clear nothing, and
                                bit 1 or bit 2 alone clears only its own flag
``test-model``                  the analysis model against hand-computed cases      environment
                                (CRC-64 check value, hashes, fragment-count wrap,
                                truncated and extended last cycles, changes and
                                steps inside frames, time left cut at a change,
                                time left codes)
==============================  ==================================================  ==================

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
``test-trig-ontime``            trigger edges at delays of 115 and 1,000 ns on markers
                                of four ports deciding in one batch, and on FRER
                                duplicates, losses, reordered and rogue frames with
                                the four ports' frame ends bunched, at the 100 ns
                                default delay; every edge in the first cycle at or
                                after the fire time that its TRIGGER record gives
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
``test-trig-step-gate``         gate lists on ports 2 and 3, a FRER stream bunched on
                                four ports and four armed sequencers (closed gate,
                                FRER reordering or rogue, a FRER duplicate after a
                                timer, a window) across a step of -3 us with frames
                                in flight, which moves the gates' phase by 1 us;
                                every firing, edge and TRIGGER record against the
                                trigger model with the gates on PTP time, and the
                                gate bits and time left of every frame record
                                against the gate schedule of the analysis model
``test-trig-stop``              triggered stop with the post-trigger count ending
                                across buffer boundaries, STOPPED and drops after it
``test-trig-stop-axierr``       triggered stop with an AXI error in flight
``test-trig-latcomp-lane``      latency compensation at the event lane's limit
``test-trig-latcomp-marker``    latency compensation at the TRIGGER marker's limit
``test-trig-reset-core``        a core reset alone with a gate list running, closed-gate
                                events counted by one armed sequencer, a trigger input
                                edge by another and FRER duplicates of a stream bunched
                                on four ports by a third, and a statistics snapshot
                                scheduled; a read and an mPacket at the pins in the
                                first cycle after it, no firing from any arm, no gate
                                list running, no snapshot, every trigger and event lane
                                register at its reset value; then one firing for one
                                arm against a model started at the reset, and SEQ from
                                0 on every port
``test-trig-step-fire``         four marker sequencers at a delay of 3 us, a forward
                                and a backward step of 40 us between event and firing,
                                a step after a firing, and a step inside the
                                post-trigger count of a triggered stop; every TRIGGER
                                record's event epoch, fraction and delay, the PTP time
                                of each firing walked through the time-step markers
                                against the steps made, and the STOPPED record's event
                                time in the trigger's own epoch
``test-trig-edge-increment``    trigger input firings at a delay of 128 ns under the
                                reset increment, where about one fire time in six lies
                                one 2^-16 ns unit above the cycle before plus 0x2_8F5C,
                                then at 41,943 ns and 167,773 ns with the time base set
                                to 0x2_8F5C and 0x2_8F5D units per cycle, where the fire
                                time equals a cycle's time; every edge in the first cycle
                                whose core time is at or after the fire time
``test-trig-arm-idle``          a trigger input sequencer of COUNT 2 to 5 and DELAY 100 to
                                300 ns applied at once with every port idle, armed 8,000
                                cycles later, then COUNT + 2 edges 1 us apart, and one
                                firing, on edge COUNT, in the first cycle at or after its
                                fire time
``test-trig-idle``              a TRIGGER record reaches the ring, every port idle
``test-trig-latcomp-spread``    LATCOMP 5,000 ns on port 0 only, no event lost
``test-trig-latcomp-rated``     line rate on four ports at a 68 ns LATCOMP spread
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
``test-anl-frer-trig``          replicas of two streams on four ports of 64-octet
                                frames at line rate with the frame ends of every
                                slot bunched, losses, reordering and rogue frames
                                injected; one sequencer per verdict kind at a delay
                                of 1 ns, re-armed after every firing; every firing
                                matched to a model verdict by its TRIGGER record,
                                every loss, reordering and rogue verdict of the run
                                fired on, each decision below 100 ns after its
                                deciding octet at LATCOMP 0, LAT_MAX below 100 ns
``test-anl-stats``              a snapshot at a PTP time with four ports at line
                                rate, a backward step before a second snapshot
``test-anl-corr``               two tap pairs, by stream and sequence and by
                                signature, at line rate, lost, late and preempted
                                frames, a backward step, histograms and statistics
``test-anl-sid``                16,384 keys, 4,096 streams on all four ports, every
                                frame record's handle
``test-anl-sid-full``           a bucket pair filled to refusal
``test-anl-roles``              two tap pairs, by stream and sequence and by
                                signature, switched by applies at PTP times in
                                mid-traffic: port 1 to independent, so only pair 1 is
                                valid and its keys change lanes, then both pairs
                                reversed; frames in flight across each key; counters,
                                statistics and histograms against the correlator
                                model, roles adopted as section 22.7 of the interface
                                specification gives
``test-anl-roles-early``        the same with one frame on each pair right after the
                                bring-up apply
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
                                packer and sequencers at 0, every histogram bin 0
                                and every trigger register at its reset value; then
                                statistics with a snapshot, FRER and the correlator
                                against models started at the reset, one firing for
                                one arm, SEQ from 0 on every port
``test-anl-reset-port``         a reset of port 0 alone 250 ns into an express frame,
                                with a start fragment of another stream open there,
                                its continuation in the first word after the reset,
                                replicas of stream 1 on ports 0 and 2 and of
                                stream 2 on ports 1 and 3 at line rate, and a gate
                                list closing classes 1 to 3 running on ports 0 and 1;
                                every frame record of ports 1 to 3 once at its time
                                and their end event counters against the model, the
                                port 0 mPackets each once with distinct SEQ, the cut
                                one truncated with CHECK 3, the continuation with
                                PT_SEQ and no FRAME_END, ABANDONED and CONT_NO_OPEN
                                once, FRER counters of all three streams against the
                                model, both gate lists still running and the gate
                                bits and time left of every frame record against the
                                gate schedule, and two sequencers on duplicates of
                                ports 1 and 3, armed in and after the reset, on time
                                in their exact cycles
``test-anl-reset-port-1``       the same with port 1 reset, port 3 carrying stream 1,
                                ports 0 and 2 stream 2 and the lists on ports 1 and 0
``test-anl-reset-port-2``       the same with port 2 reset, port 0 carrying stream 1,
                                ports 1 and 3 stream 2 and the lists on ports 2 and 3
``test-anl-reset-port-3``       the same with port 3 reset, port 1 carrying stream 1,
                                ports 0 and 2 stream 2 and the lists on ports 3 and 2
``test-anl-reset-port-word7``   the same with the continuation's ``/S/`` in lane 3 of
                                the seventh word after the reset's release, where
                                the ordinary placement puts it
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
Does an express mPacket cut by a port reset complete  no, the tracker forgets the mPacket in progress
a frame for FRER and the statistics (17.10, 18.2.1)   and gives no result. ``test-anl-reset-port`` cuts
                                                      a frame without a stream handle and compares only
                                                      the MPACKETS and TRUNC counters of that port
Which instant a time counter value stands for         the rising edge that samples the word, as 5.5
(sections 4.1 and 5.5)                                now states; the abstime test holds the constant
                                                      within 3 ns
Runt threshold per kind (5.6 says below 64, 6.3 says  below 64 octets for every kind, as 5.6 gives
the minimum for its kind)
Does STEP_OFFSET hold the change or the new offset    the change D of section 4.2
Which mPackets take the old configuration right       none: the receiver returns to its reset word, which
after a core reset                                    disables it, when the reset closes its FIFO (5.8).
                                                      ``test-integ-smoke`` checks that an mPacket in the
                                                      first cycle after the reset is neither recorded nor
                                                      counted
Does a port that a core reset disabled take a SEQ     no, it reports nothing and hands over no START
for the mPackets it still receives (5.8, 6.3)         entry, so the first record of every port after
                                                      the reset has SEQ 0, as both core reset tests
                                                      check
How long an applied word takes to reach the receive   up to 200 ns, so mPackets that start in that time
domain after its key (an mPacket that starts before   after the key may miss it. ``test-top-modes`` starts
it arrives keeps the word in use, 5.8)                no mPacket from 150 ns before a key to 450 ns after
Which entry an extended last cycle holds from         the last entry run before ``S + C0``
``S + C0`` to ``E`` (16.3.2)
Does a swap or step between the first octet and the   yes, such a close gives GATE_CLOSED without GUARD,
first closed octet rule GUARD out                     as the microarchitecture's gate outputs state
Where a cut mPacket ends for the same-word rule       at the first idle or ``/S/`` of the first word that
(5.2)                                                 the PCS sends after the clock returns. The word
                                                      left on the pins from before the stop is sampled
                                                      first and counts as data of the cut mPacket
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
                      ``/S/`` on every pair of lanes, starts received without data,
                      the next ``/S/`` in either of the two words after such a
                      start on every free lane, chains that discard one and three
                      starts into an error line event,
                      the word in force for each mPacket when a newer word arrives
                      two to six cycles after its ``/S/`` word, in normal operation
                      and after a port reset, words taken on an idle port at their
                      keys with line events alone after the first, and FIFO closes
                      that return the port to its reset word
async_fifo            crossing under traffic, each reset alone, pointer clears,
                      eight write clock cuts with words in flight, every word
                      written before a cut read during it
async_fifo_stop       the FIFO with its reset synchronizers as in the block: a
                      core reset while the write clock is stopped with words in
                      the FIFO, and a receive reset while the read clock is
                      stopped, each six times; no word from before the reset
                      read after the side's first three edges past it, the read
                      side closed while the write clock is stopped, and every
                      later word read once and in order
time_base             PTP time, set, steps with the step lead and of offset 0, slew,
                      1PPS, servo, a core reset while a receive clock is stopped
                      with a correction pending or in either synchronizer flop,
                      with no correction from before the reset applied, and the
                      STATUS W1C bits, each cleared by its own bit alone and kept
                      through writes to other registers, reads of STATUS, a 1PPS
                      capture under a held STATUS write and bus states of other
                      windows at offset 0x004, with data bits 1 and 2 set
bus_sync, ram         configuration crossing, a core reset while the receive
                      clock is stopped with a request in its synchronizer, with
                      no word from before the reset delivered when the request
                      waited in the first flop, RAM wrappers against their macros
record_builder        records, drops, filter with comparators, analysis fields, the
                      time left code over every exponent and at saturation,
                      bank of each START, two applies without a START between them,
                      time replacement
event_merger          record lane order, ties, steps, late items, D_rec
capture_packer        packing, buffer ends, timer, staging drops, steps, TRIGGER and
                      STOPPED records, triggered stop, notice queue, staging markers
                      with no record after them within the stated bound, a timer
                      close held back by a full close table, dropped builder drop
                      markers counted by their content, builder and staging
                      markers lost to a DMA error (some read after it), steps at
                      and before trigger times, notices placed behind a step, a
                      step inside the post-trigger count, the restart after an
                      error while dropped records keep arriving, notices placed
                      by the lane's pass behind a record still in flight and
                      never by the pass of the notice before, and ``buf_open``
                      against the model's open buffer and owed closes, up until
                      the close of a stop is taken and down in the next cycle
dma                   descriptors, bursts, completions, errors, throughput, and
                      RUN cleared with records that fill no line (placed up to
                      12 cycles before the write, closed 0 to 40 cycles after
                      it), with IDLE 0 and CLEAR ignored until the completion is
                      written
regs                  every register, all ones into every port register, apply,
                      apply tags, settling after a key already past, unit
                      windows, first cycle after reset
hdr_parser            every header form from scapy cases, comparators at every
                      anchor, signature, stream keys, fragments with express frames
                      between, early class, adoption, moved TPIDs, R-TAG, PTP and
                      IP EtherTypes and PTP ports
stream_id             hashes, fill order, refusal, moves, four ports at full rate
gate_mirror           lists against a C model of the schedule on every entry, changes,
                      steps, refusals, long windows, mixed classes, swap hold,
                      commits either side of the lead to an extended cycle's hold
preempt_tracker       every decision kind, fragment-count wrap, gates during a
                      preemption, port reset between fragments
event_builder         event times, kinds and payload, mid-frame decisions
trig_in               edges on the four inputs against the stated resolution
event_lane            order, two releases per source, late events, tokens, LATCOMP,
                      arrival and release registers, the row hold of analyzed frame
                      ends with row_ok after random delays and stale in reused entries,
                      a full queue behind a held frame end refilled in the next cycle
trigger_seq           every trig_out edge to the cycle, windows, timers, thresholds,
                      late firings, one firing per arm, FRER verdicts two cycles
                      after their batch with noise in the lane's own FRER field,
                      shadow writes in the cycle of an apply and the cycle after,
                      applies of new stage values during traffic with a second
                      apply right after the batch that adopts the first, an apply
                      that only tokens make active followed by an arm,
                      with ``core_time`` advancing by 0x2_8F5C and 0x2_8F5D as the
                      time base does, and fire times one unit below, at and one
                      unit above the core time of cycles entered by each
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
frer                  the unit beside the lane with a lane model: arrivals, releases
                      held on the row-ready flags, hints before, in and after the
                      arrival cycle or none, replicas on two ports in one cycle,
                      commands in traffic; every verdict, every row written after
                      a batch and every count request against the sequential C
                      model, READ results of every stream, SKIPPED for frame ends
                      of the last cycles of the walk and CMD refused there, a
                      lane that holds every event while the table fills with
                      held entries (OVERFLOW, no stall), a reset in traffic
stats                 snapshot at a PTP time with five events a cycle, steps,
                      consistent 64-bit reads
lat_corr              pairing, timeouts, scrubber, refusals, histograms, snapshot,
                      an apply that no frame reaches before the next apply, an
                      apply that changes a pair's method with copies in flight
====================  ==============================================================

The integration testbenches smoke and longmix drive the whole design at its
pins with a host and an AXI slave of their own, and check every record
against the frames sent, without the reference model. Both take the design's
wiring, register access, descriptor posting and bring-up from
``dv/integ/isl_integ_bench.svh``. The following table lists them.

====================  ==============================================================
Testbench             What it checks
====================  ==============================================================
smoke                 low load, mixed traffic with errors, four ports of 65-octet
                      frames at line rate, descriptor starvation, port and core
                      resets in traffic, with the analysis results stood in
longmix               four ports at line rate with preemption handling on and snap
                      128, 64- and 65-octet frames with one frame in twenty an
                      express frame of 2,000 to 9,216 octets, first into an ideal
                      AXI slave and then into one that takes 80 % of beats and
                      answers each burst 2 us after its last beat; every frame
                      recorded once, no drop marker, BLD_DROPS and PK_DROPS 0
====================  ==============================================================

``make test-integ-lane_notice`` runs the record lane and the capture packer
together, with models of the record builders, the record buffers and the DMA
and both bound checkers. Trigger notices arrive 100 ns after their events,
which come while every port is idle, during a long mPacket that started before
the event, before a long mPacket, ahead of a descriptor that breaks its bound
and at a step instant. Each TRIGGER record must reach the DMA in a buffer close
within the wait bound of the interface specification, section 7.3, plus the
close timer of 1,000 cycles, with its words and its place in the ring as
section 19.6.1 gives them.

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
``async_fifo-fifo_stop``   the properties of ``fifo_order``, with either    as ``fifo_order``,
                           clock stopped once, at any step and for any      bounded to 34 steps
                           length, also across a reset of the other side;
                           progress is counted once both clocks have run
                           more than eight edges since the stop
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
``capture_packer-``        the n-th record of the lane is the n-th record   whole unit, staging rows
``packer_count``           the planner takes, with its port, address and    free, DMA error held low,
                           length; every record taken is placed (a copy     bounded to 12 cycles
                           of its address and length goes to the copier)
                           or dropped, never both; every drop marker
                           counts exactly the items dropped since the
                           previous marker and what dropped builder
                           markers counted, and is never empty;
                           ``buf_open`` is set exactly while a buffer is
                           open or its close is owed, and while a close is
                           presented
``capture_packer-``        the depth of ``packer_count`` reaches a placed   cover, 12 cycles
``packer_reach``           record, a marker counting two drops with the
                           tagged record, and a buffer close
``event_lane-``            keys (time, then source) never decrease across   port 0 and the trigger
``lane_order``             and within output cycles; slots fill from slot   inputs deliver, LATCOMP
                           0; no event lies below the token of its cycle    free, bounded to 8 cycles
                           or an earlier token, and tokens never decrease;
                           every source's events leave in its own order,
                           none twice and none not given
``event_lane-lane_due``    with LATCOMP at 0 and every event on time and    as ``lane_order``,
                           in order within its source: from cycle c + 3     bounded to 9 cycles
                           on, every cycle that does not present a due
                           event presents an event ahead of it
``event_lane-``            the depth of ``lane_order`` reaches four slots   cover, 8 cycles
``lane_order_reach``       in one cycle and a late event in slot 1
``event_lane-lane_reach``  the depth of ``lane_due`` reaches four slots in  cover, 9 cycles
                           one cycle and the tagged event presented three
                           cycles after it falls due
``frer_counts-``           under the counter pipeline's issue rule the      8 streams, rows of 4 bits,
``cwb_youngest``           counter write-back buffer never holds more than  bounded to 14 cycles
                           seven rows; the lookup of a stream hits exactly
                           while a row of it waits and gives the last row
                           inserted for it; a drain of a stream writes
                           that row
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
``hdr_parser-``            ``ph_valid`` is high exactly in the cycles that  whole parser, free
``ph_after_end``           follow an END taken by ``ISL_ANL_LAT``, with no  inputs, PDR, unbounded
                           reset between
``record_delay-``          the record stage holds an END exactly in the     whole unit, free inputs,
``end_after_lat``          cycles that follow an END taken by               PDR, unbounded
                           ``ISL_ANL_LAT``, with no reset between
``rx_port-start_first``    every DATA entry handed to the receive FIFO      whole port, free line
                           follows a START handed over since the FIFO last  inputs and FIFO open,
                           opened or the port left reset                    PDR, unbounded
``frer_rmw-rmw_serial``    with the rows of stage V2 taken as the serial    whole unit, 4 streams,
                           state after their batch, stage V1 takes for      2 table entries, 2-row
                           every slot and command of the watched stream     state buffer, lane
                           the serial state after every batch older than    queues of 4, slots 0 and
                           the batch ahead, with its effective timeouts;    1, counter pipeline
                           every row written to the state memory for the    free, bounded to 10
                           stream is its serial state; only analyzed frame  cycles
                           ends are analyzed
``frer_rmw-rmw_reach``     the depth of ``rmw_serial`` reaches updates of   cover, 10 cycles
                           the stream in batches one, two and three cycles
                           apart, and a CLEAR behind a frame end of the
                           stream in one batch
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
reset of the block does. A run without the rate limit, in which each clock may
instead pause for one step at a time, so that either may run at up to twice
the other's rate, found no counterexample in 44 steps. A read side that
reopens after its own reset without waiting for the write side fails that run
at step 32, reading stale words.

The stop proof uses the same harness, in which either clock may then stop
once, at either level, while the other runs alone. A receive clock stopped
across a core reset is the case that matters in the block, and the read clock
is stopped as well, across a receive reset. A read side that opens after its
own reset without waiting for the write side to clear fails this proof at step
32. Further stops, or both clocks stopped at once, made each step far slower.
The 34 steps take about a minute, and each further step about doubles that.

The 50 steps of the FIFO proof hold 25 write clock edges. A run of the same
harness with the reach conditions as assertions, and with reset requests held
eight edges apart, found the first word after a write-side reset alone in
traffic read back at step 47, and after a read-side reset alone at step 49.
The proof allows every trace of that run. Both proofs are bounded. k-induction
fails on the record lane harness, whose state is not inductive without
invariants on the unit's internals, and PDR did not finish on an earlier form
of the FIFO harness within ten minutes.

The parser, record delay and port proofs carry the rules that mutant rows 61
and 64 assume (section 2.5). Each starts with the reset asserted in the first
cycle and every input free after it, takes undefined values as free in every
cycle, and is unbounded. Each fails on a planted difference in a copy of its
unit: the parser proof on a second result pulse from the last stage, the
record delay proof on a delay line one stage short, and the port proof on a
START that starts delivery while the FIFO is closed.

The record lane harness places its eight free key bits four on each side of the
split between the halves that the lane compares in separate stages, at a grain
of 16 ns, so ``D_rec`` and the lag are exact multiples. Descriptors, watermarks,
steps, LATCOMP and the packer's ready are otherwise free, so order and
exactly-once release are proved without relying on the ports' bounds, which the
late rule covers. The core reset is asserted in the first cycle only, so a
reset in mid-traffic is left to the unit test. ``event_merger-merger_reach``
first reaches a STEP item at cycle 7, a late record at cycle 9 and the third
record of one port at cycle 11. The wait bound of the record lane is not
proved. The trigger notice input is held low, so the pass of a notice and its
raise of the last key are left to the simulations.

The trigger sequencer proof ``trigger_seq-chain_fire`` drives one sequencer's
stage chain (``isl_trg_chain``) at its ports. The batch, the precomputed match
terms, both configuration views, arm, disarm and the notice take are free in
every cycle, so a firing can come from any path through the stages. The core
time starts at a free value and advances in every cycle by a free nonzero
increment of up to 16 ns, which ``core_time_next`` gives the chain a cycle
ahead, and every time keeps its top bit clear so that a fire time never wraps.
The harness proves that every firing spends the token of one accepted arm, so
there is at most one firing per arm, and that the output's rising edge comes
exactly in the first cycle after the decision cycle whose core time is at or
after the fire time. The fire time itself is taken from the notice at the
decision cycle and is checked only to lie at or after the event time with the
same fraction. That it equals the event time plus the delay of the right
configuration view is left to the unit test. ``trigger_seq-chain_reach``
reaches the first edge at cycle 4, a late edge at cycle 4 and the decision of
a second firing after a new arm at cycle 7, so the 14 cycles hold two whole
firings. With the free increment the proof took 18 minutes and the cover 21
minutes of wall time on the shared machine, because every stage term, both
660-bit configuration views and the increment are free. The proof took about five minutes before
the fire times and the window limit were written out as prefix sums.

The capture packer proof ``capture_packer-packer_count`` drives the whole
unit, with its intake, planner, copier and staging writer, at its ports. The
lane items, trigger notices, steps, configuration, the DMA's ready, running
and done signals and the record buffers' ready are free in every cycle. The
harness keeps three rules of the neighbours: the lane gives RECORD and STEP
items only, a record buffer returns one line for every read it took, after any
delay, and the DMA frees committed lines in order and reports a buffer done
only after taking its close. The staging RAM is replaced by a model with free
read data, because the proof follows records and markers into the copier and
not the data read back. Every word returned from a record buffer is one free
word with bits 27:20 clear and bits 15:0 not all zero, so that a dropped
builder marker read back counts from 1 to 2^18 records, and times carry eight
free bits at a grain of 1 ns. The DMA error input is held low. An error turns
records already in staging into counted ones, drop markers by what they count,
which the unit test checks.

The harness reads the planner's action and its operation to the copier by
hierarchical reference, which the SystemVerilog reader of the proof tool
accepts. One record, at a free place in the lane's sequence, is tagged. The
proof asserts that the planner takes it as the record of the same place, with its
port, address and length, that no record is taken beyond those given, and
that a placed tagged record becomes a copy operation with its address and
length. A ledger adds one record and its octets for every item dropped, and
the counts of a dropped builder marker once the copier has read it. Every drop
marker given to the copier must carry exactly the ledger's counts, which are
then cleared, and must count at least one record. With the ledger cleared only
at a marker, every drop is counted in exactly one marker. The bound checker
states the same rules as concurrent assertions, with the DMA error's records
in the ledger, and the unit test runs them. With the marker's count left
uncleared in a copy of the unit, the proof fails at cycle 6 and the unit test
fails on the checker. ``capture_packer-packer_reach`` places the tagged record
at cycle 5, writes a marker that counts two drops with the tagged record at
cycle 6 and gives a close of two records at cycle 8. The 12 cycles take about
four minutes. That every dropped item is eventually counted is not proved,
because a marker can wait while capture is stopped.

The event lane proofs drive ``isl_event_lane`` at its ports with the
specification's lag. Each event carries its source and its index within the
source in the comparator field, which the lane carries unchanged, and every
field other than the time is zero. An event's time lies from 128 ns below to
120 ns above the core time of the cycle before its arrival, at a grain of
8 ns, so events on time, below the bound and after the core time all occur,
and equal times are frequent. The core time starts up to 127 ns below a free multiple of 2^18 ns, so the lane's 34-bit
keys wrap within the trace for the smallest start and the split of the bound
at bit 40 is crossed for one start, and it advances by the nominal period in
every cycle. With a start free in all its bits, the solver had not finished
the first cycle of output after ten minutes. The reset is held for the first
two cycles. With a one-cycle reset the proof finds the first cycle's bound
taken from the lag before reset, which lets a far event in as on time. Every
reset reaches the lane through a three-flop synchronizer, so it always lasts
longer. The queues are 32 deep, and the payload banks are replaced by a model
of the RAM wrapper's contract (registered read, the old word when a read and
a write meet).

Only port 0 and the trigger inputs deliver, so at most four events leave in
a cycle and the limit of five is not reached. With three or five sources the
solver had not finished the first cycle of output after ten minutes. The
first events leave in cycle 7, after the two reset cycles and the lane's
three warm-up cycles. ``lane_order`` is bounded to 8 cycles, so it checks one
output cycle, and its rules across cycles (keys and tokens against earlier
cycles) are not exercised. Its run to 9 cycles had not finished the second
output cycle after seven minutes. ``lane_due`` is bounded to 9 cycles and
checks its rule in cycles 7 and 8, and its run to 10 cycles had not finished
after nine minutes.

``lane_order`` leaves LATCOMP free, so the lag rises and falls during the
trace. ``lane_due`` fixes LATCOMP at 0 and the lag at ``L_evt``, and takes every event
on time and in time order within its source, the rules of normal operation.
It tags one event of any source and index. From the third cycle after the
first cycle ``c`` whose core time is at or after its time plus ``L_evt``,
every cycle that does not present it must present an event ahead of it: a
lower key, or an earlier event of its own source. The wait is therefore at
most one cycle for each event ahead of it. This is the due bound that the
proof states. The tagged event arrives two or more cycles after the reset
ends. The lane releases nothing in its first three cycles after reset, and
with the tag allowed to arrive in the first cycle the proof finds it not yet
presented at ``c + 3`` with nothing ahead of it, which the specification's
rule does not allow for. The
specification's wording, which names only more than five due events of lower
or equal key and two of its own source, also does not cover a wait behind the
third queued event of another source, which blocks the candidates after it
for one cycle. That case was found by reading the release logic, not by a
run.

The bound checker states the same rules for every source in simulation:
exactly once in source order against a queue model, key order with the
source tie-break, and the due rule with the bound of the decision cycle. With
the order of one source's two candidates swapped in a copy of the lane,
``lane_order`` fails at cycle 7 and the unit test fails on the checker.

The FRER proof ``frer_rmw-rmw_serial`` drives the whole ``isl_frer`` at
sizes that the defines of its header set, redefined in a file of the
harness: four streams, two row-table entries with one new entry a cycle, a
state write-back buffer of two rows and lane queues of four entries. The
counter pipeline is replaced by a stand-in whose room, command completion
and walk flag are free inputs, because the stream state never reads the
counters. The script holds the clearing walk off, and the proof starts from
the state memory that the walk leaves, every row cleared, so that the first
frame end can arrive in the first cycle after reset.

The harness plays the lane as section 20.2.3 of the specification allows.
Sources 0 and 1 deliver, slots 0 and 1 of a batch are used, an analyzed frame
end is released only when the lane saw its row-ready flag in the cycle before
and it arrived two or more cycles before, events leave in time order, and a
batch is presented in the cycle after its releases. Frame times carry 12 free
bits of nanoseconds, sequence numbers 9 free bits extended by sign, so that
they wrap, and register writes of CMD, TIMEOUT_ARG and GLOBAL_TMO 12 free
bits. The stream table hints of the four ports are free.

One stream, chosen freely, is watched. The harness keeps its own copy of the
stream's state and applies to it, in every cycle, the frame ends that V1
admits in slot order and then the command that enters V1, by the rules of
section 20.3, with GLOBAL_TMO of the batch's G cycle and TIMEOUT_ARG of the
command's CMD write, as software wrote them. It reads the admission, the
command's acceptance and entry, the rows at V1 and V2 and the state memory's
pins by hierarchical reference. The chain of V2 did not finish within the
time of a proof, so the script cuts V2's rows and effective timeouts, and the
harness assumes that a row of the watched stream is the copy after its batch.
The proof therefore covers the row table, the read of the state memory and
the forwards of V2's rows into V1 and G, and asserts that V1 takes the copy
as it stood before the batch ahead. The bound checker
(``isl_frer_state_checker``) states the whole property for every stream in
simulation: every row that V2 writes is the serial state after its batch,
and every row written to the state memory is the serial state.

Within 10 cycles no changed row is evicted, so the write-back buffer and the
memory writes are not reached by the proof, and the memory assertion is
checked in simulation only. With stage G's forward of the row that V2 writes
in the same cycle removed in a copy of ``isl_frer_take``, the proof fails at
step 9 and ``make test-unit-frer`` fails on the checker. The proof takes about
four minutes of processor time and its cover about three.

2.5 Mutants
-----------

``dv/mutants/table.csv`` holds one-line faults drawn by script across the
units, each with the test that must fail on it (``make mutants``). The table
below counts its 72 rows. A row that no test kills is either proved equivalent
or waived, and ``waivers.txt`` gives the reason for each. A proved row has an
equivalence run in ``equiv.csv``, run by ``make mutants-equiv``, which fails
unless the mutated module is proved equal to the original. Such a row is not a
waiver.

Each proof uses one of three methods, chosen by the depth column of
``equiv.csv``. The first is a partitioned run of eqy with every input and every
register free, for a module small enough to partition. No row uses it at
present, because the third method proves rows 35 and 55 in about a minute,
where eqy needed up to 16 minutes.

The second, for a fault in a reset value, starts from reset instead. Both
versions are placed in a miter and start in one arbitrary state, as the two
versions of one chip would, the reset is asserted in the first cycle, and every
input is free after it. The proof asserts every output equal in every later
cycle. The reset that the specification requires is the run's only
assumption. A RAM wrapper inside such a module is read as a black box, whose
outputs are free and equal in both versions while its inputs, which the run
asserts equal, are.

A run from reset may also hold the inputs to a rule of the unit that feeds the
module, stated in an assumption module in ``dv/mutants/proofs/``. The same
module can limit the comparison of an output to the cycles in which its
consumer reads it. The rule is proved as a property of the feeding unit in
``make formal`` (section 2.4), except for the links of row 61 given below, and
every such run fails on a planted difference that the rule does not hide.
Depth ``scorr`` first merges the registers that induction proves equal in the
two versions, so PDR is left with the logic that the fault reaches. A run from
reset fails after 600 s, or after the limit given in its row (900 s for row
61).

The third (depth ``induct``) takes a module too large to partition and proves
it net by net with the equivalence passes of Yosys. Nets of the same name in
the two versions are paired, each pair is proved by SAT over two cycles with
free inputs and free register state, and the register pairs left over are
proved by induction.
Every output and every paired net must be proved. A black box is cut at its
pins, so its inputs are compared like outputs and its outputs are inputs
shared by both versions. Nets named in the unmatched column are not paired and
are proved inside the logic that reads them. A register whose input is a
constant is taken as that constant. A run that takes longer than 900 s fails.

Depth ``induct-slang`` runs the third method on copies read by the slang
frontend. Yosys's own frontend turns a write beyond a vector into a write to
an undefined constant, and then returns the written value wherever the same
block reads an undefined bit, which the simulator never does. The slang
frontend drops such a write and reads an unknown, as the simulator does.

In the second and third methods, undefined values, such as a read beyond an
array, are taken as zero in both versions.

The following table gives the state of the rows.

==============================  =====  ==========================================
State                           Rows   Rows by number
==============================  =====  ==========================================
killed by their test            61
proved equivalent               7      34, 35, 55, 61, 64, 69, 73
waived                          4      16, 18, 68, 72
==============================  =====  ==========================================

Rows 44 to 47 lay in the FRER unit with the event queue and left the table
with their files. Rows 66 to 69 lie in the FRER verdict stages, rows 70 to 73
in the rest of the FRER unit and rows 74 to 77 in its counter pipeline. Row
76, a wrong reset value of the write-back buffer occupancy, survived its first
run, and the counter testbench now checks both occupancies in reset. Rows 68,
69, 72 and 73 survive their tests. Row 73 runs a copy loop of the count-request
pipeline one stage past its end, and is proved. Row 69 adds a loop pass past
the last position, whose writes lie beyond their vectors and whose reads are
unknown, so the simulator skips it. It is proved with depth
``induct-slang``. Read by Yosys's own frontend, the same run could not prove
the chain's ``lost`` and ``beyond`` equal, for the reason given above. On a
copy with a planted difference (the row's loop started at position 1 instead
of 0) the run of row 69 fails. Row 68 sets the row offsets of the command
positions, which only a row builder reads, behind a passed bit that is always
zero for a command position. Row 72 sets bits 14 and 15 of a lookup result
that no index reaches. Both are unreachable, but neither run finished within
its limit. Removing those two bits as dead logic, with results of one entry
per lookup selected one-hot, removed row 72's line, but synthesis of the unit
then missed the period, so the change was not kept.

Rows 61 and 64 are equal only under a rule of the unit that feeds them. Row
61 gives the held fields of the gate mirror a wrong value after a core reset,
which is read only at an END, and the rule is that no DATA entry reaches the
gate mirror after a reset before a START. Row 64 changes the R-TAG sequence of
word 3 while no parser result is present, and the rule is that the parser
result is present in every cycle that closes a complete record. Each row is
proved from reset under its rule by ``make mutants-equiv``, and the rule is
proved by ``rx_port-start_first`` for row 61 and by ``hdr_parser-ph_after_end``
with ``record_delay-end_after_lat`` for row 64. Two links of row 61 are weaker.
The receive FIFO's order comes from the bounded ``async_fifo-fifo_order``, and
that the FIFO never refuses the first START after it opens rests on the core
reading in every cycle out of reset and is not proved.

Four rows stay waived, which is two more than the requirements allow. Row 16
needs the line pool rules of the record builder, which hold at the rates of
the receive stream. The record builder checker asserts them in every test
that binds it (``a_pool_begin``, ``a_pool_word``), but no proof covers them,
and no legal stimulus breaks them, so no test can kill the row. Row 18
defaults payload bits that no operation kind of the record copier reads, and
its equivalence runs did not finish. Rows 68 and 72 change logic of the FRER
unit that nothing reads (the row offsets of positions whose passed bit is
never set, and two lead bits above the lookup count), and their net-by-net
runs did not finish. ``waivers.txt`` gives each row's runs.

2.6 Coverage
------------

Line, branch and cover point coverage is measured under Verilator
(``make coverage``), because the simulator counts none. The three top-level
testbenches and a set of unit testbenches are built with line and user
coverage and with assertions on, so the bound checkers of ``dv/checkers`` stay
active. Each runs the tests and seeds of its simulator targets, up to
``COV_JOBS`` at a time alone and in the shared slots of ``make ci``, and a run
counts only when it prints ``TEST PASSED``.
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
The four FRER window points are bound into the verdict stages
(``isl_frer_verdict``) and look at the five frames of a batch in V2, each
against the recovered number before it, which comes from the row or from the
earlier frame of the batch that last set it. The ``frer_verdict`` unit
testbench reaches all four and is one of the unit runs.
``dv/cover/points.txt`` lists every point, and each must be hit. A point that
is missing from the data, a point in the data that is not listed, an unparsed
line of the data or a failed build or run fails the target.

A run or cover point of a known issue can be listed in ``dv/known_issues.txt``
as an item of the target (``coverage:RUN,POINT``, with runs named by their make
target, such as ``cov-run-top-hidden_start-33``). A listed run that fails and a
listed point that is not hit are reported as known, and ``make ci`` counts the
target as a known failure only when every failure is such an item. Any other
failed run or unhit point, and line or branch coverage below 90 %, fail it. A
listed item that passes is shown as listed but passed in the target's output
and in the summary of ``make ci``.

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
bound. The rows of ``test-top-smoke``, ``test-trig-ontime``,
``test-trig-latency``, ``test-trig-tin``, ``test-trig-step-gate``,
``test-anl-frer``, ``test-anl-frer-trig``, ``test-anl-stats``,
``test-anl-corr`` and ``test-anl-reset-port`` are from runs of these targets
alone after FRER was placed beside the event lane, and the other rows are from
the full run before that change. The rows of ``test-trig-step-gate``,
``test-trig-reset-core``, ``test-trig-step-fire``, ``test-trig-edge-increment``,
``test-anl-reset-core``, ``test-anl-reset-port`` to ``-3``, ``test-anl-roles``
and ``-early``, and of the gate lead, clock cut, fragment wrap, modes, hidden
start and builder marker tests of ``tb_top`` are from runs of these targets
alone with the testbenches and RTL of this release.

The following table gives the outcome of each test.

=============================  ======  ==========================================================
Target                         Result  Figures
=============================  ======  ==========================================================
``test-top-selftest``          pass    240 wire runs, AXI model 82 % of beats accepted
``test-top-smoke``             pass    4 frames, every field, interrupt raised
``test-top-abstime``           pass    ``pps_out`` on time to the cycle, timestamp constant -0.027 to
                                       0.032 ns against the exact first-octet time
``test-top-throughput``        pass    124.6 M mPackets/s at 100.0 Gb/s of wire for 60 us, AXI
                                       data 112.8 Gb/s (56.4 % of cycles), 8,084 records, no drop
``test-top-timing``            pass    worst port error 0.016 ns, worst pair 0.016 ns
``test-top-timing-sweep``      fail    ports at +10 and -10 ppm disagree by 1.036 ns
``test-top-silent``            pass    93.3 M records/s on three ports, longest completion gap
                                       1.67 us
``test-top-tie``               pass    120 equal keys, all in port order
``test-top-step``              pass    2 markers, 741 records with epoch and linear time checked
``test-top-bufends``           pass    pads of 0 to 56 octets all seen within 20 us
``test-top-timer``             pass    timer close 12.5 us after the frame (timeout 10.24 us),
                                       then 123.6 M records/s with no drop
``test-top-axierr``            pass    159 records lost to the error, all counted by the marker
``test-top-reset-port``        pass    four resets, four truncated records, first mPackets kept
``test-top-reset-core``        pass    first-cycle read accepted, 609 records in a stop marker
                                       (601 expected, 8 within 200 ns of the key)
``test-top-bigrec``            pass    4 records counted by staging markers
``test-top-lines``             pass    36 line events, 4 of them before any mPacket, all reported
``test-top-stall``             pass    2,656 records dropped by the packer, none by the builders
``test-top-clockloss``         pass    three truncated records, BLD_TRUNCATED 3, two starts after a
                                       cut recorded without data, no other loss
``test-top-config``            pass    136 and 175 mPackets filtered as the model counts
``test-top-random``            pass    seeds 21, 22 and 23, design from a random start state, gate
                                       bits and time left code of 435 to 677 records checked
``test-top-gate``              pass    gate bits and time left code of 1,386 records checked (37
                                       distinct codes), 480 frames in a closed gate, 21 closing
                                       inside them (GUARD), 141 with PT_GATE, 106 in a held entry,
                                       the tracker's GATE_CLOSE and GATE_RESUME counts as the
                                       model's
``test-top-gate-change``       pass    gate bits and time left code of 2,511 records checked, 9
                                       frames across a change, 644 time left values cut at a change,
                                       24 in the held entry of an extended last cycle, four commits
                                       refused for their lead and four admin writes refused while a
                                       change was pending
``test-top-gate-step``         pass    gate bits and time left code of 1,215 records checked, 8
                                       frames across a step or change, two step markers
``test-top-gate-late-base``    fail    the second commit accepted (the old list departs 10.6 us
                                       before it), 50 model errors on port 3 after its change. On a
                                       trial merge with the gate mirror's change it passes, 1,394
                                       records checked, none in a held entry
``test-top-gate-late-accept``  fail    the commits 343 ns inside the lead accepted. On a trial merge
                                       with the gate mirror's change it passes, four refused 383 to
                                       385 ns inside the lead, four accepted 116 to 1,315 ns after
                                       it, 1,618 records checked, 29 in a held entry
``test-top-pcapng``            pass    154 frames written, 154 decoded by tshark
``test-top-closetable``        pass    64 bursts outstanding at most, 105 of 105 buffers closed by
                                       the timer, 2,237 drops all in 3 staging markers
``test-top-preempt-errors``    pass    177 records, every field and the analysis fields checked
``test-top-verilator``         pass    smoke, bufends, timer, closetable and config under Verilator
``test-top-fragwrap``          pass    4 FRAG_COUNT decisions a port, 1,159 records, 24 with
                                       FRAG_BREAK as expected, the tracker counters of every port
                                       equal to the model's, no drop
``test-top-modes``             pass    12 adoptions across 3 applies, each changing every port's
                                       role, preemption handling and stream method, 1,221 records
                                       checked, POST_COUNT 46 between TRIGGER and STOPPED, 309
                                       records in packer markers
``test-top-dropend``           pass    8 staging markers with no record after them, at the host
                                       at most 9.9 us after their first record (18.2 us allowed)
``test-top-dropmix``           pass    4,154 records dropped by the builders, all in 4 builder
                                       markers dropped in staging, 9,814 records in the packer
                                       marker, PK_DROPS and PK_DROP_OCTETS equal
``test-top-dropwire``          pass    1,541 records dropped by the builders, 179 of them frames
                                       (11,456 octets), all in builder markers dropped in staging,
                                       348 frames and 6,508 line events dropped by the packer,
                                       PK_DROP_OCTETS 253,120 as expected
``test-top-dropstall``         pass    9,160 records dropped by the builders, 5,780 of them (608
                                       frames) in builder markers in the ring, 3,380 (392 frames,
                                       25,088 octets) in builder markers dropped in staging, 2,893
                                       line events dropped by the packer, PK_DROPS and
                                       PK_DROP_OCTETS as expected
``test-top-axierr-markers``    fail    the packer markers count 9,137 records where 9,465 are missing,
                                       PK_DROP_OCTETS 170,080 against 172,000. On a trial merge
                                       with the packer's change it passes, 552 records (64 frames,
                                       4,096 octets) of builder markers lost to the error counted
                                       in the DMA error marker, 990 records in packer markers as
                                       PK_DROPS gives
``test-top-hidden-start``      fail    every mPacket placed after a start received without data in
                                       no record and no count. On a trial merge with the receiver
                                       change it passes, 1,000 records, 96 starts without data, 16
                                       discarded starts in error line events
``test-top-reset-open``        pass    four resets, each with one CONT_NO_OPEN and one ABANDONED,
                                       1,307 records, no loss
``test-top-adopt-pending``     pass    8 records, the mPackets before the second key under the
                                       first apply on both ports
``test-top-adopt-restart``     pass    3 records, the start fragment before the key bad SMD (kind 5)
``test-trig-ontime``           pass    77 edges in their exact cycle, 41 of them on FRER verdicts
                                       at the 100 ns delay with the four ports' frame ends bunched
``test-trig-latency``          pass    worst decision 91.0 ns in every class; a gate closed at the
                                       first data octet is timed with its DATA entry's other decisions
``test-trig-midframe``         pass    octets 15 (released at 16), 400, 1,000 and 9,215 on time
``test-trig-window``           pass    windows expire on tokens with every port idle
``test-trig-tin``              pass    worst decision 89.6 ns
``test-trig-late``             pass    late firings counted, one firing per arm
``test-trig-step``             pass    a -40 us step between stage events
``test-trig-step-gate``        pass    13 closed-gate and 10 FRER firings across the -3 us step,
                                       each in its exact cycle, the timer and window sequencers as
                                       the model gives; gate bits and time left of 3,459 frame
                                       records, 575 of them closed and 5 with GUARD on the gated
                                       ports
``test-trig-stop``             pass    23 stops, 17 across a buffer boundary
``test-trig-stop-axierr``      pass    5 DMA restarts with their markers
``test-trig-latcomp-lane``     pass    worst decision 89.3 ns at the lane's LATCOMP limit
``test-trig-latcomp-marker``     pass    TRIGGER marker ahead of every later record at 89 ns
``test-anl-frer``              pass    7,425 analyzed frame ends, eight counters of every stream
``test-anl-frer-trig``         pass    worst FRER decision 91.05 ns over 931 firings (duplicates
                                       mean 89.78 ns, losses 89.38, reordering 90.21, rogue
                                       90.56 ns worst), LAT_MAX 91 ns; every loss, reordering and
                                       rogue verdict fired on
``test-anl-stats``             pass    snapshot rows 0 to 127 at two keys around a step
``test-anl-corr``              pass    1,585 and 1,600 latency samples, 198 timeouts
``test-anl-sid``               pass    16,384 keys, every frame record's handle
``test-anl-sid-full``          pass    ninth key of a bucket pair refused with FULL
``test-trig-reset-core``       pass    no firing from three arms, every trigger and event lane
                                       register at its reset value and no snapshot after the
                                       reset, then one TRIGGER record for one arm and SEQ from 0
                                       on every port
``test-trig-step-fire``        fail    word 3 of every TRIGGER record is 0 above bit 1, and the
                                       STOPPED record gives the trigger's event time in its own
                                       epoch (3.2); passes on the design with the event epoch in
                                       word 3
``test-trig-edge-increment``   fail    78 edges; the 12 whose fire time lies one 0x2_8F5D step
                                       after the cycle before come one cycle late (3.2), the 50
                                       at 0x2_8F5C and the 16 others in their exact cycle; all 78
                                       in their exact cycle on the design that compares the fire
                                       time with the next cycle's time
``test-anl-step-all``          pass    4,738 analyzed frame ends, 1,176 latency samples, the
                                       deciding loss 7.1 us after the step, one firing on time
``test-anl-reset-port``        pass    8,131 mPackets, every record of ports 1 to 3 at its time,
                                       one truncated record on port 0, ABANDONED and CONT_NO_OPEN
                                       once, FRER and end event counters as the model gives, gate
                                       bits of 8,129 records (1,314 closed), port 0 locked again
                                       17.7 us after its reset; both firings on time
``test-anl-reset-port-1``      pass    7,915 mPackets, port 1 locked again 23.5 us after its reset
``test-anl-reset-port-2``      pass    8,003 mPackets, port 2 locked again 21.1 us after its reset
``test-anl-reset-port-3``      pass    7,795 mPackets, port 3 locked again 26.7 us after its reset
``test-anl-reset-port-word7``  pass    the continuation in the seventh word after the reset gives
                                       its record and is counted once in MPACKETS, both firings on
                                       time
``test-anl-reset-core``        pass    463 frames outstanding at the reset, every counter and bin 0
                                       and every trigger register at its reset value after it, then
                                       3,554 analyzed frame ends and 882 latency samples against the
                                       models, one firing, SEQ from 0 on every port
``test-anl-roles``             fail    no frame paired before the second apply (3.2); from its key
                                       on, the counters follow the model
``test-anl-roles-early``       pass    143 and 297 samples, 12 misses of pair 1 across its lane
                                       change, counters, statistics and bins as the model gives
=============================  ======  ==========================================================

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

The figures below are from the ``make coverage`` run of the latest
``make ci``, on the RTL and testbenches of this release. They count the line
and branch points of ``rtl/`` over every run that passed.

The following table gives the coverage figures.

=====================  =========================  ===========
Figure                 Result                     Target
=====================  =========================  ===========
line points            98.0 % (1,899 of 1,937)    90 %
branch points          97.5 % (3,201 of 3,282)    90 %
cover points hit       89 of 89                   every one
=====================  =========================  ===========

The run holds 33 tests of ``tb_top``, 12 of ``tb_trig`` and 8 of ``tb_anl`` on
the seeds of their targets, and 59 runs of 19 unit testbenches on their seeds,
112 runs in all, with ``test-trig-latency`` (seed 32) and
``test-anl-frer-trig`` (seed 52). Every run passed. Left out are the self-tests, which
run without the design, the timing tests, the LATCOMP limit tests and
``test-anl-sid`` for their length, ``test-trig-step-gate``, the port reset
tests of ``tb_anl``, whose variants need plusargs that the coverage runs cannot
give, and the unit testbenches ``frer`` and ``frer_counts``.
The ``frer_verdict``
testbench is in the runs, because it is the one that reaches the wrap of the
sequence number behind the window. The longest runs start first, and the
three top-level builds start ahead of the unit builds. No point is excluded.
The target took 47 minutes of wall time and 137 minutes of processor time
inside ``make ci``.

The following table lists the files with the most points not reached and,
where the points were examined in an earlier run, the tests that would reach
them. The points of the RAM wrappers were not examined.

=============================  ======  ========  ======================================================
File                           Lines   Branches  Test that would reach the points left
=============================  ======  ========  ======================================================
``isl_gate_step.v``            27/28   27/38     a step into the last cycle before a change, and one to
                                                 or past the change time, with a list running
``isl_capture_packer.v``       39/41   88/94     not examined
``isl_gate_mirror.v``          45/49   37/40     a row access held while the list bank is busy, an
                                                 INTERVAL write refused during a commit
``isl_corr_stats.v``           10/10   24/30     not examined
``isl_rx_delineate.v``         25/27   51/56     not examined
``isl_ram_1r1w.v``             19/21   54/60     not examined
``isl_ram_sp.v``               29/31   40/44     not examined
=============================  ======  ========  ======================================================

3.2 Known issues
----------------

The following table lists the failing tests and the open findings.

=============================  ================================================================
Test                           Issue
=============================  ================================================================
``test-top-timing-sweep``      within about 25 ppm of the core clock two ports can disagree by
                               up to 1.28 ns plus the lane quantization, over the 1.0 ns
                               target, and at 0 ppm the error does not shrink (by analysis,
                               the test's random clock phases give 1.036 ns)
``test-trig-latcomp-spread``   ports whose LATCOMP differs by more than 68 ns lose events at a
                               full event lane queue at line rate (EVL_DROPS), and 5,000 ns on
                               port 0 alone loses 1,524 events of ports 1 to 3
=============================  ================================================================

3.3 Verilator and random start state
------------------------------------

The top-level testbench also builds under Verilator with ``--binary --timing``
(``make test-top-verilator``). The build had taken about 40 minutes because
Verilator copied every task and function body into each place it is called,
and the testbench's helpers call each other in layers. With inlining turned
off and the generated code split into smaller functions the build takes about
two minutes on two cores, and ``make test`` runs smoke, bufends, timer,
closetable and config under it. These runs use the coverage build of
``tb_top`` (2.6), with assertions and cover points compiled in, so that
``make ci`` compiles the testbench under Verilator once. With the generated
code compiled at -O1 that build took about 9 minutes of processor time, of
which Verilator itself took about 65 s and the C++ compiler the rest. At
Verilator's default of -Os it took 11 minutes, and the runs were no faster.
When ``test-top-verilator`` and ``make coverage`` ask for
the build at the same time, the second waits for the first one's build and
uses it.

The config test had stopped under Verilator at 282.88 ns on the register
checker's ``a_lag_never_rises``, in the cycle after an apply that raises port
1's LATCOMP. The lag had not risen outside the apply. The property read
``$past`` of a wire declared inside the checker's per-port generate loop, and
Verilator 5.052 gave that ``$past`` the history of port 0's wire, which a
small module with the same loop shows as well. The two lag properties now
compare against last cycle's lag held in flops of the loop, and both
simulators agree.

Six unit testbenches had failed under Verilator alone. Their causes are as
follows.

* The record builder's and the registers' testbenches declared a variable
  with an initializer inside an ``always`` or ``initial`` block. Such a
  variable is static, so Verilator sets it once at time zero, while the
  simulator set it on every pass. The declaration and the assignment are now
  separate statements.
* The capture packer's testbench assigned ``item_valid`` both blocking and
  non-blocking, which Verilator refuses. It now drives it non-blocking only.
* The receive FIFO's testbench started counting write edges 0.01 ns after the
  read edge that released the read-side reset. Where a write edge fell in that
  gap, the count came out one short. The count now starts at the first write
  edge that reads the reset released.
* The event lane's and the event merger's testbenches pass in the coverage
  build at ``-O0`` on every seed and fail at Verilator's default
  optimization. With only the expand pass turned off (``-fno-expand``) the
  lane passes, and with only module inlining turned off (``-fno-inline``) the
  merger passes, so ``dv/cover/cover.mk`` builds these two units that way.
  At the default, the lane released trigger-input events with their TIN
  field read as 0, and the merger released descriptors of time, address and
  length 0. Each run that failed passes in the simulator.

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
cannot be read, fails the run. ``make synth-unit`` reads the same
constraints.

The unit's clock is 2,560 ps, with an estimated clock tree delay of 350 ps
until the tree is built. A port that meets a flop of a neighbouring unit is
timed against the clock's arrival at one of the unit's own registers
(``-reference_pin``), because the neighbour's flop sits on the same tree.
Before the tree is built that arrival is the estimate, and after it the
built tree's at each corner. The following table lists the port delays.

=====================================  ===========  ===========
Port                                   Max (ps)     Min (ps)
=====================================  ===========  ===========
input from a neighbouring unit         300          20
output to a neighbouring unit          250          -10
input that is a pin of the block       800          100
output that is a pin of the block      800          -100
=====================================  ===========  ===========

Pins of the block are timed from the clock at the pin, as in the whole
design. A combinational path through two units is timed only by the
whole-design synthesis.

The following table lists the layouts of the present RTL and constraints.
Slack is the worst at the corner given. The cell counts are those placed,
with tap cells and the buffers of timing repair. The macros of
``isl_stream_id``, ``isl_dma``, ``isl_capture_packer``, ``isl_frer``,
``isl_port_pipe`` and ``isl_frer_counts`` are ``fakeram7_256x256``, and those
of the other units ``fakeregfile_128x64``.

======================  ========  ======  ==========  ===========  ===========  ============  ======
Unit                    Cells     Macros  Routing     Setup (ps)   Hold (ps)    Equivalence   Result
                                          violations
======================  ========  ======  ==========  ===========  ===========  ============  ======
``isl_port_time``          3,556       0           0   329.8 (WC)    19.4 (BC)  proved        closed
``isl_rx_port``           19,032       0           0   386.2 (WC)    17.3 (BC)  proved        closed
``isl_regs``              20,554       0           0   700.4 (WC)    18.1 (BC)  proved        closed
``isl_stream_id``         73,050      40           0   176.0 (WC)    14.4 (BC)  proved        closed
``isl_event_merger``      50,621      64           0   308.7 (WC)     3.5 (BC)  proved        closed
``isl_time_base``         55,268       0           0   164.0 (WC)    14.8 (BC)  proved        closed
``isl_dma``               84,660       1           0   328.3 (WC)    13.6 (BC)  proved        closed
``isl_stats``             94,862       4           0   267.6 (WC)     7.7 (BC)  proved        closed
``isl_event_lane``       223,516      64           0   108.4 (WC)    29.5 (BC)  proved        closed
``isl_capture_packer``   229,973      32           0   183.1 (WC)    11.0 (BC)  proved        closed
``isl_lat_corr``         215,454      72           0   485.4 (WC)     4.7 (BC)  proved        closed
``isl_frer``             621,968      96           0    44.1 (WC)    12.2 (BC)  proved        closed
``isl_port_pipe``        279,000      20           0   105.6 (WC)     5.7 (BC)  proved        closed
``isl_trigger_seq``      225,275       0           0   181.0 (WC)    15.7 (BC)  proved        closed
``isl_frer_counts``      198,369      80           0   241.5 (WC)     0.3 (BC)  proved        closed
======================  ========  ======  ==========  ===========  ===========  ============  ======

``isl_frer_counts`` is part of ``isl_frer`` and is not in the make variable
``PNR_UNITS``, so ``make pnr`` does not lay it out alone. Its row comes from
``make pnr-unit UNIT=isl_frer_counts``. ``isl_port_pipe`` is one port's
pipeline, instantiated four times in the block.

The units with many macros place them in columns with
``pnr/macro_columns.tcl`` from their own settings files (``pnr/<unit>.mk``).
``isl_stream_id``, ``isl_dma``, ``isl_frer`` and ``isl_frer_counts`` use the
flow's own macro placement at 40 % utilization. Border input paths lose up to
43 ps of hold slack between global and detailed routing, because the routed
clock tree reaches their capture flops later than the tree before routing.
The hold repair after the clock tree (``pnr/hold_repair.tcl``) therefore
keeps 20 ps in hand, 30 ps in ``isl_event_merger`` and 60 ps in
``isl_event_lane``. With 40 ps, ``isl_event_lane`` ended at -3.0 ps on a
border input into a source FIFO's write buffer.

3.5 Netlist simulation
----------------------

``make test-gate-reset`` runs the whole-design netlist of ``make synth`` in
the simulator with the PDK's cell models and no timing checks. Every flop
starts unknown. The resets are held for 16 core cycles and released, and
after 64 more cycles the control outputs are sampled on each of 256 cycles.
The AXI-Lite ready signals, ``m_axi_bready`` and ``pps_out`` must be known,
and ``m_axi_awvalid``, ``m_axi_wvalid``, ``s_axil_bvalid``,
``s_axil_rvalid``, ``trig_out`` and ``irq`` must be low, because nothing is
enabled. An ID register read must then return the ID. The test passed on the
netlist of the present RTL, 1,874,483 cells. The same testbench with the resets never asserted
fails on unknown outputs, which shows that the check can fail.

``make test-gate-smoke`` runs the top-level smoke test on the same netlist,
without the bound checkers, which name RTL signals. It passed on the same
netlist with 1,487 checks and 4 records in 246 s.

4 Not Run
=========

The following checks are not run in this release.

=====================================  ==========================================================
Check                                  State
=====================================  ==========================================================
Coverage with a random start state     the coverage runs start from zeros, because Verilator
                                       would randomize the testbench's variables as well
Coverage of failing runs               runs that fail under Verilator alone add no data (3.1)
Formal proofs                          every proof is bounded (2.4); the event lane's with two
                                       of its five sources delivering; FRER's at four streams
                                       with two of five slots
Layout of the whole block              units are laid out alone (3.4), and the top level,
                                       with the paths that cross from one unit to another,
                                       has not been laid out
Timing of the clock crossings          the one-period bounds of the crossings are in the
                                       constraints, but the top level, where the crossings
                                       are, has not been laid out or timed against them
Gate list stop (ENABLE cleared)        checked at unit level only, ``tb_top`` never clears
                                       ENABLE under traffic
A port reset alone in mid-frame with   ``test-anl-reset-port`` runs FRER replicas and an open
gate lists on that port                preemptable frame on the reset port, but no gate list
                                       runs there
Records' gate bits across a backward   ``test-trig-step-gate`` runs gate lists, a FRER stream
step with FRER and triggers running    and armed sequencers across a backward step and checks
                                       the gate events, verdicts and firings against the
                                       trigger model, but not the records' gate bits, which
                                       ``test-top-gate-step`` checks without FRER or triggers
Directed FRER row-table cases          runts on new handles at four ports, a write-back buffer
                                       held full and a runt between frames are not run as
                                       directed cases (review rows FR-02 to FR-04)
=====================================  ==========================================================

=====================================
Islander-TSN Design Review Findings
=====================================

1 Findings
==========

The architecture was reviewed before design work, and a second review of the
plan followed. A third review took the per-port analysis contract and the
specifications of the analysis units, before their results were joined at the
top level. The changed FRER and event-lane plan, which moves the FRER verdicts
beside the event lane, was reviewed before it was built. Each finding below is
a case that failed on the plan, with its severity, the fix or the reason for
none, and the test or run that covers it. A test named ``unit/X`` is
``make test-unit-X``, ``integ/X`` is ``make test-integ-X``, ``top/X`` is
``make test-top-X``, ``trig/X`` is ``make test-trig-X`` and ``anl/X`` is
``make test-anl-X``.

The following table lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A record reaches the packer before the trigger marker of an earlier event
     - serious
     - The record lane releases a head only after delayed core time passes its time plus D_rec
     - ``unit/event_merger`` checks the release bound on every item, ``trig/stop`` and ``trig/latcomp-marker`` check the TRIGGER marker ahead of every record at or after its time
   * - DR-02
     - A stage window expires while its event is still in FRER
     - serious
     - The event-lane watermark travels as a token through FRER
     - ``unit/trigger_seq`` (window edges on tokens), ``trig/window``. FRER no longer carries the token, since it lies beside the lane
   * - DR-03
     - One unmatched frame blocks the correlator's age FIFO
     - serious
     - No age FIFO. Entries keep their insertion time and a scrubber retires them
     - ``unit/lat_corr`` (scrubber retires a lost frame, table still accepting)
   * - DR-04
     - Packer and DMA disagree on buffer boundaries
     - serious
     - The packer owns buffer boundaries and closes a buffer at a line end
     - ``unit/capture_packer`` (every remainder at a buffer end, timer close), ``top/bufends``, ``top/timer``
   * - DR-05
     - A preempted frame is inserted twice in the correlator
     - serious
     - Frame-end events carry the frame's own start time, and analysis acts on frame ends only
     - ``unit/preempt_tracker`` (frame ends), ``unit/lat_corr`` (a preempted frame counted once with its start time)
   * - DR-06
     - A tie against a watermark breaks port order
     - moderate
     - Watermarks are strict bounds, and ties go to the lower port number
     - ``unit/event_merger`` (tie phase), ``top/tie``
   * - DR-07
     - An AXI error loses records already sent
     - serious
     - Every record of a buffer without a written completion counts as dropped, and a marker is the first record after the restart
     - ``unit/dma``, ``unit/capture_packer`` (error rounds), ``top/axierr``
   * - DR-08
     - State that outlives the lanes is compared across a step
     - serious
     - Lanes and held state use monotonic time, and the packer converts to linear time and the epoch
     - ``unit/time_base`` and ``top/step`` (steps), ``unit/gate_mirror`` (steps with frames in flight), ``top/gate-step`` (gate bits of every record across a backward and a forward step), ``unit/trigger_seq`` and ``trig/step`` (a backward step between stage events), ``unit/lat_corr`` (a backward step between ingress and egress), ``anl/step-all`` (FRER, a trigger, the correlator and a snapshot across one backward step), ``trig/step-gate`` (gate lists, a FRER stream and four armed sequencers across one backward step with frames in flight, against the trigger model)
   * - DR-09
     - FRER forwarding misses non-adjacent updates and software writes
     - serious
     - Every read compares against every update up to its write-back
     - ``unit/frer_counts`` (back-to-back counter updates of one stream at every spacing) and ``unit/frer`` (replicas in one and in consecutive batches, commands meeting updates of their stream). The state is no longer forwarded by issue spacing, since the verdict stages take it from the row table
   * - DR-10
     - A one-sided reset of the receive FIFO replays stale words
     - serious
     - The FIFO takes both resets, each carried to the other side by a reset synchronizer, so both pointers are zero before either side restarts
     - ``unit/async_fifo`` (each reset alone in traffic), ``integ/smoke``, ``top/reset-port``, ``top/reset-core``, ``anl/reset-core`` (a core reset alone with the analysis units busy), ``anl/reset-port`` (a port reset alone with FRER replicas on that port and another and a preemptable frame open)
   * - DR-11
     - FRER overloads with bunched events
     - serious
     - Reads on demand every cycle with a write-back buffer
     - ``unit/frer`` (four ports' frame ends with replicas in one batch, every verdict two cycles after the batch), ``trig/latency`` (decision latency under load), ``anl/frer-trig`` (every kind of FRER verdict with four ports' frame ends bunched, each decision against 100 ns), ``trig/ontime`` (FRER stages at the 100 ns delay, every edge in its exact cycle)
   * - DR-12
     - Time sync misses 1.0 ns at small frequency offsets
     - serious
     - Both clock edges are sampled. A static sub-cycle phase cannot be observed, so the figure at small offsets is reported and listed
     - ``unit/time_base`` (servo sweep), ``top/timing``, ``top/timing-sweep``
   * - DR-13
     - DMA slots run out with completion writes
     - serious
     - Completions use their own ID and are coalesced, and descriptors are 4 KiB aligned
     - ``unit/dma`` (throughput), ``integ/smoke``, ``top/throughput``
   * - DR-14
     - FRER memory undersized
     - moderate
     - State and counters are sized apart
     - ``make synth`` (FRER state and counter memories in the macro count)
   * - DR-15
     - Gate close table too narrow
     - moderate
     - 32 bits per class
     - ``unit/gate_mirror`` (an 18 ms window in a 20 ms cycle with the time left checked)

The following table lists the findings of the second review.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A decision in mid-frame reaches the triggers only at the frame's end
     - serious
     - An event is emitted for every word that decides a comparator, gate or error result
     - ``unit/event_builder`` and ``trig/midframe`` (code error at octet 1,000 of a 9,216-octet frame, comparators at octets 15 and 400)
   * - R2-2
     - Gate state is unknown for microseconds after a step or list change
     - serious
     - Phase, entry and time left are computed before the instant, and late requests are refused. A commit is late when the old list leaves its normal cycles within the lead, which in an extended last cycle is the start of the hold and otherwise the change
     - ``unit/gate_mirror`` (a step and a change inside a 1,024-entry cycle, refused when too close, and commits a few ns either side of the lead to the hold of an extended last cycle), ``unit/time_base`` (step lead), ``top/gate-change`` (a change time inside a frame on every port at once, a commit refused for its lead, every record's gate bits checked), ``top/gate-step`` (a backward step 500 ns before a change time and a forward step past it under line-rate traffic), ``top/gate-late-base`` (a hold that begins inside the lead, refused, the old list on every record), ``top/gate-late-accept`` (a hold that begins just after the lead, accepted, every record checked)
   * - R2-3
     - Padding an early-closed buffer to its end loses records at line rate
     - serious
     - A buffer closes at the end of its last line with a short pad record
     - ``unit/capture_packer`` (1 MiB buffer after a timer close), ``top/timer``
   * - R2-4
     - The stream table cannot hold 4,096 replicated streams
     - serious
     - 16,384 keys in two banks of 2,560 four-way rows
     - ``unit/stream_id`` (16,384 keys, a bucket pair filled to refusal, four ports at full lookup rate)
   * - R2-5
     - A step inside a frame gives its end event an old key
     - serious
     - Lanes order by monotonic time, and each octet's epoch follows from its own time
     - ``unit/capture_packer`` (steps), ``top/step``
   * - R2-6
     - After an AXI error the ring resumes in the middle of an uncounted record
     - serious
     - Staging is discarded, and the packer restarts at a new buffer with the drop marker first
     - ``unit/capture_packer`` (DMA error), ``top/axierr``

The following table lists the findings of the third review.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Gate decisions of entries taken before the END use the previous mPacket's class, so a class-7 frame starting in a closed window raises no CLOSED event
     - serious
     - The parser gives the early class three cycles after the entry that settles it, and the gate mirror keeps decisions for all classes until it arrives
     - ``unit/gate_mirror`` (mixed classes back to back, long frames closing mid-frame), ``unit/hdr_parser`` (early class timing)
   * - R3-2
     - Trigger decisions miss the 100 ns default delay under load (166 ns measured with a decision in every entry, and the event lane dropped events)
     - serious
     - The event lane releases two events per source a cycle and checks arrivals in one cycle. Decisions at full load are now 88.5 ns at most. An event held behind an analyzed frame end in FRER can still take up to 106 ns
     - ``trig/latency``, ``unit/event_lane``. The FRER-held case is a listed known issue
   * - R3-3
     - Any latency compensation above 0.9 ns makes every event of that port late
     - serious
     - The event lane adds the largest applied LATCOMP to its release lag, as the record lane does
     - ``trig/latcomp-lane``, ``unit/event_lane``
   * - R3-4
     - A port reset between fragments leaves the tracker's frame open, so a breaking continuation completes a frame with a pre-reset start time
     - moderate
     - The tracker takes the receive FIFO's port reset and closes its frame
     - ``unit/preempt_tracker`` (port reset in the gap, in a continuation and in a preempting express frame), ``top/reset-open`` (a port reset in a preempting express frame on every port)
   * - R3-5
     - Events stamped up to the core's uptime in the future after a core reset block a lane queue
     - moderate
     - An event stamped after the core time of its arrival is raised and marked late
     - ``unit/event_lane``, ``anl/reset-core`` and ``trig/reset-core`` (a core reset alone with events in FRER and the lanes, nothing fired or counted from before it)
   * - R3-6
     - FRER forwarding has no source four issues ahead
     - moderate
     - None needed in the RTL, which forwards from that stage. The specification named the stages one step early and is corrected
     - ``unit/frer_counts`` (counter updates at every spacing). The FRER unit with the event queue, whose stages the case named, is removed
   * - R3-7
     - A replacing watermark token in FRER can leave ahead of an older event
     - moderate
     - None needed in the RTL, where the token keeps its own position. The specification is corrected
     - No longer arises. FRER holds no events or tokens since it lies beside the lane
   * - R3-8
     - The record does not carry the time left in the gate window
     - moderate
     - Not fixed. The 32-octet record has no free field, so the time left travels in the end event only
     - Listed as a known issue
   * - R3-9
     - Per-stream counters exist only for R-TAG frames with a good FCS
     - moderate
     - FRER counts FRAMES and OCTETS of every frame end with a stream handle
     - ``unit/frer`` (frame ends with a handle and no R-TAG or a bad FCS, checked as count requests) and ``unit/frer_counts``
   * - R3-10
     - The gate mirror's swap hold could be short if the close table were read after the END
     - minor
     - The row is read at the START lookup, which the specification now states
     - ``unit/gate_mirror`` (commits at both sides of the hold with a long frame in flight)
   * - R3-11
     - Comparator events are timed at the octet that releases them, up to 1.28 ns after the deciding octet
     - minor
     - The specification states the release rule, and the model follows it
     - ``trig/midframe``
   * - R3-12
     - The record builder and the parser adopt an at-once apply at different mPackets
     - minor
     - One adoption rule at the take cycle in the parser, tracker and record builder
     - ``unit/record_builder`` (filter on comparators applied at once around the take), ``unit/hdr_parser``, ``top/modes`` (preemption, snap, filter and stream method applied at a key under traffic)
   * - R3-13
     - The TRIGGER record's fire time uses the event's epoch
     - minor
     - The event and fire times are given in the event epoch, which word 3 of the TRIGGER record and word 2 of the STOPPED record name, while EPOCH and the record time keep the ring's order (a late notice takes the time of the item before it). The specification gives the walk over the time-step markers that yields the PTP time of the firing for forward and backward steps
     - ``unit/capture_packer`` (a step at the event time, notices placed behind a step, a step inside the post-trigger count), ``trig/step``, ``trig/step-fire`` (forward and backward steps between event and firing, one after a firing and one inside a post-trigger count, every TRIGGER and STOPPED record and the firing's PTP time found from the markers)
   * - R3-14
     - Eight inconsistencies between documents
     - minor
     - Corrected in the specifications
     - Document review

The following table lists five places where the specification or the design
let a frame or a count disappear. The top-level testbench worked around them until they were
closed in the specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X-1
     - A staging drop marker is written only ahead of the next record kept, so when traffic stops after a drop the host never learns of it
     - serious
     - The pending marker is placed as soon as staging admits it while no buffer is open, and at the latest ahead of the timer close in the line kept for it. A marker that does not fit the open buffer closes it. The specification states the bound of CLOSE_TIMEOUT + 1,500 core cycles
     - ``unit/capture_packer`` (marker before a timer close with staging full, marker that opens a buffer, both without a later record and checked against the bound, and a timer close held back by a full close table), ``top/closetable`` (the checker's assertion that a marker goes in ahead of a due close only when the close can be made), ``top/dropend`` (drops with no record after them, each marker at the host within the bound)
   * - X-2
     - A builder drop marker dropped in staging counts as one record, which hides the records and octets it counts
     - serious
     - The copier reads every dropped record of marker length, and a builder's marker counts as its own word 2 in the packer marker and the drop counters
     - ``unit/capture_packer`` (builder markers dropped for staging space, while stopped and after a DMA error), ``top/dropmix`` (builder markers of four ports dropped in full staging, PK_DROPS and PK_DROP_OCTETS), ``top/dropstall`` (builder markers that count frames, dropped in staging under the stall test's host memory stop)
   * - X-3
     - After a receive clock stops inside an mPacket, the next frame can be refused by the same-word rule with no sequence number and no count
     - serious
     - An idle among the data ends an mPacket, and a ``/S/`` that the same-word rule refuses is received without data, so it takes a sequence number. The two words after a refused start are searched, and a ``/S/`` there is received without data right after it, so a short refused mPacket hides no frame. A ``/S/`` found while another waits is counted in an error line event
     - ``unit/rx_port`` (cuts ended by an idle or a ``/S/`` on every pair of lanes, starts received without data, the next ``/S/`` in either of the two words after one on every free lane, chains that discard starts), ``unit/async_fifo`` (write clock cuts with words in flight), ``top/clockloss`` (three cuts, the next ``/S/`` on the cut frame's lane, above it and below it), ``top/hidden-start`` (a short mPacket in each of the two words after a start received without data, and a discarded start in an error line event)
   * - X-4
     - A drop marker placed in staging and then lost to an AXI error response counts as one record of 32 octets in the DMA error marker, which hides the records it counts
     - serious
     - The copier reports what every placed builder marker counts with the tag of its host buffer, and the packer keeps, for each buffer not yet done, what an error would count, with drop markers of every source weighted by their word 2. PK_DROPS adds the packer's own lost markers nothing, since their records are already in it
     - ``unit/capture_packer`` (builder markers and a staging marker in buffers lost to an error, with PK_DROPS and PK_DROP_OCTETS checked), ``top/axierr``, ``top/axierr-markers`` (an AXI error on buffers that hold builder markers, every frame once in the ring or one marker's count)
   * - X-5
     - After an AXI error response, the packer waits for its copier's queue to run empty before it restarts staging. Dropped records of four words keep the queue busy while the lane delivers them, so under a storm of line events capture stays stopped and no DMA error marker is written until the lane falls silent
     - serious
     - The restart waits only for the copier's operations that write staging, which end a bounded time after the error, and not for the dropped records queued behind them
     - ``unit/capture_packer`` (error with a busy lane of dropped four-word records and slow record buffer reads, the error state left within 200 cycles)

The following table lists the findings of the review of the changed FRER and
event-lane plan. A test marked as not written is planned with the RTL of that
plan whose unit is not yet built. The FRER unit beside the lane is built,
tested alone and wired into the analysis block.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-01
     - A frame of the batch ahead fills a hole in the row, or the base lies more than 128 beyond ``R``, and the next frame of the stream is given a LOST verdict that its counter does not count
     - serious
     - V1 masks the positions of every predecessor of the stream in the lost terms and counts the range beyond the window from ``max(o + 1, b - 127)`` for the origin ``o`` and base ``b``. C1 counts with the same conditions. The per-predecessor correction that was proposed is not needed, because a masked predecessor that did not pass carries a received number or lies outside the range
     - ``unit/frer_verdict`` (both worked cases, in consecutive batches and one batch apart, and random batches against the model, with the lost count of every frame), and ``unit/frer`` with the verdict stages inside the unit
   * - FR-02
     - A hint takes over an entry whose read is still outstanding, and the late read data overwrite another stream's row, which is later written to that stream's address
     - serious
     - An entry is pinned while its read is queued or in flight. The read queue and the read data carry the entry and the handle, and data for an entry that holds another stream are discarded
     - ``unit/frer`` (random lane traffic with hints, frame ends with no hint and commands, the checker's rule that read data go only into the entry that waits for them). Runts on new handles at four ports and a full write-back buffer are not run as directed cases
   * - FR-03
     - Four changed rows are evicted into a write-back buffer with room for two, and a changed row is lost
     - moderate
     - A changed row is evicted only while the buffer has a place for it after the other evictions of the cycle, and unchanged rows are evicted first. Otherwise the hint is dropped, and the frame end is looked up at its arrival or counted in OVERFLOW
     - ``unit/frer`` with 48 streams against 32 entries, and the checker's rule that every dirty victim gets a place. The buffer held full is not run as a directed case
   * - FR-04
     - A hint and a lane arrival of one stream in one cycle take two entries, and a frame end whose hint was dropped has no handle to look up
     - moderate
     - The lane's arrival register carries the handle, and the hints and arrivals of a cycle are looked up in one step in which one handle gets one entry
     - ``unit/frer`` (hints before, in and after the cycle of their frame end's arrival, frame ends with no hint, replicas on two ports in one cycle, and the checker's rule of one entry per handle). A runt between frames is not run
   * - FR-05
     - A hint chooses as its victim the entry that another hint of the same cycle hits
     - moderate
     - Every entry that a hint, an arrival, stage G or the command hits in a cycle counts as pinned before victims are chosen
     - ``unit/frer`` with 48 streams against 32 entries and the checker's rule of one entry per handle
   * - FR-06
     - A frame end that arrives during the clearing walk and leaves after it is decided on a side-array entry without a row
     - moderate
     - The side array holds a code per event (analyzed, not analyzed, skipped, overflow), and G decides from it. FRER sets ``row_ok`` for every arrival during the walk, so the lane needs no other signal
     - ``unit/frer`` (frame ends arriving in the last 60 cycles of the walk after reset and after a reset in traffic, SKIPPED checked)
   * - FR-07
     - A frame end that gets no row-table entry is never released, and the lane stops
     - moderate
     - FRER sets ``row_ok`` with the code overflow, and the frame end is counted in OVERFLOW. The microarchitecture and the specification now agree
     - ``unit/frer`` (a lane that holds every event while frame ends of 200 new streams arrive with no hint: frame ends with the code overflow are released, OVERFLOW counts them and the lane drains). ``unit/event_lane`` with a table full of pinned entries is not run
   * - FR-08
     - A SET_TIMEOUT in the batch ahead is not seen by the timeout compare of the next frame of its stream
     - moderate
     - V1 also forms the compares with the command's argument, and V2 selects them by the command's place in the chain
     - ``unit/frer_verdict`` (a SET_TIMEOUT in the batch ahead of a frame 5 us later, and random commands between batches)
   * - FR-09
     - The fourth port's read has no cycle to spare, so one arrival read or command read holds a frame end, and five due events then give a wait of two cycles (93.6 ns)
     - moderate
     - Hints are also taken from the stream table's response, a cycle ahead of the parser result. A read issues in its lookup cycle, arrival reads go first and the command's read last, and a read never waits for the write-back buffer. One cycle is to spare
     - ``make test-anl-frer-trig`` with FRER beside the lane and the lane's hold measures the worst FRER decision at 90.95 ns with the frame ends of four ports bunched, which is the decision of an event with no wait. ``trig/latency`` is not yet run again with the hold
   * - FR-10
     - The marker-order limit of 111 ns does not follow from the cycles counted, so a record at a LATCOMP of 104 to 111 ns can pass its TRIGGER marker
     - moderate
     - The count is 12 cycles plus the wait, and the limit is 103.5 ns for a wait of up to one cycle
     - ``trig/latcomp-marker`` runs at 89 ns, below the limit. A run at 103.5 ns is not written
   * - FR-11
     - A lane queue entry released and refilled in one cycle lets the new frame end leave on its predecessor's ``row_ok``
     - moderate
     - The lane keeps an age bit per queue entry and holds an analyzed frame end in the cycle after its arrival. FRER's set for the arrival wins over the clear for the release
     - ``unit/event_lane`` leaves the old ``row_ok`` set in half of the released entries until the next arrival there and checks that no analyzed frame end leaves in the cycle after its arrival or before its ``row_ok``. A full queue takes no event in its release cycle, so an entry is refilled one cycle later at the earliest, which the full-queue rounds of the same test do behind a held frame end
   * - FR-12
     - The request-queue room check at V2 ignores the requests in C1 and C2, so 38 requests can land in 32 places
     - minor
     - The room counts the requests still in C1 and C2
     - ``unit/frer_counts`` claims room for batches of up to six requests one to six cycles ahead of them, at rates past what the pipeline sustains, and its checker asserts that no claim exceeds the room and no request is dropped at the queue. The room is not yet tested with stage G, which is not built
   * - FR-13
     - The worked wrap case gives wrong sequence numbers for the positions that leave
     - minor
     - Corrected
     - ``unit/frer_verdict`` runs the corrected case and a wrap with out-of-order numbers around it
   * - FR-14
     - V1's 64-bit timeout compares and V2's forward into stage G are long paths that the risk list does not name
     - minor
     - Each timeout compare sums three operands and forms only the carry out. Stage G forms the effective timeout of every row and the effective argument of the command of the batch ahead, so no zero test or select lies in front of the add. The state row keeps its width. The V2 chain with G's forward mux and the V1 compares are the first paths checked in synthesis
     - Partly. The verdict stages were synthesized alone outside the make targets. A V1 timeout compare was the latest path, meeting or missing the clock by a few tens of picoseconds from run to run, also with a stand-in for G's forward mux on V2's rows. With the effective timeouts of the rows formed in G, the estimate met the clock by 30 ps, the latest path still a V1 compare behind the select of the command's argument. With that argument formed in G as well, the latest path is in V2's chain and row build (6 ps to spare), and no V1 compare is the latest. V2 with G's forward mux is therefore the first path to time once G is built
   * - FR-15
     - The documents disagree on when a late analyzed frame end is presented, and on the latency budget
     - minor
     - The late-event rule gives the exception, and the microarchitecture compares the design's 88.48 ns with the 87.04 ns allocated, hop by hop
     - Document review

The following table lists the findings of the review of the sequencers' split
into an input register, a difference stage and a match stage that takes the
FRER verdicts.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SQ-01
     - With the FRER stage still in the event path, the specification's figures for the sequencers describe a block in which FRER lies beside the lane
     - moderate
     - The sequencers are joined to FRER's verdict register with FRER beside the lane, and the figures hold for that block. Until then the verdicts are given two cycles after the FRER stage's batch
     - ``unit/trigger_seq`` (verdicts two cycles after their batch, noise in the lane's own FRER field). ``anl/frer-trig`` and ``trig/ontime`` pass on the joined block with FRER beside the lane (FRER decisions within 90.95 ns)
   * - SQ-02
     - The TRIGGER marker order limit was not derived again for the sequencers' two added cycles, and the two documents gave different counts
     - moderate
     - The notice reaches the packer in the 13th cycle after the event is due, plus the lane wait, and the limit is ``D_rec + 12.8 - L_evt - 2.56 x (13 + W)``, 100.9 ns for a wait of up to one cycle
     - ``trig/latcomp-marker`` runs at 89 ns, below the limit. A run at the limit is not written
   * - SQ-03
     - The edge compare takes the period as 0x2_8F5C units of 2^-16 ns. In a cycle that advances by 0x2_8F5D, a fire time one unit above ``core_time`` plus 0x2_8F5C gets its edge one cycle late
     - minor
     - The fire compare takes the time base's ``core_time`` of the next cycle, which the time base holds a cycle ahead, so the edge comes in the first cycle at or after the fire time under any increment or slew
     - ``unit/trigger_seq`` (``core_time`` advancing by 0x2_8F5C and 0x2_8F5D as the time base does, fire times one unit below, at and one unit above the core time of cycles entered by each), ``formal-trigger_seq-chain_fire`` (a free increment in every cycle), ``trig/edge-increment``

The following table lists the findings of the review of the timing changes:
the chain state of the FRER batch ahead carried from its own V2 cycle, the
event lane's keys and peak in flops, the sequencers' count update a cycle
later and the staging macros' inputs behind a register.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TM-01
     - With the count update a cycle later, the remaining count subtracted the hits of the batch after the entry twice and the hits of the entry batch never, so a stage fired one match early or one late
     - serious
     - The register keeps the earlier lag: the remaining count is the registered entry threshold or the base, and the base register takes it less the last batch's hits in every cycle
     - ``unit/trigger_seq``, whose random runs count an entry followed by hits of the next batch in the same stage and hits after the entry in the entry batch, and fail if either is never reached. The first form, applied to a copy of the design, fails this test
   * - TM-02
     - A threshold selected a cycle after the entry by the registered stage and view reads a configuration that an adoption or a delayed apply changed at the end of the entry cycle
     - serious
     - The clamped thresholds of both views are copied into registers in every cycle, and the select reads the copies. The window limit and mode of a stage entered at a slot are selected from copies in the same way
     - ``unit/trigger_seq``, whose random runs apply new stage values during traffic and count a slot entry before the key in the batch that adopts an apply and a slot entry at or after the key in the cycle of a second delayed apply, both with other values of the entered stage, and fail if either is never reached. Selects from the views instead of the copies, applied to a copy of the design, fail this test
   * - TM-03
     - The V1 timeout compare from the lane batch port was the next miss of ``isl_frer`` alone, and halving the chain does not touch it
     - moderate
     - Not changed. With the chain state carried, the estimate of ``isl_frer`` alone meets the period with 80 ps to spare, and its latest path is a V1 timeout compare from stage G's registers. The path report's misses all lie in V2's chain and row build. The whole design, in which the lane's output register drives the port, has not been synthesized since
     - ``make synth-unit UNIT=isl_frer``
   * - TM-04
     - With the batch ahead's chain state carried, the effective timeouts formed with the GLOBAL_TMO of the cycle before are no longer read
     - minor
     - Removed. Stage G forms each row's effective timeout with the GLOBAL_TMO of its own cycle only, the verdict stages take no second value, and V1 forms no timeout compare for the positions of the batch ahead
     - ``unit/frer_verdict_global`` (GLOBAL_TMO writes between batches), ``unit/frer_verdict``, ``unit/frer``, ``anl/frer``, ``anl/frer-trig``

The following table lists the findings of the review of a change that lets
an apply still pending when the next ``cfg_apply`` arrives be adopted in that
cycle. That change was never built. The change built instead has the receiver
decide the apply of every mPacket and line event, adopt a pending word on an
idle port by its own time, and name the apply in the receive entry by a tag,
whose bank every core unit selects. Each fix below says what that change does
for the case.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AD-01
     - After a core reset the reset word reaches a receiver that still holds a word whose key was never reached. Adopting the pending word first enables a port that software never saw enabled, and its line events are recorded with that word's LATCOMP. A replayed word after a receive-domain reset meets the resent word the same way
     - moderate
     - A core reset returns the receiver to its reset word and drops a pending word when the reset closes its receive FIFO, so the reset word meets no pending word. A pending word whose key has passed is adopted on an idle port within 10 receive cycles, so a replay after a receive-domain reset meets an older word only when that word's key is still ahead
     - ``unit/rx_port`` (FIFO closes, each followed by a new word as after a core reset), ``top/reset-core``
   * - AD-02
     - After a receive-domain reset the replayed word is pending with the restart flag set. The newest word, applied during the reset with a key 1 ms ahead, replaces it and is adopted by the first mPacket whatever its key, so the receiver classifies with the new preemption handling while the tracker keeps the old one until the key. This fails today
     - minor
     - The first word delivered after the reset is adopted at once, with or without an item, and the restart ends there, so the newest word is judged by its key
     - ``top/adopt-restart``, ``unit/rx_port`` (a newer word with a far key two to six cycles after a ``/S/`` after a port reset)
   * - AD-03
     - An idle port whose last apply lowered LATCOMP stamps its line events with the old LATCOMP after settling ends, so they are released as late. With a second apply the plan adopts the first at the second pulse, and line events change LATCOMP without an mPacket. The plan closes only the case in which a second apply arrives
     - moderate
     - A line event takes the word its own time selects, and an idle port adopts a pending word within 10 receive cycles after its port time passes the key, so a lowered LATCOMP reaches the line events at the key. The core units need no adoption of their own, because they select by the tag
     - ``top/adopt-pending`` (two applies with no mPacket between them on an idle port), ``top/line-idle`` (line events alone after an apply that lowers LATCOMP on one port and raises it on three), ``unit/rx_port`` (line events alone after a key, and a passed key in force before a word with a far key replaces it)
   * - AD-04
     - The record builder applies its decision 13 cycles after the take. A load of its registers at the pulse reaches a START taken just before the pulse that the parser and the tracker have already handled with the older values, so its filter judges comparator results of another apply. In the cycle after such a load the need can exceed the keep limit, and a record can overrun the buffer
     - moderate
     - No unit loads values at the pulse. The builder loads the snap length, need, keep and filter of a START from the bank its tag names when it handles the START, and settling keeps an apply from refilling a bank that an item in flight names
     - ``unit/record_builder`` (apply rounds with the parser, and two applies without a START between them), ``top/adopt-split`` (mPackets between the key and the key plus the new LATCOMP, each under one apply in time and CAPLEN)
   * - AD-05
     - In the stated exception (a receive clock cut or unlocked port time), an mPacket whose hold stage is in the cycle of the forced adoption takes its time and classification from one word and its enable, preemption and maximum length from another. A START held back across a cut of 131 us or more is run by the receiver with the older word and by the core units with the newer apply
     - minor
     - Each item takes one word in one check cycle, and the core units use the apply its tag names, so the receiver and the core units agree. A START whose tag names neither of the last two applies, after a cut or port reset spanning two applies, takes the newest values and is marked UNLOCKED (interface specification, section 6.3)
     - The stale START is not tested
   * - AD-06
     - The plan judged a START in the pulse cycle against the new apply. The adopting stages see the START taken one cycle before the pulse then, so a past key lets the parser and the tracker give it the new apply and the builder the older one
     - minor
     - No unit judges a START at its take. The bank comes with the entry, so a START taken in the pulse cycle keeps the apply the receiver chose for it
     - ``unit/preempt_tracker`` (a START taken in the cycle of the apply and in the cycle before it), ``unit/record_builder`` (apply rounds)

The following table lists the findings of the review of the plan that was
built, in which the receiver decides the apply of every item and the core
units select a bank by the tag of the entry.

.. list-table::
   :header-rows: 1
   :widths: 8 30 10 30 30

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR-01
     - Port 1 takes an mPacket under apply A in bank 0. Apply B raises its SNAP_LEN and fills bank 1, and apply C changes only port 0 and fills bank 0. The next mPacket of port 1 carries C's tag, in bank 0, which the plan's rule of loading only at a START of another bank than the last one's leaves on A's snap length and filter
     - serious
     - The builder loads the snap length, need, keep and filter settings from the bank of every START
     - ``unit/record_builder`` (two applies without a START between them, the second one naming the bank of the last START)
   * - AR-02
     - An apply whose key was already past at its activation settled in a few cycles, so the next apply could follow about 10 cycles later and refill the bank of a START still on its way to the builder, or make its tag stale
     - serious
     - Settling lasts until core time passes the later of the key and the activation time plus 262,144 ns, with the second compare registered like the first
     - ``unit/regs`` (an apply with a key 50 us in the past stays busy until the settling length after its activation)
   * - AR-03
     - The event lane holds an event for its lag plus the largest latency compensation. After an apply that raises LATCOMP to 65,535 ns an END event can leave the lane about 5.3 us after a settling of 131,072 ns, after the next apply refilled its bank in the correlator
     - moderate
     - Settling doubles to 262,144 ns, which the worst case of about 136,400 ns after the key stays within, and the interface specification (section 10.7) names the lane's lag in the margin
     - ``unit/regs``. The worst case is not simulated
   * - AR-04
     - A stale START is handled with the current bank, while the receiver classified it with its own older word, so an assertion that its preemption bit equals the bank's fires after a cut spanning two applies
     - minor
     - The tracker checker exempts stale STARTs from that assertion
     - ``a_start_mode_of_bank`` in the tracker checker. No test gives a stale START
   * - AR-05
     - The hold-stage time lags the port time by about 5 cycles, so an idle port adopts at port time key + LATCOMP + about 20.5 ns, and with the servo error at core time up to key + 65,572 ns, not key + 65,560 ns
     - minor
     - The interface specification (section 5.8) gives the idle adoption as no more than 10 receive cycles after the first word at the pins whose compensated time reaches the key
     - ``unit/rx_port`` (words taken on an idle port at their keys)

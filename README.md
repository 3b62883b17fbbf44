# Islander-TSN

Islander-TSN is a four-port 25 Gb/s TSN analyzer block in Verilog-2005 for
ASAP7 at 390.625 MHz. It receives four 64-bit 25GMII-style interfaces,
timestamps every mPacket at its first data octet with 0.32 ns resolution,
parses its headers, identifies its stream, annotates the gate state its
traffic class saw and checks its 802.3br preemption sequence. It writes one
record per mPacket, line event or marker into a ring in host memory, in
timestamp order across the four ports, through a 512-bit AXI4 write master.
Events decided inside frames drive four trigger sequencers whose outputs fire
at a programmed delay after the deciding octet, an 802.1CB FRER analyzer, a
latency correlator for tap pairs and 64-bit statistics. Software configures it
through an AXI4-Lite slave.

## Block diagram

```
 rx_clk[p], one of four ports        core_clk, one of four per-port pipelines
 +------------------+ async +------------------------------------------+
 | isl_rx_port      |-FIFO->| isl_port_pipe                            |
 |  delineation,    |   |   |  isl_hdr_parser --> isl_stream_id (shared)|
 |  code table,     |   +-->|  isl_gate_mirror    isl_preempt_tracker   |
 |  CRC-32 x64,     |       |  isl_event_builder  isl_record_builder    |
 |  timestamps      |       +------------------------------------------+
 +------------------+            | events                   | records
 | isl_port_time    |<-+         v                          v
 +------------------+  |  +----------------+     +--------------------+
            servo      |  | isl_event_lane |     | isl_event_merger   |
 pps <-> isl_time_base +  +----------------+     |  record lane       |
                            | wide, in order      +--------------------+
 trig_in -> isl_trig_in --->+                            |
                            |                            v
 hints     +----------+     |                  +--------------------+
 --------->| isl_frer |<----+ batches,         | isl_capture_packer |
           |          |---->| row_ok           |  staging, markers  |
           +----------+     |                  +--------------------+
             | verdicts     +--> isl_stats        ^           |
             v              |                     | notices   v
           isl_trigger_seq <+                     |   isl_dma --> m_axi_*
             |   |          +--> isl_lat_corr     |
             |   +--------------------------------+
             +--> trig_out

 s_axil_* <--> isl_regs (shadowed configuration, unit register windows)
```

## Features

- Four receivers: `/S/` on any lane, 802.3br SMD and fragment-count octets
  classified through a loadable code table, FCS and mCRC checked by a 64-bit
  parallel CRC-32 resumed across fragments, runts, giants, code errors
  reported at the octet, bad SMD, bad preamble, fragment-count breaks, and line
  events for error runs and fault ordered sets.
- Timestamps of the first data octet from per-port time counters that a servo
  keeps on core monotonic time across the clock crossing, with per-port latency
  compensation.
- Time base with PTP time, set, scheduled steps with epochs, slew, 1PPS capture
  and generation, and activation keys for shadowed configuration.
- Header parser per port: two VLAN tags with PCP to traffic class, R-TAG,
  IPv4 with options, IPv6, UDP, PTP over Ethernet and UDP, 16 masked
  comparators at four anchors, a classification key, stream keys for four
  identification methods and a CRC-64 signature of the first 64 octets, with
  express and preemptable contexts across fragments. The TPIDs, the R-TAG,
  PTP, IPv4 and IPv6 EtherTypes and the PTP ports come from shadowed
  registers with the standard values at reset.
- Stream table of 16,384 keys in two hashed banks of 2,560 four-way rows, a
  fixed lookup slot per port, and insert, delete and move through a window.
- Gate mirror per port with double-buffered lists of 1,024 entries for eight
  classes, close tables, changes at a PTP time, phases computed ahead of every
  step and change, and exact gate states at the first and last octet from a
  transition history. Every frame record carries the time left in its class's
  window as a 6-bit floating-point code of 8 ns units, rounded down and
  saturating at 917,504 ns.
- Preemption tracker per port with express and preemptable contexts, SMD
  sequence, fragment-count and size checks, gates during a preemption, and
  frame ends that carry the frame's own start time.
- Events for every entry that decides a comparator, gate, preemption or error
  result, timed at the deciding octet, and an end event per mPacket, merged in
  time order by the event lane with a watermark token.
- Four trigger sequencers of eight stages with thresholds, windows, timers and
  jumps, five events a cycle, trigger inputs, TRIGGER and STOPPED records and
  the triggered-stop capture mode.
- FRER analyzer for 4,096 streams beside the event lane, with 128-frame
  history windows, rows prefetched from the stream table's and parser's
  results, the verdicts of a whole lane batch decided in two cycles, and
  per-stream 64-bit counters with snapshot updated in lane order by a
  pipeline of their own.
- Statistics per port and per port and class, 64 bits, with an atomic
  snapshot at a PTP time.
- Latency correlator for two tap pairs with hashed tables, a scrubber and
  1,024-bin histograms.
- Records in the host ring in non-decreasing time with port-number tie order,
  frame records carrying the parser, stream, gate and tracker results, and
  markers for steps, drops and triggers. DMA with a 256-entry descriptor ring,
  4 KiB bursts with up to 16 outstanding, coalesced completions, overwrite mode
  and interrupt moderation.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, record and ring formats, behaviour of every unit |
| `doc/design.rst` | unit contracts, the per-port analysis contract and wrappers |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/verification.rst` | testbenches, tests and results |
| `sw/isl_tsn_regs.h` | register header for software |
| `tools/README.rst` | tool versions and which tool runs each step |

## Build and test

The test command is `make ci`. It runs `make lint` (Verilator and slang),
`make elab` (the whole design read by synthesis with no latch, loop, undriven
or multiply driven net), `make test` (unit, integration and the three
top-level testbenches, five top-level runs also under Verilator on the
coverage build),
`make mutants` (deliberate one-line faults in copies of the RTL, table in
`dv/mutants/table.csv`), `make mutants-equiv` (equivalence runs of the rows
listed in `dv/mutants/equiv.csv`), `make formal` (SymbiYosys proofs at small sizes,
`dv/formal/`) and `make coverage` (line, branch and cover point coverage of
the RTL under Verilator, cover points in `dv/cover`). `.ci/run` installs the
packages the tests use
(zlib, tshark, scapy) and calls it. A test listed in `dv/known_issues.txt` runs
but does not fail the check. A listing may name failing items of a target,
such as a coverage run or cover point (`coverage:RUN,POINT`), and then any
other failure of that target still fails it. A listed target or item that
passes is shown as listed but passed. Every check, and every coverage build and run,
proof and mutant run inside a check, draws from one pool of as many job slots
as the machine has cores, the longest first. The summary of `make ci` gives
the wall and processor time of every check and of the whole run. `make synth`
and `make pnr` run outside CI.

## Layout

The whole design is about 1.87 million cells, so `make pnr` lays it out unit
by unit on ASAP7 with the stock OpenROAD flow (`$FLOW_HOME`). Every unit
is taken from one settings file (`pnr/config.mk`) and the block's constraints
(`syn/isl_tsn_analyzer.sdc`). Its unit branch times the unit's clock at
2,560 ps with an estimate of the clock tree's latency, times the ports that
face a neighbouring unit against the clock's arrival at one of the unit's
registers, with the wire and the neighbour's flop as their budget, and gives
the ports that are block pins the block's minimum and maximum delays. Before
the tree is built that arrival is the estimate, and after it the built
tree's at each corner, since the neighbour sits on the same tree. `make
synth-unit` uses the same branch. Timing is analysed at the WC and BC corners. Each unit is first synthesized alone,
then placed and routed, and then `pnr/check_reports.py` reads the flow's
reports and the routed netlist is proved equal to the RTL.
`make pnr-unit UNIT=isl_rx_port` runs one unit. The tools behind these
steps are listed in `tools/README.rst`.

A unit with many macros also has a settings file of its own
(`pnr/<unit>.mk`), which sets its die and has `pnr/macro_columns.tcl` place
the macros. The macros of these units carry all their pins on one side edge,
so they stand in columns, mirrored in turn, with every pin edge facing a
channel of cells and the back edges of neighbouring columns abutting. The
columns follow the macro columns of each RAM, and the unit's pins are kept
off the left and right die edges, where the outer columns stand.

The following table lists the units that `make pnr` takes, in this order,
all at full size.

| Unit | Contents |
| --- | --- |
| `isl_port_time` | per-port time counter of the time base |
| `isl_rx_port` | receiver of one port |
| `isl_regs` | register slave and shadowed configuration |
| `isl_stream_id` | stream table |
| `isl_event_merger` | record lane merging the four ports |
| `isl_time_base` | PTP time, steps, 1PPS and servos |
| `isl_dma` | DMA and AXI write master |
| `isl_stats` | statistics |
| `isl_event_lane` | event lane |
| `isl_capture_packer` | capture packer with staging |
| `isl_lat_corr` | latency correlator |
| `isl_frer` | FRER analyzer |
| `isl_port_pipe` | per-port pipeline (parser, gate mirror, tracker, builders) |
| `isl_trigger_seq` | four trigger sequencers |

The clock crossings live only in the top level, so no unit layout times them.

The whole-design netlist of `make synth` is also simulated. `make
test-gate-reset` starts it from unknown state and checks the control outputs
after reset, and `make test-gate-smoke` runs the smoke test on it. Both run
outside CI.

## Measured results

The following table lists the figures measured and the make target that
measured each.

| Figure | Result | Target |
| --- | --- | --- |
| Synthesis, slow corner, 2,560 ps, whole design, aimed at nine tenths of the period | 1,874,483 cells (353,435 flops), 249 `fakeram7_256x256` and 204 `fakeregfile_128x64` macros, 1,005,240 um2; the core clock met with 170 ps to spare by the synthesis estimate (latest path: the DMA's owed completions into the packer's buffer ledger); worst register endpoints in the stricter path report -310.1 ps for the core clock (a stream table macro's address) and -199.9 to -6.7 ps for the four receive clocks (the receiver's delineation state) | `make synth` |
| Four ports at line rate, 65-octet frames, snap 128, AXI 80% acceptance and responses within 2 us, 40 us | 147.0 M records/s offered and written, no drop | `make test-integ-smoke` |
| Top level, worst-case traffic (65-octet and preempted frames), 80% acceptance, 2 us responses, 60 us | 124.6 M mPackets/s, AXI data 112.8 Gb/s, no drop | `make test-top-throughput` |
| Four ports at line rate, 64- and 65-octet frames with one in twenty an express frame of 2,000 to 9,216 octets, preemption handling on, snap 128, ideal AXI slave and then 80% acceptance with 2 us responses | every frame recorded once, no drop (BLD_DROPS and PK_DROPS 0) | `make test-integ-longmix` |
| Top level, the same traffic, 16,000 words a port, 80% acceptance and 2 us responses, and an ideal slave | no drop marker, BLD_DROPS 0 on every port | `make test-top-longmix`, `make test-top-longmix-ideal` |
| Record lane and packer, TRIGGER notices with every port idle, around long mPackets, ahead of a late descriptor and at a step instant | every TRIGGER record closed 2,690 to 5,017 ns after its event, within the wait of the interface specification's section 7.3 plus the close timer (5,853 ns) | `make test-integ-lane_notice` |
| Event lane, four ports of 64-octet frames at line rate with a decision in every entry, LATCOMP spread between ports | no event lost at 68 ns (lane queue peak 31 of 32); 69 ns loses 120 events; the target is every legal LATCOMP (up to 65,536 ns) | `make test-trig-latcomp-rated` |
| Record time against the pin time, locked ports | within 0.037 ns | `make test-integ-smoke` |
| Same frame on two ports, +100/-100, +50/+25 ppm, after 100 us | within 0.016 ns | `make test-top-timing` |
| Same frame on two ports, +10, 0, -10 and -25 ppm, after 100 us | worst pair 1.036 ns (+10 and -10 ppm), over the 1.0 ns target (known issues); by analysis up to 1.28 ns plus the lane quantization | `make test-top-timing-sweep` |
| Synthesis of units alone, slow corner, 2,560 ps, synthesis aimed at nine tenths of the period, ports facing another unit timed against a virtual clock with the clock tree's latency | slack by the synthesis estimate and by the stricter path report: `isl_port_pipe` +287 and +35.4 ps, `isl_frer` +304 and -19.6 ps (V2's row build), `isl_event_lane` +247 and -2.2 ps (a source FIFO's third key), `isl_capture_packer` +204 and -37.7 ps (the buffer ledger's sum over closed buffers), `isl_trigger_seq` +227 and -142.2 ps (slot valid flags to a sequencer's firing event time); `isl_rx_port` +56 and +42.8 ps when synthesis still aimed at the full period | `make synth-unit UNIT=<unit>` |
| Trigger decision after the deciding octet at the pins, four ports at full load, comparator, gate, preemption and error events | at most 91.04 ns (LAT_MAX 91 ns) | `make test-trig-latency` |
| Trigger decision for trigger inputs | at most 89.6 ns | `make test-trig-tin` |
| Trigger decision for FRER verdicts of every kind, replicated streams on four ports with frame ends bunched | at most 91.03 ns over 931 firings (LAT_MAX 91 ns), below the 100 ns default delay | `make test-anl-frer-trig` |
| Trigger outputs against event time plus delay, comparator and FRER stages | all 77 edges in their exact core cycle, 41 of them on FRER verdicts at the 100 ns delay | `make test-trig-ontime` |
| Trigger outputs of trigger-input sequencers with fire times on both sides of a cycle boundary, increments 0x2_8F5C and 0x2_8F5D units of 2^-16 ns per cycle | all 78 edges in their exact core cycle | `make test-trig-edge-increment` |
| Stream table: 16,384 keys, 4,096 streams on all four ports at line rate, every frame parsed and looked up | 16,384 frame records, all with their handle, no miss and no record lost | `make test-anl-sid` |
| DMA alone, 4 KiB buffers, 80% acceptance, 2 us responses | 157.6 to 158.8 Gb/s | `make test-unit-dma` |
| Servo error per port at +/-100, +/-50, +/-25 ppm | at most 0.035 ns | `make test-unit-time_base` |
| Layout of `isl_port_time` alone, ASAP7, 2,560 ps, WC and BC | 3,556 cells placed, every net routed, no routing violation, worst setup slack 329.8 ps (WC), worst hold slack 19.4 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_port_time` |
| Layout of `isl_rx_port` alone, ASAP7, 2,560 ps, WC and BC | 19,032 cells placed, every net routed, no routing violation, worst setup slack 386.2 ps (WC), worst hold slack 17.3 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_rx_port` |
| Layout of `isl_regs` alone, ASAP7, 2,560 ps, WC and BC | 20,554 cells placed, every net routed, no routing violation, worst setup slack 700.4 ps (WC), worst hold slack 18.1 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_regs` |
| Layout of `isl_stream_id` alone, ASAP7, 2,560 ps, WC and BC | 73,050 cells placed with 40 `fakeram7_256x256` macros, every net routed, no routing violation, worst setup slack 176.0 ps (WC), worst hold slack 14.4 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_stream_id` |
| Layout of `isl_event_merger` alone, ASAP7, 2,560 ps, WC and BC | 50,621 cells placed with 64 `fakeregfile_128x64` macros, every net routed, no routing violation, worst setup slack 308.7 ps (WC), worst hold slack 3.5 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_event_merger` |
| Layout of `isl_time_base` alone, ASAP7, 2,560 ps, WC and BC | 55,268 cells placed, every net routed, no routing violation, worst setup slack 164.0 ps (WC), worst hold slack 14.8 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_time_base` |
| Layout of `isl_dma` alone, ASAP7, 2,560 ps, WC and BC | 84,660 cells placed with one `fakeram7_256x256` macro, every net routed, no routing violation, worst setup slack 328.3 ps (WC), worst hold slack 13.6 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_dma` |
| Layout of `isl_stats` alone, ASAP7, 2,560 ps, WC and BC | 94,862 cells placed with 4 `fakeregfile_128x64` macros, every net routed, no routing violation, worst setup slack 267.6 ps (WC), worst hold slack 7.7 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_stats` |
| Layout of `isl_event_lane` alone, ASAP7, 2,560 ps, WC and BC | 223,516 cells placed with 64 `fakeregfile_128x64` macros, every net routed, no routing violation, worst setup slack 108.4 ps (WC), worst hold slack 29.5 ps (BC), routed netlist proved equal to the RTL; with 60 ps of hold kept in hand by its repair | `make pnr-unit UNIT=isl_event_lane` |
| Layout of `isl_capture_packer` alone, ASAP7, 2,560 ps, WC and BC | 229,973 cells placed with 32 `fakeram7_256x256` macros, every net routed, no routing violation, worst setup slack 183.1 ps (WC), worst hold slack 11.0 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_capture_packer` |
| Layout of `isl_lat_corr` alone, ASAP7, 2,560 ps, WC and BC | 215,454 cells placed with 72 `fakeregfile_128x64` macros, every net routed, no routing violation, worst setup slack 485.4 ps (WC), worst hold slack 4.7 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_lat_corr` |
| Layout of `isl_frer` alone, ASAP7, 2,560 ps, WC and BC | 621,968 cells placed with 96 `fakeram7_256x256` macros, every net routed, no routing violation, worst setup slack 44.1 ps (WC), worst hold slack 12.2 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_frer` |
| Layout of `isl_port_pipe` alone, ASAP7, 2,560 ps, WC and BC | 279,000 cells placed with 20 `fakeram7_256x256` macros, every net routed, no routing violation, worst setup slack 105.6 ps (WC), worst hold slack 5.7 ps (BC), routed netlist proved equal to the RTL; one port, instantiated four times | `make pnr-unit UNIT=isl_port_pipe` |
| Layout of `isl_trigger_seq` alone, ASAP7, 2,560 ps, WC and BC | 225,275 cells placed, every net routed, no routing violation, worst setup slack 181.0 ps (WC), worst hold slack 15.7 ps (BC), routed netlist proved equal to the RTL | `make pnr-unit UNIT=isl_trigger_seq` |
| Layout of `isl_frer_counts` alone, ASAP7, 2,560 ps, WC and BC | 198,369 cells placed with 80 `fakeram7_256x256` macros, every net routed, no routing violation, worst setup slack 241.5 ps (WC), worst hold slack 0.3 ps (BC), routed netlist proved equal to the RTL; the counter pipeline of `isl_frer`, laid out alone as well | `make pnr-unit UNIT=isl_frer_counts` |
| Top-level smoke test on the whole-design netlist of `make synth` of the present RTL | passed, 4 records and 1,487 checks, in 246 s | `make test-gate-smoke` |
| Whole-design netlist of `make synth` of the present RTL, from unknown state, control outputs after reset | every control output known and every valid, `trig_out` and `irq` low for 256 cycles, ID read correct | `make test-gate-reset` |
| Mutants, 72 one-line faults drawn by script across the units (deliberate test bugs, applied to copies) | 61 killed, 7 proved equivalent (34, 35, 55, 61, 64, 69, 73), 4 waived (16, 18, 68, 72, `dv/mutants/waivers.txt`), none surviving outside the waivers; rows 61 and 64 are proved under a rule of the unit that feeds them, and that rule by its own proof below | `make mutants`, `make mutants-equiv` |
| Receive FIFO, depth 4: words in order, none lost or read twice, each side's reset alone | no counterexample in 50 steps (25 write clock edges), bounded | `make formal-async_fifo-fifo_order` |
| Receive FIFO, depth 4, either clock stopped once at any step and for any length, also across a reset of the other side: words in order, none lost or read twice, no word from before a reset | no counterexample in 34 steps, bounded | `make formal-async_fifo-fifo_stop` |
| Record lane, queues of 4, 8-bit keys: key order, every descriptor released exactly once | no counterexample in 12 cycles, bounded, trigger notice input held low | `make formal-event_merger-merger_order` |
| Trigger sequencer, one stage chain with free stage terms and the time base's increment free in every cycle: at most one firing per arm, trigger edge in the first cycle whose core time is at or after the fire time | no counterexample in 14 cycles, bounded | `make formal-trigger_seq-chain_fire` |
| Capture packer, whole unit with staging rows free: lane records taken in order, each placed or dropped once, every drop marker counting exactly the drops since the previous one | no counterexample in 12 cycles, bounded, DMA error held low | `make formal-capture_packer-packer_count` |
| Event lane, port 0 and the trigger inputs delivering, LATCOMP free: keys never decrease, tokens never pass an event, every event once in its source's order | no counterexample in 8 cycles (one output cycle), bounded | `make formal-event_lane-lane_order` |
| Event lane, LATCOMP at 0, events on time: from cycle c + 3 on, a due event leaves or an event ahead of it leaves | no counterexample in 9 cycles (two output cycles), bounded | `make formal-event_lane-lane_due` |
| FRER counter write-back buffer, 8 streams, rows of 4 bits: never more than seven rows, a lookup gives the last row inserted for its stream, a drain writes that row | no counterexample in 14 cycles, bounded | `make formal-frer_counts-cwb_youngest` |
| FRER read-modify-write, whole unit at 4 streams, 2 table entries, 2-row state buffer, slots 0 and 1, with the rows of stage V2 taken as the serial state after their batch: V1 takes each slot's serial state through the row table and the forwards into G and V1, and a row written to the state memory is the serial state | no counterexample in 10 cycles, bounded; no row reaches the state memory within the bound, and V2's own chain is checked in simulation only (`isl_frer_state_checker`) | `make formal-frer_rmw-rmw_serial` |
| Header parser: the parser result is present exactly `ISL_ANL_LAT` cycles after every END taken, and at no other time | proved, unbounded (PDR) | `make formal-hdr_parser-ph_after_end` |
| Record delay line: an END reaches the record stage exactly `ISL_ANL_LAT` cycles after it is taken | proved, unbounded (PDR) | `make formal-record_delay-end_after_lat` |
| Receiver: no DATA entry is handed to the receive FIFO after it opens or the port leaves reset before a START | proved, unbounded (PDR) | `make formal-rx_port-start_first` |
| FRER count request queue, 4 entries, six writes a cycle within the room: nothing dropped or invented, requests leave in order with their data | no counterexample in 13 cycles, bounded | `make formal-frer_counts-cq_order` |
| Line and branch points of the RTL, 112 runs of the three top-level and 19 unit testbenches under Verilator | lines 98.0 % (1,899 of 1,937), branches 97.5 % (3,201 of 3,282), every run passed (target 90 %) | `make coverage` |
| Cover points of the test plan (`dv/cover/points.txt`) | 89 of 89 hit (target every one) | `make coverage` |
| Whole check, fresh clone, empty HOME, eight cores | 119 checks passed, none failed; the listed `test-top-timing-sweep` and `test-trig-latcomp-spread` failed as listed; 48 minutes of wall time and 369 minutes of processor time, over the aim of 30 and 240 (known issues) | `.ci/run` (`make ci`) |

The following table lists the cells, flops and macros of each unit in the
whole-design run of the synthesis row above (`make synth`). Per-port units
are summed over the four ports. A unit can be synthesized alone with
`make synth-unit UNIT=<module>`, under the unit constraints that the layout
section describes.

| Unit | Cells | Flops | Macros |
| --- | ---: | ---: | ---: |
| Port pipes (`isl_port_pipe`: parser, gate mirror, tracker, event and record builders) | 708,802 | 145,538 | 80 |
| FRER (`isl_frer`) | 362,956 | 42,118 | 96 |
| Trigger sequencers (`isl_trigger_seq`) | 181,232 | 21,717 | 0 |
| Capture packer and staging (`isl_capture_packer`) | 121,108 | 30,347 | 32 |
| Latency correlator (`isl_lat_corr`) | 117,978 | 30,526 | 72 |
| Event lane (`isl_event_lane`) | 80,652 | 18,343 | 64 |
| Statistics (`isl_stats`) | 65,484 | 11,980 | 4 |
| DMA (`isl_dma`) | 48,866 | 12,635 | 1 |
| Receivers (`isl_rx_port`) | 46,402 | 10,244 | 0 |
| Time base and servos (`isl_time_base`) | 36,368 | 8,037 | 0 |
| Receive FIFOs (`isl_async_fifo`) | 22,392 | 7,272 | 0 |
| Stream table (`isl_stream_id`) | 20,414 | 2,855 | 40 |
| Event merger (`isl_event_merger`) | 19,684 | 3,805 | 64 |
| Registers (`isl_regs`) | 11,062 | 2,461 | 0 |
| Configuration crossings (`isl_bus_sync`) | 7,269 | 2,683 | 0 |
| Port time counters (`isl_port_time`) | 6,067 | 2,104 | 0 |
| Register bus slices (`isl_rb_slice`) | 1,074 | 511 | 0 |
| Trigger inputs (`isl_trig_in`) | 275 | 218 | 0 |
| Synchronizers and reset synchronizers | 79 | 41 | 0 |
| Glue logic of the top and of `isl_analysis` | 16,319 | 0 | 0 |
| Total | 1,874,483 | 353,435 | 453 |

## Release

Release 1.0 is withheld. The block has all its features and no known hang,
but the following items of the known issues stand against a release:

- The core clock does not meet 2,560 ps in the stricter path report of the
  whole design (by 310.1 ps, and the receive clocks by up to 199.9 ps), while
  the synthesis estimate meets it with 170 ps to spare. Every unit that
  `make pnr` takes closes alone, but the top level has not been laid out.
- Two ports within about 25 ppm of the core clock can disagree by up to
  1.28 ns plus the lane quantization, over the 1.0 ns target.
- The event lane loses events when the ports' LATCOMP differ by more than
  68 ns at line rate, against a target of every legal LATCOMP.
- Four mutant rows are waived against a limit of two.

## Known issues

- Below about 25 ppm of port clock offset the servo cannot observe a static
  sub-cycle phase, so two ports can disagree by up to 1.28 ns plus the lane
  quantization, over the 1.0 ns target. At 0 ppm the error does not shrink.
  `test-top-timing-sweep` fails with 1.036 ns between the ports at +10 and
  -10 ppm. Its figure follows the random clock phases that the testbench
  draws, not only the RTL: on the same RTL, other versions of the testbench
  drew other phases and gave 0.76 ns and 1.11 ns.
- The event lane holds each port's events until every port's bound has
  passed them, and its queues hold 32 events a port. With every port at line
  rate and a decision in every entry, no event is lost while the ports'
  LATCOMP differ by up to 68 ns (`test-trig-latcomp-rated`), and 69 ns loses
  120 events. The specification guarantees no loss up to 50 ns (section
  18.4.6), while LATCOMP takes any value up to 65,536 ns. A larger spread
  loses events at a full queue, which EVL_DROPS counts, and the statistics,
  FRER counts and triggers miss them. LATCOMP 5,000 ns on one port loses
  1,524 events of the other three (`test-trig-latcomp-spread`). Meeting the
  target needs a lane queue deep enough for the largest LATCOMP, which is not
  built.
- Four mutant rows are waived (`dv/mutants/waivers.txt`), two more than the
  limit. Row 16 rests on the record buffer's line pool rules, which the
  record builder checker asserts in simulation but no proof covers. The runs
  of row 18 reached no result. Rows 68 and 72 of the FRER unit change logic
  that nothing reads (row offsets of positions whose passed bit is never
  set, two lead bits above the lookup count), and their net-by-net runs did
  not finish. Removing row 72's two unread bits cost the FRER unit 450 ps in
  synthesis, so they stay. Row 61 is proved under the receiver's rule that a
  START comes first after the FIFO opens, which is proved, but the receive
  FIFO's order behind it is proved only to 50 steps, and that the FIFO never
  refuses the first START after it opens is argued, not proved.
- The core clock's 2,560 ps is not met in the path report of the whole
  design. The last whole-design `make synth`, aimed at nine tenths of the
  period, met it by its estimate with 170 ps to spare, and its path report
  missed the core clock by 310.1 ps (a stream table macro's address) and the
  receive clocks by up to 199.9 ps (the receiver's delineation state). A run
  of logically equal RTL, before the packer's owed close and open-buffer
  flag shared one term, missed the core clock by 438.1 ps (the FRER verdict
  stage's write row) and the receive clocks by up to 13.4 ps, and the run
  before the configuration crossing, port time counter and DMA status
  changes missed the core clock by 258.5 ps and the receive clocks by up to
  96.8 ps. The stricter figures move by 100 ps or more between netlists of
  nearly the same RTL, and the receiver, stream table and FRER unit, which
  closed in their own layouts, hold the worst paths in several of them.
  `isl_trigger_seq`, which missed by 142.2 ps in the path report of an
  earlier unit synthesis, closed in layout with 181.0 ps of setup slack.
- The FRER row table, side array, request queue and write-back buffers, the
  packer's buffer ledger and the DMA's per-buffer storage are flop arrays,
  not RAM wrappers, because they are compared or read at several places in one
  cycle. The design document's section on flop arrays gives the reason for
  each of the other large flop groups.
- The Verilator run of the hidden-start test (seed 33) once dropped one
  record of port 0 in its builder that the simulator's run kept. It passes
  with the record buffer's present write order, whose earlier starvation of
  pool writes produced drops of the same kind, but that this was the cause
  was not confirmed.
- `make ci` misses its aim of 30 minutes on eight cores and 240 minutes of
  processor time. The last run from a fresh clone took 48 minutes and 369
  processor minutes, where an earlier run on another machine, with nearly
  the same checks, took 22 minutes and 169. In the same two runs
  `make formal`, whose only change between them is one shared term in the
  packer, took 38 and 18 processor minutes, so the machine is likely the
  larger part of the rise, which was not measured on one machine.
- Every unit that `make pnr` takes closes alone, some with little hold
  slack (`isl_frer_counts` 0.3 ps, `isl_event_merger` 3.5 ps, `isl_lat_corr`
  4.7 ps at BC). Border input paths lose up to 43 ps of hold slack between
  global and detailed routing, so the hold repair keeps a margin in hand
  (60 ps in `isl_event_lane`, 30 ps in `isl_event_merger`, 20 ps elsewhere).
- Units are laid out alone, so a combinational path through two units is not
  timed by any run. The packer's notice time output, which reaches the record
  lane's compare without a register, is such a path. The clock crossings sit
  in the top level, which has not been laid out, so their one-period bounds
  have not been checked in a layout.
- Formal proofs cover the receive FIFO (with a stopped clock to 34 steps),
  the record lane, the trigger sequencer's stage chain, the capture packer,
  the event lane, the FRER counter pipeline's request queue and write-back
  buffer and the FRER state's read-modify-write, all bounded, and three rules
  that mutant proofs rely on (parser result after every END, the record
  delay, the receiver's START first), unbounded. The event lane proofs run
  with two of its five sources delivering, because the solver did not finish
  the first output cycle with three or five, and they leave the lane's
  row-ready inputs free, so the hold of analyzed frame ends for their rows is
  checked only in simulation. The FRER read-modify-write proof takes the
  rows of stage V2 as given, because the solver did not finish with V2's
  chain in the model, and no row reaches the state memory within its 10
  cycles, so V2 and the write-back buffer are checked against serial
  execution only in simulation, by the FRER state checker. The capture
  packer proof holds the DMA error low, and the record lane proof holds the
  trigger notice input low, so the pass of a notice is checked only in
  simulation. The wait bound of a notice in the interface specification's
  section 7.3 is derived from the pipeline, not proved.
- The receiver decides the apply of each item, and its rules rest on
  analysis in places that no test reaches. No test makes a stale START (a
  receive clock cut or port reset that spans two applies), which takes the
  newest values and is marked UNLOCKED. If a second word arrives one cycle
  after a word was adopted by the restart after a port reset or by a START,
  a line event right behind it carries the new tag with the older word's
  fields. The bound of ten receive cycles on an idle port's adoption after
  its key comes from analysis, and the receiver's unit test checks six words
  for keys already past. The correlator's scrubber uses the last apply's
  settings before that apply's key.
- A receive reset while the core clock is stopped with a configuration
  request outstanding leaves the configuration crossing waiting until that
  clock returns.
- A sequencer's pending apply is made active by the first event or lane
  watermark token at or above its key. Watermark items inside event slots do
  not activate it. The unit test's bound of four cycles after such a token is
  this pipeline's depth, not a figure of the specification.
- A receiver can hold one start received without data waiting for delivery.
  A further `/S/` found while one waits, which needs two mPackets of fewer
  than 16 octets in a row, is not delineated and is counted in an error line
  event.
- The simulator once stopped making progress in `test-unit-trigger_seq`
  (seed 3) with an internal fault and ran for 29 minutes before it was
  stopped. The same seed passed on every other run. The testbench's cycle
  watchdog cannot end such a run, so only the CI time limit would.

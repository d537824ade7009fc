# Lacquer-TSN

Lacquer-TSN is an eleven-port time-sensitive Ethernet switch IP in
Verilog-2005: eight 1G GMII ports, two 10G XGMII ports and a 64-bit AXI4-Stream
host port share a 512 KiB packet buffer on a 42-slot calendar. Every output
port has eight queues with IEEE 802.1Qbv gate control lists and
strict-priority selection, and one time base drives gates, launch and
timestamps. The target is ASAP7 at 333 MHz for the core.

```
 GMII 0-7 ─┐                                             ┌─ GMII 0-7
 XGMII 8-9 ┼─ lq_mac rx ─┬─ lq_buf write engines ─┐      │  XGMII 8-9
 s_axis ───┘  (CDC)      │                        │      │  m_axis
                         └─ lq_parse ─ lq_fwd ─ lq_psfp ─┤ admission
                                                  │      │
                 packet RAM 16,384 x 32 B  ◄──────┘ commit, enqueue
                 42-slot calendar                         │
                         │                          lq_oq (88 queues)
                         │                                │
                 lq_buf read engines ◄── lq_egr ◄── lq_tsel ◄── lq_gate
                         │                 │                     │
                         └──────► tag edit, launch ──► lq_mac tx ┘
   lq_time: PTP time, schedule count, stamps      lq_csr: AXI4-Lite, irq
```

## Features

What is built and tested, unit by unit and through the whole switch:

- Eight GMII MACs and two XGMII MACs with preamble and SFD checks, FCS check
  and generation, padding, gap and deficit idle count, receive and transmit
  clock crossings on independent clocks, SFD toggles for stamping, and 32
  RMON counters per port.
- Header pipeline: untagged, 802.1Q and double-tagged parsing, PCP to class
  maps, PTP detection, a 1,024-entry stream identification table, an
  8,192-entry four-way MAC table with learning at commit, aging and static
  entries, a 4,096-entry VLAN table with ingress filtering and untagged sets,
  256 multicast group masks, flooding and source pruning.
- 256 stream filters with maximum SDU and their five counters, 128 stream
  gates with a shared 1,024-entry list pool, change at a change time with
  cycle extension, internal priority values and the invalid-receive latch,
  and 256 dual-bucket flow meters in the generic cell rate algorithm's form
  with colour-aware and colour-blind modes, coupling, drop-on-yellow,
  mark-all-red and per-colour counters, their state in a one-read one-write
  RAM on the register-file macros. Yellow frames leave drop eligible.
- Shared buffer of 16,384 chunks on the 42-slot calendar: eleven write and
  eleven read engines, free chunk FIFO, multicast done counts, discard
  walker, admission with reserves, the dynamic threshold and early and
  partial packet discard, one commit per cycle.
- 88 output queues with head prefetch, residence-bound head drop and a
  maximum SDU per queue, as the queueMaxSDU of IEEE 802.1Q.
- Time base with 10^9 rollover under a fractional addend, step, set, bounded
  slew, PPS, four event inputs, SFD stamps and timestamp FIFOs.
- Gate control lists with administrative and operational banks, change at a
  change time with cycle extension, and a look-ahead of the current and next
  window of every class.
- Transmission selection by window, fit and strict priority among the heads
  that can start, so a head still being written never idles the wire, with
  presentation times from the calendar position and the credit shaper;
  held-frame launch; tag insert, remove and PCP rewrite.
- AXI4-Lite registers with interrupts, and the AXI4-Stream host port.

Some of these fail tests or miss targets. `doc/known_issues.rst` lists every
failing test, missed target and open point, among them the layout of
`lq_buf`, the proofs and coverage.

This tree is not a release. A release needs the layout of every unit
(`make pnr`, which passes for 19 of its 20 runs and fails on `lq_buf`), the
netlist test of `make gls`, the latency limit measured on every port pair at every
calendar phase, every held launch within its band under full load, and the
proofs of the three invariants at two ports and 64 chunks, of which only the
exclusive bus ownership of each calendar slot is proven at that size.

## Measured results

Each figure names the make target that measured it. Figures from
`make test-long`, `make synth` and `make model` were taken once on the
development machine and are not part of continuous integration.
The whole of `make test-long` but the meter idle run was made on commit
c835502: 63 passed and 2 failed, the two long aligned latency runs listed
in `doc/known_issues.rst`. Rows of long runs that name no commit give the
figures of an earlier run of the same test, which passes on this tree as
well.

| Figure | Result | Target |
|---|---|---|
| Verilator `-Wall` and slang, default and reduced build | clean | `make lint` |
| Synthesis lint: latches, loops, undriven or multiply driven nets, both builds | clean | `make elab` |
| Eight 1G ports at full line rate at once, 64 to 1,522 bytes | no frame lost or dropped (last run before its move to the long list) | `make test-long` (`top_line_rate_sim`) |
| All eleven ports loaded at once, both directions, 25 us rounds | no drop or overflow, class 7 delivered, 10G egress 9.9994 to 10.0008 Gb/s | `make test` (`top_load_sweep_sim`, `top_load_mix_sim`) |
| The same with random lengths in four 150 us rounds, each uplink offered 10.8 to 11.6 Gb/s | no drop or overflow, 831 class 7 frames delivered, uplink egress 9.9992 to 10.0010 Gb/s, no gap over 15 bytes, on commit 68e7d12 | `make test-long` (`top_load_mix_long_sim`) |
| Both uplinks over 1 ms with best-effort queues never empty, limit 10 Gb/s less 100 ppm and 3 bytes | 10.0008 and 9.9992 Gb/s against 9.9990, mean gap 12.000 bytes, no idle byte beyond 12 a gap | `make test-long` (`top_sched_line_10g_long_sim`) |
| The same over 1.9 ms, every length from 64 to 1,522 bytes | no drop or overflow, 1,455 class 7 frames delivered, 10G egress 10.0009 and 9.9992 Gb/s against at least 9.9985, widest gap 15 bytes | `make test-long` (`top_load_sweep_full_sim`) |
| Worst latency, last ingress byte to egress SFD, gate open, queue empty, limit 120 core cycles | 1G to 1G 104.6 over all 42 calendar phases; every pair kind at 64 and 65 bytes at most 113.2 (10G to 1G) | `make test` (`top_latency_sim`, `top_latency_short_sim`) |
| The same with a frame on every other port ending in the same core cycle, every pair kind, 64 to 1,522 bytes | at most 119.9 (10G to 1G) and 117.5 (host to 10G); all 42 calendar phases reached in 64 rounds | `make test` (`top_latency_aligned_sim`) |
| The same over more rounds, seeds 806 to 808 | missed for seeds 806 and 807: at most 120.7 (10G to 1G, seed 806) and 124.1 (10G to 1G, seed 807); seed 808 within the limit, at most 119.3 (host to 1G); on commit c835502 | `make test-long` (`top_latency_aligned_long_a_sim`, `_b_sim`, `_c_sim`) |
| Worst latency, every pair kind, 64 to 1,522 bytes | one frame per pair and size: at most 117.7 (before the XGMII receive change); twelve, on commit 6f7af11: at most 116.5 (10G to 1G) and 118.5 (host to 10G), 17 to 31 of the 42 calendar phases per pair kind | `make test-long` (`top_latency_pairs_sim`, `top_latency_pairs_b_sim`) |
| Timestamp error against the true SFD instant, limit ±3 ns | -2.41 to +1.94 ns over 210 frames, means -0.52 to +0.49 ns, 1G and 10G, receive and transmit | `make test` (`top_time_accuracy_sim`) |
| The same over 10,010 frames, random clock phase, port clocks at ±100 ppm and swept | -2.46 to +2.27 ns over 20,020 stamps, means -0.55 to +0.32 ns | `make test-long` (`top_time_accuracy_long_sim`) |
| Move of the mean ingress stamp error across a slew of +3 and -2 ns at the largest rate, 200 stamps per mean, limit 0.5 ns | at most 0.222 ns (standard error 0.094 ns); stamps -2.42 to +2.21 ns | `make test-long` (`top_time_slew_long_sim`) |
| Held-frame SFD after window open, limit the spread of section 12.3 of the interface specification (5.513 ns on 1G, 4.708 ns on 10G with clock tolerance) around the fixed latency, tighter than the required port clock | worst error 5.396 ns (1G, a frame that filled its window in the reduced build) and 4.458 ns (10G) over the `top_sched_*` runs, among them the launch runs of both builds with best-effort frames to 1,522 bytes on every port and the late window run; class 7 frames behind a frame that exactly filled the window before theirs at most 4.6 ns (1G) and 3.9 ns (10G) in both builds; behind trains of 8 to 12 frames that fill the window before theirs, with the core and the transmit clocks 100 ppm off nominal in opposite directions, at most 3.864 ns (1G) and 3.443 ns (10G) in both builds, with every train frame that would really end after its close refused; behind trains of 9 to 17 frames and chains of held frames that exactly fill their windows, at the nine pairs of core and transmit clocks at -100, 0 and +100 ppm, at most 5.102 ns (1G) and 4.434 ns (10G), every train whole in its window; 5.316 ns (1G) after a change 3 s ahead, 3.035 ns (1G) and 4.506 ns (10G) over 2.51 ms at +100 ppm, 5.290 ns (1G) in the full change run, 5.255 ns (1G) and 4.519 ns (10G) with flows bounded at 24 owed frames over 1.24 ms | `make test` (`top_sched_*`, `top_sched_fill_sim`, `top_sched_fill_reduced_sim`, `top_sched_fill_ppm_sim`, `top_sched_fill_ppm_reduced_sim`), `make test-long` (`top_sched_far_sim`, `top_sched_ppm_fast_long_sim`, `top_sched_change_full_sim`, `top_sched_launch_long_sim`, `top_sched_train_core_*_sim`) |
| Host port windows that held frames exactly fill, `m_axis_tready` high | no beat after a close (least margin 261 ns), frames refused where the plan says they do not fit, first beats 6.0 to 8.9 ns after the open against the band of 0 to 9 ns of section 12.3, in both builds | `make test` (`top_sched_host_gate_sim`, `top_sched_host_gate_reduced_sim`) |
| Mean held launch at random window phases against the figures of section 12.3 | +0.071 ns (1G, bound 0.665 ns) and +0.082 ns (10G, bound 0.690 ns), 128 and 80 launches | `make test` (`top_sched_phase_sim`) |
| Credit shaper rate against the average rate | 199.3 and 999.5 Mbit/s after the burst allowance against 200 and 1,000, 500.0 and 500.2 Mbit/s steady against 500; every shaped frame within its predicted window | `make test` (`top_shaper_mix_vlt`) |
| Whole design at 333 MHz, ASAP7 slow corner, netlist timing before buffering | core clock met by 19.7 ps (default build) and 162.1 ps (reduced build) on commit 892f3b2, every port clock at least 950.3 ps of slack | `make synth` |
| Init done after the core reset (`LQ_STATUS[0]`) | 4,103 to 4,154 core cycles in every test, against 16,418 before the buffer's done-count sweep moved to the background | `make test` |
| Unit layouts: setup and hold at WC and BC after routing, router DRC, every signal net routed, routed netlist equal to the RTL with the control rule of equivalence checking on | 19 of 20 runs pass, among them the split runs of `lq_oq`, `lq_gate` and `lq_tsel` (the MAC units proved register by register, their clock crossings not signed off by equivalence checking); `lq_buf` routed with no DRC violation and proved, but missing setup at WC by 331.8 ps and hold at BC by 13.3 ps; the commit of each run is in section 10.3 of the design description | `make pnr` |
| Buffer protocol models | message model 1,759,156 states, pipeline model 417,374 states, no violation; the models leave out the queue maximum SDU | `make model` |
| Proofs | pulse crossing, descriptor free list (8), chunk free list (8 chunks), calendar slot bus ownership (two ports, 64 chunks), gate walker segments, gate windows (two classes), selection fit (one 10G port) and held-frame launch (one port) proven unbounded, each unit alone; chunk free list at 16 chunks to 11 cycles, queue lists to 8 cycles and dual-clock FIFO to 40 steps only; chunk conservation at two ports and 64 chunks undecided, not in the list | `make formal` |
| Line and branch coverage of `rtl/`, target 90 % | 97.0 % of lines and 96.4 % of branches over the Verilator runs of `make test` on commit ec36deb; 48 of 48 cover points reached | `make coverage` |
| Mutants of `dv/mutants/mutants.tsv` | 42 rows: 37 killed, M18, M20, M24, M34 and M36 proven equal, none waived | `make mutants` |

The worst setup slack of every clock of `make synth` is in section 9.3 of
the design description, and the layout of every run in section 10.3.

## Continuous integration

`.ci/run` installs its packages and runs the test command below, then
`make coverage`, `make mutants` and `make formal`. It prints the wall time
and the processor time (user and system, child processes included) of each
step and in all, and ends with the line `N passed, N failed`. The whole run
must stay within 150 processor-minutes, so that it ends in about 80 minutes
on two cores and within half an hour on eight.

The last run of `.ci/run`, on a fresh clone of commit 85cf9a9 with an empty
HOME on the eight-core development machine, beside one other simulation
job, ended with 283 passed, 0 failed in about 2,390 s of wall time and
14,803 s (246.7 minutes) of processor time: packages 4 s and 4 s,
`make lint test elab` 2,011 s and 13,787 s, `make coverage` 1 s (97.2 % of
lines, 96.4 % of branches, 48 of 48 cover points), `make mutants` 206 s and
687 s, `make formal` 166 s and 323 s. That is over the 150-minute budget,
which this tree therefore misses (`doc/known_issues.rst`).

Two runs of `.ci/run` on fresh clones of commit 8b9b314, with an empty HOME,
were made at the same time on the eight-core development machine: one on
six cores (`taskset -c 2-7`) and one on the other two (`taskset -c 0,1`).
Their figures are given in the following table.

| Step | Six cores, wall | Six cores, processor | Two cores, wall | Two cores, processor |
|---|---|---|---|---|
| Packages | 4 s | 4 s | 1 s | 1 s |
| `make lint test elab` | 1,517 s | 7,872 s | 3,950 s | 7,690 s |
| `make coverage` | 2 s | 2 s | 1 s | 2 s |
| `make mutants` | 174 s | 600 s | 274 s | 467 s |
| `make formal` | 121 s | 250 s | 117 s | 232 s |
| Whole run | 1,818 s (30.3 minutes) | 8,728 s (145.5 minutes) | 4,343 s (72.4 minutes) | 8,392 s (139.9 minutes) |
| Result | 257 passed, 0 failed | | 256 passed, 1 failed (packages) | |

The six-core run met the processor budget with 4.5 minutes to spare.
The two-core run ended in 72.4 minutes. Its one failure is its package
step: the six-core run, started in the same second, held the lock of the
package lists, so the two-core install stopped at once. That run installed
the same packages, so every later step of the two-core run had them.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | The specification: ports, forwarding, admission, drops, gates, selection, timestamps, registers |
| `sw/lq_regs.h` | Register map for software, part of the specification |
| `doc/design.rst` | Microarchitecture as built, with `doc/units/*.rst` per unit |
| `doc/buffer_protocol.rst` | Murphi models of the chunk and descriptor life cycle |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/test_plan.rst` | Tests and cover points |
| `doc/refmodel.rst` | The transaction-level reference model |
| `doc/coverage.rst` | How line and branch coverage is measured, with its exclusions |
| `doc/unit_ports.rst` | Ports of every unit |
| `doc/known_issues.rst` | Failing tests, missed targets and features not yet built |
| `tools/README.rst` | Which tool runs each step, with versions |

## Build and test

The test command, which `.ci/run` also calls, is

```
make -k -j"$(nproc)" lint test elab
```

`make test` builds the model of each testbench top once, all models in
parallel, and then runs the tests of `dv/tests.list` from them, `TEST_JOBS`
at a time. Every Verilator model is built with line and branch coverage, so
the unit tests and the whole-switch tests on Verilator are run once, and
`make coverage` then merges their coverage and counts the cover points of
the test plan over the whole run. `make test-long` runs
`dv/tests_long.list` the same way, outside continuous integration: more
whole-switch tests on Verilator, the runs of more than a thousand frames
(the 10,000-frame timestamp run, the 1G line rate, the load corner, the runt
flood, the back-to-back meter and the two XGMII bursts), the full frame-size
sweeps and the millisecond runs. `make model` runs the Murphi models and
`make synth` the whole-design synthesis, both outside continuous
integration, as does `make pnr`, which lays out the runs of `syn/units.mk`
two at a time (section 10 of the design description). After the test command, `.ci/run` runs `make coverage`,
`make mutants` (the mutant table) and `make formal` (the proofs), and it
prints the wall and processor time of every step.
Constraints are in `syn/`. The tool commands live in `tools/`.

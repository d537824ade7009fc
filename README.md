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
- 256 stream filters with maximum SDU and their five counters, and 128
  stream gates with a shared 1,024-entry list pool, change at a change time
  with cycle extension, internal priority values and the invalid-receive
  latch.
- Shared buffer of 16,384 chunks on the 42-slot calendar: eleven write and
  eleven read engines, free chunk FIFO, multicast done counts, discard
  walker, admission with reserves, the dynamic threshold and early and
  partial packet discard, one commit per cycle.
- 88 output queues with head prefetch and residence-bound head drop.
- Time base with 10^9 rollover under a fractional addend, step, set, bounded
  slew, PPS, four event inputs, SFD stamps and timestamp FIFOs.
- Gate control lists with administrative and operational banks, change at a
  change time with cycle extension, and per-class window look-ahead.
- Transmission selection by window, fit and strict priority, with the
  credit shaper; held-frame launch; tag insert, remove and PCP rewrite.
- AXI4-Lite registers with interrupts, and the AXI4-Stream host port.

Flow meters are not built. `doc/known_issues.rst` lists them with every
other open point.

## Measured results

Each figure names the make target that measured it.

| Figure | Result | Target |
|---|---|---|
| Verilator `-Wall` and slang, default and reduced build | clean | `make lint` |
| Synthesis lint: latches, loops, undriven or multiply driven nets, both builds | clean | `make elab` |
| Eight 1G ports at full line rate at once, 64 to 1,522 bytes | no frame lost or dropped | `make test` (`top_line_rate_sim`) |
| Worst latency, last ingress byte to egress SFD, 1G to 1G, gate open, queue empty | 120.0 to 120.2 core cycles, limit 120: missed | `make test` (`top_latency_sim`) |
| Buffer protocol models | message model 1,255,596 states in 134 s, pipeline model 417,374 states in 129 s, no violation | `make model` |
| Mutants of `dv/mutants/mutants.tsv` | 18 of 30 killed | `make mutants` |

Timing at 333 MHz has not been measured for the whole design; there is no
`make synth` or `make pnr` yet.

`.ci/run` ran 99 tests with 0 failures, plus two failing tests listed as
known issues (`top_latency_sim`, `top_dr3_shared_sim`), and lint and elab
clean, in 59 minutes on eight cores.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | The specification: ports, forwarding, admission, drops, gates, selection, timestamps, registers |
| `sw/lq_regs.h` | Register map for software, part of the specification |
| `doc/design.rst` | Microarchitecture as built, with `doc/units/*.rst` per unit |
| `doc/buffer_protocol.rst` | Murphi models of the chunk and descriptor life cycle |
| `doc/design_review.rst` | Review findings, fixes and the tests that cover them |
| `doc/test_plan.rst` | Tests and cover points |
| `doc/known_issues.rst` | Failing tests, missed targets and features not yet built |
| `tools/README.rst` | Which tool runs each step, with versions |

## Build and test

The test command, which `.ci/run` also calls, is

```
make lint test elab
```

`make model` runs the Murphi models (outside CI). The tool commands live in
`tools/`.

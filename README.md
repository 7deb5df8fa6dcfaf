# Shaoyang-SpW

Release 1.0

Shaoyang-SpW is a scheduled SpaceWire router IP block. It joins 24
SpaceWire link ports, a local node port with four transport-protocol streams
and an Ethernet tunnel port toward a 10 Gbit/s MAC through a wormhole
crossbar. A slot engine divides time into epochs of 2 to 64 slots
synchronized by time-codes, and a guard on every link port keeps a babbling
or unsynchronized node off the network. The tunnel packs packets from every
port into Ethernet frames and reassembles the frames it receives into
per-output queues. Everything runs on one clock, 425 MHz in the ASAP7
reference flow.

The RTL is Verilog-2005 with bound SystemVerilog checkers. The testbench is
cocotb on Verilator against a Python reference model.

```
 codecs 1-24 --> syw_port_in x24 -------------+
                 + syw_guard x24              |     +----------+
                                              +---->|          |--> codecs 1-24
 local node  --> syw_lnode --> syw_port_in 25 ----->| syw_xbar |--> syw_lnode --> local node
 4 AXI-S         scheduler                          | 26 x 26  |    protocol map   4 AXI-S
                                              +---->|          |--> lanes 1-25 --> syw_tun_tx --> MAC
 MAC ------> syw_tun_rx --> queue 26 ---------+     |          |
                  +-------> direct lanes 1-25 ----->|          |
                                                    +----------+

 syw_port_in, syw_tun_rx  --> syw_route (routing table lookups)
 syw_tcode <--> syw_slot  --> published schedule to syw_guard and syw_lnode
 syw_guard x24            --> syw_classifier (guard protocol map lookups)
 syw_csr                  --> APB registers, table windows, counters, interrupts
```

## Features

- 26 ports: `N_LINKS` SpaceWire links (24 by default, 2 to 24), the local
  node and the tunnel, with path addresses 1 to 26 and logical addresses 32
  to 255 through a 224-entry routing table.
- Unicast, group-adaptive and distribution routing, header deletion,
  per-source allowed masks, spill counting by reason, head-of-line timeout,
  EEP on link error or stop, and link-down drain at the outputs.
- Time-code counter with the forwarding rule, master and slave modes and
  per-port enables, including the tunnel.
- Slot engine with epochs of 2 to 64 slots, slots of 1,024 cycles to 100 ms
  in 34-bit fixed point, the relevancy window, early and late corrections,
  resynchronization after three irrelevant codes, watchdogs and
  double-buffered schedule tables swapped at epoch starts.
- Guards on every link port: slot check, leaky bucket, start window,
  maximum length and slot-overrun cuts, failing open or closed while
  unsynchronized.
- Local node with four 32-bit AXI4-Stream streams each way, scheduling off,
  whole-slot or priority sharing, and a 256-entry protocol-identifier map.
- Ethernet tunnel with per-source staging, records packed into frames with
  an optional 802.1Q tag, a 16-bit sequence number and a session number that
  changes at every restart. Received frames are reassembled into a 64 KiB
  cell buffer with 26 queues, with cut-through, sequence-gap and restart
  handling and bad-frame rollback.
- SECDED code on every word of the four routing table copies and both
  schedule banks, with an initialization sweep after reset, a scrubber with
  write-back, counters, an error log, interrupts and error injection. A word
  that cannot be corrected spills the packet as a table error or closes the
  slot of its row.
- Per-protocol guard rows: a link port can be switched to per-protocol
  guarding, which sorts its packets into four protocol classes by the
  protocol identifier in their header (after path addresses and one or two
  logical addresses) through a shared guard protocol map. Each schedule row
  carries a class mask per link port, coded and scrubbed like the rest of
  the row, and a packet passes only in a slot that allows its port and its
  class. Discards for a class or an unclassified packet are counted per
  port.
- Backbone time: a third time mode takes the epoch from sync frames that
  the Ethernet backbone sends once per integration cycle. Each valid sync
  frame is stamped at its first beat, its correction is turned into a due
  cycle at PERMANENCE after the planned dispatch, and the mark is forwarded
  to the SpaceWire ports as a time-code in the cycle it is handled, with a
  sequence rule on its 32-bit cycle number. Sync frames are counted by
  verdict in every mode and never reach the tunnel receiver's counters.
- APB register map with 32-bit counters and interrupts. The ID register
  reads `0x53595710` (version 1.0), and `sw/syw_regs.h` is the register
  header.

## Build and test

The test command, run by CI through `.ci/run`, is:

```
make lint test elab formal mutants coverage
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang at full size (`N_LINKS` = 24) and reduced size (`N_LINKS` = 4), and the checkers under `--assert` at both sizes, failing on any warning. Waivers are in `rtl/syw_lint.vlt`, each with its reason. |
| `make test` | unit, model and top-level cocotb tests on Verilator with assertions on and random initial state, in one pytest run on eight workers, with the full-size model built in the background from the start |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops and undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs at small sizes (crossbar ownership and progress, the guard invariant, the input port's character stream, receive cell ownership at 4 and 8 cells, the tunnel receive parser's queue heads and queue room, the SECDED encoder and decoder at every data width in use, the sync frame unit's waiting mark), three at a time. Every proof but the one at 8 cells ends within 2 minutes, and that one takes about 28 minutes on a loaded machine. `make -C formal known-failing` runs the proofs that fail on the current RTL, none at present. |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` marked for CI, each planted in a copy of the RTL and run against its test, or against its proof of equivalence (a Yosys equivalence script or an sby miter) when the row is marked equivalent. A proof that a row names as part of its reason runs too and must pass |
| `make coverage` | the tests of `make test` again with line, branch and cover-property counters, merged by `verilator_coverage`. The full-size model is built in the background while the other tests run, and a build that fails or exceeds 40 minutes fails the target. It also fails below 90% of the lines or branches of a unit or on a missed cover point that is not a known issue. Exclusions are in `dv/coverage/exclusions.txt`, each with its reason. |
| `make random-soak SEEDS=20` | the full-size random test of `dv/top/test_full.py` (through `dv/top/soak_full.py`), every feature on at once, on seeds 101 onward, two at a time (`SOAK_JOBS`), not in CI |
| `make model` | Murphi models of the tunnel protocol, installs `rumur`, not in CI |
| `make synth` | ASAP7 synthesis at full size and OpenSTA at the slow corner, about 25 minutes, not in CI |
| `make pnr UNIT=<unit>` | ASAP7 layout of one unit of `syw_top` to the final routed design, timed at the slow and fast corners, not in CI |
| `make gate` | the reduced-size netlist of `make -C syn synth N_LINKS=4` in Icarus with the ASAP7 cell models: one top-level test from a random start and a reset check from the unknown state and two random starts (`SYW_GATE_SEED`, default 1), not in CI |

Given together, as in the test command, the stages run as one parallel make
with the output of each stage printed when it ends. Lint, elab and formal
run beside test, mutants starts when test has passed and coverage when
mutants has passed. Each target given alone runs as the table says.

Python packages are listed in `requirements.txt`. `.ci/run` installs them in
a virtual environment under `build/` and runs the test command. On a clean
clone with an empty HOME and nothing else running on the eight cores, the
run after the layouts of the current RTL took 24 min 21 s, measured with
`/usr/bin/time` (341 test entries, 47 mutants killed and 7 proved, 324 and
17 coverage entries).

## Measured results

Each figure names the make target that measured it and the test or report
it comes from. The targets are those of the requirements, except the
synthesis margin and the cell limit per unit, which are the flow's own
limits (see `syn/README.md`).

| Figure | Target | Measured | Make target | Test or report |
| --- | --- | --- | --- | --- |
| tunnel transmit, 24 links saturated with 64-byte packets, MAC at 10 Gbit/s, 100 us | nothing lost | every packet delivered once, every link at 1.0000 of line rate, MAC 89% busy | `make test` | `dv/top/test_tunnel.py::test_transmit_24_links` |
| tunnel receive, frames at 95% of the links' capacity | every transmitter busy 98% of the time from 10 us on, no drop | every transmitter 100% busy from 10 to 100 us, 1,685 of 1,685 packets, no drop, 807 of 1,024 cells free at 100 us | `make test` | `dv/top/test_tunnel.py::test_receive_target` |
| tunnel receive read rate, every queue busy, 24 link lanes at 400 Mbit/s | every link lane at line rate, lanes 25 and 26 at one character a cycle | no link lane idle after its grant, lanes 25 and 26 idle only in their grant cycles (5,964 and 5,975 characters in 6,000 cycles) | `make test` | `dv/units/tun_rx/test_tun_rx.py::test_tun_rx_rate[target]` |
| tunnel receive read rate while the MAC delivers minimum-size records at its limit (writer on the cell RAM in 0.36 of the cycles), every queue holding data | as above | no lane idle inside a packet; link lanes never idle, lanes 25 and 26 idle in 0.37 to 1.69 % of 1,600 cycles, all in grant cycles and between packets, with at least 8 bytes left in their rings (before two chunks a visit: 4.1 to 4.6 % idle, inside packets) | `make test` | `dv/units/tun_rx/test_tun_rx.py::test_tun_rx_rate[minimum_records]` |
| latency, kept logical address, guards on | at most 10 cycles | 9 cycles, unchanged by the table protection | `make test` | `dv/top/test_top.py::test_latency` |
| latency, deleted path address, guards on | at most 10 cycles | 7 cycles | `make test` | `dv/top/test_top.py::test_latency` |
| latency, deleted logical address, guards on | at most 10 cycles | 10 cycles, no margin (known issue) | `make test` | `dv/top/test_top.py::test_latency` |
| latency of a per-protocol port from the identifier, idle path | at most 12 cycles (specification) | 11 cycles for a kept logical address, 9 for a deleted path address, 12 for a deleted logical address (no margin); 11 to 16 cycles with a whole group of six links contending at 24 links | `make test` | `dv/top/test_protocol.py::test_identifier_latency`, `test_group_latency` |
| per-protocol classification, verdicts, class windows and counters | as the model predicts | 17 entries at `N_LINKS` = 4 and 2 at 24 pass, including the review cases C1, C2 and C5 and the races at offsets -4 to +4 | `make test` | `dv/top/test_protocol.py` |
| a classifier group at line rate in per-protocol mode | nothing lost or wrongly discarded, no link held | every packet delivered, no link held (2,400 characters at 4 links, 3,600 at 24) | `make test` | `dv/top/test_protocol.py::test_group_line_rate` |
| slot boundaries after a 200 ppm step, 1,024-cycle slots | within 8 cycles of ideal | worst 6.9 cycles | `make test` | `dv/top/test_sched.py::test_slot_timing` |
| slot timing in backbone mode (`N_LINKS` = 4), 1 cycle of first-beat jitter, corrections 0 to 5 us, steps of +200 and -200 ppm | every slot boundary from the second mark after a step within 8 cycles of planned dispatch + PERMANENCE (in the backbone's nanoseconds) + 4 cycles | worst 1.93 cycles over 87 boundaries; mark errors -0.70 to +1.32 cycles against the budget's -1.01 to +2.01 | `make test` | `dv/top/test_backbone_timing.py::test_backbone_slot_timing` |
| backbone time: marks in and outside the window, late marks after a timer start, redundant copies, overlap, sequence errors, the late rule, the correction range, rejected frames, missing marks, mode changes with guarded packets, reset in mid sync frame | as the model predicts | 27 entries at `N_LINKS` = 4 pass, with the codes of every link checked against the published epoch starts | `make test` | `dv/top/test_backbone_marks.py`, `test_backbone_frames.py`, `test_backbone_modes.py` |
| in-slot idle, whole-slot sharing | at most 16 character times (170 cycles) in total within each allowed slot | worst 10 cycles | `make test` | `dv/top/test_sched.py::test_local_node` |
| in-slot idle, priority sharing | at most 16 character times (170 cycles) in total within each allowed slot | worst 5 cycles | `make test` | `dv/top/test_sched.py::test_local_node` |
| guard invariant at the crossbar entry | no exception | holds in every cycle in the bound checkers, and no grant outside an allowed slot at offsets -4 to +4 around a sync rise, scheduling turned on and a guard turned on | `make test` | `dv/top/test_sched.py` |
| crossbar ownership, four ports | proved | unbounded k-induction proof passes | `make formal` | `formal/xbar` |
| guard invariant at the grant cycle, with the class of a per-protocol packet | proved | unbounded k-induction proof passes (depth 6), with the result queue bound | `make formal` | `formal/guard` |
| input port character stream, 4-entry FIFO | proved | bounded, BMC to depth 14 passes | `make formal` | `formal/port_in` |
| receive cell ownership, 4 and 8 cells in packed list words, two queues | proved | unbounded k-induction proofs pass | `make formal` | `formal/cells` |
| tunnel receive parser queue heads and queue room, from reset, 4 and 24 links | proved | unbounded k-induction proofs pass | `make formal` | `formal/tun_rx_parse` |
| sync frame unit, `TIME_W` = 8 | proved | unbounded k-induction proof passes: one waiting mark, a mark only in backbone mode and in its due cycle, none after a reset before a frame has ended | `make formal` | `formal/tun_sync` |
| SECDED encoder and decoder, data widths 3, 5, 9, 25 and 29 | one flipped bit corrected, two flagged uncorrectable, code of the specification | complete proof (no state, BMC depth 1) passes for every data word and flip | `make formal` | `formal/ecc` |
| crossbar progress, four ports | granted within a stated bound | unbounded k-induction proofs pass: unicast, group-adaptive and direct-lane requests granted within 22 cycles without distribution traffic and 77 with it, distribution requests within 35 | `make formal` | `formal/progress` |
| line coverage per unit | at least 90% | lowest 98.9% (tunnel receiver), 99.5% over all units, 100% for `syw_tun_sync` | `make coverage` | verification plan, Coverage |
| branch coverage per unit | at least 90% | lowest 98.0% (tunnel receiver), 99.0% over all units, 100% for `syw_tun_sync` | `make coverage` | verification plan, Coverage |
| cover points of the test plan | every one hit | 144 of 144 hit | `make coverage` | verification plan, Cover points |
| mutants | every one killed or proved equivalent, at most two waived | of 54, 47 killed, 6 proved equivalent (M009, M010, M017, M029 and M052 at `N_LINKS` = 24, M030 at 4), 1 waived (M016, its writer half proved at 4 and its reader half not proved; known issues) | `make mutants` | `dv/mutants/mutants.tsv` |
| full-size random test, every feature on | every seed passes | 32 of 32 seeds pass (1, 2 and 101 to 130) before the table protection; seeds 1 and 2 pass with it | `make test` (seeds 1 and 2), `make random-soak` | `dv/top/test_full.py` |
| table protection, single and double errors planted through ECC_INJECT in every routing copy, both schedule banks and both fields of a row | single errors corrected, double errors spilled as table errors or closing the slot, each counted, logged and raising its interrupt as the model predicts | 15 cases pass (the routing copies also at 24 links), including the review cases E1 to E5 | `make test` | `dv/top/top_ecc.py` |
| scrubber, one pass and a window write racing the write-back | bad words repaired within one pass; a write-back after a window write to the same word dropped | repair passes; the window's word is kept at every offset tried (window write 14 to 47 cycles after the SCRUB write, the scrub read at 21) | `make test` | `dv/top/test_top.py::test_ecc_scrub_repair`, `test_ecc_scrub_write_back_race` |
| full-size random test with the scrubber on and single errors planted during traffic | passes | seed 3 passes, 15 errors planted, each found and corrected | `make test` | `dv/top/test_full.py::test_full_random_scrub_seed3` |
| full-size random test with six links in per-protocol mode and random class masks | passes | seed 4 passes: 129 per-protocol packets delivered, 114 class and 32 unclassified discards, counters within the model's range | `make test` | `dv/top/test_full.py::test_full_random_per_protocol_seed4` |
| class mask words, single and double errors, scrubbing and injection | corrected, or closing only the word's links' classes while released-mode ports and the local node keep the slot (C3) | 9 entries pass (3 also at 24 links); a schedule scrub pass is 832 steps at 4 links and 1,664 at 24 | `make test` | `dv/top/test_top.py::test_ecc_class_*`, `test_ecc_scrub_*` |
| setup and hold at 425 MHz, slow corner, before placement, full size | no negative slack | met, worst hold slack 2.6 ps | `make synth` | `syn/README.md`, Results |
| setup margin per unit before placement | at least 353 ps (15% of the period) | met, lowest 459.4 ps (tunnel receiver), 1,000.4 ps for the sync frame unit | `make synth` | `syn/README.md`, Results |
| cells per unit, full size | under about 45,000, to lay out a unit alone | 339,174 cells and 46 RAM macros in all, every unit under the limit but the tunnel receiver (75,182) and transmitter (59,045) (known issue) | `make synth` | `syn/README.md`, Results |
| layout of `syw_route`, `N_LINKS` = 24 | every net routed, no router violation, no negative setup or hold slack at WC and BC | 7,567 cells and 8 macros, WC setup / hold 310.0 / 80.6 ps, BC 640.6 / 33.7 ps, no violation or unrouted net, port clock 193.2 / 115.3 ps at WC / BC | `make pnr UNIT=syw_route` | `syn/README.md`, Layout results |
| layout of `syw_tcode`, `N_LINKS` = 24 | as above | 2,690 cells, WC 383.7 / 31.8 ps, BC 693.7 / 26.3 ps, no violation or unrouted net (RTL of the backbone time mode) | `make pnr UNIT=syw_tcode` | `syn/README.md`, Layout results |
| layout of `syw_tun_sync`, `N_LINKS` = 24 | as above | 9,938 cells, WC 782.0 / 34.6 ps, BC 866.7 / 25.9 ps, no violation or unrouted net | `make pnr UNIT=syw_tun_sync` | `syn/README.md`, Layout results |
| layout of `syw_slot`, `N_LINKS` = 24 | as above | 20,744 cells and 5 macros, WC 37.8 / 81.6 ps, BC 528.5 / 40.1 ps, no violation or unrouted net | `make pnr UNIT=syw_slot` | `syn/README.md`, Layout results |
| layout of `syw_lnode`, `N_LINKS` = 24 | as above | 7,737 cells, WC 190.8 / 72.6 ps, BC 575.3 / 42.6 ps, no violation or unrouted net | `make pnr UNIT=syw_lnode` | `syn/README.md`, Layout results |
| layout of `syw_port_in` (link 1), `N_LINKS` = 24 | as above | 1,567 cells, WC 625.1 / 40.9 ps, BC 793.9 / 27.7 ps, no violation or unrouted net | `make pnr UNIT=syw_port_in` | `syn/README.md`, Layout results |
| layout of `syw_guard` (link 1), `N_LINKS` = 24 | as above | 1,264 cells, WC 356.2 / 27.6 ps, BC 672.3 / 25.4 ps, no violation or unrouted net (per-protocol RTL) | `make pnr UNIT=syw_guard` | `syn/README.md`, Layout results |
| layout of `syw_classifier`, `N_LINKS` = 24 | as above | 10,496 cells, WC 119.2 / 70.3 ps, BC 510.6 / 41.4 ps, no violation or unrouted net | `make pnr UNIT=syw_classifier` | `syn/README.md`, Layout results |
| layout of `syw_tun_tx`, `N_LINKS` = 4 | as above | 23,112 cells and 10 macros, WC 565.2 / 63.4 ps, BC 733.6 / 36.9 ps, no violation or unrouted net | `make pnr UNIT=syw_tun_tx N_LINKS=4` | `syn/README.md`, Layout results |
| layout of `syw_csr`, `N_LINKS` = 24 | as above | 46,538 cells and 1 macro, WC setup / hold 179.7 / 56.5 ps, BC 670.3 / 15.8 ps, no violation or unrouted net (RTL of the backbone time mode) | `make pnr UNIT=syw_csr` | `syn/README.md`, Layout results |
| layout of `syw_xbar`, `N_LINKS` = 24 | as above | 38,732 cells, WC 294.6 / 63.6 ps, BC 972.9 / 38.8 ps, no violation or unrouted net | `make pnr UNIT=syw_xbar` | `syn/README.md`, Layout results |
| layout of the tunnel receiver's sub-units, `N_LINKS` = 24 | as above, each sub-unit a layout of its own | parser (5,154 cells), state unit (16,291), cell list (1,214), read engine (10,094) and a lane of each kind (1,333, 2,035 and 2,280) met every check, lowest WC setup 492.8 ps and BC hold 13.6 ps. The writer (9,737 cells) missed WC setup by 215.7 ps on 398 paths from input to output, which get 941 ps through a unit, with every path from or to a register met (known issue) | `make pnr UNIT=syw_tun_rx_<sub-unit>` | `syn/README.md`, Layout results |
| reduced-size netlist (`N_LINKS` = 4), one top-level test | passes | passes from a random start on the netlist with per-protocol guarding, 9 of 9 packets delivered, 6.28 us simulated | `make gate` | `dv/gate/test_gate.py` |
| reduced-size netlist (`N_LINKS` = 4), reset from unknown state | every control output known | 21 control outputs (30 bits) known in each of the 200 cycles after reset, from the unknown state and from two random starts, on the netlist with per-protocol guarding. 8,858 flop checks and 174 checks of re-encoded flops per run, none failing, and no flop unknown from the unknown state alone | `make gate` | `dv/gate/syw_gate_reset_tb.v` |

The unit layouts time every port from the clock at a reference flop of the
unit, at each corner. The rows of the input port, the slot engine, the
transmitter and the receiver's parser and state unit are of the current
RTL, each a new layout from synthesis with no ECO or metal change. The rows
of the guard and the classifier are of the RTL with per-protocol guarding,
the rows of the CSR, the time-code unit, the sync frame unit and the other
sub-units of the tunnel receiver of the RTL with backbone time, and the
other rows of the RTL with the table protection. Each of these units is
unchanged since. The whole block is too large for one layout on this flow, so `make
pnr` lays out each unit of `syw_top` on its own, at full size where the unit
holds under about 45,000 cells. The tunnel receiver is laid out as its
sub-units at full size, without the glue between them and its cell data and
descriptor RAMs, and the tunnel transmitter at `N_LINKS` = 4. `syn/README.md`
gives the constraints, the floorplan and the full layout table.

## Known issues

The release is marked 1.0 with every feature of the requirements built, but
it does not yet pass every check of a release. The tunnel receiver holds
75,182 cells and the tunnel transmitter 59,045, above the 45,000 that a unit
layout at full size can take. The receiver is laid out as its sub-units at
full size, and its writer misses WC setup by 215.7 ps on paths that run
from its inputs to its outputs without a register. A path through a unit
gets the period less both port budgets, and these paths run from the
parser's registers through the writer to the receiver's RAMs and state
unit, where the full-size synthesis times them whole with at least 459.4 ps
of slack before placement. The transmitter is laid out at `N_LINKS` = 4.

Three features beyond release 1.0 are built: the table protection, the
per-protocol guard rows and backbone time. On a per-protocol port the first
character leaves 9 to 12 cycles after the protocol identifier, within the
specification's 12 cycles, so the latency target counted from the address
character holds only for ports in the released mode. Mutant M016 of the
tunnel receiver is waived, with only the writer half of its equivalence
proved, and the latency with a deleted logical address is exactly at its
limit in both modes. These and every other known issue, each with its
reason, are listed in the verification plan (`doc/verification.rst`),
section Known issues.

In backbone mode the slot-timing target holds for `PERMANENCE` up to 36.1 us
with corrections of up to 5 us and a 200 ppm offset, below the register's
65.5 us, and it assumes that the MAC delivers a sync frame's first beat
within one cycle of a fixed latency (`doc/interface.rst`, section Backbone
time).

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, packets, routing, scheduling, tunnel, registers, reset |
| `doc/units.rst` | units, their parameters and internal interfaces |
| `doc/design_review.rst` | findings of the design review and the tests that cover them |
| `doc/verification.rst` | test plan, cover points, proofs, mutants and known issues |
| `model/README.rst` | the Murphi models and what they leave out |
| `syn/README.md` | synthesis and layout flows, constraints, reports and results |
| `sw/syw_regs.h` | register header |

# Shaoyang-SpW

Shaoyang-SpW is a scheduled SpaceWire router IP block: 24 SpaceWire link
ports, a local node port with four transport-protocol streams and an Ethernet
tunnel port toward a 10 Gbit/s MAC, joined by a wormhole crossbar. A slot
engine divides time into epochs of 2 to 64 slots synchronized by time-codes,
and a guard on every link port keeps a babbling or unsynchronized node off
the network. The RTL is Verilog-2005 with bound SystemVerilog checkers, and
the testbench is cocotb on Verilator against a Python reference model.

```
 codecs 1..24 ──► syw_port_in ─┐                 ┌──► codecs 1..24
   (+ syw_guard each)          │                 │
 local node ──► syw_lnode ──► syw_port_in ──►  syw_xbar ──► syw_lnode ──► local node
   4 x AXI-S    (scheduler)    │   ▲   26 x 26   │  (protocol map)   4 x AXI-S
                               │   │             ├──► lanes ──► syw_tun_tx ──► MAC
 MAC ──► syw_tun_rx ── queue 26┘   │             │
            └── direct lanes ──────┼─────────────┘
                       syw_route ──┘  syw_tcode ◄─► syw_slot ──► guards, local node
                                     syw_csr (APB, counters, interrupts)
```

## Features

- 26 ports: `N_LINKS` SpaceWire links (24 by default, 2 to 24), the local
  node and the tunnel, with path addresses 1 to 26 and logical addresses 32
  to 255 through a 224-entry table held in four RAM copies.
- Unicast, group-adaptive and distribution routing, header deletion,
  per-source allowed masks, spill counting by reason, head-of-line timeout,
  EEP on link error or stop, link-down drain at the outputs.
- Time-code counter with the forwarding rule, master and slave modes and
  per-port enables, including the tunnel.
- Slot engine with epochs of 2 to 64 slots, slots of 1,024 cycles to 100 ms
  in 34-bit fixed point, the relevancy window, early and late corrections,
  resynchronization after three irrelevant codes, watchdogs and
  double-buffered schedule tables swapped at epoch starts.
- Guards on every link port: slot check, leaky bucket, start window,
  maximum length and slot-overrun cuts, fail open or closed.
- Local node with four 32-bit AXI4-Stream streams each way, scheduling off,
  whole-slot or priority sharing, and a 256-entry protocol-identifier map.
- Ethernet tunnel: per-source staging, records packed into frames with an
  optional 802.1Q tag, a 16-bit sequence number and a session number that
  changes at every restart; reassembly into a 64 KiB cell buffer with 26
  queues, cut-through, sequence-gap and restart handling and bad-frame
  rollback.
- APB register map with counters and interrupts; register header in
  `sw/syw_regs.h`.

## Build and test

The test command, run by CI through `.ci/run`, is:

```
make lint test elab formal mutants coverage
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full size (`N_LINKS` = 24) and the reduced size (`N_LINKS` = 4), and the checkers under `--assert` at both sizes, failing on any warning; waivers in `rtl/syw_lint.vlt`, each with its reason |
| `make test` | unit, model and top-level cocotb tests on Verilator with assertions on and random initial state, in parallel |
| `make coverage` | the tests of `make test` again with Verilator line, branch and cover property counters, merged by `verilator_coverage`; fails below 90% of lines or branches of a unit of `rtl/*.v` or on a missed cover point that is not a known issue; exclusions in `dv/coverage/exclusions.txt`, each with its reason |
| `make random-soak SEEDS=20` | the full-size random test of `dv/top/test_full.py` (24 links, scheduling, guards, slave timing, local node and the tunnel looped back through a lossy MAC) on seeds 101 onward, two at a time (`SOAK_JOBS`); `SYW_FULL_CYCLES` sets the simulated cycles of traffic per seed (not in CI) |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops and undriven or multiply driven nets |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` marked for CI, each planted in a copy and run against its test |
| `make formal` | SymbiYosys proofs at small sizes: crossbar ownership and progress, the guard invariant, the input port's character stream, receive cell ownership, about 6 minutes on a loaded machine; `make -C formal known-failing` runs the proofs that fail on the current RTL |
| `make model` | Murphi models of the tunnel protocol, installs `rumur` (not in CI) |
| `make synth` | ASAP7 synthesis and OpenSTA at the slow corner, about 25 minutes (not in CI) |
| `make pnr UNIT=<unit>` | ASAP7 layout of one unit of `syw_top` to the final routed design, timed at the slow and fast corners, see `syn/README.md` (not in CI) |
| `make gate` | the reduced-size netlist of `make -C syn synth N_LINKS=4` in Icarus with the ASAP7 cell models: one cocotb test through a link, the local node and the tunnel, and a reset from unknown state (not in CI) |

Python packages are listed in `requirements.txt`. `.ci/run` installs them in
a virtual environment under `build/` and runs the test command.

## Measured results

| target | requirement | measured | source |
| --- | --- | --- | --- |
| latency, kept logical address | at most 10 cycles | 9 cycles | `make test`, `dv/top/test_top.py::test_latency` |
| latency, deleted path address | at most 10 cycles | 7 cycles (a deleted logical address takes exactly 10) | `make test`, `dv/top/test_top.py::test_latency` |
| slot timing after a 200 ppm step, 1,024-cycle slots | within 8 cycles | worst 6.9 cycles | `make test`, `dv/top/test_sched.py::test_slot_timing` |
| in-slot idle, whole-slot and priority sharing | at most 170 cycles | worst 10 and 5 cycles | `make test`, `dv/top/test_sched.py::test_local_node` |
| tunnel transmit, 24 links, 100 us | nothing lost, each link within 1% of line rate | every packet once, every link at 1.0000 of line rate, MAC 89% busy | `make test`, `dv/top/test_tunnel.py::test_transmit_24_links` |
| tunnel receive, 95% of link capacity | transmitters 98% busy from 10 to 100 us, no drop | every transmitter 100% busy, 1,685 of 1,685 packets, no drop | `make test`, `dv/top/test_tunnel.py::test_receive_target` |
| guard invariant at the crossbar entry | no exception | holds in every cycle in the bound checkers; no grant outside an allowed slot at offsets -4 to +4 around a sync rise, scheduling turned on and a guard turned on | `make test`, `dv/top/test_sched.py` |
| crossbar ownership at four ports | proved | unbounded k-induction proof passes | `make formal` |
| guard invariant at the grant cycle | proved | unbounded k-induction proof passes | `make formal` |
| input port stream, 4-entry FIFO | proved | bounded, BMC to depth 14 passes | `make formal` |
| receive cell ownership, 4 cells, two queues | proved | unbounded k-induction proof passes | `make formal` |
| crossbar progress at four ports | progress within a bound | distribution requests within 36 cycles, bounded, BMC to depth 42; other requests not proved (known issue) | `make formal`, `make -C formal known-failing` |
| line and branch coverage per unit | at least 90% each | lowest unit 99.0% of lines (slot) and 96.4% of branches (guard), 99.2% and 98.4% over all units; 26 of 27 cover points hit, `c_every_cell_reused` missed (known issue); the 24-link top-level models are left out | `make coverage` |
| mutants | every one killed, proved equivalent or waived (at most two) | of 30 rows, 24 killed, 2 proved equivalent, 2 waived, 2 survivors out of CI (known issue) | `make mutants`, `dv/mutants/mutants.tsv` |
| synthesis at 425 MHz, slow corner, before placement | no negative slack, at least 353 ps (15% of the period) in every unit | setup and hold met (worst hold slack 2.6 ps), every unit keeps 353 ps but the tunnel receiver, which keeps 59.2 ps (known issue), so `make synth` fails its margin check; crossbar 735.2 ps with no near-critical endpoint; see `syn/README.md` | `make synth` |
| cells per unit, `N_LINKS` = 24 | under about 45,000 | 287,028 cells and 42 RAM macros; every unit under 45,000 but the tunnel receiver (81,971) and the tunnel transmitter (56,408), known issue | `make synth` |

The full block is far above what a layout on this flow can take in one
piece (about 30,000 cells route in an hour, and 60,000 cells need 18 GB), so
`make pnr` lays out every unit of `syw_top` as a block of its own, at full
size where the unit holds under about 45,000 cells and at `N_LINKS` = 4
otherwise. The units laid out so far close with every net routed, no router
violation and positive setup and hold slack at both corners:

| unit | `N_LINKS` | cells | WC setup / hold WNS (ps) | BC setup / hold WNS (ps) | router violations, unrouted nets | source |
| --- | --- | --- | --- | --- | --- | --- |
| `syw_route` | 24 | 7,515 | 367.7 / 50.0 | 678.6 / 11.6 | 0, 0 | `make pnr UNIT=syw_route` |
| `syw_tcode` | 24 | 2,960 | 410.2 / 13.2 | 708.1 / 9.3 | 0, 0 | `make pnr UNIT=syw_tcode` |
| `syw_slot` | 24 | 7,439 | 657.6 / 54.7 | 1,153.3 / 20.1 | 0, 0 | `make pnr UNIT=syw_slot` |
| `syw_lnode` | 24 | 8,035 | 189.1 / 41.1 | 571.5 / 20.0 | 0, 0 | `make pnr UNIT=syw_lnode` |
| `syw_port_in` (link 1) | 24 | 1,585 | 518.1 / 10.3 | 746.1 / 10.2 | 0, 0 | `make pnr UNIT=syw_port_in`, RTL before the registered start window |
| `syw_guard` (link 1) | 24 | 785 | 429.0 / 10.7 | 702.1 / 13.0 | 0, 0 | `make pnr UNIT=syw_guard`, RTL before the registered start window |

`syw_xbar`, `syw_csr`, `syw_tun_tx` and `syw_tun_rx` (the last two at
`N_LINKS` = 4) are not laid out yet. `syn/README.md` gives the full
table and the constraints, and the verification plan the gate-level results.

## Status

Routing, the slot engine, guards, both sharing modes, the tunnel, counters,
interrupts and fail-open and fail-closed guards are built, and the
requirements' targets for latency, slot timing, in-slot idle and tunnel
throughput are met in simulation. The block is not yet released as 1.0:
the layout of the remaining units, the tunnel receiver's timing margin and
area, the crossbar progress proof for requests other than distribution and
the failing random seeds are open, and the ID register reads version 0.3.
`doc/verification.rst` lists the test plan and every known issue.

## Documents

| document | contents |
| --- | --- |
| `doc/interface.rst` | ports, packets, routing, scheduling, tunnel, registers, reset |
| `doc/units.rst` | units and their internal interfaces |
| `doc/design_review.rst` | findings of the design review and what covers them |
| `doc/verification.rst` | test plan, cover points and known issues |
| `model/README.rst` | the Murphi models and what they leave out |
| `syn/README.md` | synthesis and layout flows, constraints, reports and results |
| `sw/syw_regs.h` | register header |

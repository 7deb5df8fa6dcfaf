# Shaoyang-SpW

Shaoyang-SpW is a scheduled SpaceWire router IP block: 24 SpaceWire link
ports, a local node port with four transport-protocol streams and an Ethernet
tunnel port toward a 10 Gbit/s MAC, joined by a wormhole crossbar. A slot
engine divides time into epochs of 2 to 64 slots synchronized by time-codes,
and a guard on every link port keeps a babbling or unsynchronized node off
the network. The RTL is Verilog-2005 with bound SystemVerilog checkers, and
the testbench is cocotb on Verilator.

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

## Status

See `doc/verification.rst` for the test plan and the known issues.

## Build and test

The test command, run by CI, is:

```
make lint test elab
```

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full size (`N_LINKS` = 24) and the reduced size (`N_LINKS` = 4) |
| `make test` | unit and top-level cocotb tests on Verilator with assertions on and random initial state |
| `make elab` | Yosys reads the whole design and checks for latches, loops and undriven or multiply driven nets |

Python packages are listed in `requirements.txt`. `.ci/run` installs them in
a virtual environment under `build/` and runs the test command.

## Documents

| document | contents |
| --- | --- |
| `doc/interface.rst` | ports, packets, routing, scheduling, tunnel, registers, reset |
| `doc/units.rst` | units and their internal interfaces |
| `doc/design_review.rst` | findings of the design review and what covers them |
| `doc/verification.rst` | test plan, cover points and known issues |
| `sw/syw_regs.h` | register header |

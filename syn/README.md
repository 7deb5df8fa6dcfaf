# Synthesis and timing

The block is synthesized at full size (`N_LINKS` = 24) with the Yosys flow of
OpenROAD-flow-scripts on the ASAP7 platform, through the slang front end and
with `SYW_ASAP7` defined, so that every RAM wrapper above 4,096 bits, and the
schedule banks, are built from the platform's `fakeram7_*` and
`fakeregfile_*` macros. The macros are
black boxes timed by their Liberty models. Every module that holds logic
keeps its hierarchy, so cells and paths can be charged to the instances of
`syw_top`. OpenSTA then times the netlist at the slow corner (WC, 0.63 V,
100 C).

`make synth` runs both steps and prints a summary. `make -C syn synth
N_LINKS=4` does the same for the reduced size. The flow needs `FLOW_HOME` to
point to OpenROAD-flow-scripts and writes only below `build/syn`. A
full-size run takes about 20 minutes on a loaded machine, most of it in ABC,
which maps every kept module on its own. The reduced size takes about 8
minutes, and a run with unchanged sources and configuration only repeats the
timing (about a minute).

## Constraints

The clock `clk` has a period of 2,353 ps (425 MHz). The neighbours of the
block (codecs, local node, MAC and APB master) are synchronous to `clk`, so
every port except `clk` gets these budgets:

| Delay | Value | Reason |
| --- | --- | --- |
| input, maximum | 706 ps (30 %) | the neighbour's flop, logic and the wire to the block |
| input, minimum | 20 ps | a neighbour flop that drives the port directly |
| output, maximum | 706 ps (30 %) | the wire, the neighbour's logic and its setup time |
| output, minimum | -15 ps | the hold time of a capturing library flop, about 15 ps |

The synchronous reset `rst_n` is a false path. It reaches the reset logic
of every control flop through one net that is not buffered until placement,
so its delay before placement means nothing. Flops and outputs that depend
on `rst_n` alone (for example `s_mac_axis_tready`) are therefore listed as
unconstrained endpoints.

## Reports

| File in `build/syn/reports/asap7/syw_top_n24/base` | Contents |
| --- | --- |
| `synth_stat.txt` | Yosys cell statistics per module and the design hierarchy |
| `sta_units.txt` | cells, flops and macros per unit, setup and hold figures per unit, macro instances |
| `sta.log` | constraint checks, the worst path of every unit, WNS, TNS and the worst hold slack |
| `summary.txt` | the tables printed by `make synth` |

A unit is an instance of `syw_top`, with the 24 link ports (`u_port_in`) and
the 24 guards (`u_guard`) counted together. A path belongs to the unit of
its endpoint, and paths to output ports belong to `syw_top`. A path is near
critical when its slack is under 10 % of the period.

The target fails when a tool fails, when a report section is missing or a
line cannot be parsed, when the cells per unit do not add up to the Yosys
total, when a unit with flops has no timed endpoint, when the setup or hold
slack is negative, or when the worst setup slack of any unit is below 15 % of
the period (353 ps). That margin is kept for the wire delays that placement
adds. The summary prints each unit's worst slack, its spare slack above the
margin and its count of near-critical endpoints, and names the units below
the margin. The period is read from `constraint.sdc`.

## Area

Every unit of `syw_top` that holds logic should stay under about 45,000
cells, so that it can be laid out on its own (the flow routes about 60,000
cells in 18 GB). Three stores are held in register file macros to that end.

| Unit | Store | Macro |
| --- | --- | --- |
| `u_csr` | 137 counters of 32 bits, two to a word, fed by pre-counters of 8 to 12 bits in flops | one `fakeregfile_128x64` (70 words used) |
| `u_slot` | both schedule banks, one row of each bank to a word | one `fakeregfile_64x64` (56 bits used) |
| `u_tun_rx` | the free list of the 1,024 receive cells, four cell numbers of 10 bits to a word | two `fakeregfile_128x64` (40 bits used) |

The schedule banks hold 3,584 bits, below the 4,096-bit limit under which a
wrapper uses flops, so their wrapper instance sets `FLOP_LIMIT` to 0. The
tunnel receiver and the tunnel transmitter stay above the limit and are laid
out at `N_LINKS` = 4 (see the known issues of the verification plan).

## Results

Full size, `make synth`: 289,828 cells and 42 RAM macros, area 69,231 um2.
Setup and hold are met (worst hold slack 2.6 ps). The setup margin check
fails on the tunnel receiver only, so `make synth` exits with an error.

| Unit | Cells | Endpoints | Near critical | Worst setup slack (ps) | Worst path |
| --- | --- | --- | --- | --- | --- |
| `u_tun_rx` | 84,680 | 13,343 | 0 | 316.5 | `u_cells/write_pos_reg` to the cell data RAM address |
| `u_tun_tx` | 56,391 | 10,340 | 0 | 1,073.3 | a lane's release count to `u_plan/staged_sum_reg` |
| `u_xbar` | 39,858 | 4,257 | 0 | 735.2 | `link_running` to an output's owner register |
| `u_csr` | 34,278 | 4,736 | 0 | 892.4 | `s_apb_psel` to a counter's pending events |
| `u_port_in` (24) | 34,172 | 4,920 | 0 | 729.1 | `s_apb_pwrite` to `hol_expired_reg` |
| `u_guard` (24) | 17,352 | 1,728 | 0 | 1,031.6 | `link_error` to `tokens_reg` |
| `u_lnode` | 7,650 | 909 | 0 | 1,092.3 | `u_tx/index_reg` to `u_tx/cand_reg` |
| `u_slot` | 7,083 | 995 | 0 | 1,104.9 | `s_apb_psel` to a held schedule row |
| `u_route` | 5,928 | 619 | 0 | 934.5 | `s_apb_pwrite` to a lookup index register |
| `u_tcode` | 1,736 | 269 | 0 | 1,490.0 | `tc_rx_tick` to `pending_reg` |
| `u_port_in_ln` | 698 | 80 | 0 | 1,371.2 | `u_tun_rx/u_parse/beat_phase_reg` to `hol_expired_reg` |
| `syw_top` (outputs) | 2 | 750 | 0 | 618.0 | `u_lnode/u_tx/index_reg` to `s_ln0_axis_tready` |

The crossbar's request path no longer starts at the slot engine. The schedule
is published from registers, each guard registers its start window, and the
output arbitration is split into an offer and a keep stage. The tunnel
receiver's item and route queues present their head entries from registers,
and its writer checks the limit of every queue before the route picks one,
which moved its worst slack from 59.2 ps to 316.5 ps. It still misses the
353 ps margin by 36.5 ps, on the path from the free list's write position
through the free cell count and the writer's write enable to the address
pins of the eight cell data RAM macros.

## Limits

The netlist is timed before placement, with an ideal clock and without wire
parasitics, and only at the slow corner. Hold is therefore checked at the slow
corner only, and setup slack will shrink once wires are added. The near
critical paths are the ones to watch.

## Layout

The block is too large to be laid out in one piece on this flow (about
30,000 cells route in an hour, and 60,000 cells need 18 GB), so every unit
of `syw_top` that holds logic is laid out as a block of its own, with its
ports as pins. The per-link units are laid out once, for link 1, with the
parameters that `syw_top` passes to it (`syw_port_in` with `PORT` = 1 and
`HAS_FIFO` = 1, `syw_guard` with `PORT` = 1). A unit is laid out at full
size (`N_LINKS` = 24) unless it is still above about 45,000 cells there, in
which case it is laid out at `N_LINKS` = 4 and listed below with its reason.

`make pnr UNIT=syw_route` runs the OpenROAD flow on the asap7 platform
from synthesis to the final report, with `syn/pnr/config.mk` and
`syn/pnr/constraint.sdc`, and writes only below `build/pnr`. `N_LINKS` and
`NUM_CORES` (default 4) can be given on the command line. The RAM macros and
the corners come from `syn/platform.mk`, which synthesis reads too, and the
slang front end is that of synthesis, except that each unit is flattened. A change to the configuration or the constraints starts
the unit over, and a change to its floorplan settings starts it over from
the floorplan.

After the flow, `syn/pnr/unit_report.tcl` reads the final design and its
extracted parasitics and reports the cells, the area, the setup and hold
slack at both corners and the unrouted nets. `syn/pnr/table.py` adds the
router's violation count and prints one row per unit. `make -C syn/pnr
table` prints the rows of every unit started so far, or of the units named
in `UNITS` (for example `UNITS="syw_route_n24 syw_tcode_n24"`), and fails on
a unit whose layout has not finished. The target fails when
a report or a line of it is missing or cannot be parsed, and when a unit has
negative slack, a router violation or an unrouted net.

### Constraints for layout

The clock and the port budgets are those of synthesis (see Constraints above), applied to every port of the unit except `clk`. The reset `rst_n`
is timed like any other input. The flow buffers its fanout during
placement, before the clock tree is built, and every figure below is taken
after routing. There is no timing exception.

Timing is repaired for setup and hold at both corners, slow (WC, 0.63 V,
100 C) and fast (BC, 0.77 V, 25 C), with a margin of 5 ps. The final figures
use the wires extracted by OpenRCX.

### Floorplan

The core is sized from the cell area at 40 % utilization with an aspect
ratio of 1, and global placement aims at a density of 0.60. A unit that does
not close with these values gets its own values in `syn/pnr/floorplan.mk`,
and they can also be given on the command line (`UTILIZATION`, `DENSITY`,
`ASPECT`).

The resizer inserts hold buffers for at most 20 % of a unit's instances.
Most flops of `syw_tcode` are loaded straight from its ports, and the input
minimum delay is measured from the ideal clock while the flops see the
propagated one, so each of them needs a chain of hold buffers. Its first
layout stopped in clock tree synthesis at that limit (432 buffers, hold WNS
-57 ps at that point), and the second inserted 979 hold buffers, which
raised the utilization from 40 % to 56.8 %. For such a unit `HOLD_BUFFER_PERCENT` in
`syn/pnr/floorplan.mk` raises the limit, through
`syn/pnr/hold_buffers.tcl`, and `syw_tcode` is given 100 %. The crossbar
is in the same position, because its offer registers load the requests of
all 26 inputs from its ports. Its first layout stopped in clock tree
synthesis after 7,931 hold buffers with a hold WNS of -165 ps, so `syw_xbar`
is given 100 % as well.

The macros are placed with a halo of 2 um on every side. The tunnel
receiver holds 26 macros at `N_LINKS` = 4, and with that halo its first layout stopped in
power grid generation, which could not repair a channel of about 1.1 um
between macros for the M2 rails (PDN-0179). `syw_tun_rx` is therefore given
a halo of 4 um (`HALO_syw_tun_rx` in `syn/pnr/floorplan.mk`).

### Layout reports

| File in `build/pnr/reports/asap7/<unit>_n<N_LINKS>/base` | Contents |
| --- | --- |
| `7_unit_report.txt` | cells, area, setup and hold slack per corner, unrouted nets |
| `7_unit_paths.txt` | the worst setup and hold path at each corner |
| `5_route_drc.rpt` | the detailed router's violations |
| `table.txt` | the row printed by `make pnr` |
| `6_finish.rpt` and the other flow reports | the flow's own reports of each step |

### Layout results

Each row was produced by `make pnr UNIT=<unit>` and printed by
`syn/pnr/table.py`. Slack and TNS are in ps. Area includes the RAM macros,
and utilization is that area over the core area.

| Unit | `N_LINKS` | Cells | Macros | Area (um2) | Utilization | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | Router violations | Unrouted nets |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `syw_route` | 24 | 7,515 | 4 | 2,215 | 42.8 % | 367.7 / 0 | 50.0 / 0 | 678.6 / 0 | 11.6 / 0 | 0 | 0 |
| `syw_tcode` | 24 | 2,960 | 0 | 324 | 56.8 % | 410.2 / 0 | 13.2 / 0 | 708.1 / 0 | 9.3 / 0 | 0 | 0 |
| `syw_port_in` (link 1) | 24 | 1,585 | 0 | 206 | 43.6 % | 518.1 / 0 | 10.3 / 0 | 746.1 / 0 | 10.2 / 0 | 0 | 0 |
| `syw_guard` (link 1) | 24 | 824 | 0 | 99 | 44.2 % | 475.0 / 0 | 12.3 / 0 | 724.7 / 0 | 14.3 / 0 | 0 | 0 |
| `syw_slot` | 24 | 7,439 | 1 | 1,202 | 42.8 % | 657.6 / 0 | 54.7 / 0 | 1,153.3 / 0 | 20.1 / 0 | 0 | 0 |
| `syw_lnode` | 24 | 8,035 | 0 | 980 | 42.2 % | 189.1 / 0 | 41.1 / 0 | 571.5 / 0 | 20.0 / 0 | 0 | 0 |
| `syw_csr` | 24 | 43,306 | 1 | 5,550 | 46.7 % | 72.7 / 0 | 40.6 / 0 | 576.0 / 0 | -0.4 / -0.4 | 0 | 0 |
| `syw_tun_tx` | 4 | 23,621 | 10 | 5,974 | 42.5 % | 291.5 / 0 | 66.5 / 0 | 647.7 / 0 | 12.1 / 0 | 0 | 0 |

The rows of `syw_route` and `syw_tcode` come from the RTL before the
tiling functions of the RAM wrappers moved into a shared include, and those
two units were not laid out again after that change of the wrappers'
source. The other rows come from the released RTL of their unit.
The row of `syw_csr` misses the BC hold target by 0.4 ps (a known issue).
The units that are not listed (`syw_xbar` and `syw_tun_rx`) have no
finished layout, and the known issues of the
verification plan say how far each run came.

In `syw_route` the worst path that starts at `rst_n` has 1,226 ps of setup
slack at WC and 21 ps of hold slack at BC.

The following units are laid out at `N_LINKS` = 4, because their
synthesized size at `N_LINKS` = 24 is above about 45,000 cells, more than a
layout on this machine can route in memory and time.

| Unit | Cells at `N_LINKS` = 24 after synthesis (`make synth`) |
| --- | --- |
| `syw_tun_rx` | 84,680 |
| `syw_tun_tx` | 56,391 |

### Layout limits

Each unit is timed on its own, against budgets at its ports, so the paths
between units are only as good as the budgets. The clock is ideal at the
ports and propagated inside the unit, so a clock tree for the whole block
still has to match the insertion delay that the budgets leave room for.
The parasitics come from one extraction corner and serve both timing
corners, and the macros are timed by the platform's example Liberty models.
When the fast corner is read, OpenSTA warns that some arcs of the XOR, XNOR
and half-adder cells in the fast library have no match in the slow library
(STA-1111), and the effect of this on the fast-corner figures has not been
examined.

## Gate-level checks

`make gate` simulates the netlist of `make -C syn synth N_LINKS=4` in Icarus
with the platform's cell models and the macro models of the testbench. The
checks, their pass conditions and their results are given in the
verification plan, section Gate-level checks.

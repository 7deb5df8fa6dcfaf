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
total, when a unit with flops has no timed endpoint, or when the setup or
hold slack is negative.

## Area

Every unit of `syw_top` that holds logic is kept under about 45,000 cells, so
that a unit can be laid out on its own (the flow routes about 60,000 cells in
18 GB). Two stores of the configuration block and the slot engine are held in
register file macros to stay below that size.

| Unit | Store | Macro |
| --- | --- | --- |
| `u_csr` | 137 counters of 32 bits, two to a word, fed by pre-counters of 8 to 12 bits in flops | one `fakeregfile_128x64` (70 words used) |
| `u_slot` | both schedule banks, one row of each bank to a word | one `fakeregfile_64x64` (56 bits used) |

The schedule banks hold 3,584 bits, below the 4,096-bit limit under which a
wrapper uses flops, so their wrapper instance sets `FLOP_LIMIT` to 0.

Cells of the two units and their parts, measured by `make synth` at
`N_LINKS` = 24:

| Instance | Cells | Contents |
| --- | --- | --- |
| `u_csr` | 34,131 | APB decode, windows, read data |
| `u_csr/u_port` | 18,941 | per-port registers |
| `u_csr/u_count` | 12,993 | pre-counters, drain and read-modify-write, counter RAM |
| `u_csr/u_global` | 1,738 | global and tunnel registers, interrupts |
| `u_slot` | 6,980 | slot engine |
| `u_slot/u_timer` | 4,185 | slot timer and corrections |
| `u_slot/u_bank` | 2,031 | schedule register file and held rows |
| `u_slot/u_div` | 440 | divider |

A unit's figure includes its parts. The per-port registers are now the
largest part of `u_csr`.

## Limits

The netlist is timed before placement, with an ideal clock and without wire
parasitics, and only at the slow corner. Hold is therefore checked at the slow
corner only, and setup slack will shrink once wires are added. The near
critical paths are the ones to watch.

# Layout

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
`NUM_CORES` (default 4) can be given on the command line. The RAM macros, the
slang front end and the corners are those of synthesis, except that each
unit is flattened. A change to the configuration or the constraints starts
the unit over, and a change to its floorplan settings starts it over from
the floorplan.

After the flow, `syn/pnr/unit_report.tcl` reads the final design and its
extracted parasitics and reports the cells, the area, the setup and hold
slack at both corners and the unrouted nets. `syn/pnr/table.py` adds the
router's violation count and prints one row per unit. `make -C syn/pnr
table` prints the rows of every unit laid out so far. The target fails when
a report or a line of it is missing or cannot be parsed, and when a unit has
negative slack, a router violation or an unrouted net.

## Layout constraints

The clock and the port budgets are those of synthesis (see Constraints
above), applied to every port of the unit except `clk`. The reset `rst_n`
is timed like any other input. The flow buffers its fanout during
placement, before the clock tree is built, and every figure below is taken
after routing. There is no timing exception.

Timing is repaired for setup and hold at both corners, slow (WC, 0.63 V,
100 C) and fast (BC, 0.77 V, 25 C), with a margin of 5 ps. The final figures
use the wires extracted by OpenRCX.

## Floorplan

The core is sized from the cell area at 40 % utilization with an aspect
ratio of 1, and global placement aims at a density of 0.60. A unit that does
not close with these values gets its own values in `syn/pnr/floorplan.mk`,
and they can also be given on the command line (`UTILIZATION`, `DENSITY`,
`ASPECT`).

## Layout reports

| File in `build/pnr/reports/asap7/<unit>_n<N_LINKS>/base` | Contents |
| --- | --- |
| `7_unit_report.txt` | cells, area, setup and hold slack per corner, unrouted nets |
| `7_unit_paths.txt` | the worst setup and hold path at each corner |
| `5_route_drc.rpt` | the detailed router's violations |
| `table.txt` | the row printed by `make pnr` |
| `6_finish.rpt` and the other flow reports | the flow's own reports of each step |


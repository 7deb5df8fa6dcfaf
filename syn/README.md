# Synthesis and timing

The block is synthesized at full size (`N_LINKS` = 24) with the Yosys flow of
OpenROAD-flow-scripts on the ASAP7 platform, through the slang front end and
with `SYW_ASAP7` defined, so that every RAM wrapper above 4,096 bits, and the
tunnel receiver's read contexts, are built from the platform's `fakeram7_*` and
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
cells in 18 GB). Four stores are held in register file macros to that end.

| Unit | Store | Macro |
| --- | --- | --- |
| `u_csr` | 203 counters of 32 bits, two to a word, fed by pre-counters of 8 to 13 bits in flops | one `fakeregfile_128x64` (102 words used) |
| `u_slot` | both schedule banks as SECDED code words, one row of each bank to a word | five `fakeregfile_64x64` side by side (316 of 320 bits used) |
| `u_tun_rx` | the free list of the 1,024 receive cells, four cell numbers of 10 bits to a word | two `fakeregfile_128x64` (40 bits used) |
| `u_tun_rx` | the read contexts of the 26 receive queues, 71 bits each | two `fakeregfile_32x46` (26 words used) |

The schedule banks hold 20,224 bits at 24 links with the class mask words,
above the 4,096-bit limit under which a wrapper uses flops, in five
`fakeregfile_64x64` side by side. A separate register file for the class
words would take six macros, and a word per bank and row (128 words) would
break the 64-cycle sweep and the single read of a row fetch. At four links
the banks hold 6,016 bits and take two `fakeregfile_64x64`. The read contexts
hold 2,272 bits, below the limit, so their wrapper instance sets `FLOP_LIMIT`
to 0. The tunnel receiver and the tunnel transmitter stay
above the limit. The receiver is laid out as its sub-units at full size and
the transmitter at `N_LINKS` = 4 (see Layout and the known issues of the
verification plan).

## Results

Full size, `make synth`, on the current RTL: 339,174 cells and 46 RAM
macros, area 76,821 um2. Setup and hold are met (worst hold slack 2.6 ps),
and every unit keeps the 353 ps margin. The run took 10 min 20 s with a peak
of 1.3 GB, beside simulations at `N_LINKS` = 4.

| Unit | Cells | Endpoints | Near critical | Worst setup slack (ps) | Worst path |
| --- | --- | --- | --- | --- | --- |
| `u_tun_rx` | 75,182 | 12,427 | 0 | 459.4 | `u_parse/item_head_reg` to a queue count register of `u_state` |
| `u_tun_tx` | 59,045 | 10,773 | 0 | 1,019.3 | a lane's write position to `u_plan/staged_sum_reg` |
| `u_csr` | 42,004 | 5,788 | 0 | 812.6 | the slot engine's active bank to the error log |
| `u_xbar` | 39,861 | 4,257 | 0 | 736.1 | `link_running` to an output's owner register |
| `u_port_in` (24) | 37,861 | 5,472 | 0 | 649.3 | `s_apb_pwrite` to `hol_count_reg` |
| `u_guard` (24) | 27,030 | 3,768 | 0 | 780.1 | `link_running` to `tokens_reg` |
| `u_slot` | 21,319 | 2,796 | 0 | 501.1 | the CSR's class window select to a held row register |
| `u_classifier` | 10,824 | 828 | 0 | 1,181.0 | `s_apb_psel` to a map entry |
| `u_tun_sync` | 9,696 | 1,160 | 0 | 1,000.4 | `s_mac_axis_tkeep` to the frame's mark register |
| `u_lnode` | 7,830 | 909 | 0 | 1,059.8 | `u_tx/index_reg` to `u_tx/cand_reg` |
| `u_route` | 5,324 | 714 | 0 | 772.8 | `s_apb_pwrite` to a table copy's RAM enable |
| `u_tcode` | 2,473 | 305 | 0 | 1,491.8 | `tc_rx_tick` to `pending_reg` |
| `u_port_in_ln` | 723 | 81 | 0 | 1,327.9 | the tunnel parser's beat phase flag to `hol_expired_reg` |
| `syw_top` (outputs) | 2 | 750 | 0 | 604.3 | `link_running` to `s_apb_prdata` |

Against the synthesis of the RTL with backbone time (330,155 cells, lowest
unit slack 442.9 ps in `u_tun_rx`), the slot engine gains about 4,100 cells
(the registered range bounds of a dividing code and the copies of C_TS and
K), the transmitter about 2,900 (the header registers of four frames in
flight and the count of cut packets), the receiver about 900 (the parser's
copies of the filter registers and 17-bit event counts) and the 24 input
ports about 300 (the stop edge). Widening the receiver's event counts first
left `u_tun_rx` 66.6 ps of slack, on the path from the parser's item head
through the writer to the pending event counts, and the state unit now
forms those sums from flops and lets the late commit only select among
them. The queue counts of the state unit were given the same treatment for
the writer's cell count, which had left 324.2 ps. The RTL of the other units is
unchanged, yet their figures moved between the two runs, most in `u_guard`
(798 cells more and 125 ps less slack) and `u_csr` (57 ps less slack). The
cause was not traced.

Backbone time adds the sync frame unit (9,783 cells, 1,160 of them flops)
with its pipelined conversion, and about 700 cells to the
time-code unit (the mark's forwarding rule and its 32-bit last number) and
1,500 to the CSR (the sync registers and eight counters). The previous
synthesis, of the RTL with per-protocol guarding and two chunks a visit in
the read engine, had 317,655 cells and 46 macros, with a lowest unit slack
of 391.9 ps (`u_tun_rx`). The tunnel receiver's RTL differs from that run
only in the filter of sync frames, and why its worst slack rose by 51 ps was
not traced.

Per-protocol guarding adds the classifier (its 256-entry map in flops with
four read ports), about 370 cells to each guard (header tracker, lookup
slot, result queue and the start windows per class), the class mask words
of the schedule banks (the bank RAM word grows from 76 to 316 bits, five
`fakeregfile_64x64` in place of two, with the held rows and their decoders)
and about 4,400 cells to the CSR (the windows and 50 more counters, whose
RAM still fits one `fakeregfile_128x64`). Two chunks a visit added 1,307
cells to the tunnel receiver (73,633 against 72,326 in a synthesis of the
same RTL without it). The previous synthesis, of the RTL with
the table protection, had 278,097 cells and 43 macros, with a lowest unit
slack of 419.9 ps (`u_csr`).

The table protection adds the SECDED decoders in the read stages of the
routing copies and the schedule rows, and each routing copy now takes two
`fakeram7_128x64` because a 36-bit code word fits none of the narrower
macros. With the schedule window write driven straight from the APB access,
the write strobe reached the bank RAM's write mask through one unbuffered
net of 31 loads and left `u_slot` 172.0 ps; the CSR now sends the write from
a register in the cycle after the access completes.

The crossbar's request path no longer starts at the slot engine. The schedule
is published from registers, each guard registers its start window, and the
output arbitration is split into an offer and a keep stage. The tunnel
receiver's item and route queues present their head entries from registers,
its writer checks the limit of every queue before the route picks one, its
free cell count is held in a register, and its writer raises the cell RAM
write enable only for a consumed item. Its worst path before these last two
changes ran from the free list's write position through the free cell count
and the writer's write enable to the cell data RAM address, with 316.5 ps.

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

The tunnel receiver is laid out as its sub-units instead, each alone at
`N_LINKS` = 24 from the same configuration and constraints and with its own
reference pin: `syw_tun_rx_parse`, `syw_tun_rx_write`, `syw_tun_rx_state`,
`syw_tun_rx_cells`, `syw_tun_rx_engine` and one lane of each kind
(`syw_tun_rx_lane` with `VARIANT=link`, `local` and `routed`, the
parameters that the receiver gives the queue of a link, queue 25 and queue
26). What is not laid out is the receiver's own logic between the sub-units
and its cell data and descriptor RAMs (eight `fakeram7_256x256` and eight
`fakeregfile_128x64`) placed beside the logic. The paths through them are
timed whole only by the full-size synthesis.

`make pnr UNIT=syw_route` runs the OpenROAD flow on the asap7 platform
from synthesis to the final report, with `syn/pnr/config.mk` and
`syn/pnr/constraint.sdc`, and writes only below `build/pnr`. `N_LINKS`,
`NUM_CORES` (default 4) and `VARIANT` (a parameter set of `config.mk`, such
as `link` for a receive lane) can be given on the command line. The RAM macros and
the corners come from `syn/platform.mk`, which synthesis reads too, and the
slang front end is that of synthesis, except that each unit is flattened.
A change to the configuration or the constraints starts the unit over, and
a change to its floorplan settings or its port clock reference starts it
over from the floorplan.

After the flow, `syn/pnr/unit_report.tcl` reads the final design and its
extracted parasitics and reports the cells, the area, the setup and hold
slack at both corners, the port clock reference's arrival per corner, the spread of the
unit's own clock insertion delays and the unrouted nets. `syn/pnr/table.py`
adds the router's violation count and prints one row per unit. `make -C
syn/pnr table` prints the rows of every unit started so far, or of the units
named in `UNITS` (for example `UNITS="syw_route_n24 syw_tcode_n24"`), and
fails on a unit whose layout has not finished. The target fails when a
report or a line of it is missing or cannot be parsed, when the output
checks are timed with another clock than the reference's, and
when a unit has negative slack, a router violation or an unrouted net.

### Constraints for layout

The clock and the port budgets are those of synthesis (see Constraints
above), applied to every port of the unit except `clk`. The reset `rst_n`
is timed like any other input. The flow buffers its fanout during
placement, before the clock tree is built, and every figure below is taken
after routing. There is no timing exception.

In the block, the flops that drive and capture a unit's ports sit on the
same clock tree as the unit's own flops. Every port delay is therefore
measured from the clock as it arrives at a reference pin inside the unit
(`-reference_pin` of `set_input_delay` and `set_output_delay`), and not
from the ideal edge at the `clk` port. The reference is the clock pin of the
flop whose insertion delay is the unit's median at WC after clock tree
synthesis. OpenSTA takes the arrival at that pin at each corner, so the
checks at BC see the BC clock, and before the tree is built the clock is
ideal and the reference arrives at zero like every other flop.

| Setting | Value |
| --- | --- |
| reference pin | one line per unit and size in `syn/pnr/clock_reference.txt`, read by the SDC through `syn/pnr/insertion.tcl` |
| used for | the minimum and maximum delays of every port, at both corners |
| chosen as | the register clock pin whose rising arrival, in the late analysis at WC after clock tree synthesis, is nearest the median over all clock sinks (flop and macro clock pins), the first by name among equals |

Measured from the ideal edge, every flop loaded from a port needed a chain
of hold buffers as long as the insertion delay (17,040 hold buffers in the
crossbar, 979 in `syw_tcode` and 4,523 in the tunnel receiver). An earlier
model measured the ports from a virtual clock whose source latency was the
WC median. It served BC as well, where the unit's own tree is about half as
fast, so every output was held back at BC by the difference (3,141 hold
violations at the outputs of `syw_csr` after clock tree synthesis, and a BC
hold miss of 10.3 ps at an output of `syw_tun_tx`).

The SDC is evaluated only once, when the netlist is read into the first
database (`1_synth.odb`), and the later steps read the constraints written
by that step, which name the reference pin. A new reference therefore
removes `1_synth.odb` and `1_synth.sdc` together with the floorplan, so
that the netlist is read again without a new synthesis. `make pnr` stops
before the flow starts for a unit that has no reference.

Each reference is found in two runs. `make -C syn/pnr latency UNIT=<unit>`
runs the flow to clock tree synthesis, with the unit's recorded reference
or, if there is none, the clock pin of its first register by name. It reads
`4_cts.odb` with placement parasitics, writes `4_latency.txt` with the
spread and the median of the rising clock arrival at every clock sink and
the chosen pin, and records the pin in `clock_reference.txt`. `make pnr`
then starts the unit over from the floorplan.

The unit report checks that the reference reaches the timing: it reports
the reference's early and late arrival at each corner and the clock
arrival that OpenSTA applies to every output check at that corner, minimum
and maximum, and `table.py` fails when any applied arrival lies outside the
reference's arrival at that corner.

Timing is repaired for setup and hold at both corners, slow (WC, 0.63 V,
100 C) and fast (BC, 0.77 V, 25 C). Setup repair aims 5 ps past zero, and
hold repair aims past zero by a margin that is set per unit in
`syn/pnr/floorplan.mk` (`HOLD_MARGIN_<unit>`, 20 ps unless listed there).
The final figures use the wires extracted by OpenRCX, and the estimates
that repair works with make the long clock and port wires slower than the
extraction does. A launching flop's clock and its data therefore arrive
earlier in the final timing than during repair, and an output hold check
loses whatever the reference pin does not gain with them.

| Unit | Hold margin | Slack lost on the worst output at BC from the global route estimate to the extraction |
| --- | --- | --- |
| `syw_port_in` | 20 ps | 10.9 ps (missed BC hold by 3.2 ps with a 5 ps margin) |
| `syw_route` | 40 ps | 23.2 ps (missed BC hold by 2.7 ps with a 20 ps margin) |

`syw_slot`, `syw_lnode`, `syw_xbar`, `syw_csr` and `syw_tun_tx`, whose
clock trees and port wires are as long or longer, get 40 ps as well, without
a run at 20 ps. `syw_classifier` and `syw_tun_rx` keep 20 ps.

### Floorplan

The core is sized from the cell area at 40 % utilization with an aspect
ratio of 1, and global placement aims at a density of 0.60. A unit that does
not close with these values gets its own values in `syn/pnr/floorplan.mk`,
and they can also be given on the command line (`UTILIZATION`, `DENSITY`,
`ASPECT`).

The CSR has 3,993 port bits and the crossbar 1,995, against 316 for the slot
engine. At 40 % the CSR's die is 116.5 um on a side, and the pin placer put
its pins two tracks apart (0.096 um, the placer's default minimum) along
almost the whole of every edge on M4 and M5, so every pin's wire had to
leave the edge through tracks that its neighbours' pins already held. This
was read from the placed pins of `3_2_place_iop.odb` of a CSR run at the
default floorplan, which then stopped. A trial placement of the same pins
over two layer pairs (M4 and M6, M5 and M7) packed them at the minimum
distance just the same, because the placer keeps each pin near its cells.
The two units therefore get their own values:

| Unit | Utilization | Density | Pin distance | Reason |
| --- | --- | --- | --- | --- |
| `syw_csr` | 20 % | 0.40 | 3 tracks | die of about 164 um, room for pins three tracks apart on M4 and M5, cells spread towards the pins |
| `syw_xbar` | 30 % | 0.40 | 3 tracks | die of about 127 um for its 1,995 pins, multiplexer trees of the output lanes spread in the cell rows |

The pin distance is passed to the pin placer as `PLACE_PINS_ARGS` and is
part of the floorplan settings that start a unit over when they change.

The resizer inserts hold buffers for at most 20 % of a unit's instances,
its default, and every unit laid out under the present constraints stays
within that limit. The crossbar, which stopped at the limit while its ports
were timed from the ideal clock, holds 7,292 hold buffers among 46,964
instances after global routing, most of them on its outputs (see Layout
limits). These and the other counts of hold buffers below are taken from
the design databases, because the resizer's own count in the log is lower.

The macros are placed with a halo of 2 um on every side. The tunnel
receiver holds 26 macros at `N_LINKS` = 4, and with that halo its first
layout stopped in power grid generation, which could not repair a channel
of about 1.1 um between macros for the M2 rails (PDN-0179). `syw_tun_rx` is
therefore given a halo of 4 um (`HALO_syw_tun_rx` in
`syn/pnr/floorplan.mk`).

### Layout reports

| File in `build/pnr/reports/asap7/<unit>_n<N_LINKS>/base` | Contents |
| --- | --- |
| `7_unit_report.txt` | cells, area, setup and hold slack per corner, the port clock reference and its arrival per corner as measured and as applied to the outputs, insertion delay spread at WC, unrouted nets |
| `7_unit_paths.txt` | the worst setup and hold path at each corner |
| `5_route_drc.rpt` | the detailed router's violations |
| `4_latency.txt` | insertion delay spread and median after clock tree synthesis and the chosen reference pin, written by `make -C syn/pnr latency` |
| `7_path_classes.txt` | worst WC setup slack and failing endpoints from inputs and registers to outputs and registers, written by `make -C syn/pnr classes` |
| `table.txt` | the row printed by `make pnr` |
| `6_finish.rpt` and the other flow reports | the flow's own reports of each step |

The insertion delays of `7_unit_report.txt` are taken like those of
`4_latency.txt`, but from the routed design with extracted parasitics.

### Layout results

Each row was produced by `make pnr UNIT=<unit>` with the reference pin of
`syn/pnr/clock_reference.txt` (found by `make -C syn/pnr latency
UNIT=<unit>` on the same RTL) and printed by `syn/pnr/table.py`. The rows of
`syw_port_in`, `syw_slot`, `syw_tun_tx` and the tunnel receiver's parser and
state unit are of the current RTL, and every layout is a new run from
synthesis, with no ECO or metal change. The rows of `syw_guard` and
`syw_classifier` are of the RTL with per-protocol guarding, and the rows of
`syw_csr`, `syw_tcode`, `syw_tun_sync` and the tunnel receiver's other
sub-units are of the RTL with backbone time. The other rows are of the RTL
with the table protection. Each of these units is unchanged since. Slack and TNS are
in ps. Area includes the RAM
macros, and utilization is that area over the core area. The port clock is
the late arrival at the reference pin in the routed unit at each corner,
and the insertion delays are those of the routed unit at WC.

| Unit | `N_LINKS` | Cells | Macros | Area (um2) | Utilization | WC setup WNS / TNS | WC hold WNS / TNS | BC setup WNS / TNS | BC hold WNS / TNS | Port clock WC / BC (ps) | Insertion min / median / max (ps) | Router violations | Unrouted nets |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `syw_guard` (link 1) | 24 | 1,264 | 0 | 163 | 43.8 % | 356.2 / 0 | 27.6 / 0 | 672.3 / 0 | 25.4 / 0 | 125.1 / 59.2 | 124.4 / 125.6 / 126.8 | 0 | 0 |
| `syw_port_in` (link 1) | 24 | 1,567 | 0 | 209 | 42.4 % | 625.1 / 0 | 40.9 / 0 | 793.9 / 0 | 27.7 / 0 | 121.1 / 62.4 | 118.7 / 120.6 / 122.1 | 0 | 0 |
| `syw_classifier` | 24 | 10,496 | 0 | 1,234 | 40.1 % | 119.2 / 0 | 70.3 / 0 | 510.6 / 0 | 41.4 / 0 | 140.2 / 80.5 | 130.4 / 139.7 / 143.4 | 0 | 0 |
| `syw_tcode` | 24 | 2,690 | 0 | 329 | 43.9 % | 383.7 / 0 | 31.8 / 0 | 693.7 / 0 | 26.3 / 0 | 130.7 / 67.3 | 127.9 / 130.1 / 132.0 | 0 | 0 |
| `syw_tun_sync` | 24 | 9,938 | 0 | 1,388 | 41.1 % | 782.0 / 0 | 34.6 / 0 | 866.7 / 0 | 25.9 / 0 | 156.3 / 89.4 | 147.8 / 156.7 / 167.1 | 0 | 0 |
| `syw_route` | 24 | 7,567 | 8 | 3,735 | 41.5 % | 310.0 / 0 | 80.6 / 0 | 640.6 / 0 | 33.7 / 0 | 193.2 / 115.3 | 148.6 / 190.4 / 207.6 | 0 | 0 |
| `syw_slot` | 24 | 20,744 | 5 | 3,950 | 41.3 % | 37.8 / 0 | 81.6 / 0 | 528.5 / 0 | 40.1 / 0 | 224.0 / 133.3 | 161.8 / 221.5 / 230.4 | 0 | 0 |
| `syw_lnode` | 24 | 7,737 | 0 | 958 | 41.3 % | 190.8 / 0 | 72.6 / 0 | 575.3 / 0 | 42.6 / 0 | 134.5 / 74.2 | 129.3 / 133.6 / 137.8 | 0 | 0 |
| `syw_tun_tx` | 4 | 23,112 | 10 | 6,109 | 41.1 % | 565.2 / 0 | 63.4 / 0 | 733.6 / 0 | 36.9 / 0 | 268.0 / 155.8 | 228.1 / 267.0 / 277.3 | 0 | 0 |
| `syw_xbar` | 24 | 38,732 | 0 | 5,047 | 31.4 % | 294.6 / 0 | 63.6 / 0 | 972.9 / 0 | 38.8 / 0 | 247.7 / 151.0 | 240.3 / 248.9 / 263.8 | 0 | 0 |
| `syw_csr` | 24 | 46,538 | 1 | 6,332 | 21.7 % | 179.7 / 0 | 56.5 / 0 | 670.3 / 0 | 15.8 / 0 | 334.6 / 200.7 | 304.8 / 332.8 / 352.5 | 0 | 0 |
| `syw_tun_rx_parse` | 24 | 5,154 | 2 | 1,198 | 42.1 % | 846.2 / 0 | 20.8 / 0 | 903.1 / 0 | 15.2 / 0 | 155.1 / 82.0 | 136.5 / 157.2 / 163.1 | 0 | 0 |
| `syw_tun_rx_write` (missed) | 24 | 9,737 | 0 | 1,054 | 50.5 % | -215.7 / -29,556.4 | 79.2 / 0 | 384.1 / 0 | 45.0 / 0 | 112.0 / 62.2 | 110.0 / 112.8 / 115.3 | 0 | 0 |
| `syw_tun_rx_state` | 24 | 16,291 | 0 | 2,283 | 40.6 % | 597.9 / 0 | 60.3 / 0 | 805.4 / 0 | 31.5 / 0 | 179.3 / 103.8 | 167.3 / 175.5 / 183.0 | 0 | 0 |
| `syw_tun_rx_cells` | 24 | 1,214 | 2 | 702 | 41.0 % | 1,089.5 / 0 | 73.2 / 0 | 1,393.0 / 0 | 19.3 / 0 | 111.8 / 58.6 | 110.7 / 112.1 / 114.3 | 0 | 0 |
| `syw_tun_rx_engine` | 24 | 10,094 | 2 | 1,411 | 44.2 % | 536.1 / 0 | 32.6 / 0 | 872.1 / 0 | 13.6 / 0 | 179.3 / 101.3 | 166.9 / 182.8 / 186.7 | 0 | 0 |
| `syw_tun_rx_lane` (link) | 24 | 1,333 | 0 | 170 | 45.6 % | 492.8 / 0 | 58.4 / 0 | 735.3 / 0 | 38.8 / 0 | 128.3 / 60.9 | 127.1 / 128.3 / 129.2 | 0 | 0 |
| `syw_tun_rx_lane` (queue 25) | 24 | 2,035 | 0 | 266 | 42.8 % | 524.7 / 0 | 56.4 / 0 | 757.7 / 0 | 35.7 / 0 | 123.0 / 62.8 | 121.6 / 123.7 / 126.5 | 0 | 0 |
| `syw_tun_rx_lane` (queue 26) | 24 | 2,280 | 0 | 306 | 43.3 % | 497.2 / 0 | 55.5 / 0 | 737.0 / 0 | 36.4 / 0 | 132.0 / 67.0 | 130.0 / 132.4 / 134.4 | 0 | 0 |

The reference pins lie at the routed median within 3.5 ps at WC in every
unit, although they were chosen after clock tree synthesis, because the
pin follows the routed tree. At BC the port clock is between 0.47 and 0.60
of the WC figure. Hold buffers in the final netlists number none in `syw_guard`,
`syw_port_in`, `syw_tcode`, `syw_tun_sync`, the receiver's writer, state
unit and lanes, 266 in `syw_route`, 772 in `syw_slot`, 944 in `syw_tun_tx`,
5 in `syw_lnode`, 220 in the receiver's parser, 41 in its cell list and 160
in its read engine (under the virtual-clock model of the earlier layouts of
the first six units 17, 137, 85, 1,064, 706 and 434, most of them on
outputs). The counts of the later units come from the instances named
`hold` in their final netlists. Most of those of `syw_slot` sit on inputs
that now load flops directly, such as the copies of C_TS and K. The worst
BC hold path of `syw_guard` and `syw_tcode` runs from an input to a flop,
of `syw_port_in` from an input to an output (`s_data` to `char_data`), of
`syw_route` from a flop to an input of a table macro, and of `syw_slot` and
`syw_lnode` from a flop to an output.

The worst WC setup path of `syw_slot` (37.8 ps) runs from the input
`cfg_backbone` through the row-use error decode of the held rows to the
output `ecc_uncorrectable`, the error report to the CSR. Such a path through the
unit gets only 941 ps, the period less both port budgets. In the block it
runs from a CSR register through the slot engine back to a CSR register, and
the full-size synthesis, which times it whole, finds no path of `u_slot`
under 501.1 ps of slack or of `u_csr` under 812.6 ps.

The worst WC setup paths of `syw_classifier` (119.2 ps) and `syw_guard`
(356.2 ps) run from an input to an output through the unit: the guard
protocol map window's read from `map_addr` to `map_rdata`, and the
released-mode verdict from `cfg_bucket_depth` to `lead_verdict`. Such paths
get the period less both port budgets (941 ps). In the block the map read
runs from a CSR register to a CSR register and the verdict from a CSR
register into the FIFO of the input port, and the full-size synthesis,
which times them whole, finds no path of `u_classifier` under 1,151.6 ps
of slack and none of `u_guard` under 915.6 ps.

`syw_port_in` is laid out for link 1 only, so the local node's input port
(`u_port_in_ln`, 735 cells) has no layout of its own.

`syw_csr` and `syw_xbar` were each laid out with the machine to
themselves, on eight threads. The CSR's reference was found again on the
RTL with backbone time (`u_count.g_pending[39].g_count.pending_reg[5]`,
473.0 ps after clock tree synthesis). Its detailed routing needed five
passes (11,184, 1,351, 692, 2 and 0 violations) and its run of `make pnr
UNIT=syw_csr` took 34 min 49 s with a peak of 22.1 GB, after 7 min 55 s
and 1.1 GB for `make -C syn/pnr latency UNIT=syw_csr`. The crossbar was
run at placement density 0.40 with its reference found on that floorplan
(`g_out[11].u_out.mux_data_reg[2]`, 336.6 ps after clock tree synthesis,
10 min 21 s and 1.0 GB for the latency run). Its first pass left 19,319
violations, the next ones 4,738, 3,914, 144 and 0, and its run took 43 min
15 s with a peak of 17.6 GB. At density 0.60 and three threads its first
pass had ended with 24,019 violations at a peak of 13.9 GB, nearly all on M2
and M3 inside the cell rows. These two crossbar runs differ in density as
well as in threads, so the effect of the thread count on the router's peak
has not been measured on one floorplan. The CSR's peak of 22.1 GB is close
to this machine's 23 GB, so it must not run beside anything larger than a
unit bench. Earlier runs of
both units were stopped for memory beside other layouts.

`syw_tcode` was laid out again on the RTL with backbone time and
`syw_tun_sync` for the first time. The time-code unit's worst WC setup path
now runs from the input `cfg_tx_en` to a forwarding register (383.7 ps,
436.4 ps before backbone time). The sync frame unit's runs from the input
`cfg_backbone` to its waiting flag (782.0 ps), and its pipelined conversion
leaves more slack than that.

The tunnel receiver's sub-units met every check but the writer's WC setup.
Every path of the writer that starts or ends at one of its registers meets,
and every failing path runs from an input to an output without a register
(`make -C syn/pnr classes UNIT=syw_tun_rx_write`, which writes
`7_path_classes.txt`):

| Path class | Worst WC setup slack (ps) | Failing endpoints |
| --- | --- | --- |
| input to output | -215.7 | 398 |
| input to register | 225.0 | 0 |
| register to output | 239.9 | 0 |
| register to register | 640.4 | 0 |

The worst path leaves the input `s_item_data` and reaches `desc_we` through
1,157 ps of logic, where a path through a unit gets 941 ps, the period less
both port budgets. In the block these paths run from the parser's item
registers through the writer's decode to the descriptor and cell data RAMs,
the cell list and the state unit's queue registers, and the full-size
synthesis, which times them whole before placement, finds no path of
`u_tun_rx` under 459.4 ps of slack. The miss is a property of the cut
between the parser and the writer, so a second run under the same budgets
would not close it, and it is listed. The budgets are not relaxed for the
writer.

The runs went two at a time on three threads each, beside the full-size
synthesis for its first 13 minutes and beside unit and top-level
simulations at `N_LINKS` = 4, except the lane of queue 25, which ran alone
on four threads. Wall times and peaks were taken with `/usr/bin/time`.

| Unit | Reference (after clock tree synthesis) | `make -C syn/pnr latency` | `make pnr` | Detailed routing violations by pass |
| --- | --- | --- | --- | --- |
| `syw_tcode` | `pending_code_reg[62]`, 136.5 ps | 1 min 32 s, 0.4 GB | 4 min 30 s, 2.1 GB | 690, 70, 21, 0 |
| `syw_tun_sync` | `bytes24[34]`, 185.0 ps | 2 min 47 s, 0.6 GB | 12 min 22 s, 4.0 GB | 1,670, 136, 55, 3, 3, 0 |
| `syw_tun_rx_write` | `word_reg[196]`, 117.3 ps | 8 min 16 s, 0.6 GB | 22 min 24 s, 3.7 GB | 3,091, 477, 287, 4, 0 |
| `syw_tun_rx_cells` | `prefetch_reg[3][4]`, 124.4 ps | 1 min 24 s, 0.4 GB | 3 min 38 s, 1.8 GB | 221, 20, 3, 0 |
| `syw_tun_rx_engine` | `fill_data[48]`, 209.8 ps | 3 min 4 s, 0.5 GB | 19 min 15 s, 3.9 GB | 2,358, 269, 213, 3, 1, 1, 0 |
| `syw_tun_rx_lane` (link) | `ring_reg[113]`, 134.3 ps | 1 min 19 s, 0.4 GB | 2 min 54 s, 1.6 GB | 206, 26, 2, 0 |
| `syw_tun_rx_lane` (queue 25) | `ring_reg[75]`, 130.9 ps | 1 min 54 s, 0.4 GB | 4 min 25 s, 2.0 GB | 508, 41, 27, 0 |
| `syw_tun_rx_lane` (queue 26) | `ring_reg[228]`, 139.2 ps | 1 min 23 s, 0.4 GB | 4 min 27 s, 2.4 GB | 592, 42, 10, 1, 1, 0 |

The input port, the slot engine, the transmitter and the receiver's parser
and state unit were laid out again on the current RTL, each with a
reference found on that RTL. The runs went two to four at a time, beside
unit and top-level simulations at `N_LINKS` = 4, and the state unit ran last,
alone, after a change to its RTL had stopped its previous run.

| Unit | Threads | Reference (after clock tree synthesis) | `make -C syn/pnr latency` | `make pnr` | Detailed routing violations by pass |
| --- | --- | --- | --- | --- | --- |
| `syw_port_in` | 2 | `g_fifo.u_fifo.storage_reg[3][5]`, 125.6 ps | 1 min 38 s, 0.4 GB | 4 min 15 s, 1.4 GB | 350, 51, 27, 0 |
| `syw_slot` | 3 | `class_d2_reg[37]`, 289.4 ps | 7 min 29 s, 0.8 GB | 30 min 15 s, 7.9 GB | 5,061, 676, 447, 23, 0 |
| `syw_tun_tx` (`N_LINKS` = 4) | 2 | `u_pack.desc_data[17]`, 342.3 ps | 8 min 16 s, 0.7 GB | 56 min 12 s, 9.1 GB | 5,864, 669, 338, 16, 1, 1, 0 |
| `syw_tun_rx_parse` | 3 | `route_reg[0][24]`, 181.4 ps | 2 min 27 s, 0.6 GB | 12 min 27 s, 2.9 GB | 1,143, 89, 49, 4, 0 |
| `syw_tun_rx_state` | 4 | `q_count_w_reg[0][134]`, 215.4 ps | 3 min 28 s, 0.7 GB | 17 min 36 s, 6.5 GB | 4,669, 625, 406, 27, 0 |

The earlier whole-unit layout of `syw_tun_rx` at `N_LINKS` = 4 placed and
routed globally with no overflow, and its first detailed routing pass ended
with 11,826 violations, mostly on M2 inside the cell rows, at a peak of
21.9 GB. It is not run again.

The following unit is laid out at `N_LINKS` = 4, because its synthesized
size at `N_LINKS` = 24 is above about 45,000 cells, more than a layout on
this machine can route in memory and time.

| Unit | Cells at `N_LINKS` = 24 after synthesis (`make synth`) |
| --- | --- |
| `syw_tun_tx` | see Results |

### Layout limits

Each unit is timed on its own, against budgets at its ports, so the paths
between units are only as good as the budgets. The ports are timed against
the clock at one flop of the unit, the one at the median insertion delay,
so a clock tree for the whole block has to bring the clock to each unit's
neighbours when it reaches that flop, and every flop of the unit whose
insertion delay differs from the reference's gains or loses the difference
at its ports. The spread of each row's insertion delays bounds that
difference. The reference is chosen once, after clock tree synthesis, and
in the routed unit it can lie off the median (3.5 ps at most in the rows
above).

The parasitics come from one extraction corner and serve both timing
corners, and the macros are timed by the platform's example Liberty models,
which are the same at both corners. When the fast corner is read, OpenSTA
warns that some arcs of the XOR, XNOR and half-adder cells in the fast
library have no match in the slow library (STA-1111), and the effect of
this on the fast-corner figures has not been examined.

## Gate-level checks

`make gate` simulates the netlist of `make -C syn synth N_LINKS=4` in Icarus
with the platform's cell models and the macro models of the testbench. The
checks, their pass conditions and their results are given in the
verification plan, section Gate-level checks.

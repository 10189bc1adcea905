# Synthesis and timing

The design is synthesized one unit at a time and then timed as a whole. Each unit under `rtl/`
that has its own file list (`rtl/fft/fft.f` for `pxo_fft`) is read by Yosys with the common
library, flattened and mapped to the ASAP7 RVT cells of the slow corner. The memory macros stay
black boxes and are timed through their Liberty views. OpenSTA then times the unit netlist
against `constraint.sdc`. The top level is synthesized with every unit as a black box, which
leaves only the glue (the reset synchronizer and wiring), and OpenSTA links the glue with all unit
netlists and times the whole design.

A unit whose flattened netlist would hold abc too long is split into parts. The parts of
`pxo_mmse` are its lane (`pxo_mmse_lane`, used twice) and its post-processing
(`pxo_mmse_post`). Each part is synthesized alone and flattened, and it stays a black box in the
run of its unit, so a part used twice is mapped once. The unit's timing run and the top-level run
link the part netlists into the unit, which times the paths across the part boundaries as well.
The parts are listed in `dv/mk/synth.mk` (`SYNTH_PARTS_pxo_mmse`).

The default abc script of Yosys starts with SAT sweeps (`&fraig -x` and `scorr`) that merge
equivalent nodes. On the wide multipliers of `pxo_mmse` and `pxo_eq` these sweeps alone can
take most of an hour on a loaded machine. The units and parts that
`SYNTH_ABC_QUICK` in `dv/mk/synth.mk` names are therefore mapped by a script without them
(`dc2`, `&dch` and `&nf` against the clock period, then buffering and sizing as in the
default script). On `pxo_mmse_post` the default script had not left `&fraig` after 12
minutes, and the short script mapped the same netlist in about 8 minutes.

| Command | Result |
|---|---|
| `make synth-pxo_fft` | Synthesizes and times one unit, prints its row and its worst failing paths |
| `make synth-pxo_top` | Times the whole design, synthesizing first every unit that is out of date |
| `make synth` | Runs every unit in parallel, then the top level, and writes `build/synth/summary.txt` |

`make synth` runs at most four Yosys processes at once, and fewer on a machine with under eight
cores. You can set `SYNTH_JOBS` to change that. The slowest units are started first, and
`pxo_chest`, the one that needs gigabytes, never runs beside another copy of itself. Every Yosys
run is limited to 10 GB of virtual memory (`SYNTH_MEM_KB`), so a run that grows past it fails
alone instead of stopping other work on the machine. A unit is rebuilt only when one of its
sources or the scripts change. A new unit is picked up as soon as its folder and file list exist.

Every target fails on negative setup slack, on a register without a clock, on a combinational
loop, on a missing report, on a design in which no setup path was timed and on a Yosys or
OpenSTA error. Endpoints without a constraint are
listed in `sta.log` without failing the run, because an output that only the reset input drives
(`pready` of `pxo_ctl`) is one of them.
The files of one run are placed in `build/synth/<unit>/`.

| File | Contents |
|---|---|
| `synth.log` | Yosys log |
| `usage.txt` | Wall-clock time and peak memory of the Yosys run |
| `area.txt`, `area.json` | Cells by type and area, macros included |
| `<unit>.v` | Mapped netlist |
| `timing.txt` | The five worst setup paths in full and the worst hold path |
| `failing.txt` | Up to 200 endpoints with negative setup slack, with their start points |
| `sta.txt` | WNS, TNS, the worst setup and hold slack and the result of the setup check |
| `sta.log` | OpenSTA log, with the registers and endpoints that the setup check found |

## What is timed

Timing is at the slow corner (RVT, SS) with a period of 2,712 ps (368.64 MHz is 2,712.67 ps,
rounded down) and an ideal clock without wires, so it is an estimate before placement. Every
check carries the clock uncertainty of the SDC, 50 ps for setup and 20 ps for hold, which stands
for the jitter of the clock. Every path between flops and macros inside a unit is timed. In the
unit runs, the ports carry the budgets of the next section, against the virtual clocks
`clk_launch` and `clk_capture`, which carry no latency in this run, so the ports are timed
against the clock edge. The top-level run drops these budgets inside the design and times the
paths between units through both unit netlists, and only the ports of `pxo_top` keep them.

### Port budgets

A path between two units leaves one unit through an output and enters the next through an
input. Each side gets half of the period, so every data port has a maximum external delay of
50% of the period and a minimum of 20 ps, and the two budgets of a path add up to one period.
Some outputs follow an input within the same cycle, as a ready decoded from the offered beat or
request does. Such a path is limited to 20% of the period by a maximum delay from every input
to every output (the timer adds both external delays to it, so the limit is their sum plus
20%). The ports at the two ends of it, in the neighbouring units, get 60% external delay instead
of 50%, so that the three parts again add up to one period. `through_ends` in the SDC lists those
end ports per unit:

| Path within the cycle | Unit it passes | End ports with 60% |
|---|---|---|
| DMRS beat to intake ready | `pxo_chest` | `pxo_dmrs` beat and ready, `pxo_ctl` `ctl_be_table` |
| Channel set to set ready, clear to ready | `pxo_mmse` | `pxo_chest` set and ready, `pxo_ctl` `ctl_dp_clear` |
| Weight read to read ready | `pxo_mmse` | `pxo_eq` read request and ready |
| Buffer read to read ready | `pxo_reb` | `pxo_dmrs`, `pxo_sss` and `pxo_eq` read requests and readys |
| Clear to sample `tready` | `pxo_ingress` | `pxo_ctl` `ctl_dp_clear` |
| Slot start to search slot | `pxo_sss` | `pxo_fram` `fram_ctl_slot_start`, `pxo_ctl` search slot inputs |
| Search state to load open | `pxo_trk` | `pxo_sss` search outputs and load-open input |
| Tracked drift to back-end configuration | `pxo_ctl` | `pxo_trk` drift outputs, `ctl_be_cfg` of `pxo_chest`, `pxo_mmse` and `pxo_eq` |

The register window of `pxo_ctl` passes through two units within one cycle: `pxo_sss`,
`pxo_trk` or the chest registers in the glue decode the request, and `pxo_ctl` decodes their
answer again for `prdata` and for the write commit. No split of one period into unit budgets
covers a path through two units, so these paths are timed only by the whole-design run (`make
synth-pxo_top`). The same holds for the search multiplexer of the buffer's DMRS read port in the
glue of `pxo_top`.

Every input is driven by a `BUFx2` cell, which stands for the output buffer of the neighbouring
unit, and every output drives 2 fF, which stands for the input buffer of the neighbour and the
wire to it.

The carrier and timing configuration ports of `pxo_ctl` (`ctl_carrier_cfg`, `ctl_fram_cfg`) have
two cycles, for the reason given with the exception in `constraint.sdc`. In a unit run these
ports get one period outside the unit instead of half of one, so that `pxo_ctl` and the unit that
takes a port each have one of the two periods.

No reset is timed before placement, because the reset nets have no buffer tree yet. `sta.tcl`
sets `pxo_pre_placement` before it reads the SDC, which then makes the reset port of a unit a
false path, and it turns off recovery and removal checks. In the top-level run the synchronized
reset is a false path through its driver as well. The layout times the synchronized reset.

A false path removes the arrival times of a reset but not its transition, which OpenSTA takes
from the unbuffered net and passes through every gate that has an input on it. In the
whole-design run (`make synth-pxo_top`) one `INVx1` drives the synchronized reset into 36,768
pins, a transition of 365 ns, and in the run of `pxo_sss` alone (`make synth-pxo_sss`) the
`BUFx2` on `rst_n` drives about 2,260 pins, a transition of 11 ns. A gate on that net hands a
transition of several nanoseconds to the data path behind it, which then fails setup in the
whole design although the unit meets alone. A reset must therefore reach no logic in front of
a flop. A register that an `always_ff` block with an asynchronous reset assigns but does not
reset is held in reset through its enable, which puts `rst_n` into its load logic, so such a
register is written in a block without reset. The only gate on a reset net in the present
netlists holds `pready` of `pxo_ctl` low in reset and drives that output alone. The set and
clear arcs of a flop to its output are off in OpenSTA by default
(`sta_preset_clear_arcs_enabled`), so a flop does not pass the reset transition on.

Some things are left out and come only from `make pnr`:

- wire load, placement and the clock tree
- hold, which is reported but does not fail the target, because it depends on the clock tree
- the fast corner
- optimization across unit and part boundaries, because each is mapped alone

Abc buffers and sizes each unit against a BUFx2 driver on every input and a flop load on every
output, so that nets with hundreds of loads are buffered as a placer would buffer them. Abc
sees the gates of a unit but not its flops, so it leaves the reset nets, whose loads are the
flops' asynchronous pins, without buffers. An output
of a unit that fans out to many loads in other units is sized for one load, so its delay in the
whole-design run is longer than a placer's buffering would leave.

Yosys needs up to a few GB for a large unit (`usage.txt` gives the peak of each run). On a
machine that other jobs have nearly filled, the kernel can still stop a run, which then fails
with `yosys failed` and `Killed` in the output. Run that unit again alone.

## Gate-level checks

The unit netlists are also simulated at gate level in Icarus Verilog, with the ASAP7 cell
models of the platform (`verilog/stdcell`, the typical-corner views, whose logic is the same at
every corner) and the memory macro models of `dv/gate/pxo_gate_macros.v`. Nothing in the
netlist, the models or the testbench has an initial value, so every flop and every memory word
starts unknown.

| Command | Result |
|---|---|
| `make gate-pxo_ctl` | Synthesizes `pxo_ctl` if it is out of date and runs its reset check |
| `make gate` | Runs the reset check of every unit in `GATE_UNITS` (all twelve units and the glue of `pxo_top`) |
| `make gate-top_regs` | Runs the top-level test `top_regs` with `pxo_ctl` replaced by its netlist |
| `make gate-top` | Runs `top_regs`, `top_queue`, `top_dispatch`, `top_inflight`, `top_axi_err`, `top_irq`, `top_soft_reset` and `top_hard_reset` that way |
| `make gate-e2e-pxo_dmrs` | Runs the end-to-end case `top_e2e_4l` with `pxo_dmrs` replaced by its netlist, likewise for every unit |
| `make gate-e2e` | Runs `gate-e2e-<unit>` for every unit in `GATE_E2E_UNITS`, one after the other, smallest netlist first |

The reset check of a unit (`dv/gate/<unit>_gate_tb.sv`) leaves `rst_n` unknown for 3 cycles,
holds it low for 16 cycles with the clock running and releases it after a falling edge. The
handshake inputs are idle (valid low, ready high, APB idle), the valid bits of the in-flight
table, the buffer status and the weight stamps are low, and every other input is unknown,
configuration included. The unit register window requests into `pxo_sss` and `pxo_trk` are
driven zero instead, because their responses are decoded from them within the cycle and
`pxo_ctl` drives them known from reset on. In the middle of every cycle from two cycles after `rst_n` falls to
256 cycles after the release, the testbench fails if a control output is not 0 or 1. The
control outputs of each unit are its valids and readys, its events, its busy and error flags,
the valid bits of its struct outputs and, for `pxo_ctl`, the APB response, the AXI4
handshakes, `irq` and the configuration registers. Sideband outputs (`tlast`, `tkeep`, `tuser`
and `wlast`) are checked only while their valid is high, as the bus rules allow. The testbench
then prints how many bits of each data output are unknown, for information.

The netlist of `pxo_mmse` is linked with the netlists of its parts `pxo_mmse_lane` and
`pxo_mmse_post`, as `make synth` maps them. The glue of `pxo_top` is checked with every unit
replaced by a stub that drives each output low. Yosys reads the port lists of the units from
the RTL (`dv/gate/pxo_gate_ports.tcl`) and `dv/gate/pxo_gate_stub.awk` writes the stubs, so the
check needs the netlist of the glue only. The block's data inputs
are driven low as well, because the glue passes them straight to the units. The testbench then
checks the block's control outputs and every input bit of every stub, so an unknown value there
can only come from the glue itself (the reset synchronizer, the owner pipeline of the REB read
port and the registers of `pxo_chest_regs`).

The macro models give an unknown output after every cycle without a read and on a read of the
word being written, and they lose every word on a write with an unknown enable or address.
The check of `pxo_ctl` builds and runs in under a minute. Icarus needs about 11 KB of memory
per netlist cell, so `make gate-pxo_fft` peaks at 2.0 GB, `make gate-pxo_chest` at 8.6 GB and
`make gate-pxo_mmse` at 13.3 GB, which runs for about 8 minutes. You can point it
at another netlist with `GATE_NETLIST_<unit>=<file>`, and keep that run apart with
`GATE=<folder>` and `RESULTS=<folder>`.

For the top-level runs, Yosys reads the cell Liberty views with their functions and flattens
the unit's netlists, parts included, into one module of generic gates and flops
(`dv/gate/pxo_gate_generic.tcl`). The top-level testbench is then built without coverage
counters from the files of `rtl/pxo_top.f` and `rtl/pxo_top_chk.f`, less the unit's top module
and the unit's checkers, whose signals are gone from the netlist, with that netlist in their
place and the project's memory models behind the platform's macro names
(`dv/gate/pxo_gate_vlt_macros.sv`). The generated C++ is compiled without optimization
(`GATE_TOP_OPT`), which builds several times faster. The build defines
`PXO_GATE_NETLIST_<unit>` (`PXO_GATE_NETLIST_eq` for `pxo_eq`), so that a test that reads a
signal inside that unit can leave it out. `top_abort_beat` reads the skid register of `pxo_eq`
for its progress message only, and shows it empty in that build. The tests keep their seeds
and their expectations, and `top_e2e_4l` (two slots of four layers of 256QAM on 24 RBs at FFT 512,
300 ns rms, compared on every LLR, record and interface dump with the bit-true model) is the
end-to-end case of every unit. Verilator has two states, so these runs check the netlist's
function, not its unknowns. They are outside `make test`. The build of `pxo_fft`
(494,934 generic cells) took about 10 minutes and 3.6 GB, and the generic netlist steps of
`pxo_chest` and `pxo_mmse` did not fit in 10 GB.

## Layout

`make pnr` lays out one unit with the stock OpenROAD flow on ASAP7, from synthesis to the final
report, from `config.mk` and `constraint.sdc`. You choose the unit with `PNR_UNIT` and the
number of threads with `NUM_CORES` (the default is `nproc`):

```
make pnr PNR_UNIT=pxo_dmrs NUM_CORES=2
```

The flow reads the common file list and the unit's own list (`rtl/common/common.f` and
`rtl/dmrs/dmrs.f` for `pxo_dmrs`) with the slang front end. Memories over 4,096 bits are the
platform's fakeram and fakeregfile macros, as in synthesis. The run is placed in
`build/pnr/<unit>/`, and the flow's `logs/`, `reports/` and `results/` folders are below it. A
second `make pnr` of the same unit continues from the last finished step. Without `PNR_UNIT` the
target stops with a message and lays out nothing, because the whole design (about 2.9 million
cells) is far beyond what the flow can place and route on these machines. About 30,000 cells
route in an hour, and 60,000 cells need 18 GB. The whole design is therefore signed off unit by
unit, and the paths between units are timed only by `make synth-pxo_top`.

The flow times the slow (WC, SS) and fast (BC, FF) corners together from placement on, and
repairs setup and hold against both. After the flow's final report, `pnr_corners.tcl` writes
`6_finish_corners.rpt` beside the flow's reports. It gives the worst setup, hold, recovery and
removal slack of each corner and whether every net is routed. The worst paths of each corner,
overall, from the inputs and to the outputs, go to `6_finish_paths.rpt`. `pnr_check` then reads
the corner report, the detailed router's metrics (`5_2_route.json`), the final metrics
(`6_report.json`) and the final constraints (`6_final.sdc`). It prints one line per unit and
corner with the routing, the DRC count, the four slacks, the instance count and the
utilization, and it fails the target on any of these:

- a net that is not routed
- a DRC violation left by the detailed router
- negative setup, hold, recovery or removal slack at WC or at BC, including a slack rounded to
  -0.00 ps
- a corner at which no setup, hold, recovery or removal path was timed
- a port clock without its source latency in the final constraints, or with a latency outside
  the insertion delays measured at its corner
- a missing report, metric or corner, or a line of the corner report that it cannot read

`make pnr` runs it on the unit it has laid out. You can also run it alone on the layout folders of
several units:

```
syn/pnr_check build/pnr/pxo_fram build/pnr/pxo_dmrs
```

### Constraints

The layout uses the same SDC as synthesis, with the port budgets, clock uncertainty, driving
cell and load described above. The flow repairs hold to 20 ps above the SDC's hold uncertainty
(`HOLD_SLACK_MARGIN` in `config.mk`), because the wires change again after the last repair.
In the whole design the flops that drive a unit's
inputs and take its outputs sit in other units and see about the same clock insertion delay as
the unit's own flops. The port delays are therefore taken against two virtual clocks that carry
that delay as source latency. `clk_launch` starts every input path and `clk_capture` ends every
output path. A latency given without `-source` is dropped when the flow propagates the clock
after the tree is built, so only source latency serves here. The final report prints the paths
from the inputs and to the outputs with the clocks expanded (`6_finish_paths.rpt`), and
`pnr_check` reads the latencies back from the constraints of the routed design
(`6_final.sdc`).

One SDC serves both corners, so each check takes the insertion delay of the corner at which it
is critical, setup the WC delay and hold the BC delay:

| Check | Latency used | Exact at | At the other corner |
|---|---|---|---|
| Input setup | `clk_launch` late, WC delay | WC | BC is pessimistic |
| Input hold | `clk_launch` early, BC delay | BC | WC is pessimistic |
| Output setup | `clk_capture` early, WC delay | WC | BC is optimistic |
| Output hold | `clk_capture` late, BC delay | BC | WC is optimistic |

The error at the other corner is the difference of the two delays. The optimistic checks have a
real margin far larger than that error, because setup at BC has about a nanosecond to spare and
the hold path from a flop of the unit to one of another unit at WC has the clock-to-output delay
and the 20 ps budget on top of equal clock arrivals. The pessimistic hold check at WC can make
the flow add hold buffers behind inputs. Until the tree is built the ideal clock carries the BC
delay as latency, so hold on the ports matches the layout during placement, and setup on the
ports is off by the difference of the corners until then.

The insertion delay depends on the die, the macros and where the clock pin lands, so every unit
has its own pair of delays in the SDC, measured in its own layout:

| Unit | BC (ps) | WC (ps) | Source |
|---|---|---|---|
| `pxo_fram` | 480 | 680 | Median at the flops that the inputs reach, after the clock tree of `make pnr PNR_UNIT=pxo_fram` |
| `pxo_dmrs` | 145 | 235 | Median at the flops that the inputs reach, after the clock tree of the second `make pnr PNR_UNIT=pxo_dmrs` on the earlier constraints |
| Any other unit | 145 | 235 | The pair of `pxo_dmrs`, until the unit has been laid out |

The final report measures the insertion delay at every flop that an input reaches, at each
corner, and `pnr_check` fails the run when a latency of the SDC lies outside the range measured
at its corner. A unit laid out for the first time can therefore fail on its latency alone. You
then take the median from the report into the table and lay the unit out again.

The reset input of a unit is driven by the synchronizer of `pxo_top`, so it is a timed input with
the same budgets as a data port, and the layout checks recovery and removal at every flop after
the flow has buffered the reset net. Only the reset input of `pxo_top` is asynchronous and stays
a false path.

The die is sized at 25% utilization and the pins are placed at the flow's default spacing of two
tracks. `pxo_dmrs` carries wide tables on its ports (5,684 pins, of which 3,936 drive nothing
inside the unit), which do not fit on the edge of that die, so its die is sized at 12%. Its
earlier layout placed the pins one track apart on a die at 25%, and the detailed router left
the clock net too close to two pins on M4.

### Units laid out

`pxo_dmrs` passes `make pnr` on the current RTL and constraints. `pxo_fram` was placed and
globally routed twice on earlier RTL and constraints without finishing the detailed route. The
six largest units (`pxo_sss`, `pxo_fft`, `pxo_eq`, `pxo_pss`, `pxo_chest` and `pxo_mmse`,
111,967 to 1,238,391 cells) are synthesized and timed with `make synth` only, because the flow
cannot place and route them in the memory of these machines, and `pxo_ctl`, `pxo_reb`,
`pxo_trk` and `pxo_ingress` have not been laid out. The README gives the figures of every run,
and the known issues say what is not signed off.

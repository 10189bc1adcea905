# Proximate-OFDM

Proximate-OFDM is the inner receiver of a 5G NR downlink modem in SystemVerilog. It takes four
antennas of 16-bit I/Q samples, removes the cyclic prefix, transforms every symbol with a shared
block-floating-point FFT, buffers two slots of resource elements, estimates the channel from
the PDSCH DMRS, solves a 4x4 MMSE problem per subcarrier and streams 8-bit LLRs with the layers
interleaved. Firmware drives it over APB4 and a slot-descriptor queue, and receives one
completion record per descriptor over AXI4. The target is ASAP7 at 368.64 MHz, three times the
122.88 Msps sample rate.

```
 4x AXIS in --> pxo_ingress --+--> pxo_fram --> pxo_fft --> pxo_reb --+--> pxo_dmrs --> pxo_chest
  16b I/Q       skew, DC,     |    CP strip,    radix-2^2,  ring of    |                    |
                gain, NCO     |    window,      512..4096,  two slots  |                pxo_mmse
                              |    f0 phase     BFP                    |                    | weights
                              |                                        +-----------------> pxo_eq --> 128-bit AXIS LLRs
                              +--> pxo_pss --> pxo_sss (SSB REs from pxo_reb) --> pxo_trk: NCO, grid, slips
 APB4 <--> pxo_ctl: registers, windows, 16-entry queue, in-flight table, records --> AXI4, irq
```

## Features

- Four AXI4-Stream sample ports with skew buffers that keep the antennas aligned when a port
  overflows, DC removal, digital gain and a shared 32-bit NCO.
- Known-timing symbol grid for FFT sizes 512 to 4,096, the long cyclic prefix of symbol 0 of
  every slot, window back-off, one-sample slips compensated within the slot, and the carrier
  phase of TS 38.211 section 5.4.
- One 2-parallel radix-2^2 FFT for four antennas with one block exponent per symbol and a
  resource element of 19-bit I and Q from its output through the buffer, the channel estimator
  and the equalizer.
- A resource-element buffer of two slots, a ring of 28 symbol positions in 224 one-port banks,
  with ownership and overrun reporting, so that two or three PDSCHs per slot are read before
  they are overwritten.
- PDSCH DMRS types 1 and 2, single and double symbol, up to four occasions (two when double),
  with the DMRS reference point given per descriptor (common RB 0 or CORESET 0).
- Per-port Wiener interpolation in frequency from coefficient ROMs, with the coefficient set
  chosen from the measured delay spread and SNR or forced by firmware, HOLD and INTERP time
  modes, noise variance per antenna, and channel measurements readable by firmware.
- A two-lane LDL MMSE solver for 1 to 4 layers with unbiased weights, post-equalization SINR, a
  pivot floor relative to each layer's diagonal element, a rounding bound that flags a lost rank
  and lowers the flagged set's SINR, and a stamped ping-pong weight buffer.
- Drift phase ramp, max-log demapping of QPSK to 256QAM, rate-matching patterns and SSB
  exclusion, 16 LLRs per beat with backpressure.
- Absolute slot numbers with a half-range compare, same-slot descriptors up to the first DMRS
  symbol, an eight-entry in-flight table, LATE retirement, records in push order, and a soft
  reset that drains before it clears. The queue and the completion FIFO sit in register files.
- Cell search units: a PSS detector with a polyphase decimator to 3.84 Msps, 16 complex MACs
  per clock over three sequences, four antennas and five frequency hypotheses, and an
  adaptive threshold. SSS detection over 336 hypotheses on the PSS channel, PBCH DMRS over 8
  SSB indices, accumulation over bursts, the search sequence and its registers, and the
  acquisition loads of the NCO and the grid. The search runs in rounds: each round accepts the
  strongest detection of one SSB period, confirms it over the following bursts and ends
  `FOUND` only when both the SSS and the PBCH DMRS metric stand out. A round that fails
  returns to acquisition with its timing excluded, so a false acquisition costs time rather
  than a wrong cell.
- Tracking loops: CP correlation on every symbol gated by a downlink mask and a normalized
  threshold, a second-order FLL that owns the NCO word, DMRS timing and frequency estimates per
  slot, and a second-order DLL that requests one-sample slips and supplies the drift. Every
  update names the vector it applies from, and the record carries the residual CFO and timing
  error.

The [known issues](doc/known_issues.rst) list every failing test, missed target, open review
finding and feature that no test covers yet.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its file lists, `rtl/pxo_top.f` for the shipped build and `rtl/pxo_top_chk.f` for its bound checkers |
| `include/` | `pxo_regs.h`, the register map for software |
| `dv/` | Testbench, bit-true NumPy model, unit testbenches, test lists and make fragments |
| `doc/` | Interface specification, microarchitecture, unit pages, verification plan, design review, known issues |
| `syn/` | Yosys synthesis and OpenSTA timing scripts, SDC, the OpenROAD flow configuration and a page on what the flow times |

## Building and testing

The test command is:

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the shipped build and compares every offset,
field, reset value and interrupt bit of `include/pxo_regs.h` with the register, descriptor and
record tables of `doc/interface.rst`, the addresses of `rtl/common/pxo_pkg.sv` and the offsets
that the units decode in their register windows (`dv/scripts/check_regs`), `make test` runs every unit
and top-level test and ends with a `test: N passed, N failed` line, `make elab` has Yosys
check the whole design for latches, loops and bad drivers, `make coverage` reports the
coverage of those same runs, and `make mutants` runs the drawn
rows of the mutant table (deliberate one-line faults, each applied to a copy) against their
tests, and `make formal` runs the SymbiYosys proofs of the framer's sample accounting, of the
FFT's output accounting, of the buffer's writes after the FFT, of the in-order retirement of
descriptors and of the symbol of every grid load from the search through the tracking unit. `.ci/run` installs what these need
and runs the command, with `make test` and then `make coverage` in one stream and the other
targets in another. The
Python model runs in `build/venv`, which `make venv` creates with NumPy and py3gpp from PyPI.

`make synth` synthesizes every unit alone with Yosys, at most four at a time, and times it with
OpenSTA at 368.64 MHz at the slow corner, before placement. It then times the whole design,
with the glue of `pxo_top` linked to the unit netlists, so that the paths between units are
timed as well. It ends with a table of cells, flops, macros, area and slack per unit in
`build/synth/summary.txt` and fails on negative setup slack. `make synth-pxo_fft` runs one unit.
Wires, the clock tree, hold and the fast corner are left to `make pnr PNR_UNIT=<unit>`, which
lays out one unit. The page
[syn/README.md](syn/README.md) gives the details.

`make gate` simulates the twelve unit netlists and the glue of `pxo_top` in Icarus Verilog
from unknown state and fails if a control output is unknown after reset. `make gate-top` runs
eight control tests in the top-level testbench with the netlist of `pxo_ctl` in place of its
RTL, and `make gate-e2e-<unit>` runs the end-to-end case `top_e2e_4l` with the netlist of one
unit in place of its RTL (`make gate-e2e` runs all twelve). They synthesize the units they
need first, run outside `make test`, and [syn/README.md](syn/README.md) describes them.

The simulations of `make test` are built with Verilator's line, branch and user coverage
counters and with assertions on, and every run writes its own data file. `make coverage`
merges the data of the last `make test` and reports the line and branch figures of `rtl/`
against 90%, for the whole and for each unit, together with the count of every cover point of
the test plan. It fails when a test's data is missing or a test failed, and it names every test
that did not contribute, with the reason. `top_load` and `top_search_return` run in a plain
build, because with counters each alone would take longer than the time aim of CI. A clean-clone
run of `.ci/run` (empty `HOME`, `CI=true`) on commit `d3556b0` passed in 1,796 s (29.9 minutes) on 8 cores. `make test TEST_SET="..."` runs a
subset, and a following `make coverage TEST_SET="..."` reports that subset. `COVERAGE=0`
builds every simulation without counters, as `make mutants` does in its copies. The
[verification page](doc/verification.rst) says what is counted and what is excluded.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Post-equalization EVM, noiseless 4x4, 300 ns rms, 273 RB, four layers of 256QAM, HOLD, automatic set, over 64 draws of the channel per DMRS type, seeds 5000 to 5063 (bit-true model, ensemble EVM: the mean error power over every RE and layer of every draw) | -38 dB or better for each DMRS type | missed: -34.7 dB (type 1) and -35.1 dB (type 2), twin -53.9 and -45.4 dB. Alone, 25 and 23 of the 64 draws meet -38 dB. Every draw without a flagged MMSE set meets it (3 of type 1, 4 of type 2), and so does every draw whose largest condition number of the 4x4 channel over the allocation lies below 238 (type 1) or 227 (type 2) (known issues) | `make model-evm-draws` |
| Same slot, one draw per DMRS type (seeds 61 and 62), HOLD and INTERP (bit-true model) | -38 dB or better on each of the two draws | -48.0 dB (type 1) and -39.0 dB (type 2) in both modes, twin -53.6 and -47.6 dB. Two draws do not show the target for the channel (row above) | `make test-model_back_evm` |
| Mean post-equalization SINR against the double-precision twin, 0 to 30 dB, three delay spreads, 100 Hz, automatic set, HOLD and INTERP | within 0.2 dB | 0.006 dB worst reported, 0.004 dB measured (reduced sweep of 24 points) | `make test-model_back_sinr` |
| Same, full sweep of 66 points | within 0.2 dB | 0.006 dB worst for the reported SINR (HOLD, 300 ns, 30 dB), 0.008 dB for the measured SINR (HOLD, 30 ns, 3 dB) | `make model-sinr` |
| FFT against numpy.fft, 72 symbols at all sizes, 19-bit output | within the exponent-predicted bound | mean-square error at most 0.78 of the bound, largest error 4.94 output LSB, bit-exact with the model | `make test-fft_unit` |
| MMSE residual against double precision | under the bound of the MMSE page | 0.24 of the bound worst over 4,018 sets, bit-exact with the model | `make test-mmse_unit` |
| Last LLR after the slot's last sample, 40 slots of four layers of 256QAM on 273 RB, sink stalling 30%, HOLD | within 60 us (22,118 clocks) | 53.04 us (19,551 clocks) worst, no RE lost, every LLR checksum and record exact | `make test-top_load` |
| Same load in INTERP, DMRS at 2 and 11 | no target (the 60 us target is for HOLD, see INTERP latency on the interface page) | 302.76 us (111,596 clocks) worst, no RE lost, every LLR checksum and record exact | `make load-interp` |
| Correct PCI and SSB index, 200 searches on each of three inputs, four bursts, -3 dB, up to +/-35 kHz, 5 ms SSB period, reset `SRCH_THR` 0x0900 and `MAX_RESTARTS` 4 (bit-true model, search in rounds) | 99% or more on each input | 200 of 200 on AWGN, 200 of 200 on 300 ns rms with 100 Hz Doppler and 200 of 200 on a cell that also carries full-band one-layer PDSCH and TDD uplink, twin the same (run of 2026-12-21 on the current model) | `make model-search` |
| Searches without a cell that end `FOUND`, for each of noise, one-layer downlink on a flat and on the 300 ns channel, and TDD uplink (bit-true model) | at most 1 in 1,000 for each input | not measured to 1,000: 0 `FOUND` in 252 searches on noise, 250 on each one-layer input and 248 on TDD uplink, run stopped at the release (known issues) | `make model-search-false` |
| Tracked residual CFO, 10 dB, FFT 4,096, walking carrier, 300 ns rms, 100 Hz Doppler, 10 ppm, TDD, FLL 100 Hz and DLL 20 Hz (bit-true model) | 150 Hz rms or less | 11.7 Hz rms, twin 11.7 Hz | `make model-track` |
| Same, DLL off (bit-true model) | 150 Hz rms or less | 14.9 Hz rms, twin 14.9 Hz | `make model-track-fll` |
| Setup slack at 368.64 MHz (2,712 ps, 50 ps setup uncertainty), slow corner, before placement, ports budgeted at half of the period (one period each side on the two-cycle configuration ports) | no negative slack | every unit alone met except `pxo_reb` (-186.5 ps on the path from a read request to its ready, a path through the unit with 20% of the period), least positive +16.4 ps on `pxo_trk` (table below); the whole design -299.8 ps on 12 endpoints inside `pxo_sss`, on the path of an unexplained slow transition found in an earlier run, while `pxo_sss` alone meets (known issues) | `make synth-<unit>`, `make synth-pxo_top` |
| Line and branch coverage of `rtl/` from the runs of `make test` | 90% of lines and of branches, for the whole and each unit, every cover point of the test plan reached | 99.5% of lines and 98.8% of branches from 130 of the 132 simulation tests, every unit over 90% and every cover point of the test plan reached, in the clean-clone CI run on commit `d3556b0`; `top_load` and `top_search_return` run without counters (known issues) | `make test` then `make coverage` |
| Layout of `pxo_dmrs` at 368.64 MHz, slow (WC) and fast (BC) corners, current RTL and constraints | every net routed, no router DRC violation, no negative setup or hold slack at either corner | passed: every net routed, 0 router DRC violations, setup +31.8 ps (WC) and +588.8 ps (BC), hold +72.2 ps (WC) and +22.3 ps (BC), reset recovery and removal met, port latencies inside the measured insertion delays | `make pnr PNR_UNIT=pxo_dmrs` |
| Layout of `pxo_fram` at 368.64 MHz, WC and BC corners, RTL of commit `599afe3` and the current constraints | every net routed, no router DRC violation, no negative setup or hold slack at either corner | missed after two attempts on this RTL: every net routed and 0 router DRC violations in both, and in the second (with the measured clock latency) setup -31.8 ps (WC) and +489.5 ps (BC), hold +65.3 ps (WC) and +18.0 ps (BC), recovery and removal met and the port latencies inside the measured insertion; the setup miss is the path from `ctl_dp_clear` into the vector index of the grid (known issues) | `make pnr PNR_UNIT=pxo_fram` |
| Run time of `make synth` on this machine | well under an hour | 20 min 16 s (1,216 s), three Yosys runs at a time beside simulations, on 8 cores | `make synth` |
| Control outputs after a reset from unknown state, unit netlists in Icarus Verilog | every control output 0 or 1 | 0 or 1 in every cycle from 2 cycles after `rst_n` falls to 256 cycles after its release on the netlist of commit `d096a15` of `pxo_fram` (1,355 control checks), on the netlists of commit `599afe3` of `pxo_ctl` and `pxo_reb`, and of commit `4e89aa9` of `pxo_dmrs`, `pxo_ingress`, `pxo_sss`, `pxo_eq` and `pxo_pss`, whose RTL has not changed since. `pxo_chest`, `pxo_mmse`, `pxo_fft`, `pxo_trk` and the glue of `pxo_top` passed on earlier RTL and were not run again (verification page) | `make gate-<unit>` |
| End-to-end case `top_e2e_4l` (two slots of four layers of 256QAM) with one unit's netlist as generic gates in place of its RTL (Verilator) | one top-level test for every unit whose netlist Verilator builds here | passed with the netlist of commit `d096a15` of `pxo_fram` and with that of commit `599afe3` of `pxo_ctl` or `pxo_reb`, every LLR and record exact; passed on earlier RTL with the netlist of `pxo_dmrs`, `pxo_ingress`, `pxo_trk`, `pxo_fft`, `pxo_eq`, `pxo_sss` or `pxo_pss` (verification page), not run on the current RTL. The generic netlists of `pxo_chest` (761,362 cells) and `pxo_mmse` (1,238,391) do not fit in 10 GB, so their builds were not made (known issues) | `make gate-e2e-<unit>` |
| Top-level tests with the synthesized `pxo_ctl` as generic gates, other units RTL (Verilator) | one top-level test passes | 8 of 8 control tests passed on the netlist of commit `599afe3` with their seeds and expectations: `top_regs`, `top_queue`, `top_dispatch`, `top_inflight`, `top_axi_err`, `top_irq`, `top_soft_reset` and `top_hard_reset` (416 test, 3,032 APB and 2,816 scoreboard checks) | `make gate-top` |

### Synthesis

The table gives one run of `make synth` over every unit on the RTL and constraints of commit
`599afe3` (period 2,712 ps, 50 ps setup and 20 ps hold uncertainty, ports budgeted at half of the
period and the configuration ports at one period, see [syn/README.md](syn/README.md)). The run
took 1,216 s with three Yosys runs at a time. The later changes of the constraints, the pin
pattern of the whole-design run and the layout's clock latency of `pxo_fram`, do not reach these
unit runs. Cells
include the macros, and the area includes the macro area. Slack is the worst setup and hold
slack at the slow corner before placement. Hold is not signed off before placement (the clock
tree decides it), so its figures are for information.

| Unit | Cells | Flops | Macros | Area (um2) | Setup slack (ps) | Hold slack (ps) |
|---|---|---|---|---|---|---|
| `pxo_chest` | 762,106 | 48,930 | 128 | 206,754 | +72.9 | +15.0 |
| `pxo_ctl` | 41,292 | 9,162 | 16 | 7,775 | +93.0 | -12.1 |
| `pxo_dmrs` | 26,244 | 2,816 | 0 | 3,442 | +296.6 | +34.1 |
| `pxo_eq` | 222,152 | 18,498 | 0 | 28,830 | +206.8 | +24.0 |
| `pxo_fft` | 169,585 | 21,269 | 18 | 34,035 | +417.5 | +14.5 |
| `pxo_fram` | 32,448 | 2,925 | 16 | 57,829 | +96.1 | -14.7 |
| `pxo_ingress` | 52,544 | 6,597 | 0 | 7,088 | +349.0 | -14.7 |
| `pxo_mmse` (unit, two lanes, post) | 1,238,391 | 73,794 | 60 | 357,589 | +56.1 | +14.2 |
| `pxo_pss` | 330,914 | 31,386 | 1 | 45,801 | +185.0 | +14.0 |
| `pxo_reb` | 53,020 | 3,080 | 224 | 757,135 | -186.5 | -3.1 |
| `pxo_sss` | 111,967 | 6,797 | 3 | 15,028 | +145.5 | -13.1 |
| `pxo_trk` | 65,058 | 4,451 | 1 | 9,842 | +16.4 | -34.0 |

`pxo_reb` misses its unit budget on the two paths from a read request to its ready
(`eq_reb_rd_sc` to `reb_eq_rd_ready` -186.5 ps, `dmrs_reb_rd_sc` to `reb_dmrs_rd_ready`
-66.1 ps), whose half-band compare does not fit the 20% of a path through a unit (known
issues). The whole design (`make synth-pxo_top` on the netlists of that run and the constraints
of commit `ac8495d`, which apply the two-cycle exception to the configuration pins of `pxo_ctl`)
misses by 299.8 ps on 12 endpoints inside `pxo_sss` (known issues), and every other path meets. The worst path of `pxo_mmse` runs from the LDL column's
product register into a Schur product register, and that of `pxo_chest` is the multiply stage
of the occasion correlation. The hold figure of `pxo_trk` is into its RAM macro.

### Layout

`make pnr PNR_UNIT=<unit>` lays out one unit with the OpenROAD flow (see
[syn/README.md](syn/README.md)), and `syn/pnr_check` prints one line per unit and corner from
the reports of one or more layouts. The whole design is too large for the flow on these
machines, so it is signed off unit by unit. The six largest units are synthesized and timed with
`make synth` only and are not laid out, because each is well past the 60,000 cells that already
need about 18 GB in the flow, on a machine of 24 GB: `pxo_sss` (111,967 cells), `pxo_fft`
(169,585), `pxo_eq` (222,152), `pxo_pss` (330,914), `pxo_chest` (762,106) and `pxo_mmse`
(1,238,391). No reduced copy of a unit is laid out in their place. Of the other six units,
`pxo_ctl`, `pxo_reb`, `pxo_trk` and `pxo_ingress` have not been laid out, and `pxo_fram` misses
setup at WC in its layout.

`pxo_dmrs` passes `make pnr` on the current RTL and constraints (RTL of commit `845c430`, which
the later commits leave unchanged for this unit, and the SDC of commit `83dc031`, whose later
changes touch only the configuration ports, which `pxo_dmrs` does not have, the whole-design run
and the clock latency of `pxo_fram`): every net
routed, no DRC violation left by the detailed router, and positive setup, hold, recovery and
removal slack at both corners. Its own clock tree reaches the flops that the inputs reach in
128 to 148 ps at BC and 210 to 242 ps at WC, which holds the SDC's pair of 145 ps and 235 ps.
The run took 3,725 s (62 minutes) on four threads, and the detailed router peaked at 14.4 GB.

| Figure | WC | BC |
|---|---|---|
| Setup slack | +31.8 ps | +588.8 ps |
| Hold slack | +72.2 ps | +22.3 ps |
| Recovery and removal slack of the reset | +941.6 ps and +141.6 ps | +1,007.6 ps and +112.6 ps |
| Insertion delay at the flops that the inputs reach (median) | 223.7 ps | 136.8 ps |

The table gives each step of that run as the worst figure over both corners.

| Step | Instances | Setup slack (ps) | Hold slack (ps) | Step time (s) |
|---|---|---|---|---|
| Floorplan, placement and its repair | 34,885 | -107.0 | +23.9 | 462 |
| Clock tree and hold repair (1,631 hold buffers) | 36,859 | +17.9 | +20.1 | 206 |
| Global route | 36,859 | +4.6 | +23.6 | 303 |
| Detailed route (0 violations after 5 iterations) and final report | 36,859 and fill and tap cells | +31.8 | +22.3 | 1,654 and 1,010 |

The first layout of `pxo_dmrs` on these constraints, on the RTL before the descriptor copy of
`pxo_dmrs_occ` (commit `83dc031`), routed every net but missed setup at WC by 38.6 ps on the
path from `ctl_be_table` into the occasion mask, which the load decoded straight from the
table's entry multiplexer. That path now starts from a copy of the entry taken a cycle earlier.
Two layouts of `pxo_dmrs` on the earlier constraints (30% of the period outside the unit on
every port, 2,713 ps and no clock uncertainty) routed clean and met timing, but failed the
check of the port latency or left 2 DRC violations.

`pxo_fram` was laid out twice on the RTL of commit `599afe3` and the current constraints. Both
runs routed every net with no DRC violation left by the detailed router. The first used the
clock latency pair of an earlier layout (480 ps and 680 ps), while its own tree reached the
flops that the inputs reach in 274 to 307 ps at BC and 467 to 515 ps at WC, so `syn/pnr_check`
failed it on the pair, and its setup (-18.8 ps at WC) and hold (-52.8 ps at BC) misses came from
that pair. The second used the measured medians (290 ps and 492 ps), which its tree held (273 to
302 ps at BC, 467 to 508 ps at WC), and met hold, recovery and removal at both corners, but
missed setup at WC by 31.8 ps on the path from the input `ctl_dp_clear` into the vector index
register of the grid, the unit's worst path before placement too (+96.1 ps). It ran 5,594 s
(93 minutes) on seven threads, and the detailed router peaked at 20.6 GB with nothing else
running. The miss is listed in the known issues, with the second run's figures as its best.

| Figure | WC | BC |
|---|---|---|
| Setup slack | -31.8 ps | +489.5 ps |
| Hold slack | +65.3 ps | +18.0 ps |
| Recovery and removal slack of the reset | +292.1 ps and +320.8 ps | +595.0 ps and +246.7 ps |
| Insertion delay at the flops that the inputs reach (median) | 484.6 ps | 285.2 ps |

The EVM, SINR, search and tracking figures are measured on the bit-true model. The end-to-end
tests of `make test` match that model bit for bit on every LLR and completion record of their
slots, and so do the tracked cases `top_e2e_track` and `top_e2e_track_tdd` (a walking carrier,
10 ppm, FLL loads and holds, DLL slips, the loop's drift and a TDD pattern), which run in
`make test` too. The whole-search tests of `make top-search` compare every search register, the
time of `SEARCH_DONE` and the slot numbers after the alignment with the search model, and run
outside `make test` for their length.

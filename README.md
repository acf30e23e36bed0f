# Dumai-BDM

Dumai-BDM is a multi-carrier MF-TDMA return-link burst demodulator and LDPC decoder for a maritime VSAT hub.
One instance takes a 64 MHz IF slice at 80 MS/s complex, serves up to 8 carriers of 0.25 to 16 Msym/s, detects and demodulates the bursts that its time plan announces, decodes them and writes one record per codeword into the descriptor ring of the burst's VNO.
It is Verilog-2005 for IHP SG13G2 on one 80 MHz clock, which is also the sample clock.

```
 ADC --> ddc ==8 streams==> mf --2-sps stream--> det --symbols--> lre --> hdr --admission--> sch
                                                  ^                  \--> trk --> dmp --LLR words--> sch
                            strobe --> btp --windows                                                |
                                                                          sch <--> ldpc (one codeword at a time)
                                                                          sch --> out --> AXI4 records, irq
                                                                   APB4 --> out --> registers and tables of every unit
```

| Unit | Function |
|---|---|
| dbd_ddc | 8 NCOs and mixers, halfband decimation by 2 to 128 per carrier |
| dbd_mf | one shared Farrow resampler and RRC matched filter (roll-off 0.20, 0.25, 0.35), 2 samples per symbol, 64-entry calendar |
| dbd_btp | burst time plan of 2,048 entries, per-VNO regions with shadow banks swapped at the superframe strobe |
| dbd_det | 8,192-sample buffer, per-carrier window queues, differential UW correlation, Gardner timing, burst phases |
| dbd_lre | Luise-Reggiannini frequency estimate on 8 MAC lanes, data-aided phase estimate, derotator |
| dbd_hdr | Reed-Muller (32,6) header by fast Hadamard transform, distance check, MODCOD and VNO checks |
| dbd_trk | pilot phase tracking with unwrapping, Es/N0 estimate, LLR scale |
| dbd_dmp | max-log demapping of QPSK, 8PSK and 16APSK (4+12), 6-bit LLRs, bit deinterleaver |
| dbd_sch | LLR buffer of 85 pages, admission by quota, deficit round robin over decoder clocks, flush on disable |
| dbd_ldpc | layered offset min-sum decoder, 64 lanes, one circulant per clock, early termination, CRC-16 |
| dbd_out | APB4 registers, statistics, descriptor rings, AXI4 write manager, interrupts, AXI stop and idle |

## Status

This revision is not yet release 1.0. Every feature of the requirements is in the RTL and tested at the top level, every target is measured by the make target named with it, and the known issues hold no data corruption or hang. The block timing of `make synth` was measured on this revision and has no failing path (+0.69 ns). The synthesized netlist of the whole block leaves reset from X with every control output known (`make gl_reset`, this revision) and passes `one_carrier_qpsk` (`make gl_test`, this revision). Not met: the layout checks of `make pnr` (btp, ddc, mf_farrow, mf_rrc, det_regs, det_ctx and dmp_stage meet every check, hdr misses hold by 0.10 ns, out, ldpc and sch miss after two attempts, and the other sub-unit runs did not finish on this revision).

## Features that work today

- The whole path from ADC samples to AXI records, on up to 8 carriers of 0.25 to 16 Msym/s, with records, statistics and window counts bit-exact against the reference model (38 top-level scenarios in `dv/tests.txt`). `dv/top/run_buses.sh` compares every bus between units for one scenario and is not part of `make test`.
- A plan of 1,024 active slots in one superframe (`full_plan`, a known issue below) and the 48-bit timestamp through its wrap (`timestamp_wrap`).
- QPSK, 8PSK and 16APSK demapping and the ten default LDPC codes (rates 1/3 to 5/6, N = 1,536 and 6,144), each with its own min-sum offset in the matrix RAM (per layer, 2 for rate 1/3 and 1 for the others). Every default code appears in the records of the random top-level scenarios.
- Drops counted once each: no detect, plan conflict, carrier disabled, overrun (also after admission), header error, header mismatch, quota, flushed, bus error.
- Per-VNO plan swap at the superframe boundary, ring full, SLVERR with ring halt and restart, reset in mid-traffic, AXI stop and idle, VNO disable with flush and drain, table writes refused while a code is held, capped decoding.
- The nominal preamble position includes each carrier's filter delay (`CAR_FDELAY`), so the search half-width covers timing uncertainty only.
- A superframe marker on a sample dropped by an mf input FIFO overflow moves to the carrier's next accepted sample.
- AXI record writes at line rate: with every channel ready, the W beats of a burst leave on consecutive clocks.
- A checking mode for timing-dependent outcomes: the model gives each burst a set of allowed outcomes, and the run is checked afterwards from logs of the AXI port, interrupts, APB accesses and scheduler buses (records bit-exact, each burst ends once, statistics, quotas, DRR wait bound, refused code writes, AXI stop). Scenarios can run any number of superframes.
- Bus-functional models of the ADC (with gaps in valid), the timing source and the APB4 manager (`dv/common`), next to the AXI memory model.
- A ship-motion channel (Doppler ramp and oscillator phase noise at 14 GHz) in trk unit seeds and top-level scenarios.
- Directed tests of every pair of requests that meet on one register or resource in the same clock (`doc/interface.rst`, "Requests that meet").
- Directed top-level tests of the per-VNO interrupt (`dv/model/dbd_model/scen_irq.py`): each of the 8 lines raised only by its own VNO's record or drop, the line under the mask, W1C clears, and SLVERR with halt and RESTART. A status clear (from 3 clocks before to 3 after, with the bit clear and set before) and a mask write (from 2 before to 2 after, and back from 1 before to 1 after) are swept over the clock in which a record sets RECORD (`irq_clear_sweep`, `irq_mask`), a 'no detect' drop sets DROP (`irq_drop_sweep`) and an injected SLVERR sets BUS_ERROR (`irq_bus_error_sweep`), the two latter with every other line held in every clock of the sweep, one of them high. `quota_exact` predicts every admission of a VNO whose responses are held, with the exact quota drop count and records.

## Layout

- `rtl/` RTL, one folder per unit, file lists `rtl/<unit>.f` and `rtl/dbd_top.f`, shared constants in `rtl/include/`, RAM wrappers and the reset synchronizer in `rtl/common/`.
- `doc/` the specification: `interface.rst` (ports, registers, records), `format.rst` (burst format and codes), `datapath.rst` (fixed-point stages), `microarchitecture.rst` (buses between units), `design_review.rst`, `coverage.rst`, `formal.rst`, `signoff.rst` (gate-level checks).
- `dv/` the reference model (`dv/model`, Python and NumPy), unit testbenches (`dv/unit`), the top-level testbench (`dv/top`), bus-functional models shared by the testbenches (`dv/common`), gate-level testbenches (`dv/gl`), bound checkers (`dv/checkers`), formal wrappers (`dv/formal`), the test list (`dv/tests.txt`), the mutant table (`dv/mutants.tsv`) and test inputs (`dv/tests/cases`, including the default codes written by `scripts/gen_codes.py`).
- `sw/dbd_regs.h` the register header.
- `syn/` synthesis, timing and layout set-up for the stock OpenROAD flow.

## Use

`.ci/run` installs what is missing and runs `make lint elab test coverage formal mutants`. `make test` builds with coverage counters, so the suite runs once and `make coverage` reports on that run.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on `rtl/dbd_top.f`, every unit file list and the top with the RAM wrappers on SRAM macros (`DBD_SRAM_MACROS`, as laid out); any warning fails; waivers only in `rtl/dbd_lint.vlt`, `rtl/dbd_lint_slang.f` and `rtl/dbd_lint_slang_macros.f`, one reason each |
| `make elab` | Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | every line of `dv/tests.txt`: unit and top-level tests, self-checking against the model, assertions on, random initial state, with coverage counters (`COVERAGE=0` leaves them out); the first test of every build starts first, then the top-level runs; held to 2 cores (`taskset -c 0,1`) the unit and model tests took 1,211 CPU seconds and each top-level run about 80 |
| `make coverage` | the line, branch and cover-point counts of the last `make test`, merged into `build/coverage/report.txt` (the tests run again first when the sources changed since); fails on a cover point of the top or of a unit checker without a hit unless `dv/cover_holes.txt` lists it |
| `make formal` | SymbiYosys proofs of the scheduler and output units (`doc/formal.rst`), two tasks at a time, the three longest first; 776 CPU seconds held to 2 cores (`taskset -c 0,1`) |
| `make mutants` | the 30 planted faults of `dv/mutants.tsv`, each applied to a copy and run against its test, one mutant per core at once, those with a proof first, the copies sharing one ccache cache; 1,420 CPU seconds held to 2 cores (`taskset -c 0,1`) |
| `make model` | the frequency target and the decoding loss of the ten default codes on the model; fails on a code that loses more than 0.25 dB or has no bracketed crossing (outside CI, about 35 minutes on 2 workers) |
| `make synth` | Yosys and OpenSTA per unit against the port budgets, each unit also written as an OpenSTA timing model; then the block: every path between units against the unit models, and the whole block linked from the unit netlists, repaired and timed under an address-space limit (`SYNTH_BLOCK_MEM_GB`, 18 GB); refuses a unit netlist older than its sources; slow corner (outside CI, about an hour on 3 jobs; `SYNTH_UNITS=top` redoes the block only, `SYNTH_BLOCK=models` its model step only) |
| `make gl_reset` | the synthesized netlist from unknown state through reset in Icarus with the PDK cell models: control outputs known, handshakes low, ID read back; like `make gl_test`, refuses a netlist whose `sources.md5` from `make synth` does not match the current sources (outside CI, `doc/signoff.rst`; `GL_UNIT=x` puts one unit's netlist in the RTL top; `GL_BUFFERS=0` removes the buffers first, which pass every value unchanged, to halve the memory) |
| `make gl_test` | `one_carrier_qpsk` on the synthesized netlist in Verilator with behavioural cells, checked against the model; fails on a simulator error exit as on a FAIL line (outside CI) |
| `make pnr UNIT=x` | the OpenROAD flow on one unit from `syn/config.mk` and `syn/constraint.sdc` (outside CI) |
| `make pnr_report` | the final figures of every run listed in `LAYOUT_UNITS` of `syn/config.mk` into the table of this README, timed against this revision's constraints; fails on a missing report or figure, on a run made from other sources or flow settings, and, after writing the table, on a router DRC error, an unrouted net or a negative slack (outside CI) |

## Results

Every figure names the target that produced it. The CI targets were run by `.ci/run` on a clean clone of this revision (commit `5837981`, with an empty HOME) on the eight-core machine, beside three layout runs, `make synth` and `make gl_test`: green in 5,218 s, of which the run was stopped for 1,607 s while the block step of `make synth` and `make gl_reset` ran alone, so it took 3,611 s on a shared machine and its stage times below are not CI times. Synthesis, layout and the gate-level checks ran on copies of the same sources on that machine. The commits after the clone change the README and comments and the unit list of the layout report in `syn/config.mk` only.

| Check | Target | Result |
|---|---|---|
| Lint, Verilator `-Wall` and slang `-Weverything` | `make lint` | no unwaived warning on the top level, the 11 unit file lists and the top with SRAM macros (47 s) |
| Elaboration | `make elab` | no latch, loop, undriven or multiply driven net (24 s) |
| Tests | `make test` | all 148 entries of `dv/tests.txt` pass (106 unit and back-end runs with the `meet_*` benches, 38 top-level scenarios, 4 model scripts), none marked known, each failing also on a non-zero simulator or check exit (4,294 s on the shared machine) |
| Line and branch coverage of the RTL | `make coverage` | 98.7% of lines, 97.9% of branches over 144 runs, every exclusion with its reason in `dv/coverage_waivers.txt`; 24 of 24 cover points of the test plan and 21 of 21 unit checker cover points hit, and `dv/cover_holes.txt` lists none |
| Formal | `make formal` | 11 SymbiYosys tasks pass in 318 s on 2 jobs: the dispatch wait bound (2 VNOs) and the record order (2 VNOs, 8 descriptors) by k-induction, codeword exit and pages bounded at 17 clocks, page, dispatch-rule and out record tasks bounded at 14 to 32 clocks, and three reachability tasks fail as they must (`doc/formal.rst`) |
| Mutants | `make mutants` | 30 deliberate faults of `dv/mutants.tsv` on this revision's RTL: 23 killed, M12, M13, M22, M28 and M30 proved equivalent by eqy, M03 and M11 waived with their reasons; a mutant counts as killed only when its test reports FAIL (522 s on the shared machine) |
| Gate level, reset from X, one unit's netlist in the RTL top | `make gl_reset GL_UNIT=x` | pass for each of the 11 unit netlists of the earlier `make synth` run (before DR-44 to DR-48 and the module splits): control outputs known in reset and 64 clocks after (ddc, the largest, 5.6 GB and 15 minutes in Icarus); not run on the unit netlists of this revision |
| Gate level, reset from X, whole block without buffers | `make gl_reset GL_BUFFERS=0` | pass on this revision's `make synth` netlists: control outputs known in reset and for 64 clocks after, ID read back. Buffer removal, Icarus build 214 s and run 153 s, 9.4 minutes in all, peak resident size 12.0 GB under the 16 GB default limit |
| Gate level, `one_carrier_qpsk`, one unit's netlist in the RTL top | `make gl_test GL_UNIT=x` | pass with the hdr and btp netlists of the earlier run, 455 checks each; the other nine units not run (about 40 minutes of Verilator build each on the shared machine); not run on the unit netlists of this revision |
| Gate level, `one_carrier_qpsk`, whole block without buffers (1,098,340 cells, 102 macros) | `make gl_test GL_BUFFERS=0 GL_JOBS=3 GL_MEM_GB=11` | pass on this revision's `make synth` netlists, 455 checks, 8 AXI bursts, 326 APB accesses. The 11 unit libraries and the testbench built in 3,817 s beside the CI and layout runs, and the run took 1,832 s; 94.5 minutes in all with the buffer removal, peak resident size 6.1 GB |

| Requirement target | Target | Measured |
|---|---|---|
| Throughput: 8 carriers at 3 Msym/s, 16APSK rate 3/4, N = 1,536, no drop | `make test` (`top target_throughput`) | 384 of 384 bursts give bit-exact records through the whole block, no drop, 5.09 iterations on average at Es/N0 = 12.5 dB, 15 records failing their CRC as in the model, decoder load 27.9% |
| | `make test` (`backend throughput`) | 112 of 112 records bit-exact on the back-end harness, no drop, 5.73 iterations on average at Es/N0 = 11.0 dB (model 5.71), 542.6 decoder clocks per codeword, decoder load 29.3% |
| Isolation: A at the cap and over capacity, B loses nothing, every 160,000-clock window within 10% of the share | `make test` (`top target_isolation`) | B lost nothing; worst window share A 1.031, B 0.969 over 459 windows with both backlogged (3 disjoint); 134 A records at the cap, each bit-exact to the model; decoder load 98.0% |
| | `make test` (`top target_isolation_no_loss`) | B's 96 records all kept with every CRC passing beside A at 104% of the decoder; 224 A records at the cap, each bit-exact to the model |
| | `make test` (`backend isolation`) | B lost nothing; worst window share A 1.026, B 0.974 over 431 windows with both backlogged |
| Frequency: RMS error within 1.5 dB of the modified Cramer-Rao bound (L0 = 64, Es/N0 = 3 dB, offsets over 0.8 of the range) | `make test` (`dv/model/measure_freq.py`) | 0.94 dB above the bound, on the fixed-point model that the lre unit tests hold bit-exact to the RTL |
| Decoding: at most 0.25 dB from floating-point belief propagation at 1% block error rate | `make model` (`dv/model/measure_ldpc.py`) | met by all 10 default codes with losses of 0.03 to 0.17 dB (table below). With offset 2, rate 1/3 loses 0.10 dB at N = 1,536 and 0.17 dB at N = 6,144, against 0.17 and 0.29 dB with offset 1 (DR-57) |
| Es/N0 estimate: bias within +/-0.25 dB and spread at most 1.25 times the Cramer-Rao bound, 0 to 15 dB, QPSK, 8PSK and 16APSK, N = 1,536 and 6,144, L0 = 32 and 96 | `make test` (`dv/model/measure_esno.py`) | met at all 72 points: bias -0.07 to +0.12 dB; spread 0.93 to 1.23 times the Cramer-Rao bound (200 bursts a point, table below) |

The Es/N0 estimate was measured on the fixed-point lre and trk stages of the model (the block-power estimate of the tracking note), which their unit tests hold bit-exact to the RTL, from an ideal front end (symbol-spaced samples with white Gaussian noise, a random phase and a frequency offset within half of the lre range). Each row covers 0, 3, 6, 9, 12 and 15 dB with 200 bursts at every point, so each spread is known to about 5%. Bursts with a wrongly decoded header are left out and drawn again (2 to 5 at 0 dB with L0 = 32, none elsewhere).

| Modulation | N | L0 | Known symbols | Bias (dB) | Spread / Cramer-Rao bound | Points in the bound |
|---|---|---|---|---|---|---|
| QPSK | 1,536 | 32 | 112 | +0.01 to +0.11 | 1.00 to 1.14 | 6 of 6 |
| QPSK | 1,536 | 96 | 176 | -0.03 to +0.03 | 1.00 to 1.11 | 6 of 6 |
| QPSK | 6,144 | 32 | 256 | -0.06 to +0.05 | 1.06 to 1.23 | 6 of 6 |
| QPSK | 6,144 | 96 | 320 | -0.02 to +0.08 | 1.07 to 1.16 | 6 of 6 |
| 8PSK | 1,536 | 32 | 96 | -0.06 to +0.10 | 1.00 to 1.13 | 6 of 6 |
| 8PSK | 1,536 | 96 | 160 | -0.07 to +0.04 | 0.97 to 1.17 | 6 of 6 |
| 8PSK | 6,144 | 32 | 192 | -0.02 to +0.07 | 1.06 to 1.16 | 6 of 6 |
| 8PSK | 6,144 | 96 | 256 | -0.00 to +0.08 | 1.02 to 1.17 | 6 of 6 |
| 16APSK | 1,536 | 32 | 88 | -0.07 to +0.04 | 1.00 to 1.10 | 6 of 6 |
| 16APSK | 1,536 | 96 | 152 | -0.05 to +0.02 | 1.00 to 1.12 | 6 of 6 |
| 16APSK | 6,144 | 32 | 160 | -0.02 to +0.12 | 1.03 to 1.10 | 6 of 6 |
| 16APSK | 6,144 | 96 | 224 | -0.02 to +0.07 | 0.93 to 1.18 | 6 of 6 |

The decoding loss compares the fixed-point decoder model, which the ldpc unit tests hold bit-exact to the RTL, with floating-point belief propagation at the same cap of 20 iterations, on QPSK and AWGN with the demapper's 6-bit LLRs for the fixed point and exact LLRs for the float. The fixed point uses each code's offset from the matrix RAM (2 for the two rate-1/3 codes, 1 for the others). Each decoder's crossing is bracketed on a 0.05 dB grid with at least 100 block errors above 1% and 50 below, and interpolated in log BLER, so its standard deviation is at most 0.020 dB. The table is from `make model` on commit `ed59400` (the default codes with their offsets), which took 74 minutes on 2 workers on the shared machine. The eight codes with offset 1 have the same figures as before, because their decoder and frames are unchanged.

| Code | Es/N0 fixed (dB) | Es/N0 float (dB) | Loss (dB) | Fixed point, frames/errors at Es/N0 (dB) | Float BP, frames/errors at Es/N0 (dB) |
|---|---|---|---|---|---|
| n1536_r1_3 | -0.27 | -0.37 | 0.10 | 7,900/100 at -0.30, 6,000/53 at -0.25 | 7,500/100 at -0.40, 6,000/50 at -0.35 |
| n1536_r1_2 | 1.82 | 1.77 | 0.05 | 9,200/107 at 1.80, 6,800/52 at 1.85 | 8,000/101 at 1.75, 6,600/50 at 1.80 |
| n1536_r2_3 | 3.84 | 3.79 | 0.05 | 8,700/105 at 3.80, 5,500/51 at 3.85 | 7,000/104 at 3.75, 5,900/51 at 3.80 |
| n1536_r3_4 | 4.84 | 4.81 | 0.03 | 6,400/102 at 4.80, 6,700/58 at 4.85 | 9,200/100 at 4.80, 8,200/52 at 4.85 |
| n1536_r5_6 | 5.98 | 5.90 | 0.08 | 9,100/107 at 5.95, 6,000/52 at 6.00 | 6,900/103 at 5.85, 9,000/88 at 5.90 |
| n6144_r1_3 | -0.59 | -0.76 | 0.17 | 9,200/100 at -0.60, 10,200/50 at -0.55 | 6,200/100 at -0.80, 5,900/51 at -0.75 |
| n6144_r1_2 | 1.52 | 1.37 | 0.15 | 7,600/100 at 1.50, 7,800/51 at 1.55 | 8,300/102 at 1.35, 6,800/52 at 1.40 |
| n6144_r2_3 | 3.56 | 3.43 | 0.13 | 9,400/100 at 3.55, 7,300/50 at 3.60 | 7,900/100 at 3.40, 6,200/50 at 3.45 |
| n6144_r3_4 | 4.48 | 4.43 | 0.05 | 6,500/100 at 4.45, 6,600/51 at 4.50 | 7,400/101 at 4.40, 6,200/50 at 4.45 |
| n6144_r5_6 | 5.62 | 5.55 | 0.08 | 7,900/100 at 5.60, 6,600/51 at 5.65 | 4,800/100 at 5.50, 5,300/51 at 5.55 |

Other measured figures:

| Figure | Target | Measured |
|---|---|---|
| AXI W beats per clock inside bursts, every channel ready | `make test` (`unit out line_rate`) | 1.00 (0.60 before the read-ahead); 0.63 over a run of records |
| lre estimate at L0 = 96, and replay wait under a full symbol stream | `make test` (`unit lre full_stream`) | 580 clocks (budget 600); replay wait at most 193 clocks, queue peak 193 of 256 |
| Random traffic in checking mode, 8 VNOs and 8 carriers, 23 superframes with a reset, three carrier disables with a burst in flight and crowded headers | `COVERAGE=0 scripts/run_top.sh random_north_sea` and `random_monsoon` | 190 and 185 bursts, 144 and 130 bit-exact records, every other burst ends in an allowed drop. Drops in the phase after the reset: no detect 5 and 9, carrier disabled 1 and 1, overrun 5 and 6, header error 10 and 15, header mismatch 8 and 6, quota 6 and 3, bus error 1 and 1, none flushed or in plan conflict. 3 bursts per run end by a carrier disable (2 of them with END ABORT), 3 and 4 bursts overrun after admission. Longest decoder wait 749 and 60 clocks |
| Random traffic with a crowded header in every superframe and carrier disables two superframes apart | `make test` (`top random_gale`, `top random_squall`) | 195 and 188 bursts, 145 and 125 bit-exact records, every other burst ends in an allowed drop (6 and 7 overruns after admission, 1 and 2 flushed). Longest decoder wait 271 and 133 clocks. These two seeds found DR-54 and DR-55 |

Worst slack at the slow corner (1.08 V, 125 C) after synthesis, port buffering and electrical repair, without wires, from `make synth` on this revision (3 jobs, with the units in two calls, `SYNTH_UNITS="ddc det mf hdr btp trk ldpc dmp"` and then `"lre sch out"` after the last RTL change, then the block with `SYNTH_UNITS=top`). Every unit was synthesized from this revision's sources (`make synth` refuses a unit netlist older than its sources). A unit is timed against its port budgets (30% of the period on each side). The block was timed in two ways, both on this revision:

- The whole block, linked from the unit netlists, with every path between units through the top-level wiring. This step ran alone on the machine (the layout runs and a CI run were stopped for its duration) under the 18 GB limit of `SYNTH_BLOCK_MEM_GB`, took 16.5 minutes and peaked at 12.8 GB resident. Its column gives the worst path ending in each unit, and its worst path is det's `u_samp.win_word` into `fill_word` with +0.69 ns, with no failing endpoint.
- Every path between units against the OpenSTA timing models of the eleven unit netlists (the model step of `make synth`, also run alone by `SYNTH_BLOCK=models`). The worst path between units is hdr's `hdr_code_pend` into ldpc with +3.65 ns.

Hold is timed before clock-tree synthesis and hold repair, so SRAM data-input hold times show as negative. The register copies for fan-out were not reviewed against these figures.

| Unit | Cells | SRAM macros | Std-cell area (mm2) | SRAM area (mm2) | Setup, unit (ns) | Setup in the whole block (ns) | Hold (ns) |
|---|---|---|---|---|---|---|---|
| ddc | 667,192 | 0 | 7.85 | 0 | +4.17 | +5.06 | +0.24 |
| mf | 308,194 | 0 | 3.70 | 0 | +3.98 | +4.00 | +0.24 |
| btp | 18,847 | 1 | 0.31 | 0.49 | +2.60 | +2.60 | -0.78 |
| det | 413,411 | 3 | 4.87 | 1.25 | +0.69 | +0.69 | -0.81 |
| lre | 193,207 | 2 | 2.35 | 0.19 | +1.01 | +0.93 | -0.73 |
| hdr | 25,311 | 1 | 0.43 | 0.10 | +3.48 | +5.82 | -0.76 |
| trk | 234,987 | 2 | 2.92 | 0.53 | +2.01 | +4.24 | -0.59 |
| dmp | 151,138 | 0 | 1.68 | 0 | +3.17 | +4.65 | +0.24 |
| sch | 95,172 | 12 | 1.38 | 3.53 | +1.51 | +2.73 | -0.79 |
| ldpc | 160,951 | 74 | 1.99 | 5.39 | +1.57 | +1.57 | -0.76 |
| out | 123,628 | 7 | 1.65 | 0.67 | +2.69 | +2.60 | -0.76 |
| block | 2,407,887 | 102 | 29.22 | 12.15 | | +0.69, no failing endpoint | -0.81 |

Between units, against the unit models: setup +3.65 ns, hold -0.58 ns before hold repair (`u_out/cfg_wdata` into btp). The unit times of `make synth` on this machine, beside three layout runs, were 27 minutes of Yosys for ddc and under 9 for every other unit, and the block took 16.5 minutes.

### Place and route

Every unit goes through the stock OpenROAD flow with `make pnr UNIT=x`, from `syn/config.mk` and `syn/constraint.sdc` (slow and fast corners, 80 MHz, separate minimum and maximum delays on every port). A unit under 40,000 cells runs whole. A larger unit runs at a reduced size or as its sub-units, set only in `syn/config.mk` (the `DBD_LAYOUT_` macros of the include files and the `LAYOUT_LIST_` lines), so the RTL default stays full size. A sub-unit run gives its ports the unit port budgets, which is pessimistic where a flop inside the unit drives the port.

The port budgets are measured from the clock at one flop of the design (`-reference_pin`), because the flop at the other end of a port sits on the same balanced clock tree. Measured from the clock port, as in the runs before this revision, every input needed the depth of the tree as hold delay (4,949 hold endpoints in sch), and that delay then ate the setup budget of paths from an input to an output.

| Unit | Layout runs | Why they represent the full size |
|---|---|---|
| hdr, btp | whole unit | under 40,000 cells |
| ddc | `ddc`, the whole unit with 1 of its 8 slots and 1 of its 7 halfband stages | The 8 slots are identical, and the slot keeps its mixer, its halfband engine at full width and a stage with its tap store and lane copies. The 7-way stage read select becomes 1-way, and the ADC bus and strobe reach 1 mixer instead of 8, so their full-size timing is from `make synth`. |
| mf | `mf_ctl` (calendar, input FIFOs, Farrow phase, sample history, stage tags, output counts) at full size; `mf_farrow`, one Farrow component; `mf_rrc`, 2 carriers and 9 taps | `dbd_mf` holds only connections. `mf_ctl` is 37,665 cells and runs whole, because at fewer carriers its 3-bit carrier index could point past the per-carrier arrays. The I and Q Farrow components are identical. Each RRC product and delay-line lane is the full-size one and the first adder group of 5 is complete, and the line RAMs take the low bit of the carrier number (`MF_INDEX_W`). |
| det | `det_taps` (the correlator's tap array, 15 of 95 taps), `det_metric`, `det_acq`, `det_regs`, `det_sym`, `det_samp`, `det_ctx`, `det_gardner`, `det_buf`, `det_winq` at full size, and `det_interp` (on-time point only) | The unit top holds only instances and wires. Every tap is the same delay pair, term select and adder input, and both adder levels keep their groups of 4. At 15 taps the final sum adds 1 group instead of 6, and the leaving-tap select of the power window has 16 inputs instead of 96, so their full-size timing is from `make synth`. The correlator's own pipeline control (input register, valid, last and offset delays, output register) is in no run and is timed by `make synth` only. The interpolator's mid-point is the same circuit as its on-time point. |
| lre | `lre_buf` (preamble buffers, replay, forward queue and its two macros) at 32 of 96 entries; `lre_corr` at 4 of 8 lanes; `lre_ctrl`, `lre_weigh`, `lre_phase`, `lre_derot` at full size | The engine is four modules joined by a wrapper (124,046 cells as one design). The preamble buffers are flop arrays (96,454 cells at full depth); at 32 entries the address width, the queue macros and the control are full size, so the full-depth read select is timed by `make synth`. The buffers take the low 5 bits of their 7-bit addresses, so no address points past them. The 8 lanes are identical, and the operand broadcast reaches 4 of them instead of 8. |
| trk | `trk_store` (symbol store and its two macros, preamble statistics, burst-end register), `trk_est`, `trk_rot`, `trk_wr`, and the reader as `trk_rd_sched`, `trk_rd_burst`, `trk_rd_hdr`, `trk_rd_req`, all at full size | The shared CORDICs and multipliers are the bulk and have no size of their own. The reader is 59,518 cells, so it runs as its four modules. Its queue stage `trk_rd_sched` is 41,180 cells, nearly all per-carrier queue flops, and runs at full size, because at fewer carriers its 3-bit carrier index could point past the queues. |
| dmp | `dmp_stage`, `dmp_proj`, `dmp_metric`, `dmp_demap`, the four modules of the unit, each at full size | Every path between the four modules starts and ends at a flop, so each run times all of its own paths. |
| sch | 32 of the 128 descriptors | The LLR buffer (6 macros), its port, the page search, admission and the scheduler of 8 VNOs are full size. The per-descriptor arrays shrink and the descriptor search has 5 levels instead of 7, so its full-size timing is from `make synth`. The per-descriptor arrays and RAMs take the low 5 bits of a descriptor number. |
| ldpc | 8 of the 64 lanes | Each lane and its control copy per 4 lanes are the full-size ones, every RAM keeps its depth, and the matrix RAM, prefetch, issue and controller are full size. The rotators have 3 of their 6 levels and the CRC takes 8 bits per clock, so their full-size timing is from `make synth`. |
| out | 2 VNOs and 2 carriers | Each VNO's ring, queue, builder context, counters and interrupt are the full-size ones, and the APB slave, record builder and store (7 macros) and AXI manager are full size. The round robin and read selects serve 2 entries instead of 8. The per-VNO and per-carrier arrays take the low bit of a VNO or carrier number, a register of a VNO or carrier past the count reads as zero, and the round robins wrap at the count. |

`make pnr_report` reads the final reports of each finished run into the table below (`make pnr_report PNR_UNITS="a b"` rewrites only those rows and keeps the others): router DRC from the detailed router, unrouted nets from the database, and the worst slack per corner by OpenSTA on the extracted parasitics, against this revision's `syn/constraint.sdc`. A run counts only if it was made from this revision's sources of the modules it holds and from the same flow settings, so a stale run fails the report.

<!-- pnr table begin -->
| Unit | Size | Cells | Std-cell area (mm2) | Router DRC | Unrouted nets | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) |
|---|---|---|---|---|---|---|---|---|---|
| hdr | full | 30570 | 0.501 | 0 | 0 | 1.058 | -0.101 | 5.574 | -0.056 |
| btp | full | 21168 | 0.345 | 0 | 0 | 0.461 | 0.111 | 5.268 | 0.154 |
| ddc | NCAR=1 DDC_NSTAGE=1 | 32294 | 0.436 | 0 | 0 | 2.740 | 0.312 | 6.245 | 0.155 |
| mf_farrow | full | 12306 | 0.152 | 0 | 0 | 1.782 | 0.307 | 5.883 | 0.159 |
| mf_rrc | NCAR=2 MF_RRC_TAPS=9 | 28016 | 0.371 | 0 | 0 | 3.381 | 0.293 | 6.750 | 0.161 |
| det_regs | full | 5632 | 0.104 | 0 | 0 | 3.739 | 0.391 | 4.560 | 0.164 |
| det_ctx | full | 19500 | 0.351 | 0 | 0 | 1.341 | 0.324 | 5.707 | 0.135 |
| dmp_stage | full | 31492 | 0.548 | 0 | 0 | 2.212 | 0.282 | 6.052 | 0.142 |
<!-- pnr table end -->

The table was written by `make pnr_report` on copies of this revision. hdr and btp were laid out on the revision before, which has the same sources for these two units. Their run folders are not on this machine, so their rows are kept as written then. The other rows were laid out on this revision with `make pnr` at two or three threads, three runs at a time, beside synthesis, gate-level and CI runs at a higher priority. btp, ddc, mf_farrow, mf_rrc, det_regs, det_ctx and dmp_stage meet every check of `make pnr`. det_sym (the symbol ring, about 600 cells and one 1024 x 32 two-port macro) stopped in clock-tree synthesis like out: its hold repair met 427 endpoints under the margin (worst -0.49 ns, on the macro's data inputs) and stopped at the flow's buffer limit after 270 buffers, with the worst hold slack at +0.07 ns. In both runs the limit came at about a fifth of the instance count, so a small design around a macro whose data inputs need 0.65 ns of hold reaches it first, and the flow has no variable that raises it. hdr is routed with no DRC violation and meets setup, but three SRAM input pins of its soft-bit RAM (`u_soft_ram`, a 256 x 32 two-port macro) miss hold after detailed routing: `A_ADDR[5]` by 0.10 ns at the slow corner and `B_DIN[15]` and `B_DIN[7]` by up to 0.04 ns, against a macro hold time of 0.65 ns. The flow repairs hold with a 0.2 ns margin after global routing, on estimated wires, and has no repair after detailed routing. This was the third attempt at hdr (the first missed one hold path by 0.01 ns), so the miss is listed in the known issues with this figure.

out ran at 2 VNOs and 2 carriers with the platform's 40 um macro halo and a 30% core utilization, now a legal design after the index changes of this revision. It stopped in clock-tree synthesis: the hold repair found 6,746 endpoints under the 0.2 ns margin (worst -0.41 ns, on the data inputs of the record store macros), and stopped at the flow's limit on inserted buffers after 7,438 hold buffers, with the worst hold slack at +0.10 ns and no setup violation. Its earlier run, on the revision before and at 30 um halos, stopped in global routing with congestion around its 7 macros (GRT-0116, 1,114 overflow), +0.23 ns after clock-tree synthesis.

Every detailed route starts from thousands of Metal2 spacing and short violations in its first iteration (6,310 for mf_farrow, 14,306 for dmp_stage and 16,765 for ddc in this revision's runs) from global routes that use Metal2 and Metal3 almost alone, and clears them in four to six iterations. Keeping 30% of Metal2 and 20% of the upper layers free in global routing (`syn/fastroute.tcl`) moved almost no wire onto Metal4 and Metal5. The cause was not found.

## Known issues

- Layout: the release checks of `make pnr` are not met. btp and ddc (1 slot, 1 stage) meet every check as whole units, and of the sub-unit runs mf_farrow, mf_rrc, det_regs, det_ctx and dmp_stage do. Misses after two or more attempts, with their best figures: hdr misses hold by 0.10 ns (slow) and 0.06 ns (fast) on three input pins of its 256 x 32 two-port SRAM after detailed routing (third attempt), which needs a hold repair after detailed routing or a wider hold margin for that macro, neither run; out (2 VNOs, 2 carriers) stopped in clock-tree synthesis at the flow's limit on hold buffers, with hold at +0.10 ns against the 0.2 ns margin and no setup violation, and in its earlier run in global routing with congestion around its 7 macros, +0.23 ns after clock-tree synthesis; ldpc (8 lanes, of the sources before DR-57) has +0.61 ns after clock-tree synthesis, its global routing having stopped with GRT-0183 in the reroute after repair; sch (32 descriptors) has +0.01 ns after clock-tree synthesis, its second run having stopped in global routing with congestion around its 12 macros (551 overflow). Both sch runs were of the revision before, whose 32-descriptor build was not a legal design, and sch has no run with the legal RTL or the wide macro halo of `syn/config.mk`. Not run to the end on this revision: mf_ctl (still routing when this revision was written), det (of its 11 runs det_regs and det_ctx meet every check, det_sym stopped in clock-tree synthesis at the flow's hold-buffer limit with hold at +0.07 ns against the 0.2 ns margin, det_gardner and det_winq were still running, and det_taps, det_metric, det_acq, det_samp, det_buf and det_interp were not started), lre (6 runs), trk (8 runs) and dmp_proj, dmp_metric and dmp_demap.
- Gate level: both checks ran on the whole-block netlist without its buffers, which pass every value unchanged in a zero-delay run. The buffered block (2,407,887 cells) was not run, because it would need about 19 GB in Icarus. Neither check was run on the unit netlists of this revision one unit at a time. `scripts/gl_test.sh` judges the run by its PASS and FAIL lines, the simulator's exit status and the testbench watchdog, and has no time limit of its own.
- The per-layer min-sum offset of ldpc (DR-57) has not been through `make synth`, `make gl_reset`, `make gl_test` or `make pnr UNIT=ldpc`, so the ldpc figures of the synthesis, gate-level and layout tables are of the sources before it. It adds 60 flops (the offset field in the prefetch queue and the issue tags, and a 3-bit copy per lane group), and the offset subtract before the check RAM write takes a 3-bit operand instead of a constant. `make lint` and `make elab` pass on it.
- Timing: the full-size timing of the parts that the layout runs shrink (ddc stage select, det final sum and leaving-tap select, lre buffer read select, ldpc rotators and CRC, sch descriptor search) rests on `make synth`. Hold is timed before hold repair in `make synth`, so the SRAM data inputs show as negative there.
- lre keeps its four preamble buffers (96 x 34 bits each) in flops, 96,454 cells in the flow's synthesis, where SRAM macros would take less area. `dbd_lre_weigh` assumes 8 lanes, so the lane-count layout knob is valid only for the `lre_corr` run.
- The register copies for fan-out (always blocks under `(* keep *)`) have not been reviewed against the block-level timing, so copies that the block does not need are still in the RTL, and synthesis may merge copies that have the same data, enable and reset (DR-52).
- Area: ddc keeps 35,840 bits of halfband stage data in flops, because each output reads 11 taps of a stage at once (reasons in the datapath note), the statistics are 128 flop counters, several units replicate control registers for fan-out, and the block-power Es/N0 estimate added about 48,000 cells of wide products to trk, where the block-power sum rides the CORDIC tag through stages that only the header estimate needs.
- Within the 24 Msym/s aggregate, B cannot both fill half the decoder and pass every CRC while A is over capacity at the cap, so isolation is measured in two scenarios. In `target_isolation` most of B's codewords run to its cap and fail their CRC by design; `target_isolation_no_loss` has every B record pass.
- At 0.95 of the estimator range the frequency estimate wraps to the other end of the range in 29 of 6,000 trials (0.5%) at Es/N0 = 3 dB, which dominates the RMS error there (17.5 dB above the bound; 2.7 dB without the wrapped bursts). This is a property of the estimator, not of its widths.
- Formal: the out release (order, producer index, no release past a bad record) is checked in simulation only, because the first release lies at clock 24 of the reduced out build, beyond what a bounded run reaches in time. The codeword exit proof is bounded at 17 clocks, which covers the first record to leave, and the dispatch wait bound is proved at 2 VNOs. The reduced sizes come from a copy of the shared include file with four values changed.
- The random scenarios check timing-dependent outcomes with some margins: quota refusals are judged against page polls every 256 clocks per VNO, the decoder wait is measured only while a VNO is surely eligible, and MODCOD rewrites are kept 9,000 clocks from headers of their entry. A carrier enabled again carries no slot for the rest of the phase, because its new epoch starts in a clock that the APB timing of the testbench decides, which the model does not know. The model gives the overruns after admission as possible, not sure, and `random_north_sea` sits exactly at the minimum of 3 that its check requires, so a small timing change in the design could fail it.
- The Gardner loop has no spare clock (13 of 14 clocks from issue to ring write) under the scheduling rule alone. The sample window holds a carrier to 4 loop symbols in flight, where the ring read would allow 6, and the det checker bounds it at 4. The interpolator's sum of four products, the CORDIC micro-rotations, the ldpc running minimum and the sch DRR deficit each stay in one clock (reasons in the datapath note).
- Test gaps: `target_throughput` does not require the records to pass their CRC. The top-level interrupt sweeps (`irq_clear_sweep`, `irq_mask`, `irq_drop_sweep`, `irq_bus_error_sweep`) find the clock in which RECORD, DROP or BUS_ERROR sets from the `irq` port, so they rest on the specified one-clock delay from status to line. DROP is swept on 'no detect' drops only, whose clock `irq_drop_sweep` takes from the stimulus (windows 7,040 clocks apart, so the front end meets each in the same phase), not on the other drop reasons; the DROP that the 'bus error' drop sets in `irq_bus_error_sweep` is masked and left out of its comparison. At the eta of every scenario (0x4000) the model itself detects about a quarter of noise-only windows, as the det note states for inputs below 128 LSB.
- Test weaknesses found by reading the testbenches and scripts and not fixed: `target_isolation_no_loss` checks only B's losses, because its window-share check needs no window by design; a number field of the top-level vector files that starts with hex digits and then holds other characters (`12g4`) is read as far as the digits.
- The `meet_*` benches use a few internal signals of out, sch and btp to place a request in the exact clock, so a rename there breaks their build.
- The burst Es/N0 estimate meets its bounds with little spread margin where the pilot blocks are many. Every block takes its own phase, so the noise term keeps n - k of the n degrees of freedom of the known symbols, and the spread is about sqrt(n / (n - k)) times the Cramer-Rao bound at high Es/N0 and more at 0 dB. The worst point of `dv/model/measure_esno.py` is QPSK at N = 6,144 and L0 = 32 at 0 dB, 0.58 dB against the limit of 0.59 dB (1.23 times the bound), and each spread is known to about 5% at 200 bursts. The ship-motion unit seeds, which the bound does not cover, report a bias of -0.04 dB and a spread of 0.38 dB (`heave_and_roll`, 3 to 20 dB) and +0.01 dB and 0.79 dB (`pilot_wrap`, -1 to 5 dB) over 28 bursts each.
- Verilator accepts signals named `unused*` without a waiver line (its default `--unused-regexp`).
- CI time on two cores: `.ci/run` on a clean clone of the revision before the build changes below, held to two cores (`taskset -c 0,1`, with layout runs on the other six), took 6,626 s, or 110 minutes: lint 44 s, elab 42 s, test 4,009 s, coverage 9 s, formal 527 s and mutants 1,994 s. Since then the unit benches are built with `--output-split-cfuncs 200` (gcc had spent 250 CPU seconds on one function of the RAM wrapper bench), builds compile through ccache where it is installed, `make mutants` runs one mutant per core, and `make test` and `make formal` start their longest work first. Measured held to two cores (`taskset -c 0,1`), before and after these changes, in CPU seconds: `make mutants` 2,376 before and 1,420 after (builds 1,572 and 703, test runs 34 and 34, proofs about 730 and 650 process seconds), with the same 30 results; the 107 unit and model lines of `dv/tests.txt` under `make test` (run from a copy of the list without the top-level lines) 1,988 and 1,211, of which the 17 unit coverage builds 1,618 and 832 and the RAM wrapper bench build 261 and 44, with byte-identical coverage data from all 103 unit runs. The top-level runs are not changed by this: 14 of them took 1,301 CPU seconds with the top build (191) before the change, about 80 each. `make formal` took 776 CPU seconds; its longest task (`dbd_sch_order order`, 247 s) used to start ninth of ten, and from the measured task times the new order ends after 397 s on two workers instead of 483 s (computed, not timed). These runs shared the two cores with other builds, so their wall times (mutants 1,755 s after, 6,588 s before) are not CI times. `.ci/run` on the revision before took 1,565 s on eight cores beside one layout run (lint 30 s, elab 23 s, test 873 s, coverage 4 s, formal 266 s, mutants 368 s). On this revision it ran beside three layout runs, `make synth` and `make gl_test` (3,611 s of running time), so no CI time was measured, and it was not timed on two cores. `make test` as a whole took 5,131 CPU seconds held to two cores after these changes (wall time shared, so not a CI time), so with 1,420 for mutants and 776 for formal two cores would need at least about an hour (computed, not timed).

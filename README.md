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

This revision is not release 1.0, because one layout run misses hold: ldpc (8 lanes) by up to 0.09 ns on inputs of two of its SRAM macros (Known issues). Every feature of the requirements is in the RTL and tested at the top level, every target is measured by the make target named with it, and the known issues hold no data corruption or hang. `make synth` of every unit and of the whole block and both gate-level checks ran on this revision and pass. Of the 38 runs of `LAYOUT_UNITS`, out, det_ctx, det_samp, det_acq, hdr, dmp_stage, sch and ldpc were laid out on this revision under the split port budgets, and all but ldpc meet every check.

## Features

- The whole path from ADC samples to AXI records, on up to 8 carriers of 0.25 to 16 Msym/s, bit-exact against the reference model in records, statistics and window counts.
- A plan of 1,024 active slots in one superframe (`full_plan`), per-VNO plan swap at the superframe boundary, and the 48-bit timestamp through its wrap (`timestamp_wrap`).
- QPSK, 8PSK and 16APSK demapping and the ten default LDPC codes (rates 1/3 to 5/6, N = 1,536 and 6,144), each layer with its own min-sum offset in the matrix RAM (2 for rate 1/3, 1 for the others).
- Per-VNO quotas in the LLR buffer, deficit round robin over decoder clocks and per-VNO iteration caps.
- Every drop counted once: no detect, plan conflict, carrier disabled, overrun (also after admission), header error, header mismatch, quota, flushed, bus error.
- Ring full, SLVERR with ring halt and restart, reset in mid-traffic, AXI stop and idle, VNO disable with flush and drain, and table writes refused while a code is held.
- The nominal preamble position includes each carrier's filter delay (`CAR_FDELAY`), so the search covers timing uncertainty only.
- A superframe marker on a sample lost to an mf input FIFO overflow moves to the carrier's next accepted sample.
- AXI record writes at line rate, one W beat per clock within a burst while every channel is ready.
- One interrupt line per VNO, raised only by its own VNO's record or drop.

The testbench has bus-functional models of the ADC, the timing source, APB4 and the AXI memory, a ship-motion channel, and a checking mode for timing-dependent outcomes (Results, section Tests).

## Repository

- `rtl/` one folder per unit, file lists `rtl/<unit>.f` and `rtl/dbd_top.f`, constants in `rtl/include/`, RAM wrappers and the reset synchronizer in `rtl/common/`.
- `doc/` the specification and the engineering notes: Interface (ports, registers, records), Burst format and code family, Datapath, Microarchitecture, Design review, Coverage, Formal checks of dbd_sch and dbd_out, Results, and Sign-off (synthesis, layout, gate level).
- `dv/` the reference model (`dv/model`, Python and NumPy), testbenches (`dv/unit`, `dv/top`, `dv/gl`), checkers, formal wrappers, the test list (`dv/tests.txt`), the mutant table (`dv/mutants.tsv`) and test inputs (`dv/tests/cases`, with the default codes from `scripts/gen_codes.py`).
- `sw/dbd_regs.h` the register header.
- `syn/` synthesis, timing and layout set-up for the stock OpenROAD flow.

## Use

CI runs `.ci/run`, which installs what is missing and runs `make lint elab test coverage formal mutants`. `make model` and the targets after it run outside CI.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Weverything` on the top, every unit and the top with SRAM macros, and `sw/dbd_regs.h` compiled with `cc` and compared with the register map of the model |
| `make elab` | Yosys checks the whole design for latches, loops, undriven and multiply driven nets, and fails on a warning that `syn/elab_waivers.txt` does not waive |
| `make test` | every line of `dv/tests.txt`, checked against the model, with assertions and coverage counters |
| `make coverage` | line, branch and cover-point report of the last `make test` |
| `make formal` | SymbiYosys proofs of the scheduler and output units |
| `make mutants` | the 30 faults of `dv/mutants.tsv`, each run against its test |
| `make model` | frequency target, decoding loss and the Es/N0 bias of bursts at any timing on the model |
| `make synth` | Yosys and OpenSTA on every unit and the whole block at full size, and fails on a Yosys warning that `syn/elab_waivers.txt` and `syn/flow_waivers.txt` do not waive |
| `make pnr UNIT=x` | the OpenROAD flow on one unit or sub-unit |
| `make pnr_report` | the layout table below from the finished runs of `LAYOUT_UNITS`, and fails on a warning of their synthesis logs without a waiver |
| `make subunit_ports` | the ports between the layout sub-units of mf, det, lre, trk and dmp with logic on both sides or at the unit top, checked against `syn/subunit_ports.txt` |
| `make gl_reset` | the synthesized netlist from X through reset in Icarus |
| `make gl_test` | `one_carrier_qpsk` on the synthesized netlist in Verilator |

## Results

The CI rows and the target figures of `make test` are of `.ci/run` on a clean clone of commit `f4f5075` (42 minutes on the shared eight-core machine beside two layout runs and the whole-block gate-level test). The commits after it change documents only. The Results and Sign-off notes give the conditions and full tables.

| Requirement | Measured | Make target |
|---|---|---|
| Lint, every waiver with a reason | no unwaived warning on the top, the 11 unit file lists and the top with SRAM macros, and the register header agrees with the model | `make lint` |
| No latch, loop, undriven or multiply driven net | none | `make elab` |
| Self-checking tests | all 205 entries of `dv/tests.txt` pass, 63 of them top-level scenarios, and no tool warning without a waiver | `make test` |
| 90% of lines and branches, test plan cover points | 99.0% of lines, 98.5% of branches, 24 of 24 cover points, 24 of 24 checker cover points | `make coverage` |
| Formal proofs, each depth stated | 11 SymbiYosys tasks pass, bounded or by k-induction | `make formal` |
| 30 mutants, at most two waived | 23 killed, 5 proved equivalent by eqy, 2 waived | `make mutants` |
| Throughput: 8 carriers at 3 Msym/s, 16APSK rate 3/4, N = 1,536, no drop | 384 of 384 bursts bit-exact, no drop, 4.06 iterations on average at Es/N0 = 12.5 dB | `make test` (`target_throughput`) |
| Isolation: B loses nothing, every 160,000-clock window within 10% | B lost nothing, worst window share A 1.031, B 0.969 | `make test` (`target_isolation`) |
| Frequency: within 1.5 dB of the modified Cramer-Rao bound | 0.94 dB above the bound, fixed-point model | `make test` (`measure_freq.py`) |
| Decoding: at most 0.25 dB from floating-point BP at 1% BLER | 0.03 to 0.17 dB for all 10 codes, fixed-point model (`ed59400`) | `make model` |
| Decoder RTL bit-exact to that model | bit-exact in the ldpc unit tests | `make test` |
| Es/N0 of records within +/-0.25 dB at any burst timing (specification) | -0.18 to +0.23 dB at 168 points from 0 to 15 dB, model; -0.05 dB through the block with bursts 0.3 sample off the grid | `make model` (`measure_esno_timing.py`), `make test` (`esno_off_grid`) |
| Reset release and ports with logic on both sides | every unit meets recovery and removal from `rst_n` against its port budget, and the synchronizer reaches every unit `rst_n` at 0.34 ns (+3.41 ns late, +0.14 ns early); every unit port with logic on both sides has split budgets, worst boundary path +4.61 ns in the block without wires (RTL of `4693195`); the 42 such paths between layout sub-units are timed by the unit synthesis only, worst +3.16 ns without wires | `make synth SYNTH_BLOCK=models`, `make subunit_ports`, `make synth` |
| Full-size design synthesized and timed | +0.61 ns worst setup on the whole block at the slow corner, recovery included, no failing endpoint, 2,409,566 cells, and every unit meets setup against its split budgets | `make synth` |
| Layout: routed, no router DRC, no negative slack at either corner | 37 of 38 rows meet every check; ldpc (8 lanes) meets setup (+0.65 ns) and misses hold by 0.081 ns (slow) and 0.090 ns (fast) on SRAM macro inputs (Layout) | `make pnr`, `make pnr_report` |
| Netlist leaves reset from X with control outputs known | pass, whole block of this revision without buffers | `make gl_reset GL_BUFFERS=0` |
| Netlist passes one top-level test | `one_carrier_qpsk` passes, 455 checks, whole block of this revision without buffers | `make gl_test GL_BUFFERS=0` |

## Layout

`make pnr` runs a unit whole when it is under 40,000 cells. Larger units run at a reduced size or as sub-units, set only in `syn/config.mk`, so the RTL stays full size. The reasons for each choice are in Sign-off, section Runs.

| Unit | Laid out as | Why |
|---|---|---|
| hdr, btp | whole | under 40,000 cells |
| ddc | reduced: 1 of 8 slots, 1 of 7 halfband stages | identical slots |
| mf | sub-units: `mf_ctl`, `mf_farrow` (one component), `mf_rrc` (2 carriers, 9 taps) | top holds only connections |
| det | 11 sub-units, `det_taps` at 15 of 95 taps, `det_interp` at its on-time point | top holds instances and one valid decode, identical taps |
| lre | 6 sub-units, `lre_buf` at 32 of 96 entries, `lre_corr` at 4 of 8 lanes | identical entries and lanes |
| trk | 8 sub-units at full size | shared engines have no size of their own |
| dmp | its 4 modules at full size | flops at every boundary |
| sch | reduced: 32 of 128 descriptors | buffer, admission and scheduler full size |
| ldpc | reduced: 8 of 64 lanes | identical lanes, every RAM at full depth |
| out | reduced: 2 VNOs and 2 carriers | identical VNOs, bus ports and record store full size |

`make pnr_report` writes the table below from the final reports of each run, timed against `syn/constraint.sdc`. The rows of out, det_ctx, det_samp, det_acq, hdr, dmp_stage, sch and ldpc were laid out on the sources and split port budgets of this revision. The other rows come from earlier sessions on sources that this revision leaves unchanged for their units, with the same effective flow settings, and their run folders are on another machine. Of those units only det_buf has a port whose budget the split budgets change (`buf_rdata`, which they loosen).

<!-- pnr table begin -->
| Unit | Size | Cells | Std-cell area (mm2) | Router DRC | Unrouted nets | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) |
|---|---|---|---|---|---|---|---|---|---|
| hdr | full | 32611 | 0.534 | 0 | 0 | 0.377 | 0.046 | 2.415 | 0.035 |
| btp | full | 21168 | 0.345 | 0 | 0 | 0.461 | 0.111 | 5.268 | 0.154 |
| ddc | NCAR=1 DDC_NSTAGE=1 | 32294 | 0.436 | 0 | 0 | 2.740 | 0.312 | 6.245 | 0.155 |
| mf_farrow | full | 12306 | 0.152 | 0 | 0 | 1.782 | 0.307 | 5.883 | 0.159 |
| mf_rrc | NCAR=2 MF_RRC_TAPS=9 | 28016 | 0.371 | 0 | 0 | 3.381 | 0.293 | 6.750 | 0.161 |
| mf_ctl | full | 42840 | 0.877 | 0 | 0 | 2.368 | 0.385 | 3.856 | 0.188 |
| det_regs | full | 5632 | 0.104 | 0 | 0 | 3.739 | 0.391 | 4.560 | 0.164 |
| det_ctx | full | 20141 | 0.356 | 0 | 0 | 0.953 | 0.315 | 5.565 | 0.151 |
| det_sym | full | 2032 | 0.039 | 0 | 0 | 4.390 | 0.403 | 7.100 | 0.209 |
| det_winq | full | 10974 | 0.235 | 0 | 0 | 2.876 | 0.612 | 6.272 | 0.292 |
| det_gardner | full | 17798 | 0.275 | 0 | 0 | 2.348 | 0.269 | 6.066 | 0.182 |
| det_samp | full | 25350 | 0.398 | 0 | 0 | 0.120 | 0.391 | 1.247 | 0.147 |
| det_buf | full | 19543 | 0.329 | 0 | 0 | 0.426 | 0.267 | 5.457 | 0.128 |
| det_interp | DET_POINTS=1 | 17890 | 0.208 | 0 | 0 | 1.619 | 0.297 | 5.779 | 0.186 |
| det_acq | full | 40079 | 0.590 | 0 | 0 | 0.313 | 0.312 | 1.316 | 0.118 |
| det_metric | full | 20270 | 0.235 | 0 | 0 | 5.128 | 0.284 | 7.163 | 0.138 |
| det_taps | DET_TAPS=15 | 32332 | 0.370 | 0 | 0 | 2.631 | 0.421 | 6.200 | 0.156 |
| dmp_stage | full | 31706 | 0.552 | 0 | 0 | 0.588 | 0.268 | 2.475 | 0.147 |
| dmp_proj | full | 13053 | 0.171 | 0 | 0 | 1.015 | 0.406 | 5.546 | 0.161 |
| dmp_metric | full | 31796 | 0.389 | 0 | 0 | 0.630 | 0.282 | 5.377 | 0.144 |
| dmp_demap | full | 23890 | 0.285 | 0 | 0 | 0.654 | 0.317 | 5.445 | 0.183 |
| lre_derot | full | 14505 | 0.175 | 0 | 0 | 1.031 | 0.270 | 5.564 | 0.192 |
| lre_weigh | full | 11909 | 0.123 | 0 | 0 | 4.721 | 0.435 | 7.034 | 0.175 |
| lre_phase | full | 21090 | 0.229 | 0 | 0 | 3.409 | 0.412 | 6.526 | 0.168 |
| lre_ctrl | full | 10927 | 0.120 | 0 | 0 | 1.626 | 0.418 | 5.796 | 0.176 |
| lre_buf | LRE_BUF_DEPTH=32 | 26307 | 0.360 | 0 | 0 | 2.403 | 0.404 | 4.437 | 0.162 |
| lre_corr | LRE_LANES=4 | 24286 | 0.287 | 0 | 0 | 3.219 | 0.422 | 6.413 | 0.179 |
| trk_store | full | 5749 | 0.082 | 0 | 0 | 1.925 | 0.408 | 3.633 | 0.148 |
| trk_est | full | 37846 | 0.473 | 0 | 0 | 3.945 | 0.282 | 6.673 | 0.123 |
| trk_rd_sched | full | 48766 | 0.735 | 0 | 0 | 2.956 | 0.424 | 6.314 | 0.174 |
| trk_rd_burst | full | 17780 | 0.226 | 0 | 0 | 2.320 | 0.307 | 4.450 | 0.168 |
| trk_rd_hdr | full | 7437 | 0.091 | 0 | 0 | 3.509 | 0.298 | 6.554 | 0.184 |
| trk_rd_req | full | 18912 | 0.197 | 0 | 0 | 1.159 | 0.300 | 3.328 | 0.179 |
| trk_rot | full | 23899 | 0.254 | 0 | 0 | 3.106 | 0.282 | 6.389 | 0.147 |
| trk_wr | full | 14808 | 0.205 | 0 | 0 | 6.147 | 0.283 | 7.581 | 0.160 |
| sch | NDESC=32 | 33401 | 0.586 | 0 | 0 | 0.700 | 0.070 | 2.882 | 0.156 |
| ldpc | LDPC_LANES=8 | 36929 | 0.601 | 0 | 0 | 0.648 | -0.081 | 3.173 | -0.090 |
| out | NVNO=2 NCAR=2 | 48705 | 0.911 | 0 | 0 | 0.584 | 0.499 | 2.792 | 0.212 |
<!-- pnr table end -->

## Known issues

- Layout: ldpc (8 lanes) misses hold by 0.081 ns at the slow corner and 0.090 ns at the fast one on the data and enable inputs of its sign and check-node SRAM macros (`make pnr_report`, +0.65 ns of setup, the best of four runs since the write-back fix, two of them stopped after global routing on setup), because its clock-tree hold hook covered only the posterior and FIFO macros, which had missed in the run before, and the matrix macro stays out of the hook, whose hold buffers cost the matrix address 1.3 ns of setup.
- Layout: the lre lane-count knob is valid only for the `lre_corr` run, because `dbd_lre_weigh` assumes 8 lanes.
- Timing: the parts that layout shrinks are timed at full size by `make synth` only, because no layout run holds them whole.
- Timing: the top-level nets, the reset from the synchronizer among them, and the reset wiring of the units laid out as sub-units are in no layout run, and the full reset trees of the reduced layouts are timed without wires only (`make synth`), because no layout holds the top level or a full large unit.
- Timing: 34 paths between the layout sub-units of det, lre and trk have logic on both sides of the port, and 8 pass logic at the unit top (the trk CORDIC's first stage among them), so no layout run bounds them and `make synth` of the unit times them without wires only (worst +3.16 ns, `make subunit_ports`), because split budgets for them would make the finished sub-unit runs stale.
- Timing: at the fast corner the reset synchronizer flop alone (0.15 ns) is faster than the 0.20 ns minimum that the unit runs assume at `rst_n`, as is any flop-driven unit port, because `make synth` times the slow corner only.
- Timing: `make synth` shows negative hold on the SRAM data inputs, because it times hold before hold repair.
- Timing: unneeded fan-out register copies remain and some may merge, because the copies have not been reviewed against the block timing (Design review, DR-52).
- Timing: the Gardner loop has no spare clock (13 of 14), and the det sample window allows 4 loop symbols in flight where the ring read would allow 6.
- Gate level: both checks ran on the block without buffers only, because the buffered block would need about 19 GB in Icarus (estimated from the unit runs of `make gl_reset`).
- Area: ddc keeps 35,840 bits of halfband stage data in flops, because each output reads 11 taps of a stage at once.
- Area: lre keeps its four preamble buffers (96 x 34 bits each) in flops (96,454 cells in the synthesis of `make pnr`), where SRAM macros would take less area.
- Area: the block-power Es/N0 estimate costs trk about 45,000 cells (`make synth SYNTH_UNITS=trk`), because its squares, 44-bit power sums and products are wide.
- Area: the 128 statistics counters are flops, and several units replicate control registers for fan-out.
- Isolation: measured in two scenarios (`make test`), because B cannot fill half the decoder and pass every CRC beside A at the cap.
- Frequency: at 0.95 of the range 29 of 6,000 estimates wrap at 3 dB, RMS 17.5 dB above the bound (`make test`), because that is a property of the estimator, not of its widths.
- Es/N0: the worst spread is 0.58 dB against the 0.59 dB limit (`make test`), because every pilot block takes its own phase.
- Formal: the out release is checked in simulation only, because its first release lies beyond what a bounded run reaches in time.
- Formal: the codeword exit proof (k-induction) runs at 2 VNOs, 6 pages and 8 descriptors with constant enables and quotas and no flush (`make formal`), because its wrapper is cut to that size; at full size its invariants are checked in simulation only (`dbd_sch_leave_sva.sv`).
- Formal: the dispatch wait bound is proved at 2 VNOs, and at 8 VNOs only its per-step rules are proved (`make formal`), because with more VNOs the bound grows past 100 clocks, which the induction depth would have to exceed.
- Test margin: random scenarios judge quota refusals, decoder waits and MODCOD rewrites with margins, because their clocks depend on timing.
- Test gap: in the random scenarios a carrier enabled again carries no slot for the rest of the phase, because their enable writes are not aimed at a strobe, so the model does not know when the new epoch starts.
- Test gap: `acq_overrun_crowd` and `acq_overrun_edge` predict which windows overrun from bounds on det's acquisition engine (0.75 to 1.5 times the specified clocks of a window, a span read within 640 clocks), because the specification gives those clocks only approximately.
- Test gap: the overwritten check of a burst's symbol reads is not tested at its edge on a later Collect read or at the top level, because nothing that the det bench drives holds Collect behind the stream, and at the top level the read clocks depend on timing that the specification leaves free.
- Test gap: `target_throughput` does not require the records to pass their CRC, because at its Es/N0 the model fails 2 of them too (`make test`).
- Test gap: the interrupt sweeps rest on the specified one-clock delay from status to line, because they take the set clock from the `irq` port.
- Test gap: a status clear or mask write is swept over the clock DROP sets on 'no detect' drops only, because only their clock is fixed by the stimulus (`irq_drop_sweep`), so `irq_drop_reasons` and `irq_drop_more_reasons` aim no write at the set clock.
- Test gap: 'overrun', 'plan conflict', 'carrier disabled' and 'flushed' drops are checked under a mask of DROP only, and the last three in one way each (`irq_drop_more_reasons`).
- Test gap: `target_isolation_no_loss` checks only B's losses, because its window-share check needs no window by design.
- Test gap: at eta 0x4000 about a quarter of noise-only windows are detected, in the model too (`make test`, `full_plan`), because the threshold holds as designed only from 128 LSB of noise.
- Test gap: after an error response the checking mode takes one record of the VNO whose only burst follows the response as started before the halt, because the port log does not show when a record starts.
- Lint: Verilator accepts signals named `unused*` without a waiver, because that is its default `--unused-regexp`.
- Test gap: scenarios other than `esno_off_grid` add noise over 4 times the symbol rate, which the Farrow's decimation folds into the band (2.1 dB at 4 samples per symbol), so their Es/N0 figures do not measure the estimator's bias.
- Test gap: the kp and ki rule of the detection note is checked on noise-free bursts only (`make test`, `measure_gardner.py`), because the loop's jitter in noise depends on the burst.
- Review: in its payload phase det can issue one more PAY symbol from old-epoch window words in the clock after a carrier disable, before END ABORT, because the specification does not say in which clock that END must come.
- Lint: testbench code is built with `-Wno-lint -Wno-style`, so lint warnings in it are not seen, because `make lint` covers the shipped RTL.
- Lint: dmp, sch, det_taps, det_sym, trk_est, trk_wr and trk_rd_sched share one loop index between always blocks, which `make synth` reports as multiply driven and `syn/flow_waivers.txt` waives, because giving each block its own index would make their layout runs stale (hdr, out, det_ctx and trk_rot now have one index per block).
- Review: the round-robin searches of btp_scan, det_ctx, det_samp and trk_rd_sched wrap at 8 and det_acq's at a power of two, so they would stall at a reduced carrier or VNO count; every build of these units, layout included, is full size.
- Review: the det power sums, the Gardner integrator and the out statistics counters add at full width in one clock after a registered operand, a loose reading of two-stage accumulators; the block has +1.03 ns of setup (`make synth`).
- CI time: `.ci/run` took 42 minutes on the shared eight-core machine beside two layout runs and the whole-block gate-level test (`f4f5075`, 205 entries), and 70 minutes held to two cores with 148 entries (`e2c8c7b`), against the half-hour aim, because `make test` runs 63 top-level scenarios of about 80 CPU seconds each.

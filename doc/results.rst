Results
=======

Every figure below names the make target that measured it.
The CI figures, and the throughput and isolation figures, are of commit ``f4f5075`` (section CI run), whose RTL, testbenches, model and scripts are those of this revision. The other requirement targets were measured on the sources of commit ``5837981`` unless a row names another revision, and their scenarios pass unchanged in that CI run.
Between ``5837981`` and ``e2c8c7b`` (section CI time), trk fetches its estimate sums at the CORDIC output with every trk seed bit-exact, ldpc takes a min-sum offset per layer with the eight codes that keep offset 1 decoding as before (DR-57), and the random scenarios aim headers to force overruns after admission.
Where this note says "the revision before", it means the revision before the one of commit ``5837981``.
Synthesis, layout and the gate-level checks have their own note (Sign-off).

CI run
------

``.ci/run`` installs what is missing and runs ``make lint elab test coverage formal mutants``.
We ran it on a clean clone of commit ``f4f5075``, with an empty HOME and an empty ccache cache, on the eight-core machine beside two layout runs and the whole-block gate-level test, so cores, memory and disk were shared.
It was green in 2,517 s, or 42 minutes.
The commits after ``f4f5075`` change documents only.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Check
     - Target
     - Result
   * - Lint, Verilator ``-Wall`` and slang ``-Weverything``
     - ``make lint``
     - No unwaived warning on the top level, the 11 unit file lists and the top with SRAM macros, and ``sw/dbd_regs.h`` compiles and agrees with the register map of the model (39 s).
   * - Elaboration
     - ``make elab``
     - No latch, loop, undriven or multiply driven net, and no Yosys warning that ``syn/elab_waivers.txt`` does not waive (17 s).
   * - Tests
     - ``make test``
     - All 205 entries of ``dv/tests.txt`` pass (137 unit and back-end runs with the ``meet_*`` benches, 63 top-level scenarios, 5 model scripts), none marked known, and no build, run or model warning (1,990 s).
   * - Line and branch coverage of the RTL
     - ``make coverage``
     - 99.0% of lines (8,250 of 8,330) and 98.5% of branches (4,000 of 4,062), every exclusion with its reason in ``dv/coverage_waivers.txt``. 24 of 24 cover points of the test plan and 24 of 24 unit checker cover points are hit (5 s).
   * - Formal
     - ``make formal``
     - 11 SymbiYosys tasks pass (221 s). The dispatch wait bound (2 VNOs), the record order (2 VNOs, 8 descriptors) and the codeword exit with its page counts (2 VNOs, 6 pages, 8 descriptors) are proved by k-induction, the page, dispatch-rule and out record tasks are bounded at 14 to 32 clocks, and three reachability tasks fail as they must (Formal checks of dbd_sch and dbd_out).
   * - Mutants
     - ``make mutants``
     - 30 deliberate faults of ``dv/mutants.tsv``: 23 killed, M12, M13, M22, M28 and M30 proved equivalent by eqy, and M03 and M11 waived with their reasons. A mutant counts as killed only when its test reports FAIL (244 s).

On commit ``994cd34`` the same run beside three layout runs was green in 2,820 s with 203 entries, on commit ``82672c7`` beside three layout runs was green in 2,460 s with 192 entries, on commit ``d93f0db`` beside three layout runs was green in 2,114 s with 178 entries, on commit ``a7d84e1`` beside three layout runs and the whole-block gate-level test was green in 2,635 s with 173 entries, on commit ``815d522`` beside three layout runs and a ``make synth`` run was green in 2,001 s with 170 entries, on commit ``f5c78e8`` beside three layout runs and the whole-block gate-level test was green in 5,525 s with 157 entries, and on ``e2c8c7b``, held to two cores, in 4,226 s with 148 entries.

The coverage note (Coverage, section Results) gives a per-unit table from an earlier run, which predates these figures.

Targets
-------

The requirement targets are measured by ``make test``, except the decoding loss, which ``make model`` measures outside CI.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Requirement target
     - Target
     - Measured
   * - Throughput: 8 carriers at 3 Msym/s, 16APSK rate 3/4, N = 1,536, no drop
     - ``make test`` (``top target_throughput``)
     - 384 of 384 bursts give bit-exact records through the whole block, no drop, 4.06 iterations on average at Es/N0 = 12.5 dB, 2 records failing their CRC as in the model, decoder load 23.7%.
   * -
     - ``make test`` (``backend throughput``)
     - 112 of 112 records bit-exact on the back-end harness, no drop, 5.73 iterations on average at Es/N0 = 11.0 dB (model 5.71), 542.6 decoder clocks per codeword, decoder load 29.3%.
   * - Isolation: A at the cap and over capacity, B loses nothing, every 160,000-clock window within 10% of the share
     - ``make test`` (``top target_isolation``)
     - B lost nothing. Worst window share A 1.031, B 0.969 over 460 windows with both backlogged (3 disjoint). 134 A records at the cap, each bit-exact to the model. Decoder load 98.0%.
   * -
     - ``make test`` (``top target_isolation_no_loss``)
     - B's 96 records all kept with every CRC passing beside A at 104% of the decoder. 222 A records at the cap, each bit-exact to the model.
   * -
     - ``make test`` (``backend isolation``)
     - B lost nothing. Worst window share A 1.026, B 0.974 over 431 windows with both backlogged.
   * - Frequency: RMS error within 1.5 dB of the modified Cramer-Rao bound (L0 = 64, Es/N0 = 3 dB, offsets over 0.8 of the range)
     - ``make test`` (``dv/model/measure_freq.py``)
     - 0.94 dB above the bound, on the fixed-point model that the lre unit tests hold bit-exact to the RTL.
   * - Decoding: at most 0.25 dB from floating-point belief propagation at 1% block error rate
     - ``make model`` (``dv/model/measure_ldpc.py``)
     - Met by all 10 default codes, with losses of 0.03 to 0.17 dB (section Decoding loss).
   * - Es/N0 estimate (specification): bias within +/-0.25 dB and spread at most 1.25 times the Cramer-Rao bound, 0 to 15 dB, QPSK, 8PSK and 16APSK, N = 1,536 and 6,144, L0 = 32 and 96
     - ``make test`` (``dv/model/measure_esno.py``)
     - Met at all 72 points: bias -0.07 to +0.12 dB, spread 0.93 to 1.23 times the Cramer-Rao bound (200 bursts a point, section Es/N0 estimate).
   * -
     - ``make model`` (``dv/model/measure_esno_timing.py``)
     - Bias met at all 168 points through ddc, mf and det with bursts 0 to 0.5 sample off the sample grid: -0.18 to +0.23 dB (N = 1,536, 100 bursts a point, section Bursts off the sample grid).
   * -
     - ``make test`` (``top esno_off_grid``)
     - 40 records bit-exact, bias -0.05 dB at 15 dB with every burst 0.28 to 0.34 sample off the grid.

Isolation is measured in two scenarios.
Within the 24 Msym/s aggregate, B cannot both fill half the decoder and pass every CRC while A is over capacity at the cap.
In ``target_isolation`` most of B's codewords therefore run to B's cap and fail their CRC by design, and ``target_isolation_no_loss`` has every B record pass.
``target_isolation_no_loss`` checks only B's losses, because its window-share check needs no window by design.

``target_throughput`` does not require the records to pass their CRC.

At 0.95 of the estimator range the frequency estimate wraps to the other end of the range in 29 of 6,000 trials (0.5%) at Es/N0 = 3 dB (``make test``, ``dv/model/measure_freq.py``).
The wrapped bursts dominate the RMS error there, which is 17.5 dB above the bound, and 2.7 dB without them.
This is a property of the estimator, not of its widths.

Es/N0 estimate
--------------

The Es/N0 estimate was measured by ``make test`` (``dv/model/measure_esno.py``) on the fixed-point lre and trk stages of the model (the block-power estimate of the tracking note), which their unit tests hold bit-exact to the RTL.
The input comes from an ideal front end: symbol-spaced samples with white Gaussian noise, a random phase and a frequency offset within half of the lre range.
Each row covers 0, 3, 6, 9, 12 and 15 dB with 200 bursts at every point, so each spread is known to about 5%.
Bursts with a wrongly decoded header are left out and drawn again (2 to 5 at 0 dB with L0 = 32, none elsewhere).

.. list-table::
   :header-rows: 1

   * - Modulation
     - N
     - L0
     - Known symbols
     - Bias (dB)
     - Spread / Cramer-Rao bound
     - Points in the bound
   * - QPSK
     - 1,536
     - 32
     - 112
     - +0.01 to +0.11
     - 1.00 to 1.14
     - 6 of 6
   * - QPSK
     - 1,536
     - 96
     - 176
     - -0.03 to +0.03
     - 1.00 to 1.11
     - 6 of 6
   * - QPSK
     - 6,144
     - 32
     - 256
     - -0.06 to +0.05
     - 1.06 to 1.23
     - 6 of 6
   * - QPSK
     - 6,144
     - 96
     - 320
     - -0.02 to +0.08
     - 1.07 to 1.16
     - 6 of 6
   * - 8PSK
     - 1,536
     - 32
     - 96
     - -0.06 to +0.10
     - 1.00 to 1.13
     - 6 of 6
   * - 8PSK
     - 1,536
     - 96
     - 160
     - -0.07 to +0.04
     - 0.97 to 1.17
     - 6 of 6
   * - 8PSK
     - 6,144
     - 32
     - 192
     - -0.02 to +0.07
     - 1.06 to 1.16
     - 6 of 6
   * - 8PSK
     - 6,144
     - 96
     - 256
     - -0.00 to +0.08
     - 1.02 to 1.17
     - 6 of 6
   * - 16APSK
     - 1,536
     - 32
     - 88
     - -0.07 to +0.04
     - 1.00 to 1.10
     - 6 of 6
   * - 16APSK
     - 1,536
     - 96
     - 152
     - -0.05 to +0.02
     - 1.00 to 1.12
     - 6 of 6
   * - 16APSK
     - 6,144
     - 32
     - 160
     - -0.02 to +0.12
     - 1.03 to 1.10
     - 6 of 6
   * - 16APSK
     - 6,144
     - 96
     - 224
     - -0.02 to +0.07
     - 0.93 to 1.18
     - 6 of 6

The estimate meets its bounds with little spread margin where the pilot blocks are many.
Every block takes its own phase, so the noise term keeps n - k of the n degrees of freedom of the known symbols, and the spread is about sqrt(n / (n - k)) times the Cramer-Rao bound at high Es/N0 and more at 0 dB.
The worst point is QPSK at N = 6,144 and L0 = 32 at 0 dB, 0.58 dB against the limit of 0.59 dB (1.23 times the bound).

The ship-motion unit seeds of trk (``make test``, ``unit trk heave_and_roll`` and ``unit trk pilot_wrap``), which the bound does not cover, report over 28 bursts each:

.. list-table::
   :header-rows: 1

   * - Seed
     - Es/N0
     - Bias (dB)
     - Spread (dB)
   * - ``heave_and_roll``
     - 3 to 20 dB
     - -0.04
     - 0.38
   * - ``pilot_wrap``
     - -1 to 5 dB
     - +0.01
     - 0.79

Bursts off the sample grid
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ideal front end above takes every symbol at its centre, so it cannot show how det times the preamble.
``make model`` (``dv/model/measure_esno_timing.py``) therefore sends each burst through the model's channel, ddc, mf, det, lre and trk, on one carrier at 10 Msym/s with the three roll-offs drawn at random.
The bursts are QPSK rate 1/2, 8PSK rate 2/3 and 16APSK rate 3/4 (ring ratio 2.5 to 3.2) of N = 1,536, with L0 = 32 and 96 and frequency offsets within a quarter of the lre range.
Each burst is placed a set offset before or after the matched filter's sample grid, or anywhere over the sample.
The noise is white over 1.25 times the symbol rate, which leaves the Es/N0 at the matched filter output within 0.02 dB of the channel's.
Wider noise is folded into the band by the Farrow's decimation, which costs 2.1 dB on this carrier at 4 times the symbol rate.
The timing error is the timing field against the true preamble start, with the sign of the offset, so a negative error lies toward the grid.

The run on commit ``eedc827`` (the peak fraction table of the detection note) took 753 s on 2 workers with 100 bursts a point and passed.
The det of the commit before it, which took the parabola fraction as the offset, was run at 10 and 15 dB with 60 bursts a point and failed 17 of 42 and 29 of 42 points.
The bias at 15 dB, over the three modulations:

.. list-table::
   :header-rows: 1

   * - Offset (sample)
     - Parabola, L0 = 32
     - Parabola, L0 = 96
     - Table, L0 = 32
     - Table, L0 = 96
     - Timing error, parabola
     - Timing error, table
   * - 0
     - -0.01 to +0.09
     - +0.07 to +0.11
     - +0.03 to +0.06
     - +0.02 to +0.09
     - -0.005 to +0.002
     - -0.012 to +0.002
   * - 0.1
     - -0.14 to -0.05
     - -0.19 to -0.07
     - +0.00 to +0.05
     - +0.03 to +0.09
     - -0.064 to -0.057
     - -0.005 to +0.005
   * - 0.2
     - -0.63 to -0.51
     - -0.81 to -0.64
     - -0.07 to +0.05
     - -0.05 to +0.01
     - -0.119 to -0.114
     - -0.008 to +0.002
   * - 0.3
     - -1.01 to -0.70
     - -1.20 to -1.00
     - -0.08 to -0.00
     - -0.07 to +0.01
     - -0.150 to -0.141
     - -0.004 to +0.004
   * - 0.4
     - -0.90 to -0.81
     - -1.18 to -1.03
     - -0.16 to -0.08
     - -0.13 to -0.07
     - -0.140 to -0.133
     - -0.003 to +0.001
   * - 0.5
     - -0.47 to -0.40
     - -0.30 to -0.13
     - -0.18 to -0.12
     - -0.16 to -0.06
     - -0.013 to +0.014
     - -0.003 to +0.003
   * - Uniform
     - -0.58 to -0.46
     - -0.79 to -0.51
     - -0.06 to -0.01
     - -0.11 to -0.05
     - -0.104 to -0.082
     - -0.005 to +0.002

With the table, the bias lies within -0.06 to +0.23 dB at 0 dB, -0.11 to +0.11 dB at 5 dB and -0.18 to +0.14 dB at 10 dB.
Over all modulations, offsets and both L0 of the same run, the worst mean error of the timing field is 0.071 sample at 0 dB, 0.027 at 5 dB, 0.011 at 10 dB and 0.012 at 15 dB, and its worst rms error 0.540, 0.125, 0.067 and 0.042 sample (L0 = 32 in each case), which meets the timing bound of the detection note from 5 dB up.
The remaining loss at 0.4 and 0.5 sample comes from the cubic interpolator, whose error between the samples of a 2-sample-per-symbol signal limits a noiseless burst to about 30 dB.
At 0 dB, det finds no peak above its threshold in 13 to 68 bursts for every 100 estimated, most at 0.4 and 0.5 sample, and those bursts are drawn again.
The ``esno_off_grid`` scenario holds two such carriers, with 20 bursts each at 15 dB, 0.28 to 0.34 sample off the grid.
Its records read -0.05 dB on average (+0.13 dB with L0 = 32 and -0.23 dB with L0 = 96), against -0.87 dB with the parabola fraction.

Decoding loss
-------------

``make model`` (``dv/model/measure_ldpc.py``) compares the fixed-point decoder model, which the ldpc unit tests hold bit-exact to the RTL, with floating-point belief propagation at the same cap of 20 iterations.
Both run on QPSK and AWGN, with the demapper's 6-bit LLRs for the fixed point and exact LLRs for the float.
The fixed point takes each layer's min-sum offset from the code's matrix words, which is 2 for the two rate-1/3 codes and 1 for the others.
Each decoder's crossing of 1% block error rate is bracketed on a 0.05 dB grid with at least 100 block errors above 1% and 50 below, and interpolated in log BLER, so its standard deviation is at most 0.020 dB.
The run on commit ``ed59400`` (the decoder and codes of this revision) took 4,465 s on 2 workers beside three layout runs and passed, with the frequency target.
The target fails on a code that loses more than 0.25 dB or has no bracketed crossing.

.. list-table::
   :header-rows: 1

   * - Code
     - Es/N0 fixed (dB)
     - Es/N0 float (dB)
     - Loss (dB)
     - Fixed point, frames/errors at Es/N0 (dB)
     - Float BP, frames/errors at Es/N0 (dB)
   * - n1536_r1_3
     - -0.27
     - -0.37
     - 0.10
     - 7,900/100 at -0.30, 6,000/53 at -0.25
     - 7,500/100 at -0.40, 6,000/50 at -0.35
   * - n1536_r1_2
     - 1.82
     - 1.77
     - 0.05
     - 9,200/107 at 1.80, 6,800/52 at 1.85
     - 8,000/101 at 1.75, 6,600/50 at 1.80
   * - n1536_r2_3
     - 3.84
     - 3.79
     - 0.05
     - 8,700/105 at 3.80, 5,500/51 at 3.85
     - 7,000/104 at 3.75, 5,900/51 at 3.80
   * - n1536_r3_4
     - 4.84
     - 4.81
     - 0.03
     - 6,400/102 at 4.80, 6,700/58 at 4.85
     - 9,200/100 at 4.80, 8,200/52 at 4.85
   * - n1536_r5_6
     - 5.98
     - 5.90
     - 0.08
     - 9,100/107 at 5.95, 6,000/52 at 6.00
     - 6,900/103 at 5.85, 9,000/88 at 5.90
   * - n6144_r1_3
     - -0.59
     - -0.76
     - 0.17
     - 9,200/100 at -0.60, 10,200/50 at -0.55
     - 6,200/100 at -0.80, 5,900/51 at -0.75
   * - n6144_r1_2
     - 1.52
     - 1.37
     - 0.15
     - 7,600/100 at 1.50, 7,800/51 at 1.55
     - 8,300/102 at 1.35, 6,800/52 at 1.40
   * - n6144_r2_3
     - 3.56
     - 3.43
     - 0.13
     - 9,400/100 at 3.55, 7,300/50 at 3.60
     - 7,900/100 at 3.40, 6,200/50 at 3.45
   * - n6144_r3_4
     - 4.48
     - 4.43
     - 0.05
     - 6,500/100 at 4.45, 6,600/51 at 4.50
     - 7,400/101 at 4.40, 6,200/50 at 4.45
   * - n6144_r5_6
     - 5.62
     - 5.55
     - 0.08
     - 7,900/100 at 5.60, 6,600/51 at 5.65
     - 4,800/100 at 5.50, 5,300/51 at 5.55

With the offset of 1 for every code, rate 1/3 lost 0.17 dB at N = 1,536 and 0.29 dB at N = 6,144, and ``make model`` failed on the latter.
Floating-point belief propagation on the demapper's 6-bit LLRs decodes that code as well as on exact LLRs, so the loss was in the offset min-sum update at the low check degree of rate 1/3, not in the LLR widths.
An offset of 2 at that check degree gives 0.10 and 0.17 dB (DR-57, and the decoder section of the datapath note for the experiments).
The eight codes that keep the offset of 1 decode the same frames with the same results as before.

Other figures
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Figure
     - Target
     - Measured
   * - AXI W beats per clock inside bursts, every channel ready
     - ``make test`` (``unit out line_rate``)
     - 1.00 (0.60 before the read-ahead), 0.63 over a run of records.
   * - lre estimate at L0 = 96, and replay wait under a full symbol stream
     - ``make test`` (``unit lre full_stream``)
     - 581 clocks (budget 600). Replay wait at most 193 clocks, queue peak 193 of 256.
   * - Random traffic in checking mode, 8 VNOs and 8 carriers, 23 superframes with a reset, three carrier disables with a burst in flight and crowded headers
     - ``COVERAGE=0 scripts/run_top.sh random_north_sea`` and ``random_monsoon``
     - 212 and 185 bursts, 140 and 120 bit-exact records, and every other burst ends in an allowed drop. Drops in the phase after the reset: no detect 9 and 4, carrier disabled 1 and 1, overrun 21 and 18, header error 15 and 17, header mismatch 11 and 9, quota 3 and 4, flushed 1 and 0, bus error 1 and 1, none in plan conflict. 3 bursts per run end by a carrier disable (2 of them with END ABORT), and 19 and 16 bursts overrun after admission. Longest decoder wait 746 and 89 clocks. The figures are of the aimed headers below, on the RTL of ``5837981``.
   * - Random traffic with a crowded header in every superframe and carrier disables two superframes apart
     - ``make test`` (``top random_gale``, ``top random_squall``)
     - 211 and 188 bursts, 148 and 122 bit-exact records, and every other burst ends in an allowed drop (16 and 15 overruns after admission, 1 and 0 flushed). Longest decoder wait 745 and 10 clocks. These two seeds found DR-54 and DR-55 (Design review), before their headers were aimed.

Tests
-----

``dv/tests.txt`` has 205 entries: 137 unit lines (97 seeds of the unit benches, 38 same-clock tests of the ``meet_*`` benches and 2 back-end runs), 63 top-level scenarios and 5 model scripts.

The top-level testbench compares records, statistics and window counts bit-exact with the reference model in all 63 top-level scenarios, except the outcomes that a scenario leaves to the checking mode or checks by register reads (``car_ctrl_rewrite_in_flight`` reads the drop counters of its VNO 1).
Every default code appears in the records of the random top-level scenarios.
``dv/top/run_buses.sh`` compares every bus between units for one scenario and is not part of ``make test``.

Bus-functional models of the ADC (with gaps in valid), the timing source and the APB4 manager (``dv/common``) sit next to the AXI memory model.
Unit benches share their clock and watchdog, case selection, port signals, configuration access, vector line helpers and RAM address pickers through include files in the same folder (``*.svh``).
A ship-motion channel (Doppler ramp and oscillator phase noise at 14 GHz) runs in trk unit seeds and top-level scenarios.

Timing-dependent outcomes are checked in a checking mode.
The model gives each burst a set of allowed outcomes, and the run is checked afterwards from logs of the AXI port, interrupts, APB accesses and scheduler buses.
The check covers bit-exact records, the single end of each burst, statistics, quotas, the DRR wait bound, refused code writes and AXI stop.
A record cut short by an error response of its VNO, with at most the burst being built addressed after that response, is checked as a 'bus error' record on the words it has.
After an error response, the one later record of the VNO that can have started before the halt is checked as a 'bus error' record whatever its own responses, so it must not be counted as written nor advance ``RING_PROD``. Any other record of the VNO written before the next RESTART fails the check.
Scenarios can run any number of superframes.

Directed top-level tests of the per-VNO interrupt (``dv/model/dbd_model/scen_irq.py``) cover the following:

* Each of the 8 lines is raised only by its own VNO's record or drop, the line follows the mask, W1C clears it, and SLVERR gives halt and RESTART.
* A status clear (from 3 clocks before to 3 after, with the bit clear and set before) and a mask write (from 2 before to 2 after, and back from 1 before to 1 after) are swept over the clock in which a record sets RECORD (``irq_clear_sweep``, ``irq_mask``).
* The same sweeps run over the clock in which a 'no detect' drop sets DROP (``irq_drop_sweep``) and an injected SLVERR sets BUS_ERROR (``irq_bus_error_sweep``). In both, every other line is held in every clock of the sweep, one of them high.
* ``irq_drop_reasons`` raises DROP by 'overrun', 'header error', 'header mismatch' and 'quota' drops, each on its own VNO while every other line is held in every clock, one of them high. Each reason runs once under a mask of DROP and, except 'overrun', once under a mask without it. Once the counter reads the drop, the status reads DROP in the next access, and the other way round under the second mask. Status writes of the other bits leave the line high, mask writes move it and a write of one to DROP clears it. No write is aimed at the clock of the set.
* ``irq_drop_more_reasons`` runs the same checks under a mask of DROP for one 'carrier disabled', one 'plan conflict' and one 'flushed' drop, each the only window outcome of its VNO. The first is a window planned 2,000 clocks after its carrier was disabled, the second a window that starts 8 symbols after a detected burst of another VNO on a 2 Msym/s carrier, and the third a long codeword whose VNO is disabled during its payload. The counter and the status read 0 once the other lines are held, and after the clear the nine drop counters of the VNO read that one drop. A copy of the scenario with eleven wrong expectations per drop (among them the own line held, DROP clear after the counter, the line high after the clear and the counter at 2) failed on each of the 33.
* ``quota_exact`` predicts every admission of a VNO whose responses are held, with the exact quota drop count and records.

Three top-level scenarios test the timing fixes of this revision in det, lre and trk (``dv/model/dbd_model/scen_queue.py``), and the CI run above includes them:

* ``acq_overrun_crowd``: seven 2 Msym/s carriers with W = 31 put one L0 = 96 window each into det's acquisition engine at once, three times, while the 16 Msym/s carrier 7 (W = 31, region of 240 words against a span of 80) has an empty pacer window taken first and two windows over one span (VNO 7 with a burst, VNO 6 empty) waiting behind the crowd. Both waiters overrun each time, carrier 7's lone bursts between the crowds decode, and in the third crowd a second empty window of carrier 3 is taken between the two overrunning waiters and must end as 'no detect'. Records and statistics are exact (6 overruns, 3 and 3 per VNO), and every window ends once.
* ``lre_queue_eight``: eight 3 Msym/s carriers with L0 = 96 and aligned slots, three per carrier, so eight preambles queue at lre at once each time, with frequency offsets from -0.95 to +0.95 of the estimator range (five bursts at 0.95) and QPSK, 8PSK and 16APSK in turn. All 24 records bit-exact, no drop.
* ``store_back_to_back``: eight 3 Msym/s carriers with 16APSK N = 6,144 bursts and no timing offset, so the payloads of adjacent carriers end in the same clock at the ADC, all eight in the first slot and pairs 16 symbols apart in the second. All 16 records bit-exact.

``acq_overrun_edge`` (``dv/model/dbd_model/scen_overrun.py``) tests the edge of the overwritten-word check for acquisition windows.
Its four 0.25 Msym/s carriers use W = 2, two with L0 = 32 (spans of 19 words) and two with L0 = 64 (35 words), so a span covers the same number of words at every alignment.
Each carrier has an empty window and then a window with a 16APSK burst 101 symbols later, so the two spans of a carrier start in different lanes of a word (lanes 0 and 2 in this stimulus). The carriers are 8 symbols apart, so the engine takes every window alone.

.. list-table::
   :header-rows: 1

   * - Carriers
     - Region
     - Buffer state when the engine reads the span
     - Outcome
   * - 0 (L0 = 32), 2 (L0 = 64)
     - one word less than the span
     - the write that completes the span has overwritten its oldest word, and the next word is overwritten 640 clocks later
     - 'overrun', both windows
   * - 1 (L0 = 32), 3 (L0 = 64)
     - exactly the span
     - nothing overwritten, the oldest word is lost 640 clocks after the span is written
     - a record (burst) and 'no detect' (empty)

Records and statistics are exact (2 overruns per VNO of carriers 0 and 2, a record and a 'no detect' per VNO of carriers 1 and 3). The run passed with 583 checks (``scripts/run_top.sh acq_overrun_edge``, about 25 s of simulation).

The det unit seeds ``read_overwritten`` and ``read_one_short`` test the same edge for a burst's symbol reads, which the top level cannot hold because lre, hdr and sch decide their clocks.
The bench keeps one burst in the burst slot behind a late header rejection and another in the admission wait, and stops each carrier's samples for 7,000 clocks once the oldest word that the held read needs is overwritten, or one word before that.
In the first seed the two bursts must end as an 'overrun' counted by det and with END ABORT before any PAY symbol, and in the second with END DONE.
Both passed, the held reads fell at least 3,250 clocks inside the holds in a traced copy of the bench, and each of the four cases failed with its stream moved by one word against unchanged expected files.

The seeds ``later_read_overwritten`` and ``later_read_one_short`` hold a later payload read at the same edge.
The bench keeps back trk's credits so that the payload stops after 664 PAY symbols, lets the stream run on, and stops it for 8,000 clocks once the first word that the payload reads after the credits return is overwritten, or one word before that. The credits return 2,500 clocks into the stop.
The first seed must end with END ABORT after 665 PAY symbols, the last of them served from the sample window, and the second with END DONE.
Both passed, the resumed read came 25 clocks after the credits returned (2,524 clocks into the stop) in a traced copy of the bench, and each failed with its stream moved by one word against unchanged expected files.
A later Collect read is not held, because nothing that the bench drives stops Collect while the stream runs.

The det unit seeds ``short_disable_slot`` and ``short_disable_header`` disable carrier 2 for one clock, and in a second cut of the first seed for three clocks.
Two helper carriers fill every clock with a sample line around the cut, so the ``K`` lines before two consecutive lines give exactly one clock.
In every cut epoch the first burst is held past its PRE run by a late header or admission answer, and in ``short_disable_slot`` a second burst is detected and waits in the burst slot behind it.
The held burst must end with END ABORT before any PAY symbol, the waiting burst must be dropped as ``CAR_DISABLED`` on ``det_evt1`` with no burst context, and the bursts of the last epoch must complete.
Both seeds passed, and vectors that expected the behaviour before the fix failed: the waiting bursts starting Collect failed on an unexpected burst context, and one PAY symbol ahead of END ABORT failed on the END symbol.
The vectors of the other det seeds are unchanged by the model rules these seeds needed.
The det note decides a disable at any clock of a window, but gives the engine's clocks per window only approximately. The det bench therefore drops a window whose carrier is disabled between the write of its span and its estimated result (``2 L0 + 4W + 53`` clocks, with a slack of 16 clocks that the specification does not give).
``disable_in_result`` places three pulses of 3 to 8 clocks in the correlator drain, the fraction step and the division, ``disable_at_marker`` a one-clock disable in the clock after a marked sample, and ``window_after_disable`` a burst of a new epoch whose first buffer word has the index of the last word of the epoch before.
``l0_rewrite_past_pre`` (2.5 Msym/s) rewrites L0 from 70 to 68 and UWSEL from 3 to 0 in a disable during the estimate wait and during the header sends, and expects END ABORT with a header of the length the burst started with.
Each of the four seeds failed on the RTL before its fix.

Three top-level scenarios reset the block in mid traffic.
In ``reset_mid_traffic`` the reset comes 16 symbols into the preamble of the second burst, while the write responses of the first burst's record are held back, and the superframes after it are checked as in any scenario.
``reset_first_access`` and ``reset_first_setup`` reset twice in the same way. After the first reset they write ``RING_BASE`` of VNO 1, and after the second they read ``DET_ETA``, which must read 0.
Clock 1 is the first clock with ``rst_n`` high.
In ``reset_first_access`` the access phase starts in clock 3, the first clock in which ``pready`` can rise, and in ``reset_first_setup`` the setup phase is in clock 3 and the access phase starts in clock 4.
The testbench checks that ``pready`` is low in clocks 1 and 2 after every reset, that the access phase starts in the aimed clock, and that ``pready`` rises in the second clock of the access phase without PSLVERR.
``reset_values_first_access`` reads, with the access phase in clock 3, ``STATUS`` after the power-on reset, ``STATUS`` after a reset while VNO 1 holds pages and its write responses are held back, VNO 1's ``VNO_STATUS`` after a second such reset, and ``ID`` and the other seven ``VNO_STATUS`` after eight more resets, each against its reset value (1,060 checks). With AXI_IDLE reset to 0, as before its fix, STATUS read 0 after every reset.

``carrier_reenable_traffic`` (``dv/model/dbd_model/scen_control.py``) disables carrier 0 twice in traffic and enables it again each time with a write aimed at a strobe, while carrier 1 carries two bursts in every superframe.
Both carriers run at 1 Msym/s, with slots at symbols 16 and 1,000 of a 2,000-symbol superframe.
An enable takes effect at the end of its first access clock A, so the model starts the new epoch with the ADC line of clock A + 1 as ddc sample 0, and the mf and det epochs follow from the samples (Datapath, sections Sample acceptance and carrier epochs, and Disable and enable).
The testbench operation ``WS`` places A at P + j of the strobe in clock P and checks both at the ports.

.. list-table::
   :header-rows: 1

   * - Superframe
     - Carrier 0
     - Slot at 16
     - Slot at 1,000
   * - 0
     - enabled
     - record
     - record
   * - 1
     - disabled about 83,520 clocks after the strobe, while the second window waits for its span
     - record
     - 'carrier disabled', window counted
   * - 2
     - enabled at P + 3, so the strobe marks nothing and the marker entry stays missed
     - 'carrier disabled', window counted
     - 'carrier disabled', window counted
   * - 3
     - disabled about 79,200 clocks after the strobe, after the first burst and before the second window
     - record
     - 'carrier disabled', refused without a window
   * - 4
     - enabled at P - 3, so the strobe marks sample 2 of the new epoch
     - record
     - record

The 'carrier disabled', 'plan conflict' and window counters of VNO 1 are read before every strobe, and records, statistics and window counts are compared with the model at the end.
The run passed with 811 checks (``scripts/run_top.sh carrier_reenable_traffic``, 116 s of simulation).
A copy of the model that started each new epoch one ADC line later failed on the Es/N0, timing and frequency words of the three records of superframes 3 and 4, whose decoded bits were unchanged.
A copy that took the two windows of superframe 2 as refused by det, rather than opened and dropped at the head of the queue, failed on the three window counter reads from the end of superframe 2 on and on the final statistics.
These two copies were run before the 'plan conflict' reads were added.

``carrier_enable_at_strobe`` has the same carriers, slots and reads and aims its enables at A = P - 1, P and P + 1.
Carrier 0 is disabled 1,975 symbols into superframes 0, 2 and 4, about 2,800 clocks after its second burst has left the air, and enabled again at the next strobe.
det sees the strobe as ``ddc_sf_pulse`` in P + 1, so with A = P the pulse falls in the first clock of the enable, after the ddc has taken the strobe's line while the carrier was still disabled.
By the det note (Datapath, section Markers) the marker entry then stays missed, as with A = P + 1.

.. list-table::
   :header-rows: 1

   * - Superframe
     - Enable
     - Both slots of carrier 0
   * - 0, 2, 4
     - none, disabled after the second burst
     - records
   * - 1
     - A = P - 1, the strobe's line is sample 0 of the new epoch and carries the marker
     - records
   * - 3
     - A = P, marker entry missed
     - 'carrier disabled', windows counted
   * - 5
     - A = P + 1, marker entry missed
     - 'carrier disabled', windows counted
   * - 6
     - none
     - records

Carrier 1 has two records in every superframe, and VNO 1 has no 'plan conflict' drop.
The run passed with 1,003 checks (``scripts/run_top.sh carrier_enable_at_strobe``, 154 s of simulation).
A copy of the model that kept the windows of superframe 3 waiting at the head of the queue, with no 'carrier disabled' drop, failed on the four 'carrier disabled' reads from the end of superframe 3 on and on the final statistics.

``disable_at_acq_result`` (``scen_disable.py``) holds one 10 Msym/s carrier with L0 = 64, W = 2 and one clean QPSK or 8PSK burst of N = 1,536 in every superframe, at slot starts of 60, 81, 100 and 73 symbols in turn.
In every odd superframe a ``WP`` line of the testbench drops CAR_CTRL.EN for 3 to 8 clocks, aimed from the estimated acquisition result (the word that completes the span, plus ``2 L0 + 4W + 53`` clocks), 40 pulses stepped by 2 clocks from 49 clocks before that estimate to 34 after.
In the checking mode each pulsed burst must end once, as 'carrier disabled' or 'overrun', with the window and drop counts adding up, every even superframe must give its record bit-exact, and a coverage check fails the run if a clock from 40 before to 10 after the DETECT of the superframe has no pulse holding EN low.
It passed with 41 of 41 records, all 40 pulsed bursts ending as 'carrier disabled' (24 before the result as the window's drop, 16 after it as a DETECT dropped from the burst slot). On the RTL before DR-65, 9 of the 40 pulses lost the next superframe's burst as 'plan conflict' or 'header error'.

``car_ctrl_rewrite_in_flight`` (``scen_rewrite.py``) has one 10 Msym/s carrier with a burst of VNO 2 and then one of VNO 1 in every superframe.
Under VNO 1's burst, CAR_CTRL is written with EN = 0, with EN = 0, L0 68 and UWSEL 0, and with EN = 1, the first write 150 to 550 clocks after the header in steps of 20 over 21 superframes, and the fields are set back before the next strobe.
VNO 1's windows must end as 'overrun' or 'carrier disabled' with no header error, header mismatch, no detect or record, and VNO 2's records are compared bit-exact with the model (1,365 checks). On the RTL before DR-67 the 9 bursts written 390 clocks or more after the header ended as 'header error'.

``ldpc_writeback_busy`` (``scen_writeback.py``) loads a code of 24 columns, 11 layers and C_K = 13 (random shifts, layer offsets 1 to 4 and a base from 2,000 to 3,000, directory entry 10 to 15) and sends 844 16APSK bursts of it back to back on carriers of 16 and 8 Msym/s over 36 superframes, with random gaps and Es/N0, so that dmp's writes meet the decoder's write-back at varied offsets. Every record is bit-exact (21,642 checks, about 1.8 million clocks). On the RTL before DR-63 checker property ``a_wr_hold`` failed. A version with one repeated plan never met the fault in 792 bursts.

The det unit seed ``enable_at_strobe`` places the same three cases exactly at det's ports.
Carriers 2, 4 and 6 are disabled from the configuration on and enabled in the clocks P - 1, P and P + 1 of the ``ddc_sf_pulse`` of superframe number 2, the one of carrier 4 by a ``K`` line before the ``S`` line.
Only the stream of carrier 2 carries a marker for number 2, and every stream carries one for number 3.
Carrier 2 must detect and complete its burst of superframe 2, carriers 4 and 6 must open their two windows of superframe 2 and drop both as ``CAR_DISABLED`` on ``det_evt1`` with no burst context, and all three carriers must detect and complete their burst of superframe 3.
The seed passed, and vectors that expected the old behaviour for carrier 4 (its first window of superframe 2 waiting at the head of the queue and everything behind it held) failed on an unexpected burst context and its symbols on carrier 4, and expected events without the two ``CAR_DISABLED`` drops of carrier 4 failed on that event count alone.

The same-clock cases of the interface note (Interface, section Requests that meet) are tested by the ``meet_*`` unit benches.
Each test aims a request at the clock of a hardware event of one unit, or sweeps it over the clocks around the event.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Bench
     - Tests
     - Requests and events
   * - ``meet_out``
     - 17
     - statistics reads and several events on one counter, ``MF_OVF`` clear, ``VNO_STATUS`` clear and ``VNO_IRQ_MASK`` write at a status set, ``RING_CONS`` writes, RESTART and VNO disable at a release or an error response, ``CTRL.AXI_STOP`` at a burst start, a record at the clock HALTED clears, an error response at a record start, and RESTART one clock after an error response at a record pick
   * - ``meet_sch``
     - 7
     - VNO enable and ``VNO_QUOTA`` writes at an admission decision, ``VNO_ICAP`` write and VNO disable at a dispatch, VNO disable at the end of demapping and at the end of decoding, and a disable whose flush is still running when the scan reaches the VNO
   * - ``meet_btp``
     - 6
     - shadow entry write, plan read and refused upper-word write at the scan read, swap request at the strobe and at the last entry of a superframe, and entry write at the strobe that makes the bank active
   * - ``meet_det``
     - 3
     - carrier disable and enable at a window, and carrier disable at the pick of a buffer refill
   * - ``meet_ldpc``
     - 4
     - code directory and matrix writes swept over an admission (``write_at_admission``) and over a passing header (``write_at_header``), a second admission of a code in the clock its first is released (``admit_at_release``), and table writes that meet the decoder's matrix reads (``write_during_decode``)
   * - ``meet_hdr``
     - 1
     - MODCOD entry write swept over the header decision (``modcod_at_decision``)

Other rows of that table are tested elsewhere.
A demapping end in the clock its VNO is disabled also runs in every ``unit sch`` seed, and a carrier disable around a refill in the det seeds ``disable_in_collect``, ``refill_across_disable`` and ``refill_across_pulse``.
A window for a full carrier queue is dropped as 'plan conflict' in the det seed ``full_queue``.
The overrun abort of a burst whose admission is pending cannot happen and has no directed test.

Same-clock cases at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We mapped every row of the table in Interface, section Requests that meet, to the top-level scenarios that reach it.
"Same clock" means that the scenario places the request in the clock of the event, "near" that it reaches the case only some clocks or superframes away, and "no" that no top-level scenario reaches it.
The unit benches and seeds above reach every row but the overrun abort.

.. list-table::
   :header-rows: 1
   :widths: 46 36 18

   * - Case
     - Top-level scenario
     - Same clock
   * - code directory or matrix write while a held burst uses the code
     - ``table_rewrite``
     - held (not a clock case)
   * - MODCOD entry write while bursts use it
     - ``table_rewrite``, random scenarios (kept 2,000 and 9,000 clocks from headers)
     - near
   * - swap request in the clock of a strobe
     - ``meet_swap_at_strobe``, and ``plan_swap_straddle``, ``one_carrier_errors``, ``vno_disable_traffic`` near (swap 400 clocks after the strobe)
     - yes
   * - overrun abort of a burst whose admission is pending
     - none, cannot happen
     - no
   * - VNO disable at the end of demapping
     - ``vno_disable_traffic`` (burst in its payload at the disable)
     - near
   * - VNO disable at the end of decoding
     - none, the model refuses a disable within 2,000 clocks of a decode
     - no
   * - two windows in one carrier queue slot
     - ``window_overlap``
     - yes (a plan case)
   * - statistics read as its counter adds an event
     - ``meet_stats_read_at_record`` ('record written')
     - yes
   * - several events on one counter in one clock
     - none known to meet in one clock
     - no
   * - ``MF_OVF`` clear at an overflow
     - none writes ``MF_OVF``
     - no
   * - ``VNO_STATUS`` clear as hardware sets the bit
     - ``irq_clear_sweep``, ``irq_drop_sweep``, ``irq_bus_error_sweep``
     - yes
   * - ``VNO_IRQ_MASK`` write as a status bit sets
     - ``irq_mask``, ``irq_drop_sweep``, ``irq_bus_error_sweep``
     - yes
   * - ``RING_CONS`` write as ``RING_PROD`` advances
     - ``meet_cons_at_prod``, and ``ring_full_adjacent`` near
     - yes
   * - ``RING_CONS`` write as an entry is reserved for a dispatch
     - ``ring_full_adjacent``, random scenarios
     - near
   * - RESTART as a record of the halted VNO is released
     - ``irq_bus_error``, ``bus_error``, ``irq_bus_error_sweep``
     - near
   * - RESTART at or before an error response to a later record
     - random scenarios with an error VNO
     - near
   * - RESTART in the clock of the error response that halts the ring
     - ``meet_restart_at_error``
     - yes
   * - VNO disable as a record is released
     - ``meet_disable_at_release``, and ``vno_disable_traffic`` near
     - yes
   * - VNO disable in the clock of an error response
     - ``random_williwaw`` (a halted ring disabled before its restart)
     - near
   * - record of a halted VNO reaching out as HALTED clears
     - ``irq_bus_error``
     - near
   * - ``CTRL.AXI_STOP`` as a burst first asserts AWVALID
     - ``meet_axi_stop_at_awvalid``, and random scenarios (one AXI stop each) near
     - yes
   * - VNO enable change at an admission decision
     - random scenarios (VNO disables and enables)
     - near
   * - ``VNO_QUOTA`` write at an admission decision
     - ``quota_exact`` (quiet gap around each write)
     - near
   * - ``VNO_ICAP`` write at a dispatch
     - none writes ``VNO_ICAP`` after configuration
     - no
   * - VNO disable at a dispatch
     - none
     - no
   * - shadow entry write as the scan reads the region
     - scenarios that reload a plan during a superframe (``swap_each``)
     - near
   * - swap request at the last entry of a superframe whose successor's strobe is seen
     - ``plan_swap_straddle``
     - near
   * - shadow entry write in the clock of the strobe that makes the bank active
     - ``meet_shadow_at_strobe`` (access from 5 clocks before the strobe at the port to 2 clocks after it)
     - yes
   * - carrier disable as a window of the carrier reaches det
     - ``plan_order``, random scenarios
     - near
   * - carrier enable as a window of the carrier reaches det
     - ``carrier_reenable_traffic`` (enables about 2,100 clocks ahead of a window of the carrier)
     - near
   * - carrier disable at the pick of a buffer refill
     - random scenarios (END ABORT in 2 of 3 disables)
     - near
   * - carrier enable in the clock of a strobe
     - ``carrier_enable_at_strobe`` (enables at P - 1, P and P + 1)
     - yes
   * - carrier disable of one clock under a waiting burst
     - none, the det unit seeds ``short_disable_slot`` and ``short_disable_header`` place it
     - no

The scenarios ``meet_cons_at_prod``, ``meet_disable_at_release`` and ``meet_restart_at_error`` (``dv/model/dbd_model/scen_meet.py``) place the write with the sweep operations of the interrupt scenarios, on held write responses of a 16 Msym/s carrier.
The sweep finds the clock S in which RECORD or BUS_ERROR sets from the ``irq`` port and aims the write's first access clock C at S + j.
RECORD sets 2 clocks after the last write response B in this revision, and a record is released no earlier than B and no later than S, so a write swept from S - 3 to S + 1 meets the release, and the advance of ``RING_PROD``, in one of its clocks.
The expected outcome is the same in every one of these clocks, which is why the sweep does not need to know which one it is.

* ``meet_cons_at_prod``: a ring of two entries is full at each of 5 releases, one record behind ``RING_CONS`` and the next codeword waiting. The swept ``RING_CONS`` write must take effect with the advance (both registers read back), and the entry it frees must take the waiting codeword as the next record. All 12 records and the counters are compared with the model.
* ``meet_disable_at_release``: a ``VNO_CTRL`` write of 0 swept over 5 releases, the VNO enabled again before the next strobe. Each record must be written, counted and leave no page, with no 'flushed' drop.
* ``meet_restart_at_error``: a RESTART placed from E - 1 to E + 2 of an error response E that halts the ring (one-burst records of the rate 1/3 code). With C at E or before, HALTED must still be set 2,000 clocks later, and with C after E the ring must restart by itself. BUS_ERROR sets one clock after the response in this revision, and the aim relies on that distance, so another distance would fail the run.

Each of the three passes alone with ``scripts/run_top.sh`` and in the CI run of ``d93f0db``.
A copy of ``meet_cons_at_prod`` whose swept write went to ``VNO_QUOTA`` failed on the ``RING_CONS`` read after the first point and then on the waiting codeword, which never left, and a first version of ``meet_restart_at_error`` that took BUS_ERROR to set in the clock of the response failed on HALTED at E + 1, so the reads after each point do decide the outcome.

Two more ``meet_*`` scenarios aim a plan write (region 2) at a superframe strobe, whose clock the stimulus fixes.
The port takes the strobe in clock P, the clock of the ADC line with the strobe column set, and btp sees it as ``ddc_sf_pulse`` in P + 1 (Datapath, section Superframe strobe), which is the strobe clock that the btp rows mean.
A plan write with its first access clock A raises ``cfg_btp_valid`` in A + 1 (Datapath, section Table regions).
The testbench operation ``WS`` starts the write so that A = P + j and checks both P and A at the ports once the strobe has passed.
VNO 1 swaps its plan at every strobe and carries one point in every second superframe, and VNO 2 has a burst in every superframe from a bank that never swaps.
The new plan of a point holds a slot that only it has (a record), and the entry that a missed point leaves in use holds a slot with nothing on air ('no detect').
RING_PROD and the 'no detect' count of VNO 1 are read before the next point, and records, statistics and window counts are compared with the model at the end.

* ``meet_swap_at_strobe``: a swap request is seen by the strobe when its first ``cfg_btp_valid`` clock is at or before the strobe clock (Interface, section Swap), that is for A <= P, so j = 0 is the row. The request is withdrawn 100 clocks ahead and written again at j from -2 to 2. ``PLAN_CTRL`` (0 or the pending 1) and ``PLAN_STATUS.ACTIVE`` are read after each point, and a request that misses its strobe is taken at the next one.
* ``meet_shadow_at_strobe``: btp checks and carries out an entry write in its first ``cfg_btp_valid`` clock, against the banks as they stand before a strobe seen in that clock (Interface, section Plan entry). The upper-word write is therefore carried out in the shadow bank for A <= P, and the superframe uses the new entry, while for A >= P + 1 the strobe has made the bank active and the write is refused with PSLVERR. We place j at every clock from -5 to 2, so j = 0 is the row and j = 1 the first refused point. The entry is first set to a decoy, so PSLVERR, the read-back of both words and the superframe's window decide each point.

A copy of the model that expected the swap at j = 0 to miss its strobe failed on the ``PLAN_CTRL`` and ``ACTIVE`` reads of that point, and one that expected the entry write at j = -3 to be refused failed on PSLVERR and on the read-back of the entry. Both then failed on RING_PROD and the 'no detect' count. A ``WS`` line moved by one ADC line failed the check of the strobe clock.
With the points of ``meet_shadow_at_strobe`` from -5 to 2, a copy of the model that expected the entry write at j = 0 to be refused failed on PSLVERR and on the read-back of both words at that point, then on RING_PROD, and one that expected the write at j = 1 to be carried out failed on PSLVERR, on the read-back, on the 'no detect' count and on the records of VNO 1.

``meet_stats_read_at_record`` uses the same calibration on the releases of VNO 2 and aims a read of its 'record written' counter at S + j for j from -3 to 5.
A second read follows four clocks after the first and a third about 50 clocks later.
The datapath note (Output) counts 'record written' at the release and adds it to the counter three clocks after, and it sets RECORD when a record is counted, which can mean the release or the add. The counter's clock therefore lies from S to S + 3.
Every read must give the count before the record or one more, no read may give less than an earlier read of the same record, and the third read must hold the record.
Across the sweep every read up to S must give the count before, every read from S + 4 the count after, and one clock must divide the two.
The run gives the count before up to S + 2 and the count after from S + 3, so the counter adds the record in S + 2 in this revision.
The test does not pin that clock down further than S to S + 3, because "three clocks after the events are seen" fits an add in S + 2 or S + 3, and "RECORD when a record is counted" fits S.
The decoder clocks and iterations counters are not aimed, because the note gives their clock only from ``sch_dstat_valid`` inside the block. The comparison with the model at the end of the run covers their values.

``meet_axi_stop_at_awvalid`` writes one-burst records of VNO 1 (the rate 1/3 code) into a ring of two entries, so each codeword waits for a ``RING_CONS`` write before it is dispatched.
The testbench calibrates the distance from that write to the clock A in which the record's burst first asserts AWVALID (192 clocks in this revision, decoding included) and then aims the AXI_STOP write at A + j for j from -1 to 2. Each point landed in its aimed clock, and the run fails if none lands in A.
With the responses held, the burst must have all 16 beats and its WLAST, no other burst may assert AWVALID from the ``RING_CONS`` write to 300 clocks after the stop, and ``STATUS.AXI_IDLE`` must read 0.
After the response AXI_IDLE must read 1 within 64 clocks, a bound of the testbench, since the specification gives no latency.
A second ``RING_CONS`` write then gives the next codeword its entry, and no burst may start for 3,000 clocks, until AXI_STOP is cleared and ``RING_PROD`` counts the held record.
A stop before A may find the burst built or not, and both pass. At A - 1 the run found it built.
No other burst is held at the stop, so the clause on bursts whose data the block already holds is not reached here.
These checks run in the testbench on the AXI port (operations ``STOPAW``, ``AWQUIET`` and ``STOPCOVER``), not in the checking mode of the random scenarios.

On a scratch copy each of their checks failed on a wrong expectation: a count one below the record's number, the count after required from S + 2, the count before required up to S + 3, reads required up to S + 6, and a testbench that swapped the first two reads and took the third from the first (a count that goes back and a late read that misses the record).
For the stop, they were a cover to A + 3, AXI_STOP cleared before the quiet clocks, a calibrating write that frees two entries with a window of 600 clocks (two bursts), 17 beats, and AXI_IDLE required set while the response is held and clear after it.
The case of a burst that the stop holds back was not reached, and its checks have not been shown to fail.

The rows marked near or no above have no same-clock test at the top level.

Test limits
-----------

``acq_overrun_crowd`` predicts which windows overrun from bounds on det's acquisition engine rather than from its clocks, which the specification gives only as about 2 L0 + 4W + 19 (no detection) and 2 L0 + 4W + 53 (detection) per window: each window takes 0.75 to 1.5 times that, a sample's word is written up to the ddc, mf and calendar latency after its ADC clock, and every round-robin pick and every overrun must be clear by 50 clocks (``engine_overruns`` in ``dv/model/dbd_model/scenario.py``). The model fails the scenario when one is not. With these bounds the waiting windows are reached at least 80 to 335 clocks after their oldest span word is overwritten. At the nominal engine clocks their spans are then overwritten whole in the first two crowds and in about 72 of 80 words in the third, so no window has only its oldest word overwritten, the last one the engine reads.

``acq_overrun_edge`` covers that case.
The 'overrun' of its short regions does not depend on the engine's clocks, because the engine cannot pick the window before the write that completes the span, which also overwrites the oldest word (``engine_overruns`` treats such a window as a sure overrun).
That only the oldest word is lost when it is read, and that the exact regions lose nothing, both rest on the engine reading a span within 640 clocks of its last write, the word period of a 0.25 Msym/s carrier.
With the bounds above the model finds 221 to 368 clocks to spare, and the engine would have to take more than 2.4 times the specified figure (L0 = 64 with a detection) to change an outcome.

The random scenarios check timing-dependent outcomes with some margins:

* Quota refusals are judged against page polls every 256 clocks per VNO.
* The decoder wait is measured only while a VNO is surely eligible.
* MODCOD rewrites are kept 9,000 clocks from headers of their entry.
* A carrier enabled again carries no slot for the rest of the phase, because the random scenarios enable it by a plain write, whose clock the APB timing of the testbench decides, so the model does not know when the new epoch starts. ``carrier_reenable_traffic`` and ``carrier_enable_at_strobe`` aim their enables at a strobe instead.
* The fast carriers built after the small-region carrier each place one header 100 to 220 clocks ahead of one of its slots, three carriers in ``random_north_sea`` and ``random_gale`` and two in ``random_monsoon`` and ``random_squall``. The model then gives that slot's overrun after admission as sure whenever the aimed bursts are on air (16, 17, 16 and 15 bursts of the last phase), and the runs show 19, 16, 16 and 15 overruns after admission against the minimum of 3.
* In ``random_monsoon`` and ``random_squall`` the small-region carrier (16 Msym/s) is built first, so its long-code slot is placed last and the two aiming carriers reach a short slot ahead of it. Carrier 1 uses L0 = 96, because with L0 = 64 the estimates queued ahead of the aimed header end about 130 clocks too early for its region, which is 54 words above the floor. With L0 = 64 a region 30 words above the floor also makes the aimed overrun sure, but in a run it made 80 bursts overrun after admission and left 53 records, so the region stays at 54 words.
* After an error response, a record of the VNO whose only burst is addressed after the response is taken as started before the halt, because the port log does not show when a record starts.
* An error response may reach a burst whose record is still to come for about 40,000 clocks after that burst's end of demapping, so the check also allows 'bus error' for such a burst. The reach was measured from the header before ``random_doldrums``, whose long codes on a 1 Msym/s carrier end demapping well after their header, and that added the outcome to one burst each of ``random_gale`` and ``random_squall``.
* Every random scenario disables its three slow carriers once each, so exactly 3 bursts end by a carrier disable and exactly 1 of them before its PRE run, which is the minimum of its check. These counts are fixed by construction, not by timing.

The model gives a window of a disabled or re-enabled carrier an outcome only when it reaches det 400 clocks or more from the disable and from the enable, because btp fixes the issue of a window only to within 16 clocks of its due time and a plain disable write falls where the APB timing puts it.
A window that waits for its span at a disable must arrive 400 clocks before it and have its span complete 400 clocks after it.
An enable with its first access clock at the strobe (j = 0) raises EN in the clock of det's strobe pulse, after the ddc has taken the strobe's line, so the marker entry stays missed and the windows of that superframe leave as 'carrier disabled' (``carrier_enable_at_strobe``).

The interrupt sweeps find the clock in which RECORD, DROP or BUS_ERROR sets from the ``irq`` port, so they rest on the specified one-clock delay from status to line.
DROP is swept on 'no detect' drops only, whose clock ``irq_drop_sweep`` takes from the stimulus (windows 7,040 clocks apart, so the front end meets each in the same phase).
The other drop reasons set DROP in a clock that the stimulus does not fix, so ``irq_drop_reasons`` and ``irq_drop_more_reasons`` check them away from that clock. Both compare the counter and the status in consecutive APB accesses, so a counter and a DROP bit that change a few clocks apart would pass.
They check 'overrun', 'plan conflict', 'carrier disabled' and 'flushed' drops under a mask of DROP only.
Each of the last three is produced in one way only, so a window that meets a full queue, a queued window whose carrier is disabled and a codeword flushed from its VNO's queue are not checked against DROP on their own.
The DROP that the 'bus error' drop sets in ``irq_bus_error_sweep`` is masked and left out of its comparison.

At the eta of every scenario (0x4000) the model itself detects about a quarter of noise-only windows, as the det note states for inputs below 128 LSB.

We found a weakness by reading the testbenches and scripts and have not fixed it: ``target_isolation_no_loss`` checks only B's losses (section Targets).

The top-level testbench, its ADC model and the gate-level stand-in read the vector files through ``dv/common/dbd_vector_pkg.sv``, which checks every field whole against the number format that reads it, so a field such as ``12g4`` fails the run with its file, line and field number.
Every scenario of the CI run of ``d93f0db`` read its files through it. Corrupted fields were tried on copies of the files of ``one_carrier_qpsk`` and ``target_isolation`` only.

The ``meet_out`` and ``meet_btp`` benches place a request in the exact clock by internal signals of out and btp, which they read only through the ports of bound modules (``dbd_out_probe`` and ``dbd_btp_sva``), as ``meet_ldpc`` does through ``dbd_ldpc_probe``, so a rename inside the RTL fails at the bind alone.
``meet_ldpc``, ``meet_hdr`` and ``meet_det`` use only the ports of their unit.
``meet_sch`` reads its three at the ports of the formal checker bound into sch, whose bind is the only place that names them, and its four tests were run again on that change.
The ``meet_out`` responder owes a burst its response only once the address and the last beat are taken, answers each ID in burst order, and fails a test that asks for a response while no burst of that VNO waits.

Verilator accepts signals named ``unused*`` without a waiver line, because that is its default ``--unused-regexp``.

Checkers
--------

A read of the RTL against the checkers found assertions that restate the expression they check, so they can fail only when that expression itself is edited (a mutant can still trip them):

* ``dbd_sch_sva``: ``a_dmp_priority``, ``a_dmp_req_stable`` (its antecedent never holds), ``a_grant_needs_req``, ``a_one_grant``, ``a_pop_nonempty``, ``a_pop_enabled``, ``a_push_enabled``, ``a_pops_apart`` and ``a_pop_positive``, since replaced (below).
* ``dbd_out_sva``: ``a_len``, ``a_rec_ready``, and ``a_restart_clears`` with ``a_clear_asked``, which modelled the pending restart the way the RTL does, since replaced (below).
* ``dbd_ldpc_sva``: ``a_no_read_of_pending``, ``a_fetch_pop`` and ``a_check_port``, since replaced (below).

They are replaced by checks against counts or scoreboards built from the ports, as ``a_wlast_beat`` already was. In ``dbd_sch_sva``:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - New assertion
     - Replaces
     - Check
   * - ``a_port_priority``
     - ``a_dmp_priority``, ``a_one_grant``, ``a_grant_needs_req``
     - The four buffer grants equal the highest-priority request alone, computed from the request ports in the priority order of the LLR buffer port.
   * - ``a_queue_count``
     - ``a_pop_nonempty``, ``a_push_enabled``, ``a_pops_apart``
     - Per VNO, the codewords that ended demapping with DONE while their VNO was enabled, less dispatches (``sch_resv_valid``) and FIFO flushes. A dispatch or flush needs a count above 0, and a dispatch and a flush of one VNO in one clock need 2.
   * - ``a_dispatch_eligible``
     - ``a_pop_enabled``
     - The dispatched VNO was enabled and had ``out_ring_avail`` in the clock before ``sch_resv_valid``.
   * - ``a_flush_disabled``
     - (new)
     - A FIFO flush takes a codeword of a VNO that was disabled in the flush clock.
   * - ``a_dispatch_credit``
     - ``a_pop_positive``
     - In the ``sch_resv_valid`` clock the deficit of the dispatched VNO is above 0 and at most the largest quantum the VNO has had since reset.

``a_dmp_req_stable`` is removed without a successor. dmp has the highest priority, so its request is granted in its own clock, which ``a_port_priority`` checks, and a dmp request never waits.
The checker takes the VNO of each descriptor from the admission request and its answer.
Two inputs are not ports, because nothing at the ports shows them: the FIFO flush (``queue_flush_valid``, ``queue_flush_desc``) and the deficit at the round pointer, which is that of the dispatched VNO from the dispatch to its ``ldpc_done_valid``.
The FIFO checker ``dbd_sch_fifo_sva`` is gone, because all four of its assertions were replaced.

Each new assertion failed on a copy of the RTL with a one-line fault, in ``sch calm_sea``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - First failing assertion of dbd_sch_sva
   * - ``grant_out`` without ``!ldpc_rd_req``
     - ``a_port_priority``
   * - ``round_eligible`` without ``fifo_nonempty``
     - ``a_queue_count``
   * - ``push_valid`` without ``cfg_vno_en``
     - ``a_queue_count``
   * - ``round_eligible`` without ``out_ring_avail``
     - ``a_dispatch_eligible``
   * - flush pick without ``!cfg_vno_en``
     - ``a_flush_disabled``, ``a_queue_count``
   * - ``visit_positive`` without the sign test
     - ``a_dispatch_credit``
   * - quantum added at every examination, not only at the start of a visit
     - ``a_dispatch_credit``

``round_eligible`` without ``cfg_vno_en`` passed every sch and meet_sch test of that revision, because a disabled VNO's FIFO is flushed one codeword per clock before the scan comes to it.
The case ``meet_sch no_dispatch_when_disabled`` now lets the scan reach a VNO whose flush still holds codewords, with the decoder just freed and then with ring room arriving with the disable, and it fails on that fault (bench check and ``a_dispatch_eligible``).
In ``dbd_out_sva`` and ``dbd_ldpc_sva`` the new checks are these:

* ``a_burst_len`` (for ``a_len``) pairs each AW burst with its W beats and checks its length against the cut of the Output note: up to 16 beats, the end of the record and the next 4 KB boundary. The record length is 8 beats plus the payload bytes of its own metadata over 8, and a burst opens a new record unless it continues the last burst of its ID.
* ``a_rec_ready`` reads ``out_rec_ready`` in every clock from the second after reset, not only with a request. The rule is a constant, so this check can still fail only when that flop is edited.
* ``a_halt_on_error`` and ``a_halt_only_on_error`` check that HALTED rises in the clock after an error response of its ID and at no other time. ``a_clear_asked``, ``a_clear_empty`` and ``a_restart_clears`` check that it falls only after a RESTART written over APB while HALTED was set, only while the VNO holds no record by the request and release ports, and that it does fall once both hold.
* ``a_write_of_read`` and ``a_no_read_of_pending`` score the posterior RAM ports. After the load, each write belongs to the oldest read not yet written back, and no read of its column falls between the two, the write clock included.
* ``a_edge_order`` (for ``a_fetch_pop``) checks that each pass reads the columns of the code's edges in matrix RAM order, with the matrix taken from the writes the configuration port accepts.
* ``a_check_reads`` (for ``a_check_port``) checks that each check RAM write of a layer finds exactly two reads of that layer since its last write.

Each was shown to fail with a one-line fault on a copy of the RTL, run against an out, meet_out or ldpc unit test.
The ldpc vectors lacked the code of three edges per layer that the LDPC decoder note requires, so no unit test made a replay meet the first read of a layer, and ``a_edge_order`` could not see an empty prefetch queue. The seeds ``ldpc three_edge_layers`` and ``ldpc matrix_port_busy`` (48 matrix reads over APB during each decode) now fail on those two faults (``~is_chk_re`` dropped from ``rp_start``, ``hd_valid`` dropped from ``head_ready``).
``a_clear_empty`` found the fault of DR-60 (Design review), now fixed.
The first read found the fault of DR-58, which no checker covered.

Formal limits
-------------

The out release (order, producer index, no release past a bad record) is checked in simulation only, because the first release lies at clock 24 of the reduced out build, beyond what a bounded run reaches in time.
The codeword exit proof holds at 2 VNOs, 6 pages and 8 descriptors, and the dispatch wait bound is proved at 2 VNOs.
The reduced sizes come from a copy of ``dbd_defs.vh`` with four values changed (Formal checks of dbd_sch and dbd_out, sections Reduced sizes and Left out).

CI targets
----------

``make test`` builds with coverage counters, so the suite runs once and ``make coverage`` reports on that run.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it does
   * - ``make lint``
     - Verilator ``-Wall`` and slang ``-Weverything`` on ``rtl/dbd_top.f``, every unit file list and the top with the RAM wrappers on SRAM macros (``DBD_SRAM_MACROS``, as laid out). Any warning fails. Waivers are only in ``rtl/dbd_lint.vlt``, ``rtl/dbd_lint_slang.f`` and ``rtl/dbd_lint_slang_macros.f``, one reason each.
   * - ``make elab``
     - Yosys reads the whole design and fails on a latch, a combinational loop, or an undriven or multiply driven net. Any warning of its log fails too, unless ``syn/elab_waivers.txt`` waives it with its reason.
   * - ``make test``
     - Every line of ``dv/tests.txt``: unit and top-level tests, self-checking against the model, assertions on, random initial state, with coverage counters (``COVERAGE=0`` leaves them out). The first test of every build starts first, then the top-level runs. A warning of a Verilator build or of a test log fails the run. None is waived, and ``dv/dbd_sim.vlt`` holds the build settings that avoid them.
   * - ``make coverage``
     - The line, branch and cover-point counts of the last ``make test``, merged into ``build/coverage/report.txt``. The tests run again first when the sources changed since. It fails on a cover point of the top or of a unit checker without a hit unless ``dv/cover_holes.txt`` lists it, and on any warning of ``verilator_coverage``.
   * - ``make formal``
     - SymbiYosys proofs of the scheduler and output units, two tasks at a time, the three longest first. A warning of the sby or yosys logs fails unless ``dv/formal/waivers.txt`` waives it with its reason.
   * - ``make mutants``
     - The 30 planted faults of ``dv/mutants.tsv``, each applied to a copy and run against its test, one mutant per core at once, those with a proof first, the copies sharing one ccache cache. A warning of an eqy proof fails unless ``dv/mutants/waivers.txt`` or ``syn/elab_waivers.txt`` waives it.
   * - ``make model``
     - The frequency target and the decoding loss of the ten default codes on the model, outside CI (about 30 to 75 minutes on 2 workers, depending on the load of the machine, section Decoding loss).

The warning checks of ``make elab``, ``test``, ``coverage``, ``formal`` and ``mutants`` run through ``scripts/check_warnings.sh``.
A waiver there is an extended regular expression under a comment line that gives its reason, and a waiver without a reason or a missing log fails the target as a warning does.

CI time
-------

On a clean clone of commit ``e2c8c7b`` held to two cores, ``.ci/run`` passed in 4,226 s, or 70 minutes (section CI run).
On a clean clone of commit ``6659004`` (the RTL and tests of ``5837981``), with an empty HOME and held to two cores (``taskset -c 0,1``), ``.ci/run`` passed in 4,628 s, or 77 minutes.
The stages took: lint 49 s, elab 29 s, test 3,149 s, coverage 7 s, formal 438 s and mutants 950 s, and the rest went to installing ccache, which the run found missing, so every build compiled into an empty cache.
Three layout runs and other builds ran on the other six cores and were kept off the two cores for the whole run, so the cores were the run's own but memory and disk were shared.

No CI time was measured on commit ``5837981``.
``.ci/run`` ran there beside three layout runs, ``make synth`` and ``make gl_test`` (3,611 s of running time), and it was not timed on two cores.

On the revision before, ``.ci/run`` took 1,565 s on eight cores beside one layout run: lint 30 s, elab 23 s, test 873 s, coverage 4 s, formal 266 s, mutants 368 s.

On a clean clone of the revision before the build changes below, held to two cores (``taskset -c 0,1``, with layout runs on the other six), ``.ci/run`` took 6,626 s, or 110 minutes: lint 44 s, elab 42 s, test 4,009 s, coverage 9 s, formal 527 s and mutants 1,994 s.
The build changes since then are these:

* The unit benches are built with ``--output-split-cfuncs 200``, because gcc had spent 250 CPU seconds on one function of the RAM wrapper bench.
* Builds compile through ccache where it is installed.
* ``make mutants`` runs one mutant per core.
* ``make test`` and ``make formal`` start their longest work first.

We measured both sides held to two cores (``taskset -c 0,1``), before and after these changes, in CPU seconds.
On both sides (commits ``81452a2`` and ``d3bea0f``) ``dv/tests.txt`` held 103 unit lines and 4 model lines, where ``5837981`` has 106 and 4.

.. list-table::
   :header-rows: 1

   * - Run
     - Before
     - After
   * - ``make mutants``, with the same 30 results
     - 2,376
     - 1,420
   * - of which builds
     - 1,572
     - 703
   * - of which test runs
     - 34
     - 34
   * - of which proofs (process seconds)
     - about 730
     - about 650
   * - the 107 unit and model lines of that list under ``make test``, from a copy without the top-level lines
     - 1,988
     - 1,211
   * - of which the 17 unit coverage builds
     - 1,618
     - 832
   * - of which the RAM wrapper bench build
     - 261
     - 44

The coverage data of all 103 unit runs of that list was byte-identical before and after.
The top-level runs are not changed by this: 14 of them took 1,301 CPU seconds with the top build (191) before the change, about 80 each.
``make formal`` took 776 CPU seconds held to the two cores after these changes.
Its longest task (``dbd_sch_order order``, 247 s) used to start ninth of ten, and from the measured task times the new order ends after 397 s on two workers instead of 483 s (computed, not timed).
These runs shared the two cores with other builds, so their wall times (mutants 1,755 s after, 6,588 s before) are not CI times.

``make test`` as a whole took 5,131 CPU seconds held to two cores after these changes (wall time shared, so not a CI time).
With 1,420 for mutants and 776 for formal, two cores would need at least about an hour (computed before the two-core run above).

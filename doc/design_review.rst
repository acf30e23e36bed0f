Design review
=============

DR-1 to DR-16 come from a review of the plan against the requirements alone, before design work, and from a second pass through it later. DR-17 onward come from a reading of the RTL against the specification, each confirmed by a run where the row says so.
Each row below is a failing case that held for the plan, the fix now in the design, and the test or run that covers it.
A row whose test is not written yet says so and is also listed in the README, section Known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A 0.25 Msym/s window at the head of one shared window FIFO waits about 15,000 clocks for its span, while a 16 Msym/s carrier's queued windows overrun.
     - serious
     - A window queue per carrier in det. The correlator serves, round robin, a head window whose span is fully written.
     - det unit seed ``slow_and_fast``; top-level scenario ``mixed_rates`` (0.25 to 16 Msym/s, no overrun)
   * - DR-2
     - Regions sized by symbol rate alone give a 0.25 Msym/s carrier 43 samples against a 96 to 224 sample window.
     - serious
     - A region is a floor of the longest window span plus a rate-proportional share, and the buffer is 8192 samples.
     - sizing rule in the datapath note (det); top-level ``mixed_rates`` and ``slow_full_load`` (24 Msym/s with a 0.25 Msym/s carrier at L0 = 96, no overrun)
   * - DR-3
     - A VNO plan sorted in carrier symbols is not in time order across carriers, and a head entry on a disabled carrier stops the scan.
     - serious
     - btp orders by due time in clocks, issues a passed entry at once, and issues windows of disabled carriers for det to drop.
     - btp unit seeds ``mixed_carriers`` and ``disabled_head``; top-level ``plan_order`` (time order across a 16 and a 1 Msym/s carrier, a carrier disabled at the scan head with the next swap taking effect)
   * - DR-4
     - A per-superframe sample count reuses buffer addresses at the boundary, so a straddling burst reads the wrong samples.
     - serious
     - Free-running sample counts address the buffer, with marker counts latched per superframe number.
     - det unit seed ``straddle``; top-level scenario ``plan_swap_straddle``
   * - DR-5
     - An overrun during the admission wait leaks the granted pages or counts the window twice.
     - serious
     - det reads no sample while admission is pending. An overrun found later travels in-band as END ABORT, and sch frees and counts once.
     - det unit seed ``overrun``, sch testbench task ``t_flow_all`` (abort after admission) with the page assertions; top-level ``overrun_after_admission``
   * - DR-6
     - Rewriting a MODCOD entry or a code in use makes dmp address words beyond the burst's pages.
     - serious
     - hdr copies the MODCOD and code directory entries into the burst. Writes to a code in use are refused with PSLVERR.
     - ldpc testbench (refused matrix and directory writes while a code is held); top-level ``table_rewrite`` (MODCOD rewrite in use, refused and later accepted code writes)
   * - DR-7
     - The Gardner recursion limits one carrier to about 6 Msym/s.
     - serious
     - The timing error of symbol k is applied from symbol k + 8, in the specification and the model.
     - det unit seed ``fast_carrier``; top-level scenario ``mixed_rates``
   * - DR-8
     - 42 pages cannot hold aligned N = 6144 bursts on 8 carriers.
     - serious
     - The LLR buffer is 2048 x 384 bits, 85 pages.
     - top-level ``long_codes_eight`` (more than 42 pages held, no quota drop; AXI responses are held back so the first codewords keep their pages)
   * - DR-9
     - With a quantum below the codeword cost a backlogged VNO is skipped, and N = 6144 at a cap of 20 cannot meet 10%.
     - serious
     - quantum(v) >= C(v) is required, the bounds follow from it, and isolation is measured with N = 1536.
     - sch testbench task ``t_drr_isolation``; back-end test ``isolation`` (every 160,000-clock window); top-level ``target_isolation`` (set-up in Results, section Targets)
   * - DR-10
     - A bus error with two records in flight left the producer index undefined.
     - minor
     - The index advances in order over OKAY records only. An error halts the ring and drops that record and later ones in flight.
     - out testbench task ``t_bus_error``; top-level scenario ``bus_error`` has only one record in flight
   * - DR-11
     - A disabled VNO's queued codewords never leave.
     - minor
     - Disable flushes them as 'flushed'.
     - sch testbench task ``t_flush``; top-level ``vno_disable_traffic``
   * - DR-12
     - An overrun abort frees pages while an old segment of the aborted burst still waits in trk, and a later burst on those pages is overwritten.
     - serious
     - The abort travels in-band through lre, trk and dmp, which discard the burst. sch frees the pages only at dmp's end report, after its last write.
     - trk and dmp unit seeds ``long_codes`` (END ABORT with a partial segment), sch testbench task ``t_flow_all``; top-level ``overrun_after_admission``
   * - DR-13
     - Disabling a VNO misses bursts in demapping, decoding or on the bus, and software cannot tell when the old ring is free.
     - serious
     - While disabled, admissions are refused and each codeword is flushed as it leaves demapping or decoding. VNO_STATUS.DRAINED reports no page held and no write outstanding.
     - sch testbench task ``t_flush``, out testbench task ``t_axi_stop``; top-level ``reset_mid_traffic`` and ``vno_disable_traffic`` (flushed codewords, DRAINED, a new ring after re-enable)
   * - DR-14
     - One VNO's bad plan fills a slow carrier's window queue and holds back every VNO's windows in btp.
     - serious
     - det accepts every window. A window that meets a full queue is dropped as 'plan conflict' against its own VNO.
     - det unit seed ``full_queue``; top-level ``window_overlap``
   * - DR-15
     - A reset during an AXI write leaves the interconnect with a half-finished burst.
     - serious
     - CTRL.AXI_STOP starts no new burst and STATUS.AXI_IDLE reports the port quiet. A reset without idle must also reset the interconnect port.
     - out testbench task ``t_axi_stop``; top-level scenario ``reset_mid_traffic``
   * - DR-16
     - A window does not say which superframe its start is measured from, so a slot near the boundary is placed one superframe off.
     - serious
     - Windows carry a 2-bit superframe number, det keeps a marker count per number and waits for a marker not yet seen.
     - det unit seed ``straddle``; top-level ``plan_order``
   * - DR-17
     - mf restarts a carrier's sample count at 1 when the carrier is enabled, but det kept the end of the last detected burst, the fill state and the markers from before the disable, so every window after a re-enable ended as 'plan conflict' (run confirmed).
     - serious
     - While a carrier is disabled det clears its buffer state, markers and last burst end, and ignores its samples.
     - det unit seed ``reenable``
   * - DR-18
     - The end of the last detected burst never aged, so after 2^31 quiet samples the wrap-around compare dropped every window for another 2^31 samples (run confirmed).
     - serious
     - The last end is forgotten once its word is overwritten, checked one carrier per clock.
     - det unit seed ``quiet_carrier`` (counts jumped by 2^31)
   * - DR-19
     - A window whose superframe marker was never latched (carrier enabled after the strobe) waited four superframes at the head of its carrier's queue.
     - minor
     - A marker number is marked missed while the carrier is disabled, and its windows are dropped as 'carrier disabled'. A marker on a sample dropped by an mf FIFO overflow is covered by DR-29.
     - det unit seed ``missed_marker``
   * - DR-20
     - A matrix or directory write between a header's copy of the code directory entry and its admission transfer was accepted, so the burst could decode with rows it never saw.
     - minor
     - hdr reports the codes of headers waiting for admission, and ldpc holds them like admitted ones.
     - ldpc testbench (writes refused while a header waits); hdr checker ``a_pend_head``
   * - DR-21
     - dmp kept two granted descriptors per carrier, but the trk credits bound symbols, not bursts. A burst waiting for its last segment, a second one aborted with no payload and a third admitted gave a third grant that overwrote the first burst's descriptor (run confirmed).
     - serious
     - The descriptor and end queues hold five bursts per carrier, the most the trk credits allow, and a grant into a full queue is an assertion failure.
     - dmp unit seed ``aborted_backlog``
   * - DR-22
     - A plan count above the VNO's cap made btp scan the shadow bank or the next VNO's region.
     - minor
     - A count above the cap, or a cap below a count, is refused with PSLVERR.
     - btp unit seed ``count_over_cap``

   * - DR-23
     - The trk preamble, pilot, header and burst-total sums and the hdr distance count were added across their full width in one clock, against the rule that every accumulator spans at least two stages.
     - minor
     - Low and high halves one clock apart with the carry registered, and the distance as two half counts added a clock later. Results are unchanged.
     - every ``unit trk`` and ``unit hdr`` seed, bit-exact to the model; top-level ``one_carrier_qpsk`` and ``mixed_rates``
   * - DR-24
     - ``make lint`` passed while slang printed about 400 warnings under ``-Weverything``, and whole warning classes were switched off without a reason.
     - minor
     - The lint target fails on any warning of Verilator ``-Wall`` or slang ``-Weverything`` on the top level and every unit file list. Waivers sit in ``rtl/dbd_lint.vlt`` and ``rtl/dbd_lint_slang.f`` with one reason each.
     - ``make lint``
   * - DR-25
     - With A over capacity on four carriers, B has at most about 7.8 Msym/s of the 24 Msym/s aggregate and would need about 20 iterations per codeword to stay backlogged, so no set-up gives B a backlog and every CRC passing at once.
     - minor
     - Isolation is measured in two scenarios: B backlogged with its share measured, and B at its full load with nothing lost and every CRC passing, each with A's records matched one by one.
     - top-level ``target_isolation`` and ``target_isolation_no_loss``
   * - DR-26
     - No test set phase noise or a Doppler ramp, so pilot tracking with unwrapping had never met a drifting phase.
     - minor
     - The channel model gains a ship-motion Doppler ramp and oscillator phase noise at 14 GHz, with residual frequency errors that wrap the pilot phase inside a burst.
     - trk seeds ``heave_and_roll`` and ``pilot_wrap``; top-level ``ship_motion`` and ``ship_motion_fade``
   * - DR-27
     - det keeps the symbol stream full while a preamble's estimate is ready. The replay waited for an empty forwarding queue, so ``lre_est_valid`` could be held off without bound and both preamble buffers stayed full (run confirmed on the old RTL: 0 of 8 estimates under a full stream).
     - serious
     - A replay waits only for the symbols queued before its preamble ended, then takes priority, so it waits at most 193 clocks. The queue is 256 deep, which holds the 193 symbols two stacked L0 = 96 replays leave.
     - lre unit seed ``full_stream``; checker properties ``a_replay_wait_bound`` and ``a_queue_peak``
   * - DR-28
     - The lre lane sums, weighted sum, phase sum, CORDIC angle and derotator phases were added in one clock each, against the two-stage rule.
     - minor
     - Low and high halves with a registered carry. The estimate takes 5 clocks more, 580 at L0 = 96.
     - every ``unit lre`` seed, bit-exact to the model; top-level ``one_carrier_qpsk`` and ``mixed_rates``
   * - DR-29
     - A marked sample dropped by a full mf input FIFO lost its superframe marker, so det waited four superframes for the next marker of that number (run confirmed on the old RTL).
     - serious
     - The FIFO holds a dropped marker and its number and writes them with the carrier's next accepted sample. A newer marker wins, and a held marker is cleared while the carrier is disabled.
     - mf unit seed ``overflow_at_strobe``; checker properties ``a_mark_held``, ``a_mark_written`` and ``a_mark_released``
   * - DR-30
     - The ddc NCO phase, the six-term halfband sum and the mf Farrow phase were each added in one clock, against the two-stage rule.
     - minor
     - Each is split over two clocks with the same values. The ddc mixer and each halfband stage take one clock more, and the mf Farrow phase is kept as even and odd words so its latency is unchanged.
     - every ``unit ddc`` and ``unit mf`` seed, bit-exact to the model; mf seed ``back_to_back`` (a carrier due in consecutive clocks) with checker ``a_phase_landed``
   * - DR-31
     - The LLR buffer read data left sch straight from the SRAM macros, which take 9.0 ns from clock to data at the slow corner, and missed the unit's port budget by 0.77 ns.
     - serious
     - sch registers the read data, so data follow the grant by three clocks. ldpc writes each word into the posterior RAM in the clock it arrives, so decoder clocks per codeword are unchanged (542.6 on the back-end throughput test before and after).
     - ``make synth`` (sch); sch checker latency properties; ``unit sch`` seeds; ``unit backend throughput``
   * - DR-32
     - out read one LLR word at a time, about 10 clocks per 6 W beats, and ``wvalid`` could pause inside a burst.
     - minor
     - Payload words are read ahead into a two-word queue under a credit, and the W FIFO releases a burst only when all its beats are in. Beats leave on consecutive clocks (1.00 per clock inside bursts, 0.60 on the old design).
     - out unit seed ``line_rate``; checker properties ``a_w_no_gap`` and the queue credit checks
   * - DR-33
     - The out statistics counters summed up to five events and added the sum to the counter in the same clock.
     - minor
     - The per-counter sum is registered first and added in the next clock, so counts appear one clock later.
     - ``unit out calm_sea``; top-level ``bus_error``
   * - DR-34
     - det placed a window's nominal preamble position without the ddc and mf filter delay, so the search half-width W had to cover 19 to 25 samples of known delay on top of the timing uncertainty.
     - minor
     - A per-carrier register ``CAR_FDELAY`` gives the filter delay in 2-sps samples, and the nominal position adds it. W now covers only timing uncertainty (W = 1 is the smallest legal value, the scenarios use W = 2).
     - det unit seeds ``narrow_window_slow`` (0.25 Msym/s) and ``narrow_window_fast`` (16 Msym/s) at W = 1; every top-level scenario
   * - DR-35
     - A Gardner pipeline valid forced high in reset (mutant M32) survived every test, because the loop state it touches is cleared at each burst start.
     - minor
     - Checker properties require every stage valid of the correlator, interpolator, symbol and Gardner pipelines to follow the previous stage's valid by one clock.
     - det unit seed ``calm_sea`` kills M32
   * - DR-36
     - The det power sums and position update were accumulated in one clock, and the correlator, interpolator and Gardner products took one stage.
     - minor
     - The sums are split over two stages and every product uses the shared two-stage multiplier. Results are unchanged.
     - every ``unit det`` seed, bit-exact to the model
   * - DR-37
     - The top-level model decided aborts after admission, refused table writes, flushes and quota drops from latency estimates with margins, so no scenario put them close together, and one marker per 2-bit superframe number limited a scenario to four superframes.
     - minor
     - A checking mode gives each burst a set of allowed outcomes and checks the run afterwards from the AXI port, interrupt, APB and scheduler logs. Markers are kept by a running superframe index.
     - top-level ``random_north_sea`` and ``random_monsoon`` (8 VNOs, 8 carriers, 23 superframes with a reset)
   * - DR-38
     - A W1C clear, an IRQ mask write, a RING_CONS write, a RESTART or disable, AXI_STOP, a quota or enable write, a plan write and a carrier disable could each meet a hardware event in one clock, and the specification gave no outcome for most of these pairs.
     - minor
     - The interface note lists every such pair with its outcome.
     - 38 directed unit tests of the benches ``meet_out``, ``meet_sch``, ``meet_btp``, ``meet_det``, ``meet_ldpc`` and ``meet_hdr``, at least one per pair
   * - DR-39
     - VNO 3 has two records in flight, the first gets SLVERR and halts the ring, RESTART is written, and then the second record also gets SLVERR. The later error cleared the pending restart, so the ring stayed halted with nothing in flight until software wrote RESTART again (run confirmed, ``VNO_STATUS`` = 0x306).
     - serious
     - A pending restart is kept through later error responses of the halted ring.
     - ``unit meet_out restart_before_late_error``; checker property ``a_restart_clears``
   * - DR-40
     - RESTART written in the clock of the error response that halts the ring reached the tracker one clock later, when the ring was already halted, and restarted it although the ring was not halted when the write took effect (run confirmed).
     - minor
     - RESTART is taken only if the ring was halted in the clock of the write.
     - ``unit meet_out restart_at_halting_error``; checker property ``a_clear_asked``
   * - DR-41
     - VNO 5 holds one page with quota 2, and a write lowers the quota to 1 in the decision clock of a second request. The grant used the old quota, so the VNO held two pages against a quota of one (run confirmed, ``a_quota`` fired).
     - serious
     - The grant is checked again in its first allocation clock against the quota at the port. A grant that no longer fits takes no page and is refused as 'quota'.
     - ``unit meet_sch quota_at_admission``; checker properties ``a_quota`` and ``a_quota_take``
   * - DR-42
     - Whole-block timing at the slow corner found 128 failing endpoints in mf, 0.65 ns short, from the calendar's carrier copy through the step select, the step range compares and the phase add into the Farrow phase words.
     - serious
     - The limited step is registered per carrier, so the range compares leave the path. The step field changes only while its carrier is disabled.
     - ``make synth``; every ``unit mf`` seed, bit-exact to the model
   * - DR-43
     - After the det accumulators were split, unit synthesis found det 2.57 ns short (``make synth``): the round-robin pick was encoded into ``do_car``, which drove the selects of every wide context mux (position, symbol count, send index, end code, phase) with a fan-out of over 60.
     - serious
     - The issuing carrier's context is selected by the one-hot issue vector, AND-OR per carrier, so the encoded pick drives only the issue registers. Results are unchanged.
     - ``make synth`` (det); every ``unit det`` seed; top-level ``one_carrier_qpsk`` and ``mixed_rates``
   * - DR-44
     - The ldpc layout at 8 lanes had +0.02 ns after clock-tree synthesis on the path from the matrix macro's read data (9.1 ns from the clock at the slow corner) through the edge-position and last-layer compares to the next fetch address.
     - minor
     - Both compares are registered one clock ahead, so the read data only gates the wrap to the next address. Decoder clocks per codeword are unchanged.
     - every ``unit ldpc`` seed; ``backend throughput`` (542.6 clocks per codeword); checker properties ``a_fetch_pos_full`` and ``a_fetch_layer_final``
   * - DR-45
     - The btp layout had -0.32 ns at the slow corner after global routing, from the entry register through the carrier select of clocks per symbol into a 24 by 12 partial product.
     - serious
     - The product is formed from three 24 by 8 parts and summed in the next stage as before, so the due times are unchanged.
     - every ``unit btp`` seed, bit-exact to the model; ``make pnr UNIT=btp``
   * - DR-46
     - In noise-only windows at about 100 LSB rms and eta 0x4000, det detected 363 of 1,024 windows where the model detects 276 (top-level ``full_plan``). The threshold eta P^2 took its middle part from one hypothesis but its low part and high words from the next one in the pipeline. T is small there, so its low bits changed the decision and the peak. On real bursts G is far above T, so no record was affected.
     - serious
     - The low part and the high carry-save words are registered one more stage, so all three parts of eta P^2 belong to the same hypothesis. Latency is unchanged.
     - ``unit det empty_windows`` (fails before the fix); top-level ``full_plan`` with ``dv/top/run_buses.sh``
   * - DR-47
     - Layout runs timed the ports from the clk port. After clock-tree synthesis every input then needed the depth of the tree as hold delay (4,949 hold endpoints and -0.34 ns left in sch), and that delay ate the setup budget of paths from an input to an output (hdr -0.02 ns, det_samp -0.15 ns, trk_est -0.12 ns).
     - minor
     - The port budgets are measured from the clock at one flop of the design (``-reference_pin``), which stands for the flop at the far end of the port on the same clock tree. ``make pnr_report`` times every run against the constraints of the revision it reports.
     - ``make pnr`` (hold repaired at clock-tree synthesis in hdr, btp, sch and out)
   * - DR-48
     - The ldpc layout at 8 lanes failed setup by -0.47 ns after clock-tree synthesis at the slow corner. The matrix macro's read data (8.92 ns from its clock) still drove the whole fetch next-state logic: end of layer, wrap, next address, edge position and layer count.
     - serious
     - Every fetch register's next value is built for both states of the end-of-layer bit from registers only, and the bit selects in the last mux. The end address follows the address in flight until the end is known, so it no longer loads on the bit. Unit synthesis goes from +0.51 ns to +1.33 ns. Outputs are unchanged in every clock.
     - every ``unit ldpc`` seed; ``backend throughput`` and ``backend isolation``; checker properties ``a_fetch_pos_full`` and ``a_fetch_layer_final``
   * - DR-49
     - Parts of five units were in no layout run: the det acquisition engine (122,077 cells at its smallest setting), the det, mf, lre and trk tops with their macros, and the lre engine (665 lines, past the split guideline, 124,046 cells). The trk reader (682 lines of logic) was past the guideline too.
     - minor
     - The det correlator is split into its tap array and metric and the peak into its own module, and the det top holds only wiring. mf's control, lre's buffers and queue, and trk's symbol store move into their own modules, the lre engine becomes four modules under a wrapper, and the trk reader four stages. No register is added or removed.
     - every ``unit`` seed of det, mf, lre and trk; ``top one_carrier_qpsk`` and ``mixed_rates``; the M12 and M13 proofs; a Yosys equivalence check of the trk reader split, run once when the split was made and not kept as a make target
   * - DR-50
     - The hdr layout had -0.01 ns after global routing on a path from the ``cfg_hdr_dmax`` input through the distance check, the pass decision and the pending-code count to the ``hdr_code_pend`` output. A path from an input straight to an output gets only the 40% of the period that the two port budgets leave.
     - minor
     - hdr copies the distance threshold into a register before the check. A write of ``HDR_DMAX`` reaches the check one clock later, which no header can see because a header takes more than 32 clocks.
     - every ``unit hdr`` seed; ``make synth`` (hdr unit slack +3.79 ns, was +2.27 ns); ``make pnr UNIT=hdr``
   * - DR-51
     - The btp layout had -0.14 ns after global routing from the ``cfg_car_cps`` input through a chain of 11 buffers, the carrier select and the first partial product of the due time.
     - minor
     - btp copies the per-carrier clocks-per-symbol factors and due-time offsets into registers next to the select. A write reaches the due-time pipeline one clock later, and software changes a carrier's fields only while the carrier is disabled (interface specification, carrier registers).
     - every ``unit btp`` seed, bit-exact to the model; ``make pnr UNIT=btp``
   * - DR-52
     - ``make synth`` gave sch -5.77 ns at the slow corner. Synthesis had merged the completion read copy of the descriptor with the ``sch_rec_desc`` port flop, because both were plain flops with the same data and enable, and the repair step of ``make synth``, which runs without placement, then left that flop's 516 loads (the read address of the Es/N0 store) unbuffered at 5.5 pF. With the copy apart it still left the copy's 514 loads unbuffered (-4.87 ns).
     - serious
     - The copy gets an asynchronous reset, so it is a different cell and is never merged with the port flop. The repair step of ``make synth`` uses the buffering for unplaced designs (``repair_design -pre_placement``), which builds trees for such nets, so every unit was repaired and timed again. The layout flow buffers after placement and was not affected.
     - every ``unit sch`` and ``meet_sch`` seed; ``make synth`` (sch unit slack +1.47 ns)
   * - DR-53
     - The burst Es/N0 estimate read high by +0.13 to +0.91 dB against the accuracy bound of the tracking note (bias within +/-0.25 dB from 0 to 15 dB). It summed the coherent magnitudes of blocks that each take their own phase (preamble, header, every pilot block), so each block removed a degree of freedom from the noise term, and the magnitude of the short noisy pilot blocks added more at low Es/N0. The header estimate, which sets the LLR scale, had the same bias.
     - serious
     - Both estimates use the per-block powers: the sum Q of each block's squared coherent magnitude over its length, the energy T and the block count k give Es/N0 = (nQ - kT) / (n (T - Q)), which has no bias from the block phases. Block power over the preamble length uses a 64-entry reciprocal table. The pipeline stays 29 clocks.
     - ``make test`` (``dv/model/measure_esno.py``, 72 points, fails before the fix); every ``unit trk`` seed bit-exact to the model; ``top one_carrier_qpsk`` and ``mixed_rates``
   * - DR-54
     - A CAR_CTRL write that disables a carrier in the clock a window refill of that carrier is chosen. The sample buffer checked the refill after the carrier's written-word count had restarted, so the word looked not yet written and the request got neither a grant nor an overrun. The window kept the word pending, and after the next enable every burst of the carrier stayed in Collect until reset (``random_squall``, clock 860,825, ``a_fill_settles``).
     - serious
     - The buffer answers a refill of a disabled carrier as an overrun. The context already puts the disable first, so the burst ends as 'carrier disabled' in Collect and with END ABORT in its payload, and the pending word is released.
     - det unit seed ``disable_in_collect`` (fails before the fix); checker property ``a_fill_settles``. The top-level ``random_squall`` found it, and its stimulus has since changed, so it no longer replays that clock
   * - DR-55
     - A good release emptied its record slot in out one clock before RING_PROD counted it. A record of the same VNO numbered in that clock got RING_PROD plus the occupied slots, one too low, so it was written into the ring entry and with the SEQ of the record just released, overwriting it, and was later released against an entry it had not written. In ``random_gale`` the two records of VNO 3 held by a response stall were released in consecutive clocks with a third queued, and ``a_good_written`` failed at clock 563,258.
     - serious
     - The record number and the ring room use the producer index of the next clock, which includes a good release in the same clock, so a new record's number is RING_PROD plus the records started and not released. The release checker clears an entry's written flag at every good release, so a release from an entry that was not written again fails.
     - ``unit out`` seeds ``calm_sea`` and ``stormy_night`` (two records answered back to back with a third queued, fail before the fix); top-level ``random_gale`` with its check; checker property ``a_good_written``
   * - DR-56
     - A window refill held by sample writes while its carrier is disabled. The buffer answered it as overwritten in every clock in which the carrier was low, but the request stays until a clock without a write, and after the enable that clock found the restarted written-word count, so the word looked not yet written and got neither a grant nor an overrun (``a_fill_settles``). A refill chosen in the single low clock of a one-clock disable was never answered, and the carrier's bursts stayed in Collect.
     - minor
     - A refill is answered only in a clock without a write, the clock in which it leaves. The buffer refuses it as overwritten when its carrier was disabled in any clock from its choice on: in that clock, in the clock before (the choice) or in a clock in which it was held, which a flag kept with the held request records.
     - det unit seeds ``refill_across_disable`` (3 clocks low) and ``refill_across_pulse`` (1 clock low), both failing before the fix; checker property ``a_fill_settles``
   * - DR-57
     - The decoder used one min-sum offset, 1 LLR step, for every code. Rate 1/3 at N = 6,144 lost 0.29 dB against floating-point belief propagation at 1% block error rate (``make model``), above the 0.25 dB of the requirement. At -0.55 dB it had 3.3% block errors over 2,000 frames, where belief propagation on the same 6-bit LLRs had none. Rate 1/3 decodes near -0.5 dB Es/N0, and there its check messages need a larger offset. A 6-bit message (3.4%), a 9-bit posterior (3.3%) and a finer offset with one more fraction bit (0.3% at best, with 1.5 steps) gained nothing over offset 2 (0.3%), and at rate 1/2 offset 2 was worse than 1 (2.0% against 1.4%).
     - serious
     - The offset is held per layer in the two spare bits of the matrix word (OFFSET, the offset minus 1, 1 to 4). The decoder takes it from the layer's last word, and it travels with the edge to the lanes. The two rate-1/3 default codes use 2 and the others 1 (``scripts/gen_codes.py``). Widths, the directory copy and the other units are unchanged.
     - ``make model`` (n6144_r1_3 0.17 dB, n1536_r1_3 0.10 dB, the other eight unchanged); every ``unit ldpc`` seed bit-exact to the model, with a stall code whose layers take offsets 1 to 4 and whose words before each layer's last carry other fields (``storm_front`` fails when the lanes take the offset of a layer's first word); checker property ``a_beta_copies`` and cover ``c_beta_max``; top-level ``random_north_sea`` (rate-1/3 records)
   * - DR-58
     - VNO 3 has record A built and waiting for its write response while the builder starts record B. A's response is SLVERR in the clock in which B's start reaches the tracker. The tracker marked only A as bad and took B's state from the halt flag, which rises one clock later, so B was released as good. RING_PROD then moved over A's failed entry, the records-written counter counted B and RECORD was set (run confirmed, ``VNO_STATUS`` = 0x307, RING_PROD = 1).
     - serious
     - A record that starts in the clock of an error response of its VNO is marked bad, like a record that starts while the ring is halted.
     - ``unit meet_out bus_error_at_record_start`` (aimed at that clock, fails without the fix on checker property ``a_good_no_error`` and on RING_PROD, ``VNO_STATUS`` and both counters); the other ``meet_out`` cases, every ``unit out`` and ``backend`` seed and the top-level bus error scenarios
   * - DR-59
     - MODCOD entry 1 names code 11, whose directory entry software has not written yet (LAYERS = 0). A header that selects entry 1 passed, so the burst was admitted with a directory copy of no layers and no columns, and the decoder then read matrix and posterior words the code does not own.
     - serious
     - Check 3 of the header validation also requires LAYERS other than 0 in the named directory entry, so such a header is the drop 'header mismatch' and writes no LLR.
     - ``unit hdr unloaded_code`` (MODCOD entries 1 and 4 name empty directory entries; fails without the fix with 42 errors); top-level ``code_not_loaded`` (a code loaded and cleared between superframes; fails with the check forced to pass, on a page held for the burst); the other ``unit hdr`` seeds and ``meet_hdr``
   * - DR-60
     - VNO 3 has record A sent and waiting for its response. Record B is popped from the queue to start in the clock of A's SLVERR, and RESTART is written in the next clock. A is released as 'bus error', and with the queue empty and B still in the record builder, HALTED cleared three clocks after the error. B then reached the tracker as good, was written and released over A's failed entry (RING_PROD 1, ``VNO_STATUS`` 0x207, one record written, run confirmed).
     - serious
     - The builder marks a record from its pop until its start reaches the tracker, and RESTART clears HALTED only when the VNO has no such record either, so B starts behind the halt and leaves as 'bus error'.
     - ``unit meet_out restart_after_error_at_pick`` (fails without the fix on checker property ``a_clear_empty`` and on RING_PROD, ``VNO_STATUS`` and both counters); the other ``meet_out`` cases, every ``unit out`` and ``backend`` seed, the ``dbd_out`` formal tasks and the top-level bus error scenarios
   * - DR-61
     - Carrier c is enabled by a CAR_CTRL write whose access clock is the clock P of a superframe strobe. The ddc takes the strobe's sample in P, while the carrier is still disabled, so no marker comes for that superframe, and det sees the strobe in P + 1 with the carrier enabled and marked the entry invalid instead of missed. The superframe's windows of c waited at the head of its queue for the next strobe of the same number, later windows of c were dropped as 'plan conflict', and the waiting window then ran on a superframe four strobes later (found by reasoning, confirmed against the RTL).
     - serious
     - The entry is missed when the carrier was disabled in the clock before ``ddc_sf_pulse``, so the windows leave as 'carrier disabled' as after any later enable, and the carrier carries bursts from the next superframe.
     - top-level ``carrier_enable_at_strobe`` (enables at P - 1, P and P + 1); det unit seed ``enable_at_strobe`` (enable in the clock of the pulse, one before and one after); checker property ``a_enable_at_strobe_misses``
   * - DR-62
     - A carrier disable of one clock restarts the carrier's epoch in the sample buffer. A burst detected before it and waiting in the burst slot started Collect afterwards on old-epoch positions, and a burst disabled during its estimate, header or admission wait reached its payload with the carrier enabled again. Both waited for words that the new epoch writes only after as long as the carrier had run before, with the burst's pages held (found by review).
     - serious
     - The context keeps whether the carrier was disabled since the slot's detection and since the burst's start. The first drops the burst as 'carrier disabled' when it starts, and the second ends it with END ABORT when it enters its payload, before it reads a payload sample. A disable after the acquisition engine's last read of a window is DR-65.
     - det unit seeds ``short_disable_slot`` (one and three clocks, burst in the slot) and ``short_disable_header`` (one clock in the admission wait and in the header wait)
   * - DR-63
     - A code loaded at run time has C_K = 13, so its last write-back word holds one column. The read of column 11 completes word 1 and, one clock later, the read of column 12 completes word 2, both while the write request is low. Word 1's request rises in the next clock, dmp holds the LLR buffer port, and word 2 then loads the write registers over word 1, which is never written. The record carries CRC_OK with payload bytes 48 to 95 not decoded.
     - serious
     - A read that completes a word goes only when no completed word is in the read pipeline and the write request is low or granted, so the request is free when the word loads. The last write of such a code comes C_K + 3 clocks after the stop decision, and the model counts it.
     - ldpc unit seed ``single_column_word``, with the write grant withheld in the first clock of every request and with every grant at once (fails without the fix on checker property ``a_wr_load_free``, and on 27 unwritten words with the checker left out); the other ``unit ldpc`` and ``meet_ldpc`` seeds; top-level ``ldpc_writeback_busy`` (the code loaded at run time, 16APSK bursts on carriers of 16 and 8 Msym/s with random gaps, fails without the fix on ``a_wr_hold``)
   * - DR-64
     - STATUS read in the first access after a reset (setup phase in clock 2) returns 0, because AXI_IDLE was reset to 0 and set one clock after reset ends. Every other region 0 register reads its reset value then.
     - minor
     - AXI_IDLE is reset to 1, because nothing is outstanding in reset.
     - top-level ``reset_values_first_access`` (STATUS, ID and every VNO_STATUS read with the access phase in clock 3 after a power-on and after resets in mid-traffic; fails without the fix on STATUS)
   * - DR-65
     - One carrier at 10 Msym/s with a burst in every superframe. CAR_CTRL.EN is low for 3 to 8 clocks after the acquisition engine's last read of a window, while the correlator drains and the peak, fraction and division run. The engine tested the enable only during its reads, so the result wrote the burst slot and E(c) from the old epoch, the next superframe's burst ended as 'plan conflict' or 'header error', and 9 of 24 pulses lost a later burst (run confirmed).
     - serious
     - The engine keeps a flag of any disable from the pick on, and a DETECT or NO_DETECT found with it set leaves as 'carrier disabled' without writing the slot or E(c). A disable in the clock of the result is left to the burst slot, which drops the burst when it starts. The rule of the detection note covers every clock of the window.
     - det unit seed ``disable_in_result`` (pulses in the drain, the fraction step and the division; fails without the fix, and checker property ``a_slot_of_one_epoch`` fires); top-level ``disable_at_acq_result`` (40 pulses of 3 to 8 clocks from 49 clocks before the estimated result to 34 after, each next burst's record required; 9 of 40 lost without the fix)
   * - DR-66
     - A one-clock disable in the clock before a head window is prepared marked its marker entry missed a clock too late for the head, so the window kept the old epoch's marker, searched new-epoch samples and detected, and the real window was a plan conflict. Separately, the two-word sample window of a carrier kept its words after a burst ended, and a burst of a later epoch whose first word had the same index built its first PRE symbol from old-epoch words (found while auditing DR-65, run confirmed).
     - serious
     - The prepared window takes the disable itself as missed, and the sample window is emptied whenever its carrier computes no symbols.
     - det unit seeds ``disable_at_marker`` and ``window_after_disable`` (each fails without its fix)
   * - DR-67
     - One carrier at 10 Msym/s. 150 to 550 clocks after a burst's last header symbol, CAR_CTRL is written with EN = 0, then with EN = 0, L0 70 to 68 and UWSEL 3 to 0, then with EN = 1. The burst past its PRE run read L0 and UWSEL live, took its header at the new length and ended as 'header error' or 'header mismatch' instead of 'overrun' or 'carrier disabled' (run confirmed).
     - serious
     - The burst context copies L0 and UWSEL at the burst start, and the PRE run, the header sends, the phase counts and ``det_bst_l0`` use the copy. W, FDELAY and LOOP need no copy, because a window copies W at its pick and any disable ends a burst before a symbol of the new settings is sent.
     - det unit seed ``l0_rewrite_past_pre`` (fails without the fix on checker property ``a_header_length``); top-level ``car_ctrl_rewrite_in_flight`` (21 write offsets from 150 to 550 clocks; 9 end as 'header error' without the fix); checker property ``a_preamble_length``
   * - DR-68
     - Bursts at 15 dB placed 0.3 sample off the matched filter's sample grid read their Es/N0 0.7 to 1.2 dB low. Near its peak the correlation metric follows the fourth power of the pulse, which is flatter than a parabola, so the parabola fraction read the offset about half short (0.15 for 0.3 sample), the preamble and header were taken off the symbol centre, and their intersymbol interference entered the known-symbol sums of the Es/N0 estimate as noise. The earlier measurement fed the estimator symbol-spaced samples and could not show it.
     - serious
     - The divider quotient indexes a 128-entry constant table that maps the parabola fraction back to the offset (``scripts/gen_det_frac.py``), after the quotient register, so the engine's clock count is unchanged.
     - ``make model`` (``measure_esno_timing.py``, 168 points from 0 to 15 dB, every modulation, L0 = 32 and 96, offsets 0 to 0.5 sample, bias -0.18 to +0.23 dB); top-level ``esno_off_grid`` (40 records 0.28 to 0.34 sample off the grid, mean bias checked within +/-0.25 dB; -0.87 dB without the table)

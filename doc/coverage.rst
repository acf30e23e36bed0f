Coverage
========

``make test`` builds every unit and top-level test with line and cover-point counters (Verilator ``--coverage-line --coverage-user``, no toggle coverage), and each run writes one ``coverage.dat``.
``make coverage`` merges the data of the last ``make test`` with ``verilator_coverage`` and writes ``build/coverage/report.txt`` through ``scripts/coverage.sh``.
The test run records a digest of ``rtl/``, ``dv/``, ``scripts/`` and the Makefile, and when the sources have changed since, or no data is there, ``make coverage`` runs the test list again with counters first.
The suite therefore runs once in CI, and the numbers describe exactly the runs that passed or failed in ``make test``.
``make test COVERAGE=0`` builds without counters, for quicker runs while working.
Model tests (``py`` lines) touch no RTL and give no data.

What counts
-----------

Only files of ``rtl/dbd_top.f`` are counted, so testbenches, checkers and RAM models are left out.
Counts are summed over instances and runs for each source location.

* A line is a source line that Verilator gives a line or branch counter: statements in ``always`` blocks and functions, the arms of ``if`` and ``case``, and the operands of ``?:``. It is hit when any counter on it is nonzero.
* A branch is one arm of a decision: both arms of every ``if`` (an absent ``else`` is an arm of its own), every ``case`` item and both operands of every ``?:``, in procedural code and in continuous assignments.
* Continuous assignments without ``?:`` carry no counter, and code in a generate branch that no build elaborates is not seen at all.

Verilator 5.052 itself files the two-armed ``if`` and ``?:`` counters as type ``branch`` and the ``case`` items and ``if``/``else if`` chains as type ``line``. We count all of these as branches, because together they are every arm of every decision.
There is no condition or expression coverage in these numbers.

The target fails when lines or branches are under 90% in total, when an exclusion has no reason or matches no counter, or when a cover point of the top or of a unit checker has no hit and is not listed in ``dv/cover_holes.txt`` with its reason.
A run that fails its own checks still contributes its counts, and the report names it.

Exclusions
----------

Exclusions are listed in ``dv/coverage_waivers.txt``, one per line: the file, a line, a line range or a ``/pattern/``, and the reason.
An excluded line leaves both the line and the branch counts.
We exclude only code that no legal stimulus can reach:

* the ``default`` item of a constant table whose ``case`` lists every index value (interpolator, sine, tracking, weight and ring-ratio tables),
* the ``default`` of ``atan_step`` in the tracking CORDIC, which is called only with listed stage numbers,
* the ``default`` of a state machine whose state register only ever holds listed states (``dbd_lre_ctrl``, ``dbd_lre_cordic``, ``dbd_hdr_fht``).

Rows of a table that a test can select, such as the 16APSK ring ratios of ``dbd_dmp_ring_rom``, are never excluded. The dmp seed ``every_ring`` selects every ratio.

Cover points
------------

``dv/checkers/dbd_top_cover.sv`` is bound to ``dbd_top`` and observes only the buses between units.
Each ``cover property`` is one counter of type ``user``, and the report lists its hits. A point without a hit is a hole.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Event
   * - ``cp_offset_at_range_edge``
     - a frequency estimate at 0.95 of the range 1/(N+1) cycles per symbol or beyond, with N = L0/2
   * - ``cp_adjacent_end_ring_full``
     - END DONE of a burst whose slot ends in the same clock as the last finished burst of an adjacent carrier, while an enabled VNO has no ring entry free
   * - ``cp_reserved_modcod_no_payload``
     - a header of the right VNO refused for an invalid or MOD = 3 MODCOD entry, then the burst end from trk with code REJECT
   * - ``cp_header_distance_no_payload``
     - a header error (distance above ``cfg_hdr_dmax``), then the burst end from trk with code REJECT
   * - ``cp_swap_during_straddle``
     - END DONE of a burst whose slot spans a strobe at which another VNO's plan swapped
   * - ``cp_dr1_fast_burst_slow_window``
     - a 16 Msym/s burst detected while a 0.25 Msym/s carrier has a window open
   * - ``cp_dr2_slow_l0_96_full_load``
     - a 0.25 Msym/s burst with L0 = 96 detected while the enabled carriers add up to 24 Msym/s
   * - ``cp_dr3_time_order_across_carriers``
     - a VNO window issued after one of the same superframe on another carrier with a later start in symbols
   * - ``cp_dr3_swap_after_disabled_head``
     - a window from the swapped bank of a VNO that had a window dropped as carrier disabled
   * - ``cp_dr4_straddle_record``
     - a record for a burst whose slot spans a superframe strobe
   * - ``cp_dr5_abort_after_admission``
     - END ABORT from det
   * - ``cp_dr6_modcod_rewrite_in_use``
     - an accepted MODCOD write while a granted burst with that MODCOD is still in demapping
   * - ``cp_dr6_code_write_refused``
     - a refused decoder table write while a code is held
   * - ``cp_dr7_fast_carrier_done``
     - END DONE on a 16 Msym/s carrier
   * - ``cp_dr8_pages_beyond_old_buffer``
     - more than 42 LLR pages held
   * - ``cp_dr9_capped_decode``
     - a decode that ends at its iteration cap
   * - ``cp_dr9_other_vno_after_capped``
     - the next dispatch after a capped decode goes to another VNO
   * - ``cp_dr10_slverr_two_outstanding``
     - SLVERR with two or more write bursts outstanding
   * - ``cp_dr11_flushed``
     - a codeword counted as flushed
   * - ``cp_dr12_abort_at_dmp_end``
     - a dmp end report with code ABORT
   * - ``cp_dr13_drained_after_disable``
     - a disabled VNO's last page freed
   * - ``cp_dr14_plan_conflict``
     - a window dropped as plan conflict
   * - ``cp_dr15_reset_after_axi_stop``
     - ``rst_n`` asserted with CTRL.AXI_STOP set and no AXI burst outstanding
   * - ``cp_dr16_window_ahead_of_marker``
     - a window whose superframe marker has not yet left mf on its carrier

Slot times in the checker are computed from the strobe of the window's superframe as ``round((start + len) cps / 2^14)`` clocks, the rule of the due time without its offset.

The unit checkers in ``dv/checkers`` carry cover points of their own (names starting with ``c_``).
The report lists them after the points of the top, summed over every instance and run, and a hole there fails the target as one of the test plan does, unless ``dv/cover_holes.txt`` lists it as ``file:label`` with its reason.
Every ``cover property`` of these files and of ``dbd_top_cover.sv`` must carry a label on the line before it, so that none is left out of the count, and an entry of ``dv/cover_holes.txt`` that names no cover point fails too.
The target also fails when the data holds no line or branch counter of ``rtl/dbd_top.f`` at all, instead of reporting 100% of nothing.
One of them is checked by a test as well. ``c_loop_depth_max`` of the det checker counts issues at which a carrier has the most loop symbols in flight that the sample window allows, and the det unit seed ``catch_up`` fails unless its run reaches that depth.

Results
-------

The current totals are those of the CI run on commit ``d93f0db`` (Results, section CI run).
The per-unit numbers below are older. They come from the ``make test`` and ``make coverage`` run on a clean clone of the revision before the last det and mf timing fixes (129 runs, 26 of them top-level scenarios). Two ``meet_det`` runs failed to build there and wrote no data, and the cover point ``cp_dr16_window_ahead_of_marker`` had no hit.
The top-level scenario ``window_ahead_of_marker`` was added for it. It programs W = 16 on a 1 Msym/s carrier and starts the first slot of each superframe within W symbols of the boundary, so btp issues the window at the strobe, before the marker leaves mf. A coverage build of that scenario alone counts 3 hits, and the point is no longer listed as a hole. The table below predates it.
``dbd_top.v``, the unit tops without procedural code and ``dbd_lre_conj_mult.v`` carry no counter.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit / total
     - Lines
     - Branches hit / total
     - Branches
   * - ddc
     - 608/608
     - 100.0%
     - 363/363
     - 100.0%
   * - common
     - 43/43
     - 100.0%
     - 26/26
     - 100.0%
   * - mf
     - 373/373
     - 100.0%
     - 97/97
     - 100.0%
   * - btp
     - 239/240
     - 99.6%
     - 89/92
     - 96.7%
   * - det
     - 1266/1282
     - 98.8%
     - 429/441
     - 97.3%
   * - lre
     - 959/968
     - 99.1%
     - 584/593
     - 98.5%
   * - hdr
     - 197/197
     - 100.0%
     - 99/99
     - 100.0%
   * - trk
     - 1418/1419
     - 99.9%
     - 942/943
     - 99.9%
   * - dmp
     - 1081/1103
     - 98.0%
     - 385/399
     - 96.5%
   * - sch
     - 374/378
     - 98.9%
     - 172/178
     - 96.6%
   * - ldpc
     - 501/530
     - 94.5%
     - 254/260
     - 97.7%
   * - out
     - 758/765
     - 99.1%
     - 267/272
     - 98.2%
   * - total
     - 7817/7906
     - 98.9%
     - 3707/3763
     - 98.5%

23 of the 24 cover points are hit in that run.
The largest remaining line holes are in ldpc (94.5% of lines), det and dmp, and ``build/coverage/report.txt`` lists every missed line run and branch.

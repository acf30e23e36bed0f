========
Sign-off
========

Synthesis
=========

``make synth`` synthesizes every unit at full size with Yosys and times it with OpenSTA at the slow corner (1.08 V, 125 C) against its port budgets (section Port budgets).
Recovery and removal are timed with setup and hold, so the release of the reset is timed from the ``rst_n`` port of each unit to every flop (section Reset release).
A unit fails when one of its outputs is driven through logic other than buffers and inverters and has no budget of its own in ``syn/constraint.sdc`` (the ``PORTS`` line of its ``sta.log``).
Each unit netlist is also written as an OpenSTA timing model.
The block is then timed in two ways:

* Every path between units against the timing models of the eleven unit netlists, and the reset from the synchronizer to every unit (the model step, which ``SYNTH_BLOCK=models`` runs alone).
* The whole block, linked from the unit netlists with every path between units through the top-level wiring, repaired and timed under an address-space limit (``SYNTH_BLOCK_MEM_GB``, 18 GB).

The target refuses a unit netlist older than its sources, and ``SYNTH_UNITS=top`` redoes the block only.
A unit or the block whose Yosys log holds a warning that ``syn/elab_waivers.txt`` and ``syn/flow_waivers.txt`` do not waive gets a FAIL line after its timing, so its netlists and figures are still written.
It runs outside CI and takes about an hour on 3 jobs.

Synthesis results
-----------------

The figures are the worst slack after synthesis, port buffering and electrical repair, without wires, against the split port budgets.
Every unit netlist below matches the digest of this revision's sources.
det and ldpc were synthesized after their last changes, and the other units on the RTL of commit ``4693195``, which is this revision's for them.
The runs used 2 or 3 jobs beside three layout runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - SRAM macros
     - Std-cell area (mm2)
     - SRAM area (mm2)
     - Setup (ns)
     - Hold (ns)
   * - ddc
     - 667,192
     - 0
     - 7.85
     - 0
     - +4.17
     - +0.24
   * - mf
     - 308,194
     - 0
     - 3.70
     - 0
     - +3.98
     - +0.24
   * - btp
     - 18,847
     - 1
     - 0.31
     - 0.49
     - +2.60
     - -0.78
   * - det
     - 413,785
     - 3
     - 4.88
     - 1.25
     - +0.61
     - -0.81
   * - lre
     - 192,507
     - 2
     - 2.34
     - 0.19
     - +1.83
     - -0.73
   * - hdr
     - 25,019
     - 1
     - 0.43
     - 0.10
     - +1.47
     - -0.76
   * - trk
     - 232,380
     - 2
     - 2.75
     - 0.53
     - +1.78
     - -0.59
   * - dmp
     - 151,138
     - 0
     - 1.68
     - 0
     - +1.81
     - +0.24
   * - sch
     - 95,172
     - 12
     - 1.38
     - 3.53
     - +1.47
     - -0.79
   * - ldpc
     - 164,537
     - 74
     - 2.01
     - 5.39
     - +1.58
     - -0.76
   * - out
     - 124,723
     - 7
     - 1.66
     - 0.67
     - +2.35
     - -0.76
   * - units
     - 2,393,494
     - 102
     - 29.0
     - 12.15
     -
     -

The worst setup path of det runs from the sample window of ``dbd_det_samp`` (``u_samp.win_word``) into the fill distance of the sample buffer (``fill_word``), 91 cells deep.
The worst path of ldpc runs from the matrix macro output into the prefetch layer register, and of hdr from the ``ldpc_dir`` input through the code directory check to the ``hdr_code_pend`` output under the split budgets.
The worst path of trk is the ``dmp_seg_ready`` port into the segment scheduler.

The model step on these netlists (``make synth SYNTH_UNITS=top SYNTH_BLOCK=models``) gives +4.06 ns of setup between units (the ``paddr`` input into out), -0.58 ns of hold before hold repair (``u_out/cfg_wdata`` into btp) and the reset release of section Reset release.
The whole-block step on these netlists (``make synth SYNTH_UNITS=top``, 673 s of repair and timing under the 18 GB limit beside one layout run) gives +0.61 ns of setup on 2,409,566 cells with no failing endpoint, recovery included, on the same det path. The worst path ending in each unit has +5.06 (ddc), +4.00 (mf), +2.60 (btp), +0.61 (det), +1.75 (lre), +6.02 (hdr), +3.96 (trk), +4.65 (dmp), +2.74 (sch), +1.58 (ldpc) and +2.74 ns (out).

Hold is timed before clock-tree synthesis and hold repair, so the hold times of the SRAM data inputs show as negative here.
Hold repair runs only in ``make pnr``.

Timing limits
-------------

* The layout runs shrink some parts (the ddc stage select, the det final sum and leaving-tap select, the lre buffer read select, the ldpc rotators and CRC, the sch descriptor search), so the full-size timing of these parts rests on ``make synth`` alone.
* The register copies for fan-out (always blocks under ``(* keep *)``) have not been reviewed against the block-level timing. Copies that the block does not need are therefore still in the RTL, and synthesis may merge copies that have the same data, enable and reset (Design review, DR-52).
* The Gardner loop has no spare clock (13 of 14 clocks from issue to ring write) under the scheduling rule alone.
* The det sample window holds a carrier to 4 loop symbols in flight, where the ring read would allow 6, and the det checker bounds it at 4.
* The interpolator's sum of four products, the CORDIC micro-rotations, the ldpc running minimum and the sch DRR deficit each stay in one clock (Datapath, section Multipliers and accumulators).

Area
----

* ddc keeps 35,840 bits of halfband stage data in flops, because each output reads 11 taps of a stage at once (Datapath, section Digital down-converter).
* lre keeps its four preamble buffers (96 x 34 bits each) in flops, 96,454 cells in the flow's synthesis, where SRAM macros would take less area.
* The statistics are 128 flop counters, and several units replicate control registers for fan-out.
* The block-power Es/N0 estimate added 47,859 cells to trk (187,128 cells before it, 234,987 with it, ``make synth SYNTH_UNITS=trk`` on one job).
  Its sums used to ride the CORDIC tag (143 bits) through stages that only the header estimate needs.
  The estimator now carries 7 tag bits and fetches the sums from the reader in the clock the CORDIC result leaves, which brought trk to 232,435 cells (17,144 flops instead of 20,592, setup +1.760 ns against the unit port budgets).
  About 45,000 cells remain in the wide squares, 44-bit power sums and products of the estimate.

Layout
======

Every unit goes through the stock OpenROAD flow with ``make pnr UNIT=x``, from ``syn/config.mk`` and ``syn/constraint.sdc`` (slow and fast corners, 80 MHz, separate minimum and maximum delays on every port).
A unit under 40,000 cells runs whole.
A larger unit runs at a reduced size or as its sub-units, set only in ``syn/config.mk`` (the ``DBD_LAYOUT_`` macros of the include files and the ``LAYOUT_LIST_`` lines), so the RTL default stays full size.
A sub-unit run gives its ports the unit port budgets, which is pessimistic where a flop inside the unit drives the port.

The port budgets are measured from the clock at one flop of the design (``-reference_pin``), because the flop at the other end of a port sits on the same balanced clock tree.
Measured from the clock port, as in the runs before the revision of commit ``5837981``, every input needed the depth of the tree as hold delay (4,949 hold endpoints in sch), and that delay then ate the setup budget of paths from an input to an output (Design review, DR-47).

Port budgets
------------

A unit port gives the far side 30% of the period (3.75 ns) as its input or output delay.
That bounds a path between two units only where a flop sits at one end of the port.
Where logic drives a unit output and the unit at the far end also decodes it before its first flop, each of the two runs would allow itself 8.5 ns of the same clock.
``syn/constraint.sdc`` therefore splits 12.25 ns (the period less the setup uncertainty) between the two designs at such a port, by an output delay on the driver and an input delay on the load that add up to it:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 36

   * - Port
     - Driver, output delay (ns)
     - Load, input delay (ns)
     - Reason
   * - ``buf_rdata``
     - det_buf, 2.00
     - det_samp and det_acq, 10.25
     - The sample buffer macro drives the port from its read port and takes 9.1 ns alone. A register between would lengthen the Gardner refill, whose loop has no spare clock.
   * - ``hdr_code_pend``
     - hdr, 4.75
     - ldpc, 7.50
     - The pending counts and the pass decision on ``ldpc_dir`` of the current header, into the locked term of the ldpc directory.
   * - ``hdr_adm_valid``
     - hdr, 8.50
     - ldpc and sch, 3.75
     - The queue level behind two gates, into the directory lookup of ldpc.
   * - ``sch_vno_idle``
     - sch, 8.50
     - out, 3.75
     - The compare of the used count, into the drain check of out.
   * - ``dmp_wr_req``, ``dmp_wr_desc``, ``dmp_wr_word``, ``dmp_wr_data``
     - dmp (dmp_stage in layout), 8.50
     - sch, 3.75
     - The write buffer select of dmp, into the page lookup of sch.
   * - ``ldpc_wr_req``, ``ldpc_rd_req``, ``out_rd_req``
     - ldpc and out, 8.50
     - sch, 3.75
     - The sch port arbiter turns the requests into grants in the same clock.
   * - ``sch_dmp_gnt``, ``sch_ldpc_wgnt``, ``sch_ldpc_rgnt``, ``sch_out_gnt``
     - sch, 5.00
     - dmp, ldpc and out, 7.25
     - Every grantee decodes its grant before a flop, so a request, the arbiter and the grantee share the clock (3.75, 3.5 and 5.0 ns).

In the whole det unit the macro paths end in the det_samp window registers with +2.30 ns and in the det_acq FIFO with +2.53 ns, after 0.65 ns and 0.49 ns of logic.
Every other port keeps 3.75 ns on both sides.
``ldpc_dir`` keeps it too, because the directory flops of dbd_ldpc_cfg drive it straight, so hdr gets the rest of its 7.5 ns for the pass decision.

We found these ports in the unit netlists of ``make synth``.
In each unit we took the worst path of every port with OpenSTA, counted the cells on it other than buffers and inverters, and listed the inputs that reach an output without a flop.
The paths between the listed ports were then timed against the unit models in the model step.
The table gives the logic of each side and the slack in the block at the slow corner, without wires, on the RTL of commit ``4693195``. The det and ldpc fixes that came after it change no port named here, and the ldpc load of ``sch_ldpc_wgnt`` is now shorter (section Layout results).
The driver column is the delay from the clock to the driver's output, and the load column is the share the load needs up to its flop, including the setup time.

.. list-table::
   :header-rows: 1
   :widths: 46 12 12 12 18

   * - Path
     - Driver (ns)
     - Through (ns)
     - Load (ns)
     - Slack in the block (ns)
   * - hdr pending counts, ``hdr_code_pend``, ldpc locked term
     - 4.13
     -
     - 3.51
     - +4.61
   * - ldpc directory flops, ``ldpc_dir``, hdr pass decision, ``hdr_code_pend``, ldpc locked term
     - 0.36
     - 2.16
     - 3.51
     - +6.22
   * - ``hdr_adm_valid`` into ldpc
     - 1.04
     -
     - 4.28
     - +6.93
   * - ``hdr_adm_valid`` into sch
     - 1.04
     -
     - 1.56
     - +9.65
   * - ``sch_vno_idle`` into out
     - 1.06
     -
     - 2.18
     - +9.01
   * - ``dmp_wr_req`` into sch
     - 1.81
     -
     - 5.03
     - +5.41
   * - ``dmp_wr_word`` into sch
     - 1.55
     -
     - 4.78
     - +5.92
   * - ``dmp_wr_desc`` into sch
     - 1.55
     -
     - 3.47
     - +7.23
   * - ``dmp_wr_data`` into sch
     - 1.87
     -
     - 0.70
     - +9.68
   * - ``dmp_wr_req`` through the arbiter to ``sch_dmp_gnt``, into dmp
     - 1.81
     - 0.18
     - 1.89
     - +8.37
   * - ``dmp_wr_req`` through the arbiter to ``sch_ldpc_wgnt``, into ldpc
     - 1.77
     - 0.86
     - 3.66
     - +5.96
   * - ``dmp_wr_req`` through the arbiter to ``sch_ldpc_rgnt``, into ldpc
     - 1.77
     - 1.19
     - 2.49
     - +6.80
   * - ``dmp_wr_req`` through the arbiter to ``sch_out_gnt``, into out
     - 1.77
     - 1.94
     - 1.36
     - +7.18
   * - ``ldpc_wr_req`` through the arbiter to ``sch_ldpc_wgnt``, into ldpc
     - 0.37
     - 0.88
     - 3.66
     - +7.34
   * - ``ldpc_wr_req`` through the arbiter to ``sch_ldpc_rgnt``, into ldpc
     - 0.36
     - 1.20
     - 2.49
     - +8.20
   * - ``ldpc_wr_req`` through the arbiter to ``sch_out_gnt``, into out
     - 0.36
     - 1.95
     - 1.36
     - +8.58
   * - ``ldpc_rd_req`` through the arbiter to ``sch_ldpc_rgnt``, into ldpc
     - 0.37
     - 0.44
     - 2.49
     - +8.95
   * - ``ldpc_rd_req`` through the arbiter to ``sch_out_gnt``, into out
     - 0.36
     - 1.20
     - 1.36
     - +9.33
   * - ``out_rd_req`` through the arbiter to ``sch_out_gnt``, into out
     - 1.32
     - 0.58
     - 1.36
     - +8.99

Every side fits its budget with at least 1.2 ns to spare, so no register was needed.
Against these budgets the five units have this setup slack in ``make synth`` (slow corner, no wires, section Synthesis results):

.. list-table::
   :header-rows: 1

   * - Unit
     - Setup (ns)
     - Worst path
   * - hdr
     - +1.47
     - ``ldpc_dir`` through the pass decision to ``hdr_code_pend``
   * - ldpc
     - +1.58
     - the matrix macro output into the prefetch layer register (``hdr_code_pend`` no longer the worst, section Layout results)
   * - sch
     - +1.47
     - ``ldpc_wr_req`` through the arbiter to ``sch_out_gnt``
   * - dmp
     - +1.81
     - ``write_turn`` through the write buffer select to ``dmp_wr_data``
   * - out
     - +2.35
     - ``fetch_need`` to ``out_rd_req``

The boundary paths are covered by the layout runs of both ends, each against its own share, and by the model and whole-block steps of ``make synth``, which time their sum without wires.
None of these holds the top-level wiring between the units.
The hdr, ldpc, sch, out and dmp_stage runs were made under these budgets (section Layout results).
The ``hdr_code_pend`` loop is the tightest with wires: in the layouts of this revision, before detailed routing, hdr had +0.03 ns from ``ldpc_dir`` and +0.21 ns from its own registers at ``hdr_code_pend``, and the worst path of ldpc had +0.33 ns.

Ports between sub-units
~~~~~~~~~~~~~~~~~~~~~~~

The sub-unit runs of mf, det, lre, trk and dmp give every sub-unit port the 3.75 ns of a unit port, and only ``buf_rdata`` of det_buf has a split budget.
A port between two sub-units therefore has the same problem wherever the driving sub-unit reaches it through logic and the receiving one decodes it before a flop, and logic at a unit top between sub-units is in no run at all.
No layout run bounds these paths. ``make synth`` of the unit times them whole, without wires, and it is their only check.

``make subunit_ports`` finds them and fails on any that ``syn/subunit_ports.txt`` does not list, or on a listed one it no longer finds.
It reads each sub-unit alone from its unit file list at full size, with the parameters of its instance, and maps it to generic gates in Yosys.
An output is driven by a flop when only buffers and inverters lie between it and a flop, a macro or a constant, which is the rule of the ``PORTS`` check.
An input loads only flops when it reaches nothing but flop data, enable and reset pins or macro inputs through buffers and inverters.
Note that sg13g2 has no enable flop, so an enable input still passes a multiplexer in the netlist.
The connections are followed through the unit top and its wrappers (``dbd_det_corr``, ``dbd_lre_engine``, ``dbd_trk_rd``), and through outputs that a sub-unit drives straight from an input.

mf and dmp have none. Flops drive every port between the four dmp modules, and the one port between mf sub-units with logic behind it (``rrc_lead_valid`` of mf_ctl) loads only flops in mf_rrc.
In the table, levels are the deepest generic gate count on that side, and a row of several ports gives the worst of them.
The slack is the worst setup path in the unit netlist of ``make synth`` on the sources of this revision, slow corner, from the flops that feed the driving port to the flops that the port reaches.
``make synth`` maps the whole unit at once, so the logic of both sides is merged and the port net is gone from its netlist.
Every path through the port is among the paths counted, so the figure is a lower bound, and for ``samp_ready``, ``evt_ack`` of det_ctx and ``start`` of lre_ctrl, whose two flop sets partly lie in one sub-unit, it includes paths inside that sub-unit.

.. list-table::
   :header-rows: 1
   :widths: 6 22 20 20 20 12

   * - Unit
     - Driving sub-unit, port
     - Receiving sub-unit, port
     - Driving side
     - Receiving side
     - Slack (ns)
   * - det
     - det_acq ``acq_req``
     - det_buf ``acq_req``
     - run state, read and FIFO room (3 levels)
     - request arbitration (4)
     - +9.82
   * - det
     - det_acq ``corr_clear``
     - det_taps ``clear``
     - window start after the carrier pick (20)
     - delay line clear (2)
     - +7.37
   * - det
     - det_acq ``evt_code``
     - det_regs ``acq_evt_code``
     - two-input select of the disabled code (5)
     - event merge select (1)
     - +10.97
   * - det
     - det_ctx ``evt_req``, ``evt_vno``, ``evt_code``
     - det_regs ``ctx_evt_req``, ``ctx_evt_vno``, ``ctx_evt_code``
     - drop event search over the carriers (9 to 12)
     - event merge select (1)
     - +9.07
   * - det
     - det_ctx ``evt_req``
     - det_ctx ``evt_ack``, a wire through det_regs
     - drop event search (9)
     - drop handshake (7)
     - +5.17
   * - det
     - det_regs ``acq_evt_ack``
     - det_acq ``evt_ack``
     - ``acq_evt_req`` and not ``ctx_evt_req``, from det_acq and det_ctx (1)
     - event handshake (6)
     - +8.22
   * - det
     - det_ctx ``active``
     - det_samp ``active``
     - phase and symbol count compares (16)
     - fetch decision (29)
     - +3.16
   * - det
     - det_ctx ``win_flush``
     - det_samp ``win_flush``
     - phase compare (3)
     - window clear (4)
     - +4.79
   * - det
     - det_ctx ``loop_rd_slot``
     - det_gardner ``rd_slot``
     - 3-bit increment (2)
     - slot select (3)
     - +9.90
   * - det
     - det_samp ``ready``
     - det_ctx ``samp_ready``
     - word compare on ``pos_int`` of det_ctx (23)
     - issue decision (41)
     - +3.71
   * - det
     - det_sym ``loop_valid``
     - det_gardner ``in_valid``
     - valid and operation compare (3)
     - loop input (1)
     - +9.65
   * - det
     - det_winq ``head_entry``, ``head_valid``
     - det_acq ``head_entry``, ``head_valid``
     - queue head read and count compare (2)
     - window preparation (16)
     - +5.00
   * - lre
     - lre_buf ``engine_rdata_a``, ``engine_rdata_b``
     - lre_ctrl ``rd_data_a``, ``rd_data_b``
     - buffer select (1)
     - normalization (35)
     - +3.48
   * - lre
     - lre_buf ``engine_start``
     - lre_ctrl ``start``
     - buffer ready and not ``busy`` of lre_ctrl (4)
     - state (4)
     - +7.26
   * - lre
     - lre_ctrl ``busy``, ``rd_en_a``, ``rd_en_b``, ``rd_addr_b``
     - lre_buf ``engine_busy``, ``engine_re_a``, ``engine_re_b``, ``engine_addr_b``
     - state decode, read issue and index (2 to 10)
     - start and read select (1 to 9)
     - +5.86
   * - lre
     - lre_ctrl ``phase_advance``, ``phase_load``, ``phase_freq``
     - lre_phase ``advance``, ``load``, ``freq``
     - state decode and frequency rounding (2 to 8)
     - phase step select (1)
     - +8.36
   * - lre
     - lre_weigh ``busy``
     - lre_ctrl ``weigh_busy``
     - stage valids (4)
     - state (5)
     - +9.85
   * - trk
     - trk_rd_hdr ``hdr_e_total``
     - trk_rd_req ``hdr_e_total``
     - upper half of the energy sum (14)
     - header sum (13)
     - +6.22
   * - trk
     - trk_rd_req ``est_late_msum``
     - trk_est ``est_late_msum``
     - select on ``est_late_hdr`` of trk_est (1)
     - magnitude sum (16)
     - +6.63
   * - trk
     - trk_rd_sched ``job_done``
     - trk_rd_req ``job_done``
     - step compare (5)
     - job end (1)
     - +9.20
   * - trk
     - trk_rd_sched ``reading``
     - trk_rd_burst ``reading``
     - job type and step compare (7)
     - read tag (1)
     - +9.95
   * - trk
     - trk_rd_sched ``store_re``, ``store_raddr``
     - trk_store ``store_re``, ``store_raddr``
     - region base plus read pointer (11)
     - bank select (7)
     - +6.53
   * - trk
     - trk_store ``unit_push_valid``, ``pilot_push_valid``
     - trk_rd_sched ``unit_push_valid``, ``pilot_push_valid``
     - type decode of the CORDIC result (2)
     - queue write (2)
     - +9.27

Logic at the unit tops is in no run either:

* The interpolator valid in ``dbd_det`` (``iss_valid`` and a compare of ``iss_op``, 3 levels) between det_ctx flops and det_interp, with +10.17 ns or more.
* The correlator input control in ``dbd_det_corr``, which takes ``corr_valid`` and ``corr_clear`` of det_acq (21 and 20 levels) through one gate into its input register, with +7.11 ns.
* The start of lre_weigh in ``dbd_lre_engine`` from the lre_ctrl flops ``c6_valid`` and ``c6_last``, with +10.24 ns.
* The CORDIC at the trk top, whose first stage takes the trk_wr flops ``ev_x`` and ``ev_y`` through 9 levels, with +7.52 ns. Its own pipeline and output registers (``blk_*``) are in no run, and its outputs reach trk_rd_sched through trk_store.

The worst boundary path of det is still the sample buffer read data ``buf_rdata`` into det_samp (+2.29 ns), which has its own budget.

Reset release
-------------

``rst_n`` of the block goes only to the synchronizer (``dbd_rst_sync``), and its output flop drives the ``rst_n`` port of every unit, which resets every flop of the unit asynchronously.
The release is timed in three parts:

* In every unit, from ``rst_n`` to each flop against the port budget (3.75 ns late and 0.20 ns early), in ``make synth`` after ``repair_design`` has buffered the reset net like any other. With 3.75 ns at the port, the latest release reaches a flop at 4.85 ns in ddc and at 4.32 to 4.64 ns in the other units, and the removal slack is +0.72 ns or more.
* In every layout run, with the same budget and the routed wires. OpenSTA checks recovery and removal unless told otherwise, and neither the flow nor ``syn/layout_check.tcl`` turns them off, so the slack columns of the layout table include them (path group ``asynchronous``).
* In the model step, from the synchronizer flop to every unit pin. The unit models carry the recovery and removal of their flops as setup and hold at ``rst_n``, so the model step times the release through each unit without wires (+10.58 ns of recovery slack in ddc, the least, and +0.86 ns of removal slack in dmp). It also checks that the release reaches every unit pin between 0.20 and 3.75 ns after the clock, the bounds the unit runs assume, and prints the worst margin as ``MODELS_RESET``. On the RTL of ``4693195`` the release reaches every pin at 0.34 ns, +3.41 ns inside the late bound and +0.14 ns inside the early one.

The whole-block step of ``make synth`` times the release through the buffered block as well, and it has not been run since recovery and removal were turned on.
The top-level reset net, with its 11 loads spread over the block, is in no layout run, like every other top-level net.
The units laid out as sub-units (mf, det, lre, trk and dmp) give the ``rst_n`` port of each sub-unit the unit budget, so the reset wiring of the unit top between its port and its sub-units is in no run either.
The layouts of reduced size (ddc, ldpc, sch, out, det_taps, det_interp, lre_buf, lre_corr and mf_rrc) hold smaller reset trees than the full units, so the full trees are timed without wires only.
``make synth`` times the slow corner only. At the fast corner the synchronizer flop alone takes 0.15 ns to its output, less than the 0.20 ns that the unit runs assume at ``rst_n``, so removal at that corner rests on the top-level net adding the rest.

Runs
----

.. list-table::
   :header-rows: 1
   :widths: 8 37 55

   * - Unit
     - Layout runs
     - Why they represent the full size
   * - hdr, btp
     - whole unit
     - Under 40,000 cells.
   * - ddc
     - ``ddc``, the whole unit with 1 of its 8 slots and 1 of its 7 halfband stages
     - The 8 slots are identical, and the slot keeps its mixer, its halfband engine at full width and a stage with its tap store and lane copies. The 7-way stage read select becomes 1-way, and the ADC bus and strobe reach 1 mixer instead of 8, so their full-size timing is from ``make synth``.
   * - mf
     - ``mf_ctl`` (calendar, input FIFOs, Farrow phase, sample history, stage tags, output counts) at full size, ``mf_farrow`` (one Farrow component), and ``mf_rrc`` (2 carriers and 9 taps)
     - ``dbd_mf`` holds only connections. ``mf_ctl`` is 37,665 cells and runs whole, because at fewer carriers its 3-bit carrier index could point past the per-carrier arrays. The I and Q Farrow components are identical. Each RRC product and delay-line lane is the full-size one and the first adder group of 5 is complete, and the line RAMs take the low bit of the carrier number (``MF_INDEX_W``).
   * - det
     - ``det_taps`` (the correlator's tap array, 15 of 95 taps), ``det_metric``, ``det_acq``, ``det_regs``, ``det_sym``, ``det_samp``, ``det_ctx``, ``det_gardner``, ``det_buf`` and ``det_winq`` at full size, and ``det_interp`` (on-time point only)
     - The unit top holds instances, wires and the interpolator's valid decode (section Ports between sub-units). Every tap is the same delay pair, term select and adder input, and both adder levels keep their groups of 4. At 15 taps the final sum adds 1 group instead of 6, and the leaving-tap select of the power window has 16 inputs instead of 96, so their full-size timing is from ``make synth``. The correlator's own pipeline control (input register, valid, last and offset delays, output register) is in no run and is timed by ``make synth`` only. The interpolator's mid-point is the same circuit as its on-time point.
   * - lre
     - ``lre_buf`` (preamble buffers, replay, forward queue and its two macros) at 32 of 96 entries, ``lre_corr`` at 4 of 8 lanes, and ``lre_ctrl``, ``lre_weigh``, ``lre_phase`` and ``lre_derot`` at full size
     - The engine is four modules joined by a wrapper (124,046 cells as one design). The preamble buffers are flop arrays (96,454 cells at full depth). At 32 entries the address width, the queue macros and the control are full size, so the full-depth read select is timed by ``make synth``. The buffers take the low 5 bits of their 7-bit addresses, so no address points past them. The 8 lanes are identical, and the operand broadcast reaches 4 of them instead of 8.
   * - trk
     - ``trk_store`` (symbol store and its two macros, preamble statistics, burst-end register), ``trk_est``, ``trk_rot``, ``trk_wr``, and the reader as ``trk_rd_sched``, ``trk_rd_burst``, ``trk_rd_hdr`` and ``trk_rd_req``, all at full size
     - The shared CORDICs and multipliers are the bulk and have no size of their own. The reader is 59,518 cells, so it runs as its four modules. Its queue stage ``trk_rd_sched`` is 41,180 cells, nearly all per-carrier queue flops, and runs at full size, because at fewer carriers its 3-bit carrier index could point past the queues.
   * - dmp
     - ``dmp_stage``, ``dmp_proj``, ``dmp_metric`` and ``dmp_demap``, the four modules of the unit, each at full size
     - Every path between the four modules starts and ends at a flop, so each run times all of its own paths.
   * - sch
     - 32 of the 128 descriptors
     - The LLR buffer (6 macros), its port, the page search, admission and the scheduler of 8 VNOs are full size. The per-descriptor arrays shrink and the descriptor search has 5 levels instead of 7, so its full-size timing is from ``make synth``. The per-descriptor arrays and RAMs take the low 5 bits of a descriptor number.
   * - ldpc
     - 8 of the 64 lanes
     - Each lane and its control copy per 4 lanes are the full-size ones, every RAM keeps its depth, and the matrix RAM, prefetch, issue and controller are full size. The rotators have 3 of their 6 levels and the CRC takes 8 bits per clock, so their full-size timing is from ``make synth``.
   * - out
     - 2 VNOs and 2 carriers
     - Each VNO's ring, queue, builder context, counters and interrupt are the full-size ones, and the APB slave, record builder and store (7 macros) and AXI manager are full size. The round robin and read selects serve 2 entries instead of 8. The per-VNO and per-carrier arrays take the low bit of a VNO or carrier number, a register of a VNO or carrier past the count reads as zero, and the round robins wrap at the count.

``dbd_lre_weigh`` assumes 8 lanes, so the lane-count layout knob is valid only for the ``lre_corr`` run.

Layout report
-------------

``make pnr_report`` reads the final reports of every run listed in ``LAYOUT_UNITS`` of ``syn/config.mk`` into the layout table of the README.
``make pnr_report PNR_UNITS="a b"`` rewrites only those rows and keeps the others.
Router DRC comes from the detailed router, unrouted nets from the database, and the worst slack per corner from OpenSTA on the extracted parasitics, against the current ``syn/constraint.sdc``.
A run counts only if it was made from the current sources of the modules it holds and with the same values of every setting that ``syn/config.mk`` exports for its unit, so a stale run fails the report.
The report also fails on a missing report or figure, on a read_slang or Yosys warning in the flow's synthesis logs (``1_1_yosys_canonicalize.log`` and ``1_2_yosys.log``) that ``syn/elab_waivers.txt`` and ``syn/flow_waivers.txt`` do not waive, and, after writing the table, on a router DRC error, an unrouted net or a negative slack.
The flow runs Yosys at ``-v 3``, which keeps the read_slang messages out of these logs, so the report reads the run's own sources again with the flow's read_slang options and checks that log too.

Layout results
--------------

The table of the README is written by ``make pnr_report`` from the final reports of each run.
We ran ``make pnr`` at three threads, three runs at a time, on copies of this revision's sources, beside synthesis, gate-level and CI runs.
The rows of the other units come from earlier sessions on sources that this revision leaves unchanged for them, and their run folders are on another machine, so those rows are kept as written then.
Every unit whose ports the split budgets of section Port budgets change (hdr, ldpc, sch, out and dmp_stage) was laid out again under them.

Runs on the sources of this revision, timed by ``make pnr_report`` against the current constraints:

* out (2 VNOs, 2 carriers, AXI_IDLE reset fix) meets every check with the repair after global routing at 0.9 ns (section Hold hook): +0.58 ns of slow setup and +0.50 ns (slow) and +0.21 ns (fast) of hold. Its route took 68 minutes of the 87 of the run.
* det_ctx (DR-65 and DR-67) meets every check (+0.95 ns of slow setup, +0.32 ns of slow hold). Its snapshot predates the addition of ``dbd_det_frac_rom.v`` to the det file list, which det_ctx does not use.
* det_samp (the sample window emptied between bursts, DR-66) meets every check (+0.12 ns of slow setup, +0.39 ns of slow hold).
* det_acq (DR-65, DR-66 and the peak fraction table of DR-68) meets every check (+0.31 ns of slow setup, +0.31 ns of slow hold).
* hdr meets every check under the split budgets (+0.38 ns of slow setup, +0.05 ns slow and +0.04 ns fast hold). Its worst paths end at ``hdr_code_pend``, from the ``ldpc_dir`` input through the pass decision (+0.03 ns after global routing) and from its own header registers (+0.21 ns). The run was resumed in detailed routing after the session before ended there.
* dmp_stage meets every check under the split budgets (+0.59 ns of slow setup, +0.27 ns slow and +0.15 ns fast hold).
* sch (32 descriptors) meets every check under the split budgets with the repair after global routing at 0.9 ns on top of its clock-tree hook (section Hold hook): +0.70 ns of slow setup, +0.07 ns slow and +0.16 ns fast hold. The hook after global routing added 194 hold buffers. Its worst setup path before detailed routing ran from the ``dmp_wr_req`` input through the select of the write accumulator (-0.002 ns there). The run took 93 minutes, 51 of them in detailed routing.
* ldpc (8 lanes) was laid out four times on the write-back fix (DR-63). The first run, placed under the 30% budgets, ended global routing with 11 overflow in a few Metal3 to Metal5 cells (GRT-0116) and routed after a resume with 85% of the upper layers for signals (``GRT_UPPER_ADJUSTMENT``, applied again before global routing). Against the split budgets it missed setup by 1.61 ns on the ``sch_ldpc_wgnt`` input, which reached the hard-decision bank read address through the write-back read enable and 128 select lines. The bank address now follows the write-back phase, and the grant only enables the read.
* The second run met setup on that path and missed it by 0.41 ns after global routing on the matrix macro address, from ``hdr_code_pend`` through the directory lock and the fetch grant. Its clock-tree hook at 0.4 ns on every macro had put two hold buffers (1.3 ns) on the shared end of that path. We stopped it there and resumed from the clock tree with the hook on the posterior and FIFO macros only (``HOLD_MACRO_CELLS_ldpc``), which left -0.17 ns on the same path, now through 17 cells of lock logic. The refusal terms of ``dbd_ldpc_cfg`` were then regrouped so that ``hdr_code_pend`` enters the matrix port and directory write decisions in their last gates, which Yosys proves equivalent to the old module.
* The fourth run, on this revision, meets setup (+0.65 ns slow) with no DRC error, and misses hold by 0.081 ns (slow) and 0.090 ns (fast) on the data and enable inputs of the sign and check-node macros, which the narrowed hook left out and which met hold in the first run. It is listed in the known issues. A hook on every macro but the matrix macro is the next step.

Runs of earlier revisions, whose rows stand for the units not laid out again:

* lre_ctrl meets every check (+1.63 ns of slow setup). Its earlier run missed setup by 0.63 ns on the path from the ``rd_data_b`` input through the normalization to the ``norm_b`` outputs, which had no flop inside the sub-unit. The correlator read is now normalized and registered before the lag line, which adds one clock to the estimate (581 clocks at L0 = 96).
* trk_store meets every check (+1.93 ns). Its earlier run missed setup by 0.25 ns on the symbol store macro's read data, which went through the bank select straight to ``store_rdata``. The store now registers the read word, and trk_rd_hdr and trk_rot drop one input register each, so trk keeps its clock counts. trk_rd_hdr, laid out again for that change, meets every check.
* lre_corr (4 lanes), trk_rd_sched and ldpc (8 lanes, without the repair after global routing) meet every check. ldpc has the smallest hold margins of the table, +0.04 ns at both corners.
* sch (32 descriptors) stopped in global routing at 40 um macro halos, with 13,823 overflow in the 114 um channel between two LLR buffer macros whose pin edges face each other. With 120 um halos it routes with no DRC error and meets setup, but missed hold by 0.23 ns at the slow corner and 0.10 ns at the fast one, on the data inputs of its descriptor metadata macros (64 x 32 two-port, 0.65 ns of hold), after the flow's repair inserted 4,109 hold buffers to its 0.2 ns margin on estimated wires. Its third run, with the macro hold hook of section Hold hook at 0.5 ns, met hold at the fast corner (+0.09 ns) and missed it by 0.08 ns at the slow one on one LLR buffer macro data input. The run of this revision above meets hold.
* lre_buf (32 entries) and trk_rot meet every check.
* det_samp meets every check, with +0.10 ns of slow setup, and det_ctx meets every check.
* hdr meets every check with the hold hook (+0.08 ns of slow hold), on the current RTL. Its run was resumed from global routing after the session before ended in detailed routing.
* det_buf, with the sample buffer's answers registered and the read port budget of section Layout, stopped in global routing at 40 um halos with 29,101 overflow, the same pattern as sch. With 120 um halos it routes with no DRC error and meets setup, and misses hold by 0.23 ns (slow) and 0.09 ns (fast) on the data inputs of its macros. Its third run repaired the paths into its macros under 1.5 ns of hold uncertainty at the macro clock pins. The hold buffers on the macro address inputs then left 20 setup failures after global routing, repair brought them to -0.11 ns, and the last incremental global route stopped on congestion, so det_buf keeps the flow's repair and its second run stands in the known issues.
* out stopped in global routing at 40 um halos with 73 overflow, in the channels between its record store macros and the left and right core edges. With 120 um halos it routes with no overflow and no DRC error and meets setup (+1.24 ns), but misses hold by 0.15 ns (slow) and 0.002 ns (fast) on the data inputs of its record store macros (256 x 32 two-port), although the hold hook repaired every path to 0.35 ns after the clock tree. A run with the macro hold uncertainty was not made, because it would not have finished within the session.

* det_acq meets every check (+0.92 ns of slow setup, +0.34 ns of slow hold). Its run was resumed from global routing after the session before ended in detailed routing. The router took 29,981 violations after the first iteration down to 14,844 after the third, 1,282 after the fourth and none after the sixth, and then repaired 47 antenna violations in two more passes.

* det_buf, run again after the marker fix (DR-61) with one more hold repair after global routing (section Hold hook), meets every check: +0.43 ns of slow setup and +0.27 ns (slow) and +0.13 ns (fast) of hold.
* sch and out, resumed from the clock-tree results of their runs above with the same repair after global routing at 0.45 ns, still miss hold on macro data inputs, sch by 0.09 ns and out by 0.16 ns at the slow corner, so their earlier runs stand.

* det_ctx, run again after the short-disable fix (DR-62), meets every check (+1.11 ns of slow setup, +0.29 ns of slow hold).

Every detailed route starts from thousands of Metal2 spacing and short violations in its first iteration and clears them in four to six iterations.

Hold hook
---------

A unit of ``HOLD_HOOK_UNITS`` repairs hold to its own small margin (``HOLD_MARGIN_<unit>``) in the flow's own steps, and ``syn/hold_repair.tcl`` (``POST_CTS_TCL``) then runs one more hold repair after the clock tree, to 0.35 ns under a buffer limit of 60% of the instances.
The flow's repair stops at a fifth of the instances, and a small design around a macro whose data inputs need 0.65 ns of hold reaches that limit first (det_sym at 270 buffers, out at 7,438).
det_sym, det_winq, hdr and out met every check with the hook in earlier sessions.

sch needs the hook for another reason.
Its flow repair met the 0.2 ns margin at the clock tree and after global routing, and yet the routed run missed hold by 0.23 ns on the data inputs of its metadata macros.
On those paths the launching flop hangs on the register clock tree and the macro on the macro clock tree, which the clock tree step balances with delay buffers.
The placement estimate put the register tree 0.36 ns later against the macro tree than the routed wires did (launch 2.90 ns and capture 2.58 ns estimated, 1.58 ns and 1.62 ns routed), so the slack of every path into a macro fell by about that much.
For sch the hook keeps the flow's 0.2 ns margin and sets a hold uncertainty of 0.5 ns on the macro clock pins (``HOLD_MACRO_UNCERTAINTY_sch``) while it repairs, which gives the paths into the macros 0.45 ns more than the others, and it removes that uncertainty again, so later steps and the sign-off check time against ``syn/constraint.sdc``.
The hook added 785 buffers, and the metadata macros then met hold, but one data input of an LLR buffer macro missed by 0.08 ns at the slow corner.
That input is driven straight from a flop with no hold buffer, because at the clock tree its slack was +0.94 ns: the estimate put its launch clock at 4.0 ns and the macro clock at 2.53 ns, where the routed wires give 1.90 ns and 1.38 ns.
The error grows with the depth of the register tree, so 0.5 ns does not cover every macro input. A wider uncertainty reaches the macro address inputs too, whose setup is short, and on det_buf 1.5 ns turned the hold miss into a setup miss. We have not tried a hold repair on the routed wires, for which the stock flow has no step, or a clock tree without a separate macro branch.

A unit of ``HOLD_GRT_UNITS`` runs ``syn/hold_repair_grt.tcl`` (``POST_GLOBAL_ROUTE_TCL``) after the flow's own repairs on the global-route wires. It repairs hold once more to the flow's margin, under ``HOLD_GRT_UNCERTAINTY_<unit>`` of extra hold uncertainty at the macro clock pins, with the same buffer limit as the clock-tree hook, and then legalizes and routes the changed nets incrementally.
det_buf at 0.6 ns added 211 hold buffers and meets hold after detailed routing.
sch and out at 0.45 ns added 70 and 21 and still missed by 0.09 and 0.16 ns, because the global-route estimate of their worst macro inputs was off by more than the uncertainty plus the margin (on out, the earlier run's worst input at global routing had +0.13 ns and the worst after detailed routing, another input of the same macros, -0.15 ns).
out at 0.9 ns, in a new run from synthesis, added 187 hold buffers and meets hold after detailed routing (+0.50 ns slow, +0.21 ns fast) with +0.58 ns of slow setup. sch at 0.9 ns, with its clock-tree hook kept, added 194 and meets hold (+0.07 ns slow, +0.16 ns fast).

Gate-level checks
=================

A release needs two checks on the synthesized netlist: the block must leave reset with every control output known when it starts from unknown state in Icarus, and it must pass one top-level test.
Both run on the netlist that ``make synth`` writes after electrical repair (``build/synth/<unit>/netlist_buffered.v``, which for ``top`` holds the whole block), with the SRAM macros as instances of our own models in ``dv/models``.
They run outside CI, because the whole block takes far longer than the CI budget.

Yosys splits every port of the netlist into single bits.
``scripts/gl_wrap.sh`` therefore renames the netlist top to ``<top>_netlist`` and writes a wrapper of the original name with the RTL's vector ports, so the testbenches connect to the netlist exactly as they do to the RTL.
The renamed copy and the wrapper are written to ``build/gl`` and never committed.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator and models
     - Testbench
   * - ``make gl_reset``
     - Icarus Verilog 13, the PDK cell models (``sg13g2_stdcell.v``, ``sg13g2_udp.v``) and the SRAM models
     - ``dv/gl/tb_gl_reset.v``
   * - ``make gl_test``
     - Verilator, the behavioural cells of ``dv/gl/sg13g2_cells.v`` and the SRAM models
     - ``dv/top/tb_top.sv`` running ``one_carrier_qpsk``

``GL_NETLIST`` sets the netlist (default ``build/synth/top/netlist_buffered.v``).
``GL_UNIT`` selects what it holds. With ``top`` (the default) the whole block is the netlist. With a unit name (``GL_UNIT=out``) that unit's netlist from ``make synth`` takes the place of its RTL inside the RTL top, which lets us run both flows on a netlist that fits the machine.
A missing netlist, a build error, a crash or a missing PASS line fails the target, and ``make gl_test`` also fails on a simulator error exit as on a FAIL line.
Both targets refuse a netlist whose ``sources.md5`` from ``make synth`` does not match the current sources.
``scripts/gl_test.sh`` judges the run by its PASS and FAIL lines, the simulator's exit status and the testbench watchdog.
Both scripts also stop and fail at a wall-clock limit that covers their builds, set in seconds by ``GL_TIME_LIMIT`` (4 hours for ``make gl_test`` and 2 hours for ``make gl_reset`` unless set).
The limit came after the gate-level runs below, and its time-out was tried only on a stand-in hang, not on a netlist.

With ``GL_BUFFERS=0`` the scripts first remove every buffer with the OpenROAD ``remove_buffers`` command (``syn/unbuffer.tcl``) and simulate what is left.
A buffer passes 0, 1 and X unchanged in a zero-delay run, so both checks mean the same on the smaller netlist, and buffers are about half of the cells of the larger units.
With ``top`` the block is then the top-level netlist of ``make synth`` linked to every unit netlist, each without its buffers, so the port buffers that the block run adds are left out too.
The netlists without buffers are kept in ``build/gl/unbuffered`` and made again only when the netlist they come from is newer.
Both scripts limit their memory to 16 GB (``GL_MEM_GB``), so a netlist that is too large fails its build instead of starving other jobs.

Reset from unknown state
------------------------

Neither the PDK cells and their UDPs nor the SRAM models have an initial value, and the RTL of a mixed run has none either, so every flop and memory word starts as X.
The cells' specify blocks are ignored, and Icarus then ties the delayed nets of the timing checks straight to the cell pins.
The testbench holds ``rst_n`` low from time zero for 8 clocks with every input at an idle value, releases it, and samples the outputs at every falling clock edge:

.. list-table::
   :header-rows: 1

   * - When
     - Outputs
     - Expected
   * - in reset
     - ``pready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``
     - 0
   * - first 2 clocks after release
     - ``pready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``
     - 0
   * - in reset and 64 clocks after release
     - ``pready``, ``pslverr``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``irq``
     - 0 or 1
   * - 64 clocks after release
     - ``m_axi_awsize``, ``m_axi_awburst``, ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``
     - 3, INCR, 0, 4'b0010, 3'b000
   * - then
     - an APB read of ``ID``
     - completes within 64 clocks, no PSLVERR, ``32'h4442_4d01``

Address, data, ID, length, last and ``prdata`` are qualified by a valid or by ``pready`` and are not checked for X.
The SRAM models report an unknown address or control pin on an enabled macro as an error, which also fails the target.
We checked that the test can fail by adding an internal flop without reset to the checked outputs in a scratch run.

Top-level test
--------------

``make gl_test`` runs ``one_carrier_qpsk`` exactly as ``scripts/run_top.sh`` does: the model writes the stimulus and expected records on the scenario's fixed seed, and the testbench compares every record, counter and producer index.
Verilator handles the UDPs of the PDK models poorly, so ``dv/gl/sg13g2_cells.v`` gives each cell that synthesis may use its liberty function as a continuous assignment or a flop with asynchronous clear.
A cell type of the netlist that the file lacks fails the target before the build.
We compared every combinational cell of the file with the PDK model in Icarus over all its input values, and they agree.
The simulation is two-state and starts every flop from a random value, like the RTL tests.

The bound checkers of ``dv/checkers`` and the bus monitor look at signals inside the units, which a flat netlist does not have.
Every testbench file that binds a module into the netlist part is therefore left out, found by its ``bind`` statement.
With the whole block, ``dv/gl/dbd_gl_stubs.sv`` stands in for the top checker and the bus monitor.
The testbench's window accounting then compares the netlist's counters with the model's expected counters instead of with the windows on btp's bus, and a scenario that measures a target (it needs the decoder buses) fails at once.
With one unit as netlist, only the checkers bound into that unit are left out.
We ran ``one_carrier_qpsk`` once on the RTL top with the stand-ins in place of the real checker and monitor, on the revision of commit ``53280c8``.
The scenario had 325 checks on that revision, and the run passed with all 325.
It has had 455 checks since (section Gate-level results).

The whole block does not fit in one Verilator build within the 9 GB that the shared machine can spare (see below), so with ``GL_UNIT=top`` the script builds it in parts:

* The netlist is split into one file per module. Each of the eleven unit netlists is verilated on its own into a library (``--lib-create``), and the testbench is then built with the top-level netlist and the generated wrappers of the libraries. This is what ``--hierarchical`` does inside Verilator, without its first step over the whole design.
* Every cell instance names one of 256 copies of its cell model, taken in turn. The copies have the text of ``dv/gl/sg13g2_cells.v`` under new names, so the cell functions are unchanged. Verilator's module inlining counts the instances of a module again for each instance, and with the 56,010 nand2 cells of ddc the build otherwise spent more than 15 minutes in that loop alone.
* The generated C++ is compiled with ``-O1``, and its start-up code with ``-O0``, to shorten the compile.
* The libraries are kept in ``build/gl/lib`` and made again only when their netlist, the cell models or the flags change.

We checked the library flow on a netlist of a few of the same cells. The library links into a testbench built with ``--binary --timing``, its flops start from the random state that ``+verilator+rand+reset+2`` and the seed select, and its outputs follow the cell functions.

What they do not check
----------------------

* Timing. Both runs have zero delay, without SDF, and the timing checks of the cells are off. Setup and hold are the job of ``make synth`` and ``make pnr``.
* X in traffic. Only the reset check is four-state, and it runs with idle inputs. The top-level test is two-state.
* More than one scenario, the bound assertions of the netlist part, and the target measurements.
* In a mixed run, the RTL part starts from X under RTL semantics, which can hide an X that gates would show.

Gate-level results
------------------

The netlists are the unit netlists of section Synthesis results, all of this revision, linked by the top-level netlist of the model step (``make synth SYNTH_UNITS=top SYNTH_BLOCK=models``), which marks it current because the whole-block step did not run.
On them the whole block without buffers passes both checks, beside two layout runs:

* ``make gl_reset GL_BUFFERS=0 GL_MEM_GB=14``: every control output known in reset and for 64 clocks after, and the ID register read back, built in 118 s and run in 94 s.
* ``make gl_test GL_BUFFERS=0 GL_JOBS=2 GL_MEM_GB=10``: ``one_carrier_qpsk`` with 455 checks, 8 AXI bursts and 326 APB accesses, run in 1,048 s. The ten other unit libraries were current from the run below, so only ldpc and the testbench were built (179 s).

The same pair passed before on the netlists of commit ``7d4e771``, beside three layout runs and a CI run, whose ldpc configuration block differs from this revision only in how its refusal terms are grouped. Yosys ``equiv_make``, ``equiv_simple`` and ``equiv_induct`` prove the two versions of ``dbd_ldpc_cfg`` equivalent, with the matrix RAM replaced by a register model. There ``make gl_test`` built all eleven unit libraries and the testbench in 3,974 s and ran in 1,201 s, and ``make gl_reset`` built in 268 s and ran in 124 s.

The gate-level checks use the top-level wiring netlist and the unbuffered unit netlists, as ``GL_BUFFERS=0`` always does.

The paragraphs and table below are of earlier revisions.

On the sources of commit ``5837981`` the whole block passes both checks without its buffers: ``make gl_reset GL_BUFFERS=0`` and ``make gl_test GL_BUFFERS=0``, the latter with every record, counter and producer index of ``one_carrier_qpsk`` compared with the model (455 checks, the run 1,832 s after 3,817 s of library and testbench builds).
The unit rows of the table were run on the unit netlists of an earlier ``make synth`` run (before DR-44 to DR-48 of the design review and the module splits) and were not run again on the netlists of ``5837981``.
``make gl_test`` ran one unit at a time with the hdr and btp netlists only, and the other nine units were not run, because each takes about 40 minutes of Verilator build on the shared machine.
``make gl_test`` builds one Verilator library per unit, because a flat build of the whole block ran out of a 9 GB limit.
Memory is the peak resident size of the run, build times include the netlist wrapper and, for ``GL_BUFFERS=0``, not the buffer removal.

The trk and ldpc netlists of the later ``make synth`` runs (section Synthesis), made from the sources of this revision, pass ``make gl_reset GL_UNIT=trk`` (232,435 cells, built in 68 s, ran in 22 s) and ``make gl_reset GL_UNIT=ldpc`` (164,258 cells, built in 43 s, ran in 23 s) beside three layout runs and a CI run.
Their memory was not recorded.
The trk netlist also passes ``make gl_test GL_UNIT=trk GL_MEM_GB=8``: ``one_carrier_qpsk`` with 455 checks, 8 AXI bursts and 326 APB accesses, built in 5,406 s and run in 84 s on the shared machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Netlist
     - Result
     - Build
     - Run
     - Memory
   * - ``make gl_reset GL_UNIT=ddc``
     - ddc, 654,959 cells
     - pass
     - 608 s
     - 300 s
     - 5.6 GB
   * - ``make gl_reset GL_UNIT=mf``
     - mf, 298,576 cells
     - pass
     - 196 s
     - 95 s
     - 2.7 GB
   * - ``make gl_reset GL_UNIT=btp``
     - btp, 17,140 cells
     - pass
     - 47 s
     - 27 s
     - 0.3 GB
   * - ``make gl_reset GL_UNIT=det``
     - det, 400,014 cells
     - pass
     - 242 s
     - 103 s
     - 3.5 GB
   * - ``make gl_reset GL_UNIT=lre``
     - lre, 187,794 cells
     - pass
     - 199 s
     - 94 s
     - 1.7 GB
   * - ``make gl_reset GL_UNIT=hdr``
     - hdr, 22,203 cells
     - pass
     - 47 s
     - 22 s
     - 0.4 GB
   * - ``make gl_reset GL_UNIT=trk``
     - trk, 187,888 cells
     - pass
     - 99 s
     - 49 s
     - 1.7 GB
   * - ``make gl_reset GL_UNIT=dmp``
     - dmp, 147,975 cells
     - pass
     - 167 s
     - 93 s
     - 1.3 GB
   * - ``make gl_reset GL_UNIT=sch``
     - sch, 90,670 cells
     - pass
     - 108 s
     - 54 s
     - 0.9 GB
   * - ``make gl_reset GL_UNIT=ldpc``
     - ldpc, 154,987 cells
     - pass
     - 202 s
     - 107 s
     - 1.4 GB
   * - ``make gl_reset GL_UNIT=out``
     - out, 118,332 cells
     - pass
     - 129 s
     - 59 s
     - 1.1 GB
   * - ``make gl_reset GL_UNIT=hdr GL_BUFFERS=0``
     - hdr, 18,327 cells
     - pass
     - 60 s
     - 21 s
     - 0.3 GB
   * - ``scripts/gl_reset.sh`` on det without buffers
     - det, 184,910 cells
     - pass
     - about 400 s
     - 158 s
     - 2.1 GB
   * - ``make gl_reset GL_BUFFERS=0`` (whole block)
     - top, 1,098,340 cells without buffers (2,407,887 less the 1,309,547 removed)
     - pass
     - 214 s
     - 153 s
     - 12.0 GB
   * - ``make gl_test GL_UNIT=hdr``
     - hdr, 22,203 cells
     - pass, 455 checks, 8 AXI bursts
     - 2,330 s
     - 235 s
     - 0.8 GB
   * - ``make gl_test GL_UNIT=btp``
     - btp, 17,140 cells
     - pass, 455 checks, 8 AXI bursts
     - 2,390 s
     - 127 s
     - 0.7 GB
   * - ``make gl_test GL_BUFFERS=0 GL_JOBS=3`` (whole block)
     - top, 1,098,340 cells and 102 macros without buffers
     - pass, 455 checks, 8 AXI bursts
     - 3,817 s for the 11 libraries and the testbench (ddc 991 s), beside other runs
     - 1,832 s
     - 6.1 GB in the largest build process, 61 MB in the run

The unit netlists of the earlier revision were written by ``make synth`` there, and every unit has changed since.
The whole-block netlist is the one of ``make synth`` on the sources of ``5837981``.

``make gl_reset GL_BUFFERS=0`` on the whole block took 9.4 minutes in all with the buffer removal, with a peak resident size of 12.0 GB under the 16 GB default limit.
``make gl_test GL_BUFFERS=0 GL_JOBS=3 GL_MEM_GB=11`` compared 455 checks, 8 AXI bursts and 326 APB accesses.
Its 11 unit libraries and the testbench were built beside the CI and layout runs, and it took 94.5 minutes in all with the buffer removal.

Both checks ran on the whole-block netlist without its buffers only.
The buffered block (2,407,887 cells) was not run, because it would need about 19 GB in Icarus (section Memory and the whole block).

Memory and the whole block
--------------------------

Icarus needs about 8 KB per cell of a buffered netlist (ddc, det and mf, after the RTL part of about 0.3 GB), so the whole block of 2.41 million cells would need about 19 GB.
That is more than the 16 GB limit of the scripts and more than the machine had free while layouts ran.
The build (``ivl``) holds the peak, and the simulation needs about a third of it.

In the unit netlists of the earlier ``make synth`` run (the unit rows of the table above), buffers are 54% of the cells (1,222,976 of 2,280,538, among them 355,590 of 654,959 in ddc and 215,101 of 400,014 in det).
Without buffers the det run took 2.1 GB instead of 3.5 GB, about 10 KB per remaining cell.
The block linked from those netlists without buffers (``scripts/gl_unbuffer.sh top``) had 1,057,562 cells, so we expected it to need about 10.5 GB.
On the sources of ``5837981`` the block without buffers has 1,098,340 cells and its build peaked at 12.0 GB, and on the revision before it had 1,081,517 cells with the same peak, so a limit of 11 GB is too small.
The buffered block has not been run.

Verilator runs into the same limit on the block without buffers:

* A flat build (the whole netlist in one ``verilator --binary``) stopped on a failed allocation at 9.4 GB under ``GL_MEM_GB=9``, after 18 minutes on the loaded machine.
* With ``--hierarchical`` the first step reads and elaborates the whole design before it splits it. It grew at the same rate (6.8 GB after 8 minutes), so we stopped it.
* The build of the ddc library alone held 4.3 GB when we stopped it, which was after module inlining.

We also measured the PDK cell models against leaner cell libraries on a generated netlist of 50,000 cells (flops, nand2, inv, mux2 and a21oi):

* The PDK models need about 10 KB per cell to build and 3.6 KB to run.
* The same cells without specify blocks save 4%.
* One primitive or UDP per cell module, with the same functions and UDPs, saves 14% in the build and 24% in the run.
* Cells written in place as primitives or continuous assignments save 55%, but the build time of ``ivl`` then grows much faster than the netlist (6 s at 10,000 cells, 375 s at 50,000), which rules it out for the block.

A library of our own would have to be kept equal to the PDK models by hand and saves less than buffer removal, so we do not use one.

Microarchitecture
=================

The block is eleven units on one clock (``clk``, 80 MHz, also the sample clock) and one reset (``rst_n``, active low, asynchronous assert, released through ``dbd_rst_sync``).
Samples are never back-pressured. From the matched filter on, every unit is built once and time-shared across the 8 carriers, with a small context per carrier.

This note fixes the buses between units. Widths and codes are the localparams of ``rtl/include/dbd_defs.vh``. A per-carrier or per-VNO vector is flattened with entry ``c`` at ``[c*W +: W]``.

Conventions
-----------

* A ``valid`` without a ``ready`` is a pulse that the receiver must take in that clock.
* A ``valid``/``ready`` pair transfers when both are high. ``valid`` is held with stable fields until it transfers.
* A ``req``/``gnt`` pair to a shared RAM port transfers when both are high. ``req`` is held with stable fields until granted. Read data is valid on ``rvalid`` exactly three clocks after the grant.
* Every RAM sits behind ``dbd_ram_sp`` or ``dbd_ram_1r1w``, whose read data appears one clock after the read address.
* Every unit takes ``clk`` and ``rst_n`` (the synchronized reset) and resets its control state.

Configuration
-------------

``dbd_out`` holds the APB4 slave, the global, per-carrier and per-VNO registers and the statistics, and drives the register fields below to every unit as plain vectors.
Tables live in the unit that uses them and are reached over the configuration bus.

.. list-table:: Register fields driven by dbd_out
   :header-rows: 1

   * - Signal
     - Width per entry
     - Meaning
   * - ``cfg_car_en``
     - 1
     - carrier enabled
   * - ``cfg_car_decim``
     - 3
     - halfband stages D, 1 to 7
   * - ``cfg_car_rolloff``
     - 2
     - RRC roll-off, 0 = 0.20, 1 = 0.25, 2 = 0.35
   * - ``cfg_car_uwsel``
     - 2
     - UW table entry
   * - ``cfg_car_l0``
     - 7
     - preamble length L0, 32 to 96, even
   * - ``cfg_car_win``
     - 5
     - search half-width W in symbols
   * - ``cfg_car_nco``
     - 32
     - NCO phase step per clock, 2^-32 cycles
   * - ``cfg_car_mfstep``
     - 32
     - Farrow input samples per output sample, unsigned Q2.30, 1.0 to 2.0
   * - ``cfg_car_cps``
     - 24
     - clocks per symbol, unsigned Q10.14
   * - ``cfg_car_dueofs``
     - 24
     - signed clocks added to the due time (filter delay minus W symbols)
   * - ``cfg_car_rbase``
     - 11
     - sample buffer region base, in words
   * - ``cfg_car_rsize``
     - 12
     - sample buffer region size, in words, 1 to 2048
   * - ``cfg_car_loop``
     - 8
     - Gardner gains, [3:0] proportional shift, [7:4] integral shift
   * - ``cfg_car_fdelay``
     - 8
     - ddc and mf filter delay in 2-sps samples, added to the nominal preamble position
   * - ``cfg_vno_en``
     - 1
     - VNO enabled
   * - ``cfg_vno_quota``
     - 7
     - LLR buffer pages the VNO may hold
   * - ``cfg_vno_quantum``
     - 20
     - DRR quantum in decoder clocks
   * - ``cfg_vno_icap``
     - 6
     - iteration cap, 1 to 63
   * - ``cfg_det_eta``
     - 16
     - detection threshold, unsigned Q0.16
   * - ``cfg_hdr_dmax``
     - 3
     - largest accepted header distance, 0 to 7

The configuration bus carries table accesses to ``dbd_mf`` (calendar), ``dbd_btp`` (plan and plan regions), ``dbd_det`` (UW table), ``dbd_hdr`` (MODCOD table) and ``dbd_ldpc`` (matrix and code directory).
``dbd_out`` drives ``cfg_addr`` (14-bit word address inside the unit region), ``cfg_wdata``, ``cfg_write`` and one ``cfg_<unit>_valid``, held until the unit answers.
The unit answers with a one-clock ``<unit>_cfg_ready`` together with ``<unit>_cfg_rdata`` and ``<unit>_cfg_err``, within 60 clocks of ``valid``.
An error is returned as PSLVERR and a refused write changes nothing.

Front end
---------

.. list-table:: dbd_ddc to dbd_mf, per carrier
   :header-rows: 1

   * - Signal
     - Width per entry
     - Meaning
   * - ``ddc_mf_valid``
     - 1
     - one decimated sample
   * - ``ddc_mf_i``, ``ddc_mf_q``
     - 16
     - sample
   * - ``ddc_mf_sf``
     - 1
     - first sample of this carrier at or after a superframe strobe
   * - ``ddc_mf_sfn``
     - 2
     - number of that strobe, valid with ``ddc_mf_sf``

``dbd_ddc`` also counts the strobes accepted at its input (``adc_valid`` and ``tmr_sf_strobe`` in one clock) and drives ``ddc_sf_pulse`` for one clock with the new number ``ddc_sfn`` and that sample's timestamp ``ddc_sf_time``.
The strobe count starts at 0 after reset, so the first strobe is number 1.

.. list-table:: dbd_mf to dbd_det, one merged stream
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``mf_valid``
     - 1
     - one 2-sps matched-filter sample
   * - ``mf_car``
     - 3
     - carrier
   * - ``mf_i``, ``mf_q``
     - 16
     - sample
   * - ``mf_count``
     - 32
     - count of this carrier's 2-sps samples since reset or its last enable, this one included, so the first sample carries 1
   * - ``mf_sf``, ``mf_sfn``
     - 1, 2
     - this sample carries a superframe marker, and its number
   * - ``mf_ovf``
     - 8
     - one-clock pulse per carrier when its input FIFO overflowed

.. list-table:: dbd_btp to dbd_det, windows
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``btp_win_valid``
     - 1
     - one window, at most one per clock, always taken
   * - ``btp_win_car``, ``btp_win_vno``
     - 3, 3
     - carrier and owning VNO
   * - ``btp_win_slot``
     - 11
     - plan entry index
   * - ``btp_win_start``
     - 24
     - start in carrier symbols from the boundary of superframe ``btp_win_sfn``
   * - ``btp_win_len``
     - 16
     - slot length in symbols
   * - ``btp_win_mcmask``
     - 8
     - permitted MODCODs
   * - ``btp_win_sfn``
     - 2
     - superframe the start is measured from

``dbd_btp`` pulses ``btp_ooo_valid`` with ``btp_ooo_vno`` when it issues an entry found out of order.

Burst pipeline
--------------

``dbd_det`` sends symbols to ``dbd_lre`` on one stream, at most one per clock.
``dbd_lre`` derotates and forwards the same stream to ``dbd_hdr`` and ``dbd_trk``, which take every symbol offered.

.. list-table:: Symbol stream (prefix ``det_sym_`` out of det, ``lre_sym_`` out of lre)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid``
     - 1
     - one symbol or marker
   * - ``car``
     - 3
     - carrier
   * - ``kind``
     - 2
     - PRE, HDR, PAY or END
   * - ``last``
     - 1
     - last symbol of its kind in this burst
   * - ``i``, ``q``
     - 16
     - on-time symbol sample, zero for END
   * - ``tag``
     - 2
     - PRE: the UW symbol c(k); END: the end code

Every burst that reaches its preamble ends with exactly one END marker, after all of its other symbols, with code DONE (after the last payload symbol), ABORT (overrun after admission), REJECT (header error or mismatch) or DENY (admission refused).
PAY symbols include the pilot blocks in their place.
The L0 PRE symbols of one burst are sent on consecutive valid clocks with no other symbol between.

Flow control toward det:

* ``lre_pre_cred``: lre pulses it when a preamble buffer becomes free. det starts with 2 preamble credits and spends one on every PRE run.
* ``lre_est_valid`` (below) for carrier c: the estimate of the carrier's current burst is in place, so its HDR and PAY symbols may follow. det waits for it after every PRE run. When no other preamble is waiting for lre's engine it comes within 600 clocks of the last PRE symbol, however full det keeps the stream meanwhile.
* ``hdr_free`` (per carrier): hdr can take a new burst on the carrier. It falls in the clock after ``det_bst_valid`` for the carrier and rises again when hdr has decided that burst's header. det sends ``det_bst_valid`` only while it is high.
* ``trk_cred_valid`` with ``trk_cred_car``: trk returns one credit. det starts with 136 credits per carrier and spends one on every HDR, PAY and END symbol sent.

``dbd_det`` sends the burst context to ``dbd_hdr`` with ``det_bst_valid`` before the first PRE symbol: ``det_bst_car``, ``det_bst_vno``, ``det_bst_slot``, ``det_bst_len``, ``det_bst_mcmask``, ``det_bst_l0``, ``det_bst_timing`` (peak position minus the nominal start, 1/256 sample), ``det_bst_sfn`` and ``det_bst_sftime`` (timestamp of that superframe's strobe).
``dbd_lre`` sends ``lre_est_valid`` with ``lre_est_car``, ``lre_est_freq`` (24-bit signed, 2^-24 cycles per symbol) and ``lre_est_phase`` (16-bit) before the carrier's first HDR symbol.

``dbd_hdr`` decides each header and pulses ``hdr_res_valid`` with ``hdr_res_car``, ``hdr_res_pass``, ``hdr_res_bits`` (the 32 re-encoded header bits, bit k for symbol k) and ``hdr_res_mc`` (the MODCOD entry copy).
det ends a rejected burst with END REJECT. trk uses the bits as the known header.
A passing header raises the admission request to ``dbd_sch``: ``hdr_adm_valid``/``sch_adm_ready`` with ``hdr_adm_car``, ``_vno``, ``_slot``, ``_modcod``, ``_mc``, ``_dir`` (the code directory entry copy), ``_timing``, ``_sfn``, ``_sftime`` and ``_freq``.
The same transfer tells ``dbd_ldpc`` that one more burst holds the code (``_mc`` code field).

``dbd_sch`` answers each request with ``sch_adm_valid``, ``sch_adm_car``, ``sch_adm_grant`` and ``sch_adm_desc``, seen by det and dmp.
det then sends the payload and END DONE, or END DENY at once.

Note that a carrier's next burst can be admitted while trk and dmp still hold the last segments of its previous burst.
Every unit after det therefore keeps per-carrier burst state in stream order: dmp keeps a five-entry queue per carrier of granted descriptors and pops it at END DONE or END ABORT, and trk keeps the header result of the next burst apart from the burst it is sending.

``dbd_trk`` sends whole segments of 64 data symbols (pilots removed) to ``dbd_dmp``, only while ``dmp_seg_ready`` is high: ``trk_seg_valid``, ``trk_seg_car``, ``trk_seg_first``, ``trk_seg_last``, ``trk_seg_i``, ``trk_seg_q``, ``trk_seg_mc`` and ``trk_seg_scale`` (LLR scale, unsigned Q4.12).
After a burst's last segment, or at once for a burst that ends without payload, it pulses ``trk_bend_valid`` with ``trk_bend_car``, ``trk_bend_code`` (the END code) and ``trk_bend_esno``.

Scheduler, decoder and output
-----------------------------

``dbd_sch`` owns the LLR buffer port. Its requesters, highest priority first, are dmp (write), ldpc (read and write) and out (read).

* dmp: ``dmp_wr_req``/``sch_dmp_gnt``, ``dmp_wr_desc``, ``dmp_wr_word`` (0 to 95 in the codeword), ``dmp_wr_data`` (64 LLRs, LLR i at bits [6i+5:6i]).
* dmp ends every admitted burst with ``dmp_end_valid``, ``dmp_end_desc``, ``dmp_end_code`` (DONE or ABORT) and ``dmp_end_esno``, after its last granted write.
* ldpc: ``ldpc_rd_req``/``sch_ldpc_rgnt`` with ``ldpc_rd_word``, data on ``sch_ldpc_rvalid``/``sch_ldpc_rdata``; ``ldpc_wr_req``/``sch_ldpc_wgnt`` with ``ldpc_wr_word`` (0 to 23, first page) and ``ldpc_wr_data`` (hard decisions of information bits, bit j of word w is bit 384w + j).
* out: ``out_rd_req``/``sch_out_gnt`` with ``out_rd_page`` and ``out_rd_word`` (0 to 23 in that page), data on ``sch_out_rvalid``/``sch_out_rdata``.

Dispatch is ``sch_dec_valid``/``ldpc_dec_ready`` with ``sch_dec_desc``, ``sch_dec_dir``, ``sch_dec_icap``.
ldpc reports ``ldpc_done_valid`` with ``ldpc_done_desc``, ``ldpc_done_iters``, ``ldpc_done_clocks``, ``ldpc_done_synd_ok`` and ``ldpc_done_crc_ok``.
sch pulses ``sch_code_rel_valid`` with ``sch_code_rel_id`` when a burst stops holding a code (refused, flushed or its pages freed).
``dbd_ldpc`` drives its code directory to ``dbd_hdr`` as ``ldpc_dir`` (16 entries), and ``dbd_hdr`` drives ``hdr_code_pend`` (one bit per code, set while a passed header that names the code waits for admission).

Toward ``dbd_out``: ``out_ring_avail`` (per VNO, a ring entry can be reserved), ``sch_resv_valid``/``sch_resv_vno`` (one entry reserved, at dispatch), ``sch_unresv_valid``/``sch_unresv_vno`` (a reservation returned), and the record request ``sch_rec_valid``/``out_rec_ready`` with ``sch_rec_desc``, ``sch_rec_page`` (the first page, which holds the hard decisions) and the metadata ``sch_rec_vno``, ``_car``, ``_sfn``, ``_slot``, ``_modcod``, ``_mod``, ``_code``, ``_long``, ``_sftime``, ``_esno``, ``_timing``, ``_freq``, ``_iters``, ``_synd_ok``, ``_crc_ok``, ``_clocks`` and ``_bytes``.
out releases a record with ``out_rel_valid``, ``out_rel_desc`` and ``out_rel_err`` (bus error), after which sch frees its pages.
sch drives ``sch_vno_idle`` (per VNO, no page held) and ``sch_vno_pages`` (per VNO, pages held).
sch dispatches only while the decoder is idle, and ldpc touches the buffer only between a dispatch and its ``ldpc_done_valid``, because its word addresses refer to the codeword in decode.

Statistics events
-----------------

Each source drives ``<src>_evt_valid``, ``<src>_evt_vno`` and ``<src>_evt_code`` (``DBD_EVT_*``), one event per clock per port.
The sources are det (two ports, ``det_evt0`` and ``det_evt1``), hdr and sch. dbd_out counts its own records, CRC failures and bus errors.
sch also reports ``sch_dstat_valid``, ``sch_dstat_vno``, ``sch_dstat_clocks`` and ``sch_dstat_iters`` for each decoded codeword.

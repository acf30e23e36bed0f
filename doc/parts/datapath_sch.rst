Scheduler and LLR buffer
------------------------

``dbd_sch`` owns the LLR buffer, the page accounting and the descriptors of every codeword from its admission request to its end.
It decides admission, keeps one FIFO of decodable codewords per VNO, picks the next codeword for the decoder by deficit round robin over decoder clocks, and hands decoded codewords to ``dbd_out``.
Every codeword that is admitted ends exactly once: as a record released by out, or as one of the drops 'quota', 'overrun' or 'flushed' that sch counts itself ('bus error' is counted by out).

LLR buffer
~~~~~~~~~~

The buffer is 2048 words of 384 bits (64 LLRs) in one single-port RAM.
Words 0 to 2039 form 85 pages of 24 words, page p starting at word 24 p. Words 2040 to 2047 are never used.
An N = 1536 codeword holds 1 page and an N = 6144 codeword holds 4 pages, listed in its descriptor in the order they were taken.
Codeword word w (0 to 95) is word w mod 24 of page ``list[w / 24]``.

The port serves one access per clock. The requesters, highest priority first, are:

.. list-table::
   :header-rows: 1

   * - Priority
     - Request
     - Address
   * - 1
     - ``dmp_wr_req``
     - ``dmp_wr_desc``, ``dmp_wr_word``
   * - 2
     - ``ldpc_wr_req``
     - codeword in decode, ``ldpc_wr_word``
   * - 3
     - ``ldpc_rd_req``
     - codeword in decode, ``ldpc_rd_word``
   * - 4
     - ``out_rd_req``
     - ``out_rd_page``, ``out_rd_word`` (0 to 23)

A grant is combinational: ``sch_dmp_gnt``, ``sch_ldpc_wgnt``, ``sch_ldpc_rgnt`` or ``sch_out_gnt`` is high in the clock in which the request is high and no higher request is.
The page table is read in the grant clock, and the buffer RAM is accessed in the next clock, so a write takes place one clock after its grant.
The RAM read data is registered in sch before it leaves the unit, because the SRAM macros take most of the period from clock to data.
Read data therefore appears on ``sch_ldpc_rvalid`` or ``sch_out_rvalid``, with ``sch_ldpc_rdata`` or ``sch_out_rdata``, exactly three clocks after the grant, and a read can be granted in every clock.
Because every access goes through the one port in grant order, a read granted after a write of the same word returns the written data.
The codeword in decode is the one dispatched last, from the dispatch transfer to its ``ldpc_done_valid``. ldpc must not access the buffer outside that interval.

Admission
~~~~~~~~~

``hdr_adm_valid``/``sch_adm_ready`` carries one request. ``sch_adm_ready`` is high only while the admission logic is idle, so one request is decided at a time.
In the clock after the transfer the request is decided with the state of that clock:

* ``need`` is 4 pages when the copied MODCOD entry has its long bit set (N = 6144), otherwise 1.
* The request is granted when the VNO is enabled (``cfg_vno_en``), ``used(v) + need <= quota(v)`` and at least ``need`` pages are free.
* Otherwise it is refused, whole, and counted once as 'quota'. A request for a disabled VNO is refused and counted as 'quota' too.

A granted request takes its pages one per clock, each the lowest-numbered free page in that clock.
``used(v)`` and the free page count change in the deciding clock, so no other request can take the reserved pages.
A descriptor is taken for every request, granted or refused, as the lowest-numbered free descriptor of 128. The descriptor of a refused request is released without pages.

The answer ``sch_adm_valid`` with ``sch_adm_car``, ``sch_adm_grant`` and ``sch_adm_desc`` is a one-clock pulse.
It comes 2 clocks after the transfer for a refusal, 3 clocks for a granted N = 1536 request and 6 clocks for a granted N = 6144 request, well inside the 16-clock bound.
``sch_adm_ready`` rises again in the clock of the answer.

A quota lowered below the pages a VNO already holds takes nothing back. The VNO is refused until its pages fall below the new quota.

A ``cfg_vno_quota`` change that reaches the port in the clock after the decision comes from a register write in the decision clock, and the decision must follow the smaller of the two quotas.
So in the first allocation clock the grant is checked again against the quota at the port, with ``used(v)`` and ``need`` of the decision.
If it no longer fits, no page is taken, ``used(v)`` and the free count are restored at the end of that clock (``sch_vno_pages`` shows the withdrawn pages for that one clock) and the descriptor is released at once.
The request is then decided again in the next clock as a refusal, counted as 'quota', with a descriptor of its own, and answered 4 clocks after the transfer.

Descriptor
~~~~~~~~~~

The descriptor is written at admission and read at dispatch and at the record request.

.. list-table::
   :header-rows: 1

   * - Field
     - Source
   * - VNO, carrier, slot, MODCOD index
     - admission request
   * - MODCOD entry copy, code directory copy
     - admission request (``hdr_adm_mc``, ``hdr_adm_dir``)
   * - timing, superframe number, superframe time, frequency
     - admission request
   * - page list (1 or 4 pages)
     - admission
   * - Es/N0
     - ``dmp_end_esno``
   * - iterations, decoder clocks, syndrome zero, CRC good
     - ``ldpc_done_*``

The page table has one read port. A buffer access granted to dmp or ldpc uses it in its grant clock; the record request and then the free engine use it in other clocks.

The code directory index of the codeword (``hdr_adm_mc`` code field) is returned on ``sch_code_rel_valid``/``sch_code_rel_id`` when the codeword ends, whatever the outcome, including a refusal.

Queues and eligibility
~~~~~~~~~~~~~~~~~~~~~~

``dmp_end_valid`` with code DONE puts the codeword at the tail of its VNO's FIFO, so each VNO is decoded in the order in which its codewords finished demapping.
``dmp_end_valid`` with code ABORT ends the codeword as 'overrun' and frees its pages. dmp sends it after its last granted write, so a freed page can receive no late write.

VNO v is eligible in a clock when it is enabled, its FIFO is not empty and ``out_ring_avail[v]`` is high.

Deficit round robin
~~~~~~~~~~~~~~~~~~~

Each VNO v has a 22-bit signed deficit, cleared by reset, and the scheduler has a round pointer, cleared to VNO 0 by reset.
The scheduler holds at most one codeword in the decoder. It examines the VNO at the pointer once per clock while the decoder is free and no record request is pending toward out.

* If the VNO is eligible and its visit has just begun, ``quantum(v)`` is added to its deficit.
* If it is eligible and its deficit is now positive, its FIFO head is dispatched and the visit goes on.
* Otherwise the visit ends and the pointer moves to the next VNO (7 wraps to 0). A deficit whose FIFO is empty at the end of the visit is set to 0, as in standard DRR. A deficit whose FIFO is not empty is kept if it is zero or negative and set to 0 if it is positive (its ring or enable blocked it), so a blocked VNO saves no credit.

When decoding ends (``ldpc_done_valid``) the VNO's deficit is lowered by ``ldpc_done_clocks``, so early termination returns credit.
The visit then continues with the next examination of the same VNO.

At the start of any visit the deficit lies in [-(2^20 - 1), 0], after the quantum in [-(2^20 - 1), 2^20 - 1] and after a charge above -2^20, so the 22-bit value never saturates.
With ``quantum(v) >= C(v)``, where C(v) is the decoder clocks of one codeword at v's iteration cap, the deficit after the quantum is always positive, so an eligible VNO is never skipped. It follows that:

* a VNO that is eligible waits for its dispatch at most the sum over the other VNOs u of ``quantum(u) + C(u)`` decoder clocks, plus the scheduling gaps below;
* over any interval in which v stays backlogged, its decoder clocks differ from its weighted share by at most ``quantum(v) + C(v)``.

The gap between ``ldpc_done_valid`` and the next ``sch_dec_valid`` is 6 clocks when out takes the record request at once and the page table port is free, plus one clock for each VNO examined and found not eligible.

Dispatch and completion
~~~~~~~~~~~~~~~~~~~~~~~

A dispatch pops the FIFO head and pulses ``sch_resv_valid`` with ``sch_resv_vno`` in the next clock. One clock later it raises ``sch_dec_valid`` with ``sch_dec_desc``, ``sch_dec_dir`` (the descriptor copy) and ``sch_dec_icap`` (``cfg_vno_icap`` of the VNO), held until ``ldpc_dec_ready``.
out must show a reservation on ``out_ring_avail`` by the second clock after ``sch_resv_valid``.

``ldpc_done_valid`` must name the codeword in decode. sch then pulses ``sch_dstat_valid`` with the VNO, clocks and iterations, for every decoded codeword including one that is flushed.
If the VNO is enabled in the ``ldpc_done_valid`` clock, sch raises the record request ``sch_rec_valid`` with ``sch_rec_desc``, ``sch_rec_page`` (first page) and the metadata fields of the record format, held until ``out_rec_ready``.
Otherwise the codeword is flushed and the reservation is returned with a ``sch_unresv_valid`` pulse.
``out_rel_valid`` with ``out_rel_desc`` ends a record, after which the pages are freed. sch counts nothing for ``out_rel_err``.

Disabling a VNO
~~~~~~~~~~~~~~~

While ``cfg_vno_en[v]`` is low:

* every admission request of v is refused and counted as 'quota';
* the FIFO of v is emptied one codeword per clock from its head, each counted as 'flushed';
* a codeword of v that finishes demapping with DONE, or finishes decoding, is counted as 'flushed' instead of being queued or recorded;
* a codeword already handed to out is written as a record, because its ring entry is reserved.

A disabled VNO therefore ends holding no page once its demapping, decoding and output have drained. ``sch_vno_idle[v]`` is high while v holds no page.
Re-enabling a VNO before its FIFO is empty keeps the codewords not yet flushed.

Ending and freeing
~~~~~~~~~~~~~~~~~~

A codeword that ends is marked in a pending set. One free engine takes the lowest-numbered pending descriptor, clears its pages one per clock (lowering ``used(v)`` and raising the free count by one each), then pulses ``sch_evt_valid`` for its drop reason (if it has one) together with ``sch_code_rel_valid``, and releases the descriptor.
A page therefore stays counted as used from its admission until the free engine clears it. With nothing else pending and the page table port free, the last page is cleared 3 clocks (1 page) or 6 clocks (4 pages) after the ending event, and the event and code release follow 2 clocks later. A refusal is reported 3 clocks after its answer. Several pending descriptors are served in turn, lowest number first.
``sch_evt_code`` is ``DBD_EVT_QUOTA``, ``DBD_EVT_OVERRUN`` or ``DBD_EVT_FLUSHED``, one event per clock.

Events in one clock
~~~~~~~~~~~~~~~~~~~

A VNO_CTRL write takes effect at the end of its first access clock, so ``cfg_vno_en`` changes at the sch port in the next clock.
A disable written in the clock of an event therefore meets the event in the last clock in which the VNO is enabled.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - admission decided in the clock in which its VNO is disabled
     - refused, counted 'quota'
   * - ``dmp_end`` DONE in a clock in which ``cfg_vno_en`` of its VNO is low
     - the codeword is flushed and never queued
   * - ``dmp_end`` DONE in the last clock in which ``cfg_vno_en`` of its VNO is high
     - the codeword is queued, and the flush takes it from the FIFO in its turn, one codeword per clock from the head while the VNO stays disabled
   * - ``ldpc_done`` in a clock in which ``cfg_vno_en`` of its VNO is low
     - the codeword is flushed and its reservation returned
   * - ``ldpc_done`` in the last clock in which ``cfg_vno_en`` of its VNO is high
     - the record is requested and uses the reservation made at dispatch
   * - VNO disabled after its codeword was popped for dispatch
     - the codeword is decoded and flushed at ``ldpc_done``
   * - ``dmp_end`` DONE pushed to a FIFO that is popped in the same clock
     - both take effect, the pushed codeword becomes the new head if the FIFO held one entry
   * - ``out_rel``, ``dmp_end`` ABORT, flushes and a refusal in one clock
     - all are marked pending and freed in descriptor order
   * - a page freed in the clock in which admission takes a page
     - both take effect; the freed page can be taken from the next clock on
   * - ``out_rel`` and admission decided in one clock
     - the decision sees the counts before the release, because pages are freed later by the free engine

Checks
~~~~~~

The bound checker asserts that ``used(v)`` only grows through a grant that keeps it within ``quota(v)`` of the decision clock, that no page is taken in the first allocation clock above the quota at the port, that a page is taken only while free and freed only while taken, that the free count equals the number of free pages not yet reserved, that a descriptor is taken only while free and ends exactly once, that dmp and ldpc address only a descriptor that holds pages, and that the deficits stay inside the range above.

Unit test vectors
~~~~~~~~~~~~~~~~~

The unit testbench reads no model vectors. It carries its own scoreboard written from this note: a model of admission and page counts, of the FIFOs in demapping order and of the deficit round robin above, with dmp, ldpc and out stand-ins that write, read back and compare the buffer contents.

Output, registers and statistics
--------------------------------

``dbd_out`` holds the APB4 slave with the region 0 registers, the statistics counters, the descriptor rings and the AXI4 write manager.
It takes decoded codewords from ``dbd_sch`` as record requests, writes each one as a record into its VNO's ring and releases the codeword's pages when the record has its write responses.

APB slave
~~~~~~~~~

A region 0 access is decided in the first clock of the access phase and completes in the second, with ``pready`` high for that one clock.
``pready`` is low in every other clock and while the unit is in reset. ``prdata`` is zero for writes and for accesses that end with PSLVERR.

An access ends with PSLVERR and changes nothing when:

* ``paddr[19:16]`` is 6 to 15;
* a region 0 offset holds no register, which includes ``paddr[15:12]`` not zero;
* a write has ``pstrb`` other than 4'b1111 (``pstrb`` is ignored on reads);
* a write goes to a read-only register (``ID``, ``STATUS``, ``IRQ``, ``CAR_OVF_COUNT``, ``RING_PROD``, ``VNO_PAGES`` or a counter);
* a table unit answers with ``<unit>_cfg_err`` or does not answer in time.

``paddr[1:0]`` is ignored. Every register resets to zero, except ``ID``.

Table regions
^^^^^^^^^^^^^

An access to regions 1 to 5 drives ``cfg_addr`` (``paddr[15:2]``), ``cfg_wdata`` and ``cfg_write`` and raises the unit's ``cfg_<unit>_valid`` in the second clock of the access phase.
Region 1 is ``cfg_mf_valid``, 2 is ``cfg_btp_valid``, 3 is ``cfg_det_valid``, 4 is ``cfg_hdr_valid`` and 5 is ``cfg_ldpc_valid``.
The valid is held until the unit's ``<unit>_cfg_ready``. In the next clock ``pready`` is high with ``<unit>_cfg_rdata`` (reads) and ``pslverr`` equal to ``<unit>_cfg_err``.
If no answer comes in the 64 clocks in which the valid is high, the valid falls and the access ends with PSLVERR in the next clock. An answer that comes after the valid has fallen is ignored.
A write changes the table only if the unit answers without error.

Register behaviour
^^^^^^^^^^^^^^^^^^

These rules add to the register map of the interface note.

* ``VNO_ICAP`` is driven to ``cfg_vno_icap`` as written, except that 0 is driven as 1.
* ``VNO_CTRL.RESTART`` written 1 asks for a restart. HALTED clears in the first clock in which the VNO has no record left in out (every record of a halted ring is released as 'bus error', so this happens without software action). The restart is taken only if HALTED is set in the first access clock of the write, and once taken it is kept through later error responses until HALTED clears. Writing RESTART to a ring that is not halted does nothing.
* ``VNO_STATUS`` bits 2:0 are cleared by writing 1. A set event and a clear in the same clock leave the bit set.
* ``MF_OVF[c]`` is set by each ``mf_ovf[c]`` pulse, which also adds one to ``CAR_OVF_COUNT`` of carrier c, saturating at 65535. A pulse and a clear in one clock leave the bit set.
* ``VNO_PAGES`` reads ``sch_vno_pages``, the pages sch counts as held.
* ``RING_BASE``, ``RING_CFG`` and ``RING_CONS`` of a VNO are read at every record start. Software changes ``RING_BASE`` and ``RING_CFG`` only while the VNO is disabled and DRAINED is set, and it sets a stride that holds the longest record of the VNO (64 + K/8 bytes).

Statistics
~~~~~~~~~~

Each VNO has the 16 counters of the interface note, 32 bits, wrapping. Every event below is registered at the port. In the next clock the events on each counter are summed and registered, and the sum is added to the counter of its VNO three clocks after the events are seen. All events of one clock are added, so several events on one counter in one clock count in full.

.. list-table::
   :header-rows: 1

   * - Source
     - Counter
   * - ``det_evt0_*``, ``det_evt1_*``, ``hdr_evt_*``, ``sch_evt_*``
     - counter ``code`` (0 to 12), plus one
   * - ``btp_ooo_valid``
     - 15, plus one
   * - ``sch_dstat_valid``
     - 13 plus ``sch_dstat_clocks``, 14 plus ``sch_dstat_iters``
   * - a record released with every response OKAY
     - 11, plus one, and 12 when its CRC good bit is clear
   * - a record released as 'bus error'
     - 10, plus one

``VNO_STATUS.DROP`` is set when a drop (counters 2 to 10) is counted for the VNO, ``RECORD`` when a record is counted, ``BUS_ERROR`` when an error response halts the ring.

Rings and reservations
~~~~~~~~~~~~~~~~~~~~~~

For each VNO out keeps the producer index P, the reservations R and the records A that it has accepted and not yet released.
``out_ring_avail[v]`` is high when the VNO is enabled, its ring is not halted and ``2^RING_CFG[3:0] - (P - RING_CONS) - R - A > 0``, with P - RING_CONS taken mod 2^16.
``sch_resv_valid`` adds one to R and ``sch_unresv_valid`` takes one away. A record request transfer moves one from R to A. A release takes one from A, and P grows by one if the release is OKAY.
``out_ring_avail`` is a flop and reflects a reservation in the second clock after ``sch_resv_valid``.

``out_rec_ready`` is high in every clock outside reset. The record fields are stored by descriptor, so out can hold every codeword that holds pages.
A record request is accepted even if its VNO was disabled after the reservation, and it is written.

Records and bursts
~~~~~~~~~~~~~~~~~~

Each VNO has a queue of accepted records in acceptance order. A record of VNO v starts when it heads v's queue, v has fewer than 2 records started and not released, the ring is not halted and ``P + started - RING_CONS`` (mod 2^16) is below the entry count.
A started record gets SEQ = P + (records of v started and not released) and the address ``RING_BASE + (SEQ mod entries) x stride``, with ``RING_BASE[5:0]`` taken as 0.

A record is 8 + K/64 beats: the 8 metadata beats, then K/64 payload beats read from the codeword's first page.
Payload beat j holds information bits 64 j to 64 j + 63, taken from bits 64 (j mod 6) up of LLR buffer word j / 6, with each byte's bits in reversed order so that information bit 8 b is bit 7 of byte b.
Metadata word 0 carries SEQ in bits 15:0. The other fields come from the ``sch_rec_*`` fields of the request as the interface note lays them out.

A record is cut into bursts from its start. Each burst is as long as possible up to 16 beats, the end of the record and the next 4 KB boundary.
The 8 metadata beats always lie in the first burst, because a record starts on a 64-byte boundary.
One burst is built at a time, and the VNOs with a burst to build are served round robin, one burst each. A VNO with a record in progress continues it before starting its next record.
Payload words are read from the LLR buffer ahead of the beats, into a queue of two words.
A read is requested only while the words held plus the reads in flight are fewer than two, so returned data always has a place.
Each burst reads exactly the words that hold its payload beats, starting with the word of its first payload beat, and the queue is empty again when the burst closes. A word shared by two bursts is read twice.
With every read granted at once a word can be used four clocks after its request. The next read is requested one clock after the last beat of a word and returns while the six beats of the other word are written, so the builder writes one beat per clock into the data FIFO.

The data FIFO holds 32 beats, and a burst is built only while it holds at most 15, so the whole burst fits.
A burst's beats are all in the FIFO before its address is queued, and the FIFO starts a burst on the W channel only when the burst is complete in it.
Data beats leave in the order of the addresses, so ``wvalid`` has no gap inside a burst once it has started, even when a payload read waits for the buffer port.
``m_axi_bready`` is high from clock 4 after reset on. ``m_axi_awcache`` is 4'b0010 and every write strobe is set.

Responses and errors
~~~~~~~~~~~~~~~~~~~~

Write responses of one AXI ID return in order, so a response of ID v belongs to the oldest started record of v that still waits for a response.
OKAY and EXOKAY count as good. SLVERR or DECERR halts the ring: HALTED and BUS_ERROR are set, the record the response belongs to and any later started record of v are marked bad, and no further burst of v is built. An older record whose responses were all good stays good and is released as usual, because its data is in the ring. A record in progress is abandoned after the burst being built.

One record is released per clock, the VNOs taken round robin. A started record is released when it has no burst left to build and every burst has its response.
A good record is released only as the oldest record of its VNO. Its release advances P by one, counts 'record written' and pulses ``out_rel_valid`` with ``out_rel_err`` low.
A bad record, and every queued record of a halted VNO, is released with ``out_rel_err`` high and counted as 'bus error'. P stays at the last good record.
A record request that arrives for a halted VNO is released in the same way.

AXI_STOP and idle
~~~~~~~~~~~~~~~~~

While ``CTRL.AXI_STOP`` is set no new burst is built. Bursts already built are issued, and a record in progress waits.
``STATUS.AXI_IDLE`` is set when no burst is being built, no address or data beat waits to be issued and no response is outstanding.
``VNO_STATUS.DRAINED`` is set when ``sch_vno_idle[v]`` is high and v has no started record in out.

Interrupts
~~~~~~~~~~

``irq[v]`` is the flop of ``VNO_STATUS[2:0] & VNO_IRQ_MASK[2:0]`` ORed, one clock after the status or mask changes. ``IRQ`` reads the lines.

Unit test vectors
~~~~~~~~~~~~~~~~~

The unit testbench reads no model vectors. It carries its own reference: an APB master with expected register values, an AXI memory with per-ID stall and error injection that stores each write, and a checker that rebuilds every expected record from the request fields and the buffer words it serves and compares it with the ring contents.

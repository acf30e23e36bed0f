Interface
=========

Dumai-BDM takes one 80 MS/s complex IF slice, detects and demodulates the bursts of up to 8 carriers that the burst time plan announces, decodes them and writes one record per codeword into the descriptor ring of the burst's VNO.
Everything runs on one clock, ``clk``, at 80 MHz.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock and sample clock, 80 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, synchronized inside the block
   * - ``adc_valid``
     - in
     - 1
     - a sample is on ``adc_i`` and ``adc_q``
   * - ``adc_i``, ``adc_q``
     - in
     - 16
     - signed two's complement sample
   * - ``tmr_timestamp``
     - in
     - 48
     - timestamp of the sample in the same clock
   * - ``tmr_sf_strobe``
     - in
     - 1
     - superframe strobe, taken only in a clock with ``adc_valid``
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4
   * - ``paddr``
     - in
     - 20
     - byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write strobes, every register write needs all four set (otherwise PSLVERR)
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``m_axi_awid``
     - out
     - 3
     - the VNO of the record
   * - ``m_axi_awaddr``
     - out
     - 32
     - byte address, 8-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - 0 to 15
   * - ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 3, 2
     - always 3 (8 bytes) and INCR
   * - ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 1, 4, 3
     - always 0, 4'b0010, 3'b000
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - address handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 64, 8, 1
     - write data, all strobes set
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - data handshake
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 3, 2
     - write response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1
     - response handshake
   * - ``irq``
     - out
     - 8
     - one level interrupt per VNO

All inputs are sampled on the rising edge of ``clk`` and all outputs are driven from flops.

Reset
-----

There is one reset domain. While ``rst_n`` is low, and for two clocks after it rises, ``pready`` is low, every AXI valid is low and ADC samples are ignored.
Reset clears all control state: every carrier, VNO and MODCOD entry is disabled, every plan region is empty, every code directory entry is invalid and every counter is zero.
After reset every register of region 0 reads 0, except ``ID``, ``STATUS`` (AXI_IDLE is set) and the ``VNO_STATUS`` of every VNO (DRAINED is set).
RAM contents (plan, UW table, matrix, buffers) are undefined after reset until software writes them.
Counting clock 1 as the first clock with ``rst_n`` high, ``pready`` can rise from clock 3, and ``bready`` is low through clock 3 and high from clock 4.
An APB access whose access phase starts in clock 3 or later (setup phase in clock 2 or later) completes as at any other time, so a region 0 register answers in the second clock of the access phase, a write takes effect and a read returns the register.
An access whose setup phase is in clock 1 waits in its access phase until ``pready`` rises.

Note that a reset drops any AXI burst in progress. Before a reset, software must set ``CTRL.AXI_STOP`` and wait for ``STATUS.AXI_IDLE``, or reset the interconnect port as well.

APB register map
----------------

``paddr[19:16]`` selects a region. Accesses to an unused region or offset, writes to a read-only register, and writes with a partial ``pstrb`` end with PSLVERR and change nothing.
Bits that a register does not list read 0 and are ignored on write.
Registers in region 0 answer in the second clock of the access phase. Table regions answer within 64 clocks.

.. list-table:: Regions
   :header-rows: 1

   * - ``paddr[19:16]``
     - Region
   * - 0
     - global, carrier, VNO and statistics registers
   * - 1
     - matched filter calendar
   * - 2
     - burst time plan and plan regions
   * - 3
     - UW table
   * - 4
     - MODCOD table
   * - 5
     - LDPC matrix and code directory

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4442_4D01
   * - 0x004
     - ``CTRL``
     - RW
     - [0] AXI_STOP: start no new AXI burst
   * - 0x008
     - ``STATUS``
     - RO
     - [0] AXI_IDLE: no burst, data beat or response outstanding
   * - 0x00C
     - ``DET_ETA``
     - RW
     - [15:0] detection threshold, unsigned Q0.16
   * - 0x010
     - ``HDR_DMAX``
     - RW
     - [2:0] largest accepted header distance
   * - 0x014
     - ``MF_OVF``
     - W1C
     - [7:0] sticky input FIFO overflow per carrier
   * - 0x018
     - ``IRQ``
     - RO
     - [7:0] the ``irq`` lines

Carrier registers
~~~~~~~~~~~~~~~~~

Carrier c has its registers at 0x100 + 0x20 c.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``CAR_CTRL``
     - RW
     - [0] EN, [3:1] DECIM, [5:4] ROLLOFF, [7:6] UWSEL, [14:8] L0, [20:16] WIN, [31:24] LOOP
   * - 0x04
     - ``CAR_NCO``
     - RW
     - NCO step
   * - 0x08
     - ``CAR_MFSTEP``
     - RW
     - Farrow step
   * - 0x0C
     - ``CAR_CPS``
     - RW
     - [23:0] clocks per symbol
   * - 0x10
     - ``CAR_DUEOFS``
     - RW
     - [23:0] due time offset, signed
   * - 0x14
     - ``CAR_REGION``
     - RW
     - [10:0] base, [27:16] size
   * - 0x18
     - ``CAR_OVF_COUNT``
     - RO
     - [15:0] input FIFO overflows, saturating
   * - 0x1C
     - ``CAR_FDELAY``
     - RW
     - [7:0] filter delay in 2-sps samples, unsigned

The meaning of each field is given with the signal of the same name in the microarchitecture note and in the datapath note.
Software changes the fields of a carrier only while it is disabled, except EN.

VNO registers
~~~~~~~~~~~~~

VNO v has its registers at 0x400 + 0x40 v.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``VNO_CTRL``
     - RW
     - [0] EN; [1] RESTART, write 1 to restart a halted ring, reads 0
   * - 0x04
     - ``VNO_STATUS``
     - W1C and RO
     - [0] RECORD, [1] BUS_ERROR, [2] DROP (W1C); [8] HALTED, [9] DRAINED (RO)
   * - 0x08
     - ``VNO_IRQ_MASK``
     - RW
     - [2:0] enables for the W1C bits
   * - 0x0C
     - ``VNO_QUOTA``
     - RW
     - [6:0] pages
   * - 0x10
     - ``VNO_QUANTUM``
     - RW
     - [19:0] decoder clocks
   * - 0x14
     - ``VNO_ICAP``
     - RW
     - [5:0] iteration cap, 0 is taken as 1
   * - 0x18
     - ``RING_BASE``
     - RW
     - byte address, bits 5:0 ignored, read 0
   * - 0x1C
     - ``RING_CFG``
     - RW
     - [3:0] log2 of the entry count, [15:8] stride in 64-byte units
   * - 0x20
     - ``RING_PROD``
     - RO
     - [15:0] producer index
   * - 0x24
     - ``RING_CONS``
     - RW
     - [15:0] consumer index
   * - 0x28
     - ``VNO_PAGES``
     - RO
     - [6:0] LLR buffer pages held

``irq[v]`` is the OR of ``VNO_STATUS[2:0] & VNO_IRQ_MASK[2:0]``.
DRAINED is set while the VNO holds no page and has no AXI write outstanding.

Statistics
~~~~~~~~~~

VNO v has 16 read-only 32-bit counters at 0x800 + 0x40 v, wrapping, cleared by reset.
The counter at offset 4 k counts event k of the table below.

.. list-table::
   :header-rows: 1

   * - k
     - Event
   * - 0
     - window opened
   * - 1
     - burst detected
   * - 2 to 10
     - drops: no detect, plan conflict, carrier disabled, overrun, header error, header mismatch, quota, flushed, bus error
   * - 11
     - record written
   * - 12
     - CRC failure (a record with CRC_OK clear)
   * - 13
     - decoder clocks
   * - 14
     - decoder iterations
   * - 15
     - plan entries found out of order

Descriptor rings
----------------

Each VNO writes its records into its own ring in host memory.
The ring has 2^RING_CFG[3:0] entries of 64 x RING_CFG[15:8] bytes from RING_BASE.
Record number n is written at RING_BASE + (n mod entries) x stride.
The ring is full when RING_PROD - RING_CONS (mod 2^16) equals the entry count, and no record is started then.
RING_PROD advances by one, in order, when every write of a record has an OKAY response.

A record is 64 bytes of metadata followed by K/8 bytes of payload, written as 8-byte little-endian beats.
Payload byte b holds information bits 8b to 8b+7 with bit 8b in bit 7.
The last 16 information bits are the CRC.

.. list-table:: Record metadata
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - SEQ, the record number n
   * - 0
     - [18:16], [21:19]
     - VNO, carrier
   * - 0
     - [23:22]
     - superframe number
   * - 0
     - [34:24]
     - slot (plan entry index)
   * - 0
     - [37:35], [39:38], [43:40], [44]
     - MODCOD index, modulation, code, long (N = 6144)
   * - 1
     - [47:0]
     - timestamp of the superframe strobe
   * - 1
     - [63:48]
     - Es/N0, signed, 1/256 dB
   * - 2
     - [31:0]
     - timing, signed, 1/256 sample
   * - 2
     - [55:32]
     - frequency, signed, 2^-24 cycles per symbol
   * - 3
     - [5:0], [6], [7]
     - iterations, syndrome zero, CRC good
   * - 3
     - [27:8]
     - decoder clocks
   * - 3
     - [47:32]
     - payload bytes
   * - 4 to 7
     -
     - zero

Bits that the table does not list are zero.

AXI4 writes
-----------

The manager writes only. AWID is the VNO. A record is split into INCR bursts of at most 16 beats that never cross a 4 KB boundary, and its data beats follow its addresses in order.
At most 2 records per VNO are outstanding, and the VNOs with a record ready are served round robin, one burst at a time.
Responses may return in any order across IDs.

A SLVERR or DECERR response halts the VNO's ring: BUS_ERROR and HALTED are set, the record and any later record of that VNO in flight are counted as the drop 'bus error' and their pages are freed, and RING_PROD stays at the last good record.
Codewords still queued wait until software writes RESTART or disables the VNO, which flushes them.
RESTART clears HALTED once the VNO has no record left in the output unit. A record that reaches the output unit while its ring is halted is released as the drop 'bus error'.

Requests that meet
------------------

A region 0 write takes effect at the end of the first clock of its access phase, and a read returns the register as it stands in that clock.
A row below names a write "in the clock" of an event when the event falls in that first access clock. A table write meets an event in the clock in which the unit carries the write out.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - APB write to a code directory entry or its matrix rows while a held burst uses the code
     - refused with PSLVERR, nothing written
   * - APB write to a MODCOD entry while bursts use it
     - takes effect for headers decided after the write; bursts already past their header keep their copy
   * - swap request for a VNO in the clock of a superframe strobe
     - the strobe sees the request
   * - overrun abort of a burst whose admission is pending
     - cannot happen, because det reads no samples of a burst while its admission is pending
   * - VNO disable in the clock a codeword of the VNO finishes demapping (``dmp_end_valid`` with code DONE at ``dbd_sch``, after its last LLR word is written)
     - the codeword joins the VNO's FIFO, because the VNO is still enabled in that clock, and leaves it with the flush like every codeword queued at the disable, counted once as 'flushed'. It reserves no ring entry
   * - VNO disable in the clock a codeword of the VNO finishes decoding (``ldpc_done_valid`` at ``dbd_sch``)
     - the VNO is still enabled in that clock, so the record is written with the ring entry reserved at dispatch (``RING_PROD`` advances, 'record written'). A disable written before that clock flushes the decoded codeword and returns the entry
   * - two windows in the same carrier queue slot
     - the later window is dropped as 'plan conflict'
   * - statistics read in the clock in which its counter adds an event
     - returns the count before the event, and the next read includes it (counters have no clear, only reset clears them)
   * - several events on one counter in one clock
     - all are counted
   * - ``MF_OVF`` clear in the clock of an overflow of the same carrier
     - the bit stays set and ``CAR_OVF_COUNT`` counts the overflow
   * - ``VNO_STATUS`` clear in the clock hardware sets the same bit
     - the bit stays set
   * - ``VNO_IRQ_MASK`` write in the clock a status bit sets
     - ``irq`` follows the new mask and status from the second clock after the write
   * - ``RING_CONS`` write in the clock ``RING_PROD`` advances
     - both take effect, and the free entries count both
   * - ``RING_CONS`` write in the clock a ring entry is reserved for a dispatch
     - both take effect, and the entry stays reserved
   * - RESTART in the clock a record of the halted VNO is released
     - HALTED clears once the VNO has no record left in the output unit
   * - RESTART of a halted VNO in the clock of, or before, an error response to a later record in flight
     - the restart is kept, and HALTED clears once that record is released as 'bus error'
   * - RESTART in the clock of the error response that halts the ring
     - no effect, because the ring was not yet halted, so HALTED stays set until the next RESTART. HALTED is set from the next clock, so a RESTART in any later clock is taken
   * - VNO disable in the clock a record is released
     - the record is released as usual (``RING_PROD`` advances, 'record written'), and no new entry is reserved
   * - VNO disable in the clock of an error response
     - the ring halts as usual, and HALTED stays set through the disable and a later enable until RESTART
   * - record of a halted VNO reaching the output unit in the clock HALTED clears
     - the record is written
   * - ``CTRL.AXI_STOP`` set in the clock a burst first asserts AWVALID
     - that burst completes with all its beats. Bursts whose data the block already holds are still issued, no further record starts, and AXI_IDLE rises once they have their responses
   * - VNO enable change in the clock of an admission decision for the VNO
     - the decision uses the value before the write. A burst admitted as the VNO is disabled ends as 'flushed', and one refused as it is enabled ends as 'quota'
   * - ``VNO_QUOTA`` write in the clock of an admission decision for the VNO
     - the decision uses the smaller of the old and new quota, so no page is taken above the quota in force
   * - ``VNO_ICAP`` write in the clock a codeword of the VNO is chosen for dispatch
     - the codeword is decoded with the cap before the write
   * - VNO disable in the clock a codeword of the VNO is chosen for dispatch
     - the codeword is decoded and then flushed, and its ring reservation is returned
   * - shadow bank entry write in the clock the scan reads the VNO's region
     - the write is carried out and the scan read follows one clock later, so windows carry the active entries unchanged. A plan read, or a write of an entry's upper word that is refused, also holds the scan read back by one clock
   * - swap request in the clock the VNO issues the last entry of a superframe whose successor's strobe has been seen
     - the successor keeps the bank chosen at its strobe, and the swap takes effect at the next strobe
   * - shadow bank entry write in the clock of the strobe that makes the bank active
     - the write is carried out, and the new superframe uses the written entry
   * - carrier disable in the clock a window of the carrier reaches det
     - the window is dropped once, as 'carrier disabled'
   * - carrier enable in the clock a window of the carrier reaches det
     - the window is dropped as 'carrier disabled'
   * - carrier enable whose write has its first access clock in the clock of a superframe strobe at the port
     - the ddc takes the strobe's sample with the carrier still disabled, so the carrier's windows of that superframe leave as 'carrier disabled', and it carries bursts from the next superframe
   * - carrier disable of any length, even one clock, while a burst of the carrier waits in the burst slot or in its estimate, header or admission wait
     - the burst in the slot is dropped as 'carrier disabled' when it starts, and a burst past its PRE run ends with END ABORT when it reaches its payload, before it reads a payload sample
   * - carrier disable in the clock det picks a buffer refill for a burst of the carrier, which is the clock before the refill request first shows at the sample buffer (Datapath, section Scheduling)
     - the refill is answered as overwritten, so the burst ends as 'carrier disabled' before its preamble is read and with END ABORT in its payload, and the next enable starts a carrier that can run bursts

.. include:: parts/regs_mf.rst

.. include:: parts/regs_btp.rst

.. include:: parts/regs_det.rst

.. include:: parts/regs_hdr.rst

.. include:: parts/regs_ldpc.rst

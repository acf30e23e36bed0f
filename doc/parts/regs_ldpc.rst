LDPC matrix and code directory (region 5)
-----------------------------------------

The matrix RAM (4096 x 16 bits) sits at word addresses 0 to 4095, byte offset ``4 a`` for address a.
A write stores ``wdata[15:0]``, and a read returns the stored entry in bits 15:0 with bits 31:16 zero.
The entry layout is given with the code family in the burst format.

The code directory has 16 entries in flops from byte offset 0x4000, four words per entry at ``0x4000 + 16 e``.
Reset makes every entry invalid (all fields zero) and clears the in-use counts.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - +0x0
     - ``DIR_BASE``
     - RW
     - [11:0] BASE, matrix RAM address of the first edge
   * - +0x4
     - ``DIR_SHAPE``
     - RW
     - [6:0] LAYERS (0 = invalid), [14:8] COLS, [22:16] KCOLS
   * - +0x8
     - ``DIR_EDGES``
     - RW
     - [12:0] EDGES, matrix RAM words of the code
   * - +0xC
     - ``DIR_USE``
     - RO
     - [7:0] codewords held that use the entry

Bits not listed read as 0 and are ignored on write. A write to ``DIR_USE`` is refused.
Software writes ``DIR_SHAPE`` last, because hdr can admit bursts on the entry once LAYERS is not zero.

The in-use count of entry e rises by one when ``dbd_hdr`` hands a burst whose MODCOD entry names code e to ``dbd_sch`` (``hdr_adm_valid`` and ``sch_adm_ready``), and falls by one on ``sch_code_rel_valid`` with ``sch_code_rel_id`` = e. Both in one clock leave it unchanged.

Entry e is held when its count is not zero, or when ``hdr_code_pend[e]`` is set. hdr sets that bit from the clock in which a header that names code e passes and copies the entry, until its admission transfer, so the hold covers the wait in hdr's admission queue without a gap.

A write is refused with ``ldpc_cfg_err`` (PSLVERR), and changes nothing, when:

* it goes to a word of directory entry e while e is held, or
* it goes to matrix address a while some held entry e has BASE <= a < BASE + EDGES.

An admission or a passing header in the clock of the write already holds the entry, so a write never lands after a burst copied the old contents.

Reads are never refused inside the region. Word addresses from 0x1040 to 0x3FFF are answered with ``ldpc_cfg_err`` and read data 0.

A directory access answers in the clock after ``cfg_ldpc_valid`` rises, and a matrix access within three clocks, because the configuration bus takes the RAM port from the decoder for one clock.

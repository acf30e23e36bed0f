Burst time plan (region 2)
--------------------------

Region 2 holds the plan RAM and the per-VNO plan registers of ``dbd_btp``.
Word addresses (``cfg_addr``) are given below. Any other address is answered with ``btp_cfg_err`` and read data 0.
Every access is answered within 3 clocks of ``cfg_btp_valid``.

.. list-table::
   :header-rows: 1

   * - Word address
     - Name
     - Access
     - Fields
   * - 0x0000 + 2 e
     - ``PLAN_LO(e)``
     - RW
     - entry e, bits [31:0]
   * - 0x0001 + 2 e
     - ``PLAN_HI(e)``
     - RW
     - entry e, bits [63:32]
   * - 0x1000 + 8 v
     - ``PLAN_BASE(v)``
     - RW
     - [10:0] first entry of the VNO's region
   * - 0x1001 + 8 v
     - ``PLAN_CAP(v)``
     - RW
     - [10:0] entries per bank, 0 to 1024
   * - 0x1002 + 8 v
     - ``PLAN_CTRL(v)``
     - RW
     - [0] SWAP, swap request
   * - 0x1003 + 8 v
     - ``PLAN_STATUS(v)``
     - RO
     - [0] ACTIVE, [1] SCAN_BANK, [2] SCANNING
   * - 0x1004 + 8 v
     - ``PLAN_COUNT0(v)``
     - RW
     - [10:0] valid entries in bank 0
   * - 0x1005 + 8 v
     - ``PLAN_COUNT1(v)``
     - RW
     - [10:0] valid entries in bank 1

Entry e ranges over 0 to 2047 and v over 0 to 7. Reserved bits of the plan registers read 0. Bits 63:51 of an entry read as written.

Plan entry
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [23:0]
     - START, carrier symbols from the superframe boundary
   * - [39:24]
     - LEN, slot length in symbols
   * - [47:40]
     - MCMASK, permitted MODCODs
   * - [50:48]
     - CAR, carrier
   * - [63:51]
     - reserved, written as given and ignored

The RAM is 64 bits wide, so an entry is written in two steps.
A write of ``PLAN_LO(e)`` is held in a staging register and changes no entry.
A write of ``PLAN_HI(e)`` writes entry e with the high word and the staged low word, whatever entry the low word was written for.
Both words are checked against the refusal rules below, and the entry is written, in the first ``cfg_btp_valid`` clock of the access, so a write in the clock of a strobe is checked against the banks as they stand before that strobe.
Software therefore writes the low word and then the high word of each entry.
A read returns the word as stored in the RAM. Reset does not clear the RAM, so an entry read before its first write since reset returns an undefined value.

Refused writes
~~~~~~~~~~~~~~

A refused write changes nothing (including the staging register) and is answered with ``btp_cfg_err``.

* A write of ``PLAN_LO(e)`` or ``PLAN_HI(e)`` is refused when e lies in the active bank of any VNO, or in the bank that any VNO's scan is still reading (``SCANNING`` set).
* A write of ``PLAN_COUNT0(v)`` or ``PLAN_COUNT1(v)`` is refused under the same rule for that bank of v.
* A write of ``PLAN_BASE(v)`` or ``PLAN_CAP(v)`` is refused while ``cfg_vno_en[v]`` is set.
* A ``PLAN_CAP`` value above 1024 is refused.
* A ``PLAN_COUNT0(v)`` or ``PLAN_COUNT1(v)`` value above ``PLAN_CAP(v)`` is refused.
* A ``PLAN_CAP(v)`` value below ``PLAN_COUNT0(v)`` or ``PLAN_COUNT1(v)`` is refused.

The last two rules keep every count within its bank, so the scan of a VNO never reads its other bank or the region of another VNO.
To shrink a region, software first lowers both counts and then writes the new cap.

Swap
~~~~

Writing ``PLAN_CTRL.SWAP`` = 1 requests a swap, and writing 0 withdraws the request. The bit reads back the pending request.
The next ``ddc_sf_pulse`` toggles ``ACTIVE`` and clears the request.
A write presented in or before the clock of the strobe (its first ``cfg_btp_valid`` clock) is seen by that strobe, although its answer comes a clock later.
``SCAN_BANK`` is the bank the scan is reading, valid while ``SCANNING`` is set.
After a swap, the bank that was active stays protected until the scan has left its superframe, so software polls ``PLAN_STATUS`` until ``SCANNING`` is clear or ``SCAN_BANK`` equals ``ACTIVE`` before writing the new shadow bank.
Reset clears every register, so every region is empty and bank 0 is active.

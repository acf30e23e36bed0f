Header decoder (dbd_hdr)
------------------------

``dbd_hdr`` decodes the 32-symbol header of every burst, checks it against the burst's slot and asks ``dbd_sch`` to admit the bursts that pass.
One decoder is shared by the 8 carriers. It takes 76 clocks per header, and headers that complete together wait in a queue of carriers.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``lre_sym_valid``, ``_car``, ``_kind``, ``_last``, ``_i``, ``_q``
     - in
     - 1, 3, 2, 1, 16, 16
     - HDR symbols are used, all others ignored
   * - ``lre_est_valid``, ``lre_est_car``, ``lre_est_freq``
     - in
     - 1, 3, 24
     - frequency of the carrier's burst, latched per carrier
   * - ``det_bst_valid``, ``det_bst_car``
     - in
     - 1, 3
     - burst context, latched per carrier
   * - ``det_bst_vno``, ``_slot``, ``_len``, ``_mcmask``, ``_l0``
     - in
     - 3, 11, 16, 8, 7
     - slot fields and preamble length
   * - ``det_bst_timing``, ``_sfn``, ``_sftime``
     - in
     - 32, 2, 48
     - burst timing and superframe
   * - ``hdr_free``
     - out
     - 8
     - hdr can take a new burst on carrier c
   * - ``hdr_res_valid``, ``_car``, ``_pass``
     - out
     - 1, 3, 1
     - header decided
   * - ``hdr_res_bits``, ``hdr_res_mc``
     - out
     - 32, 17
     - re-encoded header bits and MODCOD entry copy
   * - ``hdr_evt_valid``, ``_vno``, ``_code``
     - out
     - 1, 3, 4
     - drop event
   * - ``hdr_adm_valid``, ``sch_adm_ready``
     - out, in
     - 1, 1
     - admission request handshake
   * - ``hdr_adm_car``, ``_vno``, ``_slot``, ``_modcod``, ``_mc``, ``_dir``
     - out
     - 3, 3, 11, 3, 17, 33
     - admitted burst
   * - ``hdr_adm_timing``, ``_sfn``, ``_sftime``, ``_freq``
     - out
     - 32, 2, 48, 24
     - copies of the burst context
   * - ``ldpc_dir``
     - in
     - 16 x 33
     - code directory
   * - ``cfg_hdr_dmax``
     - in
     - 3
     - largest accepted header distance
   * - ``cfg_addr``, ``cfg_wdata``, ``cfg_write``, ``cfg_hdr_valid``
     - in
     - 14, 32, 1, 1
     - configuration bus, region 4
   * - ``hdr_cfg_ready``, ``hdr_cfg_rdata``, ``hdr_cfg_err``
     - out
     - 1, 32, 1
     - configuration answer

Burst context
~~~~~~~~~~~~~

``det_bst_valid`` for carrier c stores the slot fields, timing and superframe for c, and ``hdr_free[c]`` falls in the next clock.
``lre_est_valid`` stores the frequency for ``lre_est_car``.
``hdr_free[c]`` rises in the clock after ``hdr_res_valid`` for c. It is high after reset.

Soft bits
~~~~~~~~~

HDR symbol k of a burst (k = 0 to 31, counted per carrier from the first HDR symbol after ``det_bst_valid``) is ``r = i + j q``.
We take the soft bit as ``sqrt(2) Re(r exp(-j (pi/4 + k pi/2)))``, which is exact in 18 bits signed and is not scaled:

.. list-table::
   :header-rows: 1

   * - k mod 4
     - soft bit ``s_k``
   * - 0
     - i + q
   * - 1
     - q - i
   * - 2
     - -(i + q)
   * - 3
     - i - q

The hard decision is ``d_k = 1`` when ``s_k < 0`` and 0 otherwise.
The HDR symbol with ``last`` set starts the decoding of that carrier's header.

Decoding
~~~~~~~~

* ``W(u) = sum over k of s_k (-1)^popcount(u AND k)`` for ``u = 0 .. 31``, exact in 23 bits signed.
* ``u*`` is the u with the largest ``|W(u)|``. On a tie the smallest u wins.
* ``H[4:0] = u*`` and ``H[5] = 1`` when ``W(u*) < 0``.
* The re-encoded bits are ``b_k = H[5] XOR parity(H[4:0] AND k)`` and ``hdr_res_bits[k] = b_k``.
* The distance is the number of k with ``b_k != d_k``.

Validation
~~~~~~~~~~

The MODCOD entry ``E`` is the table entry ``H[2:0]`` as it stands when the header is decided.
The checks are made in this order, and the first that fails decides:

#. A distance above ``cfg_hdr_dmax`` is the drop 'header error' (``DBD_EVT_HDR_ERROR``).
#. ``H[5:3]`` must equal the slot's VNO.
#. E must be valid, with a modulation other than 3, and ``ldpc_dir`` entry ``E.code`` must have LAYERS other than 0.
#. Bit ``H[2:0]`` of the slot's MODCOD mask must be set.
#. The burst must fit: ``L0 + 32 + S + S/16 <= len``, with ``S = N/m`` as below.

A failure of checks 2 to 5 is the drop 'header mismatch' (``DBD_EVT_HDR_MISMATCH``).

.. list-table:: Payload length S + S/16 in symbols
   :header-rows: 1

   * - Modulation
     - m
     - N = 1536
     - N = 6144
   * - 0 (QPSK)
     - 2
     - 816
     - 3264
   * - 1 (8PSK)
     - 3
     - 544
     - 2176
   * - 2 (16APSK)
     - 4
     - 408
     - 1632

Results
~~~~~~~

Every header gives one ``hdr_res_valid`` pulse with the carrier, ``hdr_res_pass``, the re-encoded bits and ``hdr_res_mc = E``, even when it fails.
A failed header also gives one ``hdr_evt_valid`` pulse in the same clock, with the slot's VNO and the drop code.

A header that passes is appended to an admission queue of 8 entries. The head of the queue drives ``hdr_adm_valid`` and its fields until ``sch_adm_ready``:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``hdr_adm_car``, ``hdr_adm_vno``, ``hdr_adm_slot``
     - carrier, slot VNO, slot
   * - ``hdr_adm_modcod``, ``hdr_adm_mc``
     - ``H[2:0]`` and E
   * - ``hdr_adm_dir``
     - ``ldpc_dir`` entry ``E.code`` at the decision
   * - ``hdr_adm_timing``, ``_sfn``, ``_sftime``
     - from ``det_bst_*``
   * - ``hdr_adm_freq``
     - from ``lre_est_freq``

A carrier has at most one burst between ``det_bst_valid`` and its admission answer, so the queue never fills, and a slow ``sch_adm_ready`` holds back only the admission requests, never the decoding of other headers.

Unit test vectors
~~~~~~~~~~~~~~~~~

The testbench reads ``hdr_stim.txt`` and three files of expected results from the directory given by ``+vectors``.
Fields are hexadecimal without prefix and separated by one space, signed fields are two's complement at their port width, and lines starting with ``#`` are ignored.

``hdr_stim.txt`` holds one transaction per line, in order. The first field is an operation letter:

.. list-table::
   :header-rows: 1

   * - Line
     - Action
   * - ``T addr data err``
     - configuration write, expecting ``hdr_cfg_err = err``
   * - ``R addr data err``
     - configuration read, expecting ``hdr_cfg_rdata = data`` and ``err``
   * - ``M dmax``
     - set ``cfg_hdr_dmax``
   * - ``L code dir``
     - set entry ``code`` of ``ldpc_dir``
   * - ``B car vno slot len mcmask l0 timing sfn sftime``
     - ``det_bst_valid``, after waiting for ``hdr_free[car]``
   * - ``F car freq``
     - ``lre_est_valid``
   * - ``S car kind last i q tag``
     - one ``lre_sym`` transaction
   * - ``W n``
     - n idle clocks
   * - ``A n``
     - from now on ``sch_adm_ready`` rises n clocks after ``hdr_adm_valid`` (0 for the same clock)

Each line takes at least one clock.
A header is decided up to 8 x 76 clocks after its last symbol, when the decoder has served the headers queued ahead of it, and it uses ``cfg_hdr_dmax`` and the table of that moment. A vector file therefore puts a ``W`` line of at least 610 clocks before an ``M`` or ``T`` line that would change the outcome of a pending header.

The expected files hold one line per output transaction, in the order the unit produces them:

* ``hdr_res.txt``: ``car pass bits mc``, in the order of the last HDR symbols.
* ``hdr_evt.txt``: ``vno code``.
* ``hdr_adm.txt``: ``car vno slot modcod mc dir timing sfn sftime freq``.

The test passes when every file has been matched line by line, no other transaction appeared, and the last line of the stimulus has been followed by an idle period with every expected transaction seen.

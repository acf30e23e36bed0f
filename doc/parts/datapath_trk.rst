Tracking (dbd_trk)
------------------

``dbd_trk`` holds the header and payload symbols of every carrier until the phase at both ends of a segment is known, derotates the 64 data symbols of the segment by a phase interpolated between the two ends, scales them to a fixed amplitude and sends them to ``dbd_dmp``.
It also estimates Es/N0 from every symbol whose value is known: the preamble, the header once ``dbd_hdr`` has decided it, and the pilots.

We split the unit into a write side, which takes ``lre_sym_*`` at up to one symbol per clock and never stalls, and a reader, which serves the carriers one job at a time.
The two sides meet in a symbol store and a few small per-carrier queues, all sized by the credits that det holds, so nothing can overflow whatever the timing.

In this note ``round(x)`` is ``floor(x + 0.5)``, ``>>`` is an arithmetic shift right (floor), ``sat16`` clamps to -32768 .. 32767, and a phase is 16 bits in units of 2^-16 cycle, taken modulo 2^16.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``lre_sym_valid``, ``_car``, ``_kind``, ``_last``, ``_i``, ``_q``, ``_tag``
     - in
     - 1, 3, 2, 1, 16, 16, 2
     - derotated symbol stream, always taken
   * - ``hdr_res_valid``, ``_car``, ``_pass``, ``_bits``, ``_mc``
     - in
     - 1, 3, 1, 32, 17
     - header decision
   * - ``trk_cred_valid``, ``trk_cred_car``
     - out
     - 1, 3
     - one symbol slot freed
   * - ``dmp_seg_ready``
     - in
     - 1
     - dmp can take a whole segment
   * - ``trk_seg_valid``, ``_car``, ``_first``, ``_last``
     - out
     - 1, 3, 1, 1
     - one data symbol, first and last symbol of its segment
   * - ``trk_seg_i``, ``trk_seg_q``
     - out
     - 16, 16
     - corrected symbol, 4096 is the unit amplitude
   * - ``trk_seg_mc``, ``trk_seg_scale``
     - out
     - 17, 16
     - MODCOD copy and LLR scale (unsigned Q4.12) of the burst
   * - ``trk_bend_valid``, ``_car``, ``_code``, ``_esno``
     - out
     - 1, 3, 2, 16
     - burst end, after the burst's last segment

Symbol store and credits
~~~~~~~~~~~~~~~~~~~~~~~~

Every HDR, PAY (data and pilot) and END symbol is written into the carrier's circular region of a 1088 x 32 store (``dbd_ram_1r1w``), 136 entries per carrier at address ``136 c + pointer``.
PRE symbols are not stored.
Read data leaves the store two clocks after the read address, because ``dbd_trk_store`` registers the wrapper's read word before it goes to the header correlation and the derotator.
The macro output arrives late in the clock (7.4 ns at the slow corner), and this one register takes the place of the input register that each of the two readers had, so the clock counts of the unit are unchanged.
The reader frees entries in stream order, one per clock, and pulses ``trk_cred_valid`` with the carrier for every entry it frees.
Since det spends one of its 136 credits on each stored symbol, a region can never overflow.

The write side cuts each carrier's stream into units and queues them per carrier (16 entries in flops, more than the 9 units that 136 entries can hold), in stream order:

* HDR: the 32 header entries, queued after the 32nd HDR symbol.
* SEG: 64 data entries and the 4 pilot entries that follow them, queued once the pilot block has been measured.
* END: the data and pilot entries left over from an unfinished segment (or from an unfinished header) plus the END entry, with the end code (from ``lre_sym_tag``) and the count of left-over entries.

Each PAY symbol's place is counted per carrier: positions 0 to 63 are data and 64 to 67 pilots, then the count restarts.
All unit events pass through the same fixed delay as the pilot measurement, so they reach the queue in stream order.

The reader needs, for every unit, something the write side supplies later or in a separate queue:

* an HDR unit waits for the carrier's header result (queue of 4 entries per carrier, written on ``hdr_res_valid`` with the bits, the MODCOD copy and the preamble statistics of that moment),
* a SEG unit waits for ``dmp_seg_ready`` and for the burst's header estimate,
* an END unit waits for the burst's header estimate when the burst had an HDR unit.

Known symbols
~~~~~~~~~~~~~

Every known symbol is compared with a QPSK point ``p = a + j b`` with ``a, b`` in {+1, -1} (the point scaled by sqrt(2)).
For a received ``r = r_i + j r_q`` we form

* ``z = r conj(p) = (a r_i + b r_q) + j (a r_q - b r_i)``, exact,
* ``e = (r_i^2 + r_q^2) >> 8``.

The known points are:

* PRE symbol with ``tag = q``: ``a = 1 - 2 q[0]``, ``b = 1 - 2 q[1]``.
* HDR symbol k (0 to 31) with ``c = hdr_res_bits[k]``: ``(a + j b) = (1 - 2c) (1 + j) j^k``, so ``(a, b)`` is ``(1, 1)``, ``(-1, 1)``, ``(-1, -1)``, ``(1, -1)`` for k mod 4 = 0, 1, 2, 3, negated when c = 1.
* pilot symbol: ``a = b = 1``.

A block is the preamble run, the header or one pilot block of 4 symbols.
Its statistics are ``C = sum z`` (complex), ``E = sum e`` and its symbol count.
The PRE run is the run that ends with ``last``. Its statistics are kept for the carrier until the next PRE run of the carrier ends.

CORDIC
~~~~~~

The magnitude and argument of a block's ``C = x + j y`` come from a vectoring CORDIC with 15 iterations on 28-bit signed values:

#. If x < 0, set ``x = -x``, ``y = -y``, ``z = 0x8000``, otherwise ``z = 0``.
#. For i = 0 to 14: if y < 0 then ``x' = x - (y >> i)``, ``y' = y + (x >> i)``, ``z' = z - A_i``, otherwise ``x' = x + (y >> i)``, ``y' = y - (x >> i)``, ``z' = z + A_i``, all from the old x and y.
#. The phase is ``z mod 2^16`` and the raw magnitude ``mag = x``.

``A_i = round(65536 atan(2^-i) / (2 pi))``, which is 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1, 1.
The raw magnitude carries the CORDIC gain of about 1.6468. It is removed once, on the sum below.

Estimates
~~~~~~~~~

Every block takes its own phase, so an estimate must not add the block sums coherently.
We use the power of each block instead, ``|C|^2 / n_b`` for a block of ``n_b`` symbols, which needs no phase.
With ``A`` the amplitude, ``s2`` the noise power per symbol and an estimate of ``k`` blocks and ``n`` symbols,

* ``Q``, the sum of the block powers, has the mean ``2 n A^2 + 2 k s2``,
* ``T = 512 P``, from the sum ``P`` of the block energies ``E``, has the mean ``2 n A^2 + 2 n s2``,

so ``T - Q`` holds the noise of the ``n - k`` degrees of freedom that the block phases leave, and

* ``Es/N0 = (n Q - k T) / (n (T - Q))``.

This is unbiased in both sums at every Es/N0. ``T - Q`` is never negative except by the flooring of ``e``, because ``|C|^2 <= 2 n_b sum |r|^2`` in every block.

The raw magnitude ``mag`` of a block carries the CORDIC gain ``K``, and ``K^2 = prod (1 + 2^(-2i))`` over the 15 micro-rotations is 2.711819.
We keep ``K^2`` in the block powers and put it on the energy term instead, where it costs one constant product.
Reciprocals and ratios are taken with constant tables and normalization, and the ratio in the log domain.

.. list-table:: Tables
   :header-rows: 1

   * - Table
     - Entries
     - Value
   * - ``LG[f]``
     - 128
     - ``round(4096 log2(1 + f/128))``
   * - ``EX[i]``
     - 256
     - ``round(32768 2^(i/256))``
   * - ``RC[f]``
     - 64, f = 64 to 127
     - ``round(2^23 / f)``

``lg(x)`` for an integer x >= 1 is ``4096 e + LG[f]`` with ``e = floor(log2 x)`` and ``f`` the 7 bits below the leading one (``f = (x << (7 - e)) - 128`` when e < 7, ``(x >> (e - 7)) - 128`` otherwise).
``lg(x)`` for x < 1 is taken as ``lg(1) = 0``.

The block power of a block of ``n_b`` symbols (1 to 127, 0 is taken as 1) is ``q = (mag^2 RC[f]) >> (17 + e)`` with ``e = floor(log2 n_b)`` and ``f = n_b << (6 - e)``.
For the header (32) and a pilot block (4) this is exactly ``mag^2 >> 5`` and ``mag^2 >> 2``.

An estimate is formed from ``Q``, the sum of the block powers, ``P``, the sum of the block energies, ``n`` and ``k``.
Its steps are, in order:

#. ``T = (P * 355444 + 128) >> 8``, the energy term with ``K^2`` (355444 is ``round(2^17 K^2)``).
#. ``U = n Q - k T`` and ``V = T - Q``.
#. ``Lr = lg(U) - lg(V) - lg(n)``, the log2 of Es/N0 in units of 1/4096.
#. Es/N0 in 1/256 dB: ``esno = sat16((Lr * 12330 + 32768) >> 16)``.
#. LLR scale, Es/N0 / 8 in Q4.12: with ``t = Lr + 36864``, ``e = t >> 12`` and ``i = (t >> 4) mod 256``, the scale is 0 when t < 0, 65535 when e >= 16, and ``(EX[i] << e) >> 15`` otherwise.

The amplitude gain comes from ``M``, the sum of the raw magnitudes of the blocks, since it needs the mean amplitude and not its square:

#. ``Mc = (M * 39797 + 32768) >> 16``, which removes the CORDIC gain.
#. Gain to unit amplitude 4096, ``4096 sqrt(2) n / Mc``: with ``tg = 51200 + lg(n) - lg(Mc)``, ``eg = tg >> 12`` and ``ig = (tg >> 4) mod 256``, the mantissa is ``G = EX[ig]`` and the shift ``sh = 15 - eg`` clamped to 1 .. 31.

The header estimate uses the preamble and the header: ``Q = q(pre) + q(hdr)``, ``P = E(pre) + E(hdr)``, ``n = L0 + 32``, ``k = 2`` and ``M = mag(pre) + mag(hdr)``.
It sets the burst's gain and ``trk_seg_scale`` before the first segment is sent.
The LLR scale follows the same estimator as the reported value, so that the LLRs of a burst carry no more bias than its record.
The burst estimate adds every pilot block whose SEG unit the reader has taken (``Q``, ``P``, ``n`` and ``k`` grow by the block's ``mag^2 >> 2``, ``E``, 4 and 1), and its ``esno`` goes out on ``trk_bend_esno``.
It forms no gain.
A burst that ends before its 32nd HDR symbol has no estimate and reports ``esno = -32768``.
The LLR scale is 0 to 65535 only, so an estimate above 21 dB saturates it.

Accuracy of the burst estimate
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The hub's adaptive coding loop places each terminal on a MODCOD from the ``esno`` of its records, and the MODCOD steps of the default codes are about 1 dB apart.
The burst estimate must meet two bounds at every true Es/N0 from 0 to 15 dB, for QPSK, 8PSK and 16APSK payloads of N = 1,536 and 6,144 bits and for preambles of L0 = 32 and 96 symbols:

* bias, the mean over bursts of the reported value in dB minus the true Es/N0 in dB, within +/-0.25 dB,
* spread, the standard deviation over bursts of the reported value in dB, at most 1.25 times the Cramer-Rao bound ``4.343 sqrt((1 + 2/rho) / n)`` dB, where ``rho`` is the true Es/N0 as a ratio and ``n = L0 + 32 + S/16`` is the number of known symbols of the burst.

The range runs from below the threshold of the lowest-rate QPSK code to a few dB above that of the highest-rate 16APSK code, so it covers every decision the loop makes.
The loop averages several bursts of a terminal before it moves it. Averaging removes the spread but not the bias, so we hold the bias to a quarter of a MODCOD step.
No estimate from the n known symbols of one burst can have a smaller spread than the bound above (0.48 to 0.80 dB at n = 88, the 16APSK burst of N = 1,536 with L0 = 32, and 0.25 to 0.42 dB at n = 320, the QPSK burst of N = 6,144 with L0 = 96).
The number of bursts the loop must average for a given accuracy grows with the square of the spread, and the factor of 1.25 keeps it within about 1.6 times the least.

The estimator above leaves two small biases. The noise sum has ``2 (n - k)`` real degrees of freedom, so the ratio reads high by a factor of about ``(n - k) / (n - k - 1)``, at most +0.06 dB at n = 88.
The mean in dB of a spread estimate reads low by about ``s^2 / 8.69`` dB for a spread of ``s`` dB, at most -0.09 dB at 0 dB.
A block phase also costs the estimate a degree of freedom, so its spread is about ``sqrt(n / (n - k))`` times the bound at high Es/N0, 1.12 times for the QPSK burst of N = 6,144 with L0 = 32.

The bounds apply to bursts with white Gaussian noise, a constant carrier phase and a constant frequency offset within half of the lre estimator range, at any timing against the matched filter's sample grid, whose header is decoded correctly.
Phase noise and frequency drift are not covered.

Phase tracking
~~~~~~~~~~~~~~

The phase of a block is its CORDIC phase. The header phase is the first anchor.
We treat it as a pilot block placed just before the first data symbol, so every segment is interpolated the same way.

For a segment with anchor ``pa`` (the header phase, or the phase of the previous pilot block) and closing pilot phase ``pb``:

* ``dp = pb - pa`` as a signed 16-bit value, which is the unwrap: the phase moves less than half a cycle between blocks,
* data symbol j (0 to 63) gets ``th(j) = pa + ((dp * W[j]) >> 16)`` modulo 2^16, with ``W[j] = round(65536 (2j + 5) / 136)``,
* ``pb`` becomes the anchor of the next segment.

``W`` places the 68 symbols between the centres of the two blocks, 2.5 symbols after the first centre for j = 0.

Derotation and gain
^^^^^^^^^^^^^^^^^^^

The phase is rounded to 10 bits, ``k = ((th + 32) >> 6) mod 1024``, and looked up in a quarter-wave table ``QS[i] = round(16384 sin(2 pi i / 1024))`` for i = 0 to 256.
With ``r = k mod 256``:

.. list-table::
   :header-rows: 1

   * - ``k >> 8``
     - cos
     - sin
   * - 0
     - ``QS[256 - r]``
     - ``QS[r]``
   * - 1
     - ``-QS[r]``
     - ``QS[256 - r]``
   * - 2
     - ``-QS[256 - r]``
     - ``-QS[r]``
   * - 3
     - ``QS[r]``
     - ``-QS[256 - r]``

The stored symbol ``r_i + j r_q`` is rotated by ``-th``:

* ``d_i = (r_i cos + r_q sin + 8192) >> 14``,
* ``d_q = (r_q cos - r_i sin + 8192) >> 14``,

and brought to unit amplitude 4096 with the burst's gain: ``trk_seg_i = sat16((d_i G + 2^(sh-1)) >> sh)``, and the same for Q.

Segments and burst ends
~~~~~~~~~~~~~~~~~~~~~~~

The reader serves one unit at a time and picks, round robin after the carrier it served last, a carrier whose head unit can go:

* HDR: reads the 32 entries (32 clocks), forms ``C`` and ``E`` of the header with the queued bits, and starts the header estimate.
* SEG: reads the 64 data entries and frees the 4 pilot entries (68 clocks). The 64 corrected symbols leave on ``trk_seg_*`` on consecutive clocks, ``trk_seg_first`` with j = 0 and ``trk_seg_last`` with j = 63.
* END: frees the left-over entries and the END entry, then starts the burst estimate, which pulses ``trk_bend_valid``.

A job frees one entry per clock. The reader picks the next unit in the clock before the current job's last step, so the next job's first step follows without a gap.
An END unit without left-over entries is the exception, because its only step is also its last, and it leaves one idle clock.
A SEG unit starts only in a clock in which ``dmp_seg_ready`` is high. Its first symbol leaves 14 clocks later and the next SEG unit starts at least 68 clocks later.
When SEG units are waiting and ``dmp_seg_ready`` stays high, they start exactly 68 clocks apart and the reader frees one stored symbol per clock.
The estimates run in one pipeline of 29 clocks, in issue order, so a carrier's ``trk_bend_valid`` follows its last segment and comes before any segment of its next burst.
A burst that ends without payload (REJECT, DENY, or ABORT before the first pilot block) gives ``trk_bend_valid`` as soon as its END unit is served.
An ABORT in the middle of a segment drops the unfinished segment. Every segment completed before the END is sent.

The next burst's header result and preamble statistics wait in the header result queue, and its units wait behind the END unit of the previous burst, so the burst being sent keeps its own anchor, gain, scale and MODCOD copy until its END is served.

An estimate request takes only its type, carrier, end code and header sum ``C`` through the CORDIC.
The estimator fetches the other terms of ``Q``, ``P``, ``n``, ``k`` and ``M`` from the reader 16 clocks after the request, in the clock the CORDIC result leaves, and holds the header phase and block power sum until the estimate leaves.
A header estimate takes the preamble terms from registers that hold until the next header job ends, and its ``P``, ``n`` and MODCOD copy from registers that hold until the estimate has loaded the burst state.
Header jobs take 32 clocks, so at most one header estimate is in flight.
A burst estimate reads the carrier's burst sums at the fetch.
Every pilot block of the burst has been added by then, and the carrier's next pilot block and next header estimate both wait for its next header job, which starts only after the END is served.
The trk checker compares every fetched sum with the sums at the request.

Unit test vectors
~~~~~~~~~~~~~~~~~

The testbench reads ``trk_stim.txt`` and two files of expected results from the directory given by ``+vectors``.
Fields are hexadecimal without prefix and separated by one space, signed fields are two's complement at their port width, and lines starting with ``#`` are ignored.

``trk_stim.txt`` holds one transaction per line, in order:

.. list-table::
   :header-rows: 1

   * - Line
     - Action
   * - ``S car kind last i q tag``
     - one ``lre_sym`` transaction. HDR, PAY and END wait until the carrier holds a credit (136 after reset, one back per ``trk_cred_valid``)
   * - ``H car pass bits mc``
     - one ``hdr_res_valid`` pulse
   * - ``W n``
     - n idle clocks
   * - ``R pct``
     - from now on ``dmp_seg_ready`` is high in a clock with probability pct/100 (100 after reset)

Each ``S`` and ``H`` line takes one clock.
The stimulus keeps the stream rules of the microarchitecture note: a PRE run on consecutive clocks, ``H`` after the burst's 32nd HDR symbol and before its first PAY or END symbol.

The expected files hold one line per output transaction, in each carrier's order:

* ``trk_seg.txt``: ``car first last i q mc scale``,
* ``trk_bend.txt``: ``car code esno``.

The order across carriers is free. The test passes when both files have been matched in each carrier's order, no other transaction appeared, every credit came back, and the stimulus has been followed by an idle period with every expected transaction seen.

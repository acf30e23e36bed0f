Frequency and phase estimator (dbd_lre)
---------------------------------------

``dbd_lre`` is one engine shared by the 8 carriers.
It collects each preamble in one of two buffers, estimates the frequency with the Luise-Reggiannini method and the phase from the same preamble, and then derotates every later symbol of the burst.
Every number below is an integer and every sum is exact, so the order of summation does not matter and the model may compute the sums in any order.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``det_sym_valid``, ``_car``, ``_kind``, ``_last``, ``_i``, ``_q``, ``_tag``
     - in
     - 1, 3, 2, 1, 16, 16, 2
     - symbol stream from det
   * - ``lre_pre_cred``
     - out
     - 1
     - one preamble buffer has become free
   * - ``lre_est_valid``, ``lre_est_car``
     - out
     - 1, 3
     - estimate of the carrier's current burst
   * - ``lre_est_freq``
     - out
     - 24
     - frequency F, signed, 2^-24 cycles per symbol
   * - ``lre_est_phase``
     - out
     - 16
     - phase Theta, unsigned, 2^-16 cycles
   * - ``lre_sym_valid``, ``_car``, ``_kind``, ``_last``, ``_i``, ``_q``, ``_tag``
     - out
     - 1, 3, 2, 1, 16, 16, 2
     - derotated symbol stream to hdr and trk

Flow
~~~~

A PRE run of L0 symbols fills a free buffer. The run length alone gives L0, so the unit needs no configuration.
det must send a run only while it holds a credit, as an even number of 32 to 96 symbols on consecutive clocks.
Buffers are estimated and sent in the order in which they were filled.
When a buffer's estimate is ready, we pulse ``lre_est_valid`` and send the preamble again on ``lre_sym_*`` as one PRE run of L0 derotated symbols on consecutive clocks, with the tags and ``last`` of the input run. Its first symbol appears 6 clocks after ``lre_est_valid``.
``lre_pre_cred`` pulses in the clock after the last symbol of that run is read from the buffer.

HDR, PAY and END symbols from det are forwarded in order at up to one per clock.
They pass through a 256-entry queue, so a symbol that arrives while a PRE run is being sent waits behind it.
With the queue empty a symbol leaves on ``lre_sym_*`` 7 clocks after it arrived on ``det_sym_*``. Behind a PRE run it leaves later, still in order.
END markers pass unchanged, including their ``i``, ``q`` and ``tag`` fields.
A PRE symbol from det is never forwarded.

The order of symbols within a carrier is kept.
Across carriers the order follows arrival, except that a PRE run is placed as a whole.
It leaves after every symbol that arrived before its last PRE symbol, and it goes ahead of the queue as soon as those have left, so later symbols wait behind it.
det never sends a carrier's symbols between its PRE run and ``lre_est_valid``, so the carrier's earlier symbols are always out first.

The estimate takes about ``sum(L0 - m0) + L0/2 + 83`` clocks from the last preamble symbol, where ``m0`` runs over 1, 9, 17 and so on up to N.
At L0 = 96 that is 581 clocks.
The engine can estimate one buffer while the other is being filled or sent.

Replay bound
~~~~~~~~~~~~

We never wait for the queue to empty, because det may keep the stream full for as long as its sample buffer lasts.
Each replay holds the queue for L0 clocks, and each preamble costs det L0 clocks of PRE symbols in which nothing enters the queue.
With two buffers the replays can therefore run ahead of the runs by at most 2 x 96 symbols, so the queue never holds more than 193 symbols.
A ready replay waits only for symbols queued ahead of its run, one clock each, so it starts at most 193 clocks after its estimate is ready and the replay before it has ended.
With no other preamble waiting for the engine, ``lre_est_valid`` therefore follows the last PRE symbol within 600 clocks at every L0, whatever det sends meanwhile.

Preamble normalization
~~~~~~~~~~~~~~~~~~~~~~

Symbol k of the run (k = 0 for its first symbol) is ``r(k) = i + j q`` with UW index ``c = tag``.
We take ``z(k) = r(k) c*(k)`` in the form ``w(k) = r(k) (-j)^g``, where g is the UW symbol's quadrant (tag 0, 1, 3, 2 gives g = 0, 1, 2, 3).
Then ``z(k) = w(k) exp(-j pi/4)``. The constant factor cancels in every product ``z(k) z*(k-m)`` and is put back in the phase.

.. list-table::
   :header-rows: 1

   * - g
     - Re w
     - Im w
   * - 0
     - i
     - q
   * - 1
     - q
     - -i
   * - 2
     - -i
     - -q
   * - 3
     - -q
     - i

The run is scaled by a block exponent ``e`` so that its largest component lands in the top bits:

* ``M`` is the largest of ``|i|`` and ``|q|`` over the run.
* ``e = min(15, max(0, 15 - bitlen(M)))``, where ``bitlen(0) = 0``.
* Each component v of w becomes ``wq = clamp(floor((v * 2^e + 32) / 64), -511, 511)``, a 10-bit value.

Autocorrelation
~~~~~~~~~~~~~~~

With ``N = L0/2`` and lags ``m = 1 .. N``:

* ``A(m) = sum over k = m .. L0-1 of wq(k) conj(wq(k-m))``. Each product is at most 20 bits and each sum at most 27 bits, signed.
* ``V(d) = floor(2^16 / d + 1/2)`` for ``d = L0 - m``, 16 to 95 (13 bits unsigned).
* ``S = sum over m of V(L0 - m) A(m)``, real and imaginary parts each 44 bits signed.

The 8 lanes handle lags ``m0 .. m0+7`` together, with ``m0 = 1, 9, 17`` and so on, and a lane above N stays idle.
This schedule sets the time and nothing else.

Angle
~~~~~

One vectoring CORDIC serves both estimates. For an input ``(X, Y)`` it returns an angle ``a`` in 2^-20 cycles, signed 20 bits:

#. If ``X = Y = 0`` the angle is 0.
#. ``n = bitlen(max(|X|, |Y|))`` and ``s = n - 21``. For ``s > 0`` we take ``x = floor(X / 2^s)`` and ``y = floor(Y / 2^s)``, otherwise ``x = X 2^-s`` and ``y = Y 2^-s``.
#. If ``x < 0``: for ``y >= 0`` we set ``(x, y, a) = (y, -x, 2^18)``, otherwise ``(x, y, a) = (-y, x, -2^18)``. Otherwise ``a = 0``.
#. For ``i = 0 .. 17``: if ``y >= 0`` then ``(x, y, a) = (x + floor(y / 2^i), y - floor(x / 2^i), a + T(i))``, otherwise ``(x, y, a) = (x - floor(y / 2^i), y + floor(x / 2^i), a - T(i))``. The new x and y are both computed from the old values.
#. ``a`` is wrapped to signed 20 bits.

``T(i) = round(2^20 atan(2^-i) / (2 pi))``. The CORDIC gain is never removed because only the angle is used. x and y fit in 24 bits signed.

Frequency
~~~~~~~~~

With ``a_f`` the angle of S, the frequency in 2^-24 cycles per symbol is

    ``F = floor((a_f K(N) + 2^15) / 2^16)`` with ``K(N) = floor(2^21 / (N + 1) + 1/2)``

which is ``a_f 2^5 / (N + 1)``, that is ``arg(S) / (pi (N + 1))`` cycles per symbol. F is driven on ``lre_est_freq``.

Sine and cosine table
~~~~~~~~~~~~~~~~~~~~~

A phase ``phi`` in 2^-24 cycles is reduced to ``p = floor((phi + 2^13) / 2^14) mod 1024``.
With ``C0(n) = round(32767 cos(2 pi n / 1024))`` and ``S0(n) = round(32767 sin(2 pi n / 1024))`` for ``n = 0 .. 255``, quadrant ``p[9:8]`` and ``n = p[7:0]``, the table gives ``(C, S)``:

.. list-table::
   :header-rows: 1

   * - ``p[9:8]``
     - C
     - S
   * - 0
     - C0(n)
     - S0(n)
   * - 1
     - -S0(n)
     - C0(n)
   * - 2
     - -C0(n)
     - -S0(n)
   * - 3
     - S0(n)
     - -C0(n)

Phase
~~~~~

The data-aided phase uses the same normalized symbols, rotated back by the frequency estimate:

* ``phi(k) = k F mod 2^24`` and ``(C, S)`` from the table.
* ``P = sum over k = 0 .. L0-1 of (wq_re C + wq_im S) + j (wq_im C - wq_re S)``, each part 33 bits signed.
* ``a_p`` is the CORDIC angle of P.
* ``Theta = floor((((a_p - 2^17) mod 2^20) + 8) / 16) mod 2^16``, the subtraction of 2^17 putting back the eighth of a cycle taken out with ``w``.

Theta is driven on ``lre_est_phase`` and is the carrier phase at the first preamble symbol.

Derotator
~~~~~~~~~

Each carrier has a phase (24 bits) and a step (24 bits).
The first symbol of the PRE run that follows an estimate loads them from Theta and F.
Symbol k of the burst, counted from its first preamble symbol over PRE, HDR and PAY symbols alike, is rotated by

    ``phi(k) = (Theta 2^8 + k F) mod 2^24``

and with ``(C, S)`` from the table for ``phi(k)`` the output is

* ``i' = sat16(floor((i C + q S + 2^14) / 2^15))``
* ``q' = sat16(floor((q C - i S + 2^14) / 2^15))``

where ``sat16`` clamps to -32768 .. 32767. END markers do not count and do not move the phase.

Unit test vectors
~~~~~~~~~~~~~~~~~

The testbench reads three text files from the directory given by ``+vectors``. Every field is hexadecimal without prefix, fields are separated by one space, and signed fields are two's complement at their port width. Lines starting with ``#`` are ignored.

``lre_stim.txt`` holds one ``det_sym`` transaction per line, in stream order: ``gap car kind last i q tag``.
The testbench acts as det:

* It waits ``gap`` idle clocks before the symbol.
* Before the first symbol of a PRE run it waits for a preamble credit (2 after reset).
* Before the first HDR symbol of a carrier after that carrier's PRE run, it waits until ``lre_est_valid`` has been seen for the carrier.
* The symbols of a PRE run go on consecutive clocks, so their ``gap`` must be 0.

``lre_est.txt`` holds one line per estimate in the order of the PRE runs: ``car freq phase``.

``lre_out.txt`` holds one ``lre_sym`` transaction per line: ``car kind last i q tag``.
The order within a carrier is checked exactly. The order across carriers is free.
The test passes when every expected line has been matched, no other transaction appeared, and the credits returned equal the PRE runs sent.
It also fails when an estimate takes 600 clocks or more from the last PRE symbol while no other preamble was waiting for the engine.
With ``+full_runs=N`` it fails unless at least N of those estimates were made with ``det_sym_valid`` high on every clock from the last PRE symbol to ``lre_est_valid``.
The ``full_stream`` seed is built that way. Two carriers with long payloads fill every clock while other carriers send a preamble every 1,200 clocks.
Two of them are L0 = 96 back to back, so the queue reaches its peak of 193, and the L0 = 32 preamble after them is sent right behind its own carrier's END, which is still queued when its estimate is ready.

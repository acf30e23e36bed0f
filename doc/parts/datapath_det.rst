Detection and symbol timing (dbd_det)
-------------------------------------

``dbd_det`` stores every carrier's matched-filter samples in one sample buffer, searches each window for the unique word, and sends the symbols of every detected burst at the burst's timing.
It has three parts, each shared by all 8 carriers:

* the sample buffer, a single-port RAM of 2048 words of 4 samples, written by mf and read by the other two parts,
* the acquisition engine, which takes a window from one of 8 window queues and tests one timing hypothesis per clock,
* the symbol stream, one cubic interpolator and Gardner loop with a context per carrier, producing one symbol per clock.

Every number below is an integer, and sums are exact unless a truncation is stated.
``floor`` is rounding toward minus infinity, ``>>`` on a signed value is an arithmetic shift (floor), and ``sat_n`` clamps to the n-bit signed range.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``mf_valid``, ``mf_car``, ``mf_i``, ``mf_q``, ``mf_count``, ``mf_sf``, ``mf_sfn``
     - in
     - 1, 3, 16, 16, 32, 1, 2
     - matched-filter samples
   * - ``btp_win_valid``, ``_car``, ``_vno``, ``_slot``, ``_start``, ``_len``, ``_mcmask``, ``_sfn``
     - in
     - 1, 3, 3, 11, 24, 16, 8, 2
     - windows, always taken
   * - ``ddc_sf_pulse``, ``ddc_sfn``, ``ddc_sf_time``
     - in
     - 1, 2, 48
     - superframe strobe, its number and timestamp
   * - ``cfg_car_en``, ``cfg_car_uwsel``, ``cfg_car_l0``, ``cfg_car_win``
     - in
     - 8 x (1, 2, 7, 5)
     - carrier fields
   * - ``cfg_car_rbase``, ``cfg_car_rsize``, ``cfg_car_loop``, ``cfg_car_fdelay``
     - in
     - 8 x (11, 12, 8, 8)
     - buffer region, loop shifts and filter delay
   * - ``cfg_det_eta``
     - in
     - 16
     - threshold, unsigned Q0.16
   * - ``lre_pre_cred``
     - in
     - 1
     - one preamble credit returned
   * - ``lre_est_valid``, ``lre_est_car``
     - in
     - 1, 3
     - the carrier's estimate is in place
   * - ``hdr_free``
     - in
     - 8
     - hdr can take a burst on the carrier
   * - ``hdr_res_valid``, ``hdr_res_car``, ``hdr_res_pass``, ``hdr_res_mc``
     - in
     - 1, 3, 1, 17
     - header decision and the MODCOD copy
   * - ``sch_adm_valid``, ``sch_adm_car``, ``sch_adm_grant``
     - in
     - 1, 3, 1
     - admission answer
   * - ``trk_cred_valid``, ``trk_cred_car``
     - in
     - 1, 3
     - one trk credit returned
   * - ``cfg_addr``, ``cfg_wdata``, ``cfg_write``, ``cfg_det_valid``
     - in
     - 14, 32, 1, 1
     - configuration bus, region 3
   * - ``det_cfg_ready``, ``det_cfg_rdata``, ``det_cfg_err``
     - out
     - 1, 32, 1
     - configuration answer
   * - ``det_sym_valid``, ``_car``, ``_kind``, ``_last``, ``_i``, ``_q``, ``_tag``
     - out
     - 1, 3, 2, 1, 16, 16, 2
     - symbol stream
   * - ``det_bst_valid``, ``_car``, ``_vno``, ``_slot``, ``_len``, ``_mcmask``, ``_l0``, ``_timing``, ``_sfn``, ``_sftime``
     - out
     - 1, 3, 3, 11, 16, 8, 7, 32, 2, 48
     - burst context to hdr
   * - ``det_evt0_valid``, ``_vno``, ``_code``
     - out
     - 1, 3, 4
     - window arrival events
   * - ``det_evt1_valid``, ``_vno``, ``_code``
     - out
     - 1, 3, 4
     - engine and stream events

Sample buffer
~~~~~~~~~~~~~

A sample is ``r = i + j q`` with 16-bit I and Q. Sample n of a carrier is the one mf sends with ``mf_count = n``.
Positions are 32-bit and wrap, and every comparison of two positions uses the sign of their 32-bit difference.
A RAM word holds 4 samples of one carrier, lane l (sample n with ``n mod 4 = l``) at bits ``[32 l + 31 : 32 l]``, I in the low half.

Carrier c owns the words ``cfg_car_rbase[c]`` to ``cfg_car_rbase[c] + cfg_car_rsize[c] - 1`` (modulo 2048), and sample n is placed in word

    ``cfg_car_rbase[c] + (floor(n / 4) mod cfg_car_rsize[c])``

where n is the count since the start of the carrier's epoch, without wrap. mf starts the count of every epoch at 1 (see the matched-filter note), and det starts the offset again with it.
det keeps the offset incrementally per carrier, so the rule holds exactly when the region size is set before the first sample of the epoch and is not changed afterwards.

Samples 4w to 4w + 2 wait in a per-carrier gather register. The sample with ``n mod 4 = 3`` writes word w in the next clock, together with the gathered lanes.
A partial word is never read, so sample n can be used only once its whole word w = floor(n/4) is written.
Writes always take the port, and every read waits for a clock without a write.
With ``nw`` the number of words of the carrier written so far, word w is:

* not yet written when ``w >= nw``,
* overwritten when ``w < nw - cfg_car_rsize[c]``, or, while the carrier has written fewer words than its region holds in the epoch, when w is negative (a sample position before the first sample of the epoch),
* available otherwise.

The negative case covers a window near the first marker of an epoch, which then ends as an overrun instead of reading a word that was never written.
Once the region has been filled, every word before the oldest one held is already overwritten by the first rule, so the negative test is no longer needed. Dropping it then keeps the rule exact across the wrap of the 32-bit count.

The check is made in the clock of every read, and an overwritten word aborts its reader as an overrun.
The buffer registers its answer, a grant or overwritten, so the reader sees it in the next clock, together with the word read.

Software sizes each region as the longest span below plus a share of the remaining words in proportion to the carrier's symbol rate.
The share must cover the samples that arrive while a burst waits for the estimator, about 4,900 clocks with eight L0 = 96 preambles queued.

Markers
~~~~~~~

A sample with ``mf_sf`` set stores its ``mf_count`` as the marker count ``M(c, mf_sfn)`` of its carrier, and the entry becomes valid.
Each ``ddc_sf_pulse`` marks the entry ``ddc_sfn`` of every carrier invalid (a marker in the same clock wins) and stores ``ddc_sf_time`` as the strobe time of that number.
An entry is missed while its carrier is disabled, and it stays missed until the next strobe of its number or a marker for it.
A ``ddc_sf_pulse`` in the first clock of an enable also leaves its entry missed, because the ddc took the strobe's sample a clock earlier, while the carrier was still disabled, and no marker will come for it.
A missed entry cannot become valid in the current superframe, so its window does not wait for it (see the acquisition engine).
A window uses ``M(c, btp_win_sfn)`` and waits at the head of its queue while that entry is neither valid nor missed.

A marked sample dropped by an mf FIFO overflow passes its marker to the next accepted sample of its carrier, so det never misses a marker to an overflow.

Windows
~~~~~~~

Every window on ``btp_win_*`` produces one event on ``det_evt0`` in the next clock, with the window's VNO:

* ``CAR_DISABLED`` when ``cfg_car_en`` of its carrier is clear,
* ``PLAN_CONFLICT`` when the carrier's queue already holds 4 windows,
* ``WINDOW`` otherwise, and the window joins the queue.

A queued window later produces exactly one event on ``det_evt1``: ``DETECT``, ``NO_DETECT``, ``PLAN_CONFLICT``, ``OVERRUN`` or ``CAR_DISABLED``.
A detected burst may produce one more, ``OVERRUN`` or ``CAR_DISABLED``, if it is dropped before its PRE run (see the burst phases).
When a carrier is disabled, its queued windows leave one by one as ``CAR_DISABLED``.

With L0 = ``cfg_car_l0``, W = ``cfg_car_win``, F = ``cfg_car_fdelay`` and M the marker count, the window's nominal preamble position is ``p0 = M + 2 start + F``.
The hypotheses are the preamble starts ``n0 = p0 + tau`` for ``tau = -2W - 1 .. 2W + 1``.
The outer two are computed only as neighbours for the interpolation. The peak is searched over ``tau = -2W .. 2W``.
The span is the samples ``s0 = p0 - 2W - 1`` to ``s1 = p0 + 2W + 2 L0 - 1``, which is ``2 L0 + 4W + 1`` samples.

Filter delay and search half-width
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The marked sample leaves the matched filter with content older than its strobe by the group delay of the down-converter, Farrow and RRC filters, which the matched-filter note gives in clocks as tau.
A burst planned at ``start`` therefore appears about ``2 tau / T`` samples after ``M + 2 start``, with T the symbol period in clocks (80 MHz over the symbol rate).
F takes that delay out of the search, so W has to cover only what is not known in advance.
Software computes F from tau with mu = 1/2 and r = e = 0:

    ``F = round(2 (8 (2^D - 1) + 1.5 2^D + 8 T) / T) = 16 + round((19 2^D - 16) / T)``

with D = ``cfg_car_decim``.
F lies between 19 and 25 over the rates of the block, for example 20 at 16 Msym/s (D = 1), 23 at 1 Msym/s (D = 5) and 24 at 0.25 Msym/s (D = 7).

The preamble of a burst that is on time then lies within ``1/2 + 3 2^D / T`` samples of p0:

* 1/2 for the rounding of F,
* ``3 2^D / T`` for the terms r, mu and e of tau, which move it by less than ``1.5 2^D`` clocks either way from the value F is computed from.

A burst with a timing error of u symbols moves a further 2u samples.
The preamble must lie within the searched offsets -2W to 2W, so the smallest legal W is

    ``W_min = ceil(1/4 + 1.5 2^D / T + u)``.

Because the ddc output has 2 to 4 samples per symbol, ``2^D / T`` is at most 1/2, so ``W_min = 1`` for every carrier when u = 0, and W = 0 is never legal.
A timing error of up to half a symbol gives W = 2 at every rate of the block, which is what the top-level scenarios program.
A larger W is legal up to the bound of the plan scan (see the burst time plan note), and it costs 4 engine clocks per symbol of W.

Acquisition engine
~~~~~~~~~~~~~~~~~~

The engine takes one window at a time. Round robin over the carriers, starting after the carrier served last, it picks a head window whose marker is valid or missed, whose carrier has no detected burst waiting to be started, and whose span is either completely written or already partly overwritten.
A window that rule 1 or 2 below drops is picked without waiting for its span.
It then decides, in this order:

#. If the carrier is disabled, or the window's marker entry has been missed since the window reached the head of its queue, the window is dropped as ``CAR_DISABLED``.
#. If ``s0`` lies before the end ``E(c)`` of the last burst detected on the carrier, the window is dropped as ``PLAN_CONFLICT``. ``E(c)`` is the detected preamble start of that burst plus ``2 L0``. It is unset after reset, while the carrier is disabled, and within 8 clocks after the word ``floor(E(c) / 4)`` is overwritten.
#. Otherwise the span is read from the newest word to the oldest. An overwritten word drops the window as ``OVERRUN``, and a carrier disabled in any clock from the pick to the clock before the result drops it as ``CAR_DISABLED``, so the result writes neither the burst slot nor ``E(c)``. A disable in the clock of the result leaves a detection in the burst slot, where it is dropped when it starts.
#. The metric is computed for every hypothesis, and the peak decides ``DETECT`` or ``NO_DETECT``.

Once the word of ``E(c)`` is overwritten, a window that starts before ``E(c)`` finds its own first word overwritten as well, so unsetting ``E(c)`` changes only the reason of the drop, from ``PLAN_CONFLICT`` to ``OVERRUN``.
It also keeps ``s0 - E(c)`` far from the sign bit, which a carrier without a detection would otherwise reach after 2^31 samples.

The UW of the carrier is ``c(k) = UW(cfg_car_uwsel, k)`` for k = 0 .. L0 - 1. With the phase index ``p(q)`` = 0, 1, 3, 2 for q = 0, 1, 2, 3, the differential UW is ``u(k) = j^m(k)`` with ``m(k) = (p(c(k)) - p(c(k-1))) mod 4`` for k = 1 .. L0 - 1.

The differential samples are

    ``d(n) = r(n) r*(n - 2)``, each part x (real or imaginary) as ``sat_18((x + 2^13) >> 14)`` and then clamped to -131071 .. 131071.

The rounding to nearest keeps d unbiased, which matters because the bias of every term would add up coherently in C.

For hypothesis n0:

* ``C(n0) = sum over k = 1 .. L0 - 1 of d(n0 + 2k) u*(k)``, exact in 25 bits per part. Multiplying by ``u*`` = ``j^-m`` maps (x, y) to (x, y), (y, -x), (-x, -y), (-y, x) for m = 0, 1, 2, 3.
* ``P(n0) = sum over k = 1 .. L0 - 1 of A(d(n0 + 2k))`` with ``A(x + j y) = max(|x|, |y|) + floor(min(|x|, |y|) / 2)``, exact in 25 bits.
* The metric is ``G(n0) = C_re^2 + C_im^2`` (exact, 50 bits) and the threshold is ``T(n0) = floor(cfg_det_eta * P^2 / 2^16)`` (50 bits).

``A`` is never below the true magnitude, so ``|C| <= P`` and the test ``G >= T`` is the power-normalized threshold of the plan.
C and P are squared at full width because any shift after the sums leaves only a few levels of P at low input, where a noise-only window would pass.
The only rounding left is that of d, which adds 1/12 LSB^2 to the variance of each part.
With matched-filter noise of sigma LSB rms per part, each part of d has a noise of ``sqrt(2) sigma^2 / 2^14`` LSB rms.
The threshold therefore holds as designed for a noise of at least 128 LSB rms per part, where the rounding adds less than 5 % to the noise of d.
Below about 64 LSB most d round to zero, a few terms decide the ratio, and noise-only windows can pass.

Hypothesis tau is a candidate when ``|tau| <= 2W`` and ``G >= T``. No candidate is ``NO_DETECT``.
Otherwise the peak ``tau*`` is the candidate with the largest G, and the smallest tau wins a tie.
With ``a = G(tau* - 1)``, ``b = G(tau*)``, ``c = G(tau* + 1)``, ``num = c - a`` and ``den = 2 (2b - a - c)``:

* if ``den <= 0`` or ``2 |num| >= den``, the fraction is ``delta = sign(num) 128`` (0 when num = 0),
* otherwise ``delta = sign(num) F[q]``, where ``q = floor(256 |num| / den)`` comes from an 8-step restoring divider and is below 128.

Near its peak, G follows the fourth power of the pulse at the matched filter output, which is much flatter over one sample than a parabola.
The parabola therefore reads the offset short, 0.15 sample for a burst 0.3 sample off the grid, and the table F maps its quotient back to the offset.
With the raised cosine ``p(t) = sin(pi t) cos(pi b t) / (pi t (1 - (2 b t)^2))`` of roll-off b = 0.25 (t in symbols), and ``phi(x)`` the parabola fraction of ``g(tau) = p((tau - x) / 2)^4`` at tau = -1, 0 and 1, ``F[0] = 0`` and ``F[q]`` for q = 1 .. 127 is ``round(256 x)`` for the x in [0, 1/2] with ``phi(x) = (q + 1/2) / 256``.
The roll-offs 0.20 and 0.35 would change no entry by more than 2, so one table serves every carrier.
A constant added to G, such as the noise floor, cancels in num and den, so the table holds at every Es/N0.
``scripts/gen_det_frac.py`` writes the table from the model.

The detected burst starts at ``n_det = p0 + tau*`` with timing ``det_bst_timing = 256 tau* + delta`` (1/256 sample) and preamble position ``pos_0 = 2^16 n_det + 256 delta`` (2^-16 sample).
``E(c)`` becomes ``n_det + 2 L0``. The window's fields, ``n_det``, ``pos_0`` and the timing go to the carrier's burst slot, which holds one burst until the symbol stream starts it.
The timing is the record's timing field. With white Gaussian noise, a constant phase and a frequency offset within a quarter of the lre range, its error against the true preamble start is within 0.05 sample on average and 0.15 sample rms from an Es/N0 of 5 dB up, at any timing of the burst against the sample grid and for L0 = 32 to 96. Below 5 dB its accuracy is free.
The engine needs about ``2 L0 + 4W + 53`` clocks per window, or ``2 L0 + 4W + 19`` when nothing is detected.

Symbol timing
~~~~~~~~~~~~~

Symbol i of a burst (i = 0 .. L0 - 1 preamble, then 32 header symbols, then the payload) is taken at position ``pos_i``, a 48-bit number in 2^-16 sample with the sample index in bits [47:16].
With ``n = floor(pos_i / 2^16)``, ``m = bits [15:10] of pos_i`` and the coefficients ``H_j(m)`` for j = -1 .. 2:

* on-time ``y_i = sat_16((sum over j of H_j(m) r(n + j) + 2^13) >> 14)``, per part,
* mid-point ``h_i = sat_16((sum over j of H_j(m) r(n - 1 + j) + 2^13) >> 14)``, per part.

``H_j(m) = floor(2^14 L_j(m / 64) + 1/2)`` with the cubic Lagrange weights ``L_-1(x) = -x (x - 1)(x - 2) / 6``, ``L_0(x) = (x + 1)(x - 1)(x - 2) / 2``, ``L_1(x) = -(x + 1) x (x - 2) / 2`` and ``L_2(x) = (x + 1) x (x - 1) / 6``.
``scripts/gen_det_interp.py`` writes the table.

The Gardner error of symbol i >= L0 is

    ``e_i = (Re h_i (Re y_(i-1) - Re y_i) + Im h_i (Im y_(i-1) - Im y_i)) >> 8``

and with ``kp = cfg_car_loop[3:0]``, ``ki = cfg_car_loop[7:4]`` and the rounding to nearest (half up) ``rnd(x, k) = (x + floor(2^k / 2)) >> k``, which is x for k = 0, the loop is

* ``I_i = clamp(I_(i-1) + rnd(e_i, ki), -2^15, 2^15)`` with ``I_(L0-1) = 0``,
* ``v_i = clamp(rnd(e_i, kp) + I_i, -2^15, 2^15)``, and ``v_i = 0`` for i < L0,
* ``pos_(i+1) = pos_i + 2^17 + v_(i-7)``, with ``v`` of a negative index 0.

Both loop terms must be rounded to nearest. A floor would add -1/2 LSB to the integrator every symbol, and with a large ki the loop cannot hold the timing against it.
The error of symbol i first moves symbol i + 8. The preamble is taken on the grid of ``pos_0`` and the loop acts from the header on.

The detector gain of ``e`` grows with ``A^2``, where A is the rms symbol magnitude at the matched filter output in LSB, so the gains are chosen from the expected A:

* ``kp = round(2 log2 A) - 19`` and ``ki = kp + 6`` (for example kp = 5 and ki = 11 at A = 4,000, kp = 7 and ki = 13 at A = 8,000).
* Below ``kp = 2 log2 A - 22`` the loop, with its delay of 8 symbols, is unstable. Above ``2 log2 A - 16`` it is slow and its jitter grows.

This rule holds for every roll-off and for QPSK and 8PSK. In the model loop on noise-free bursts started 0.3 sample off, it settles to within 0.03 sample of the true timing on average, with at most 0.06 sample rms of jitter, at A = 2,000 to 16,000 (``make test``, ``dv/model/measure_gardner.py``).
The symbol sample is ``y_i`` unscaled, so the symbol stream has the scale of the matched filter output.
Header and payload lengths: a burst has 32 HDR symbols and ``S + S/16`` PAY symbols, where ``S = N / m`` with N = 6144 when bit ``DBD_MC_LONG_BIT`` of ``hdr_res_mc`` is set and 1536 otherwise, and m = 2, 3, 4 for modulation 0, 1, 2 (3 is taken as 4).

Burst phases
~~~~~~~~~~~~

Each carrier has one context. It starts the burst in its burst slot when it is idle and runs it through these phases:

#. Collect. Symbols 0 to L0 + 31 are computed into the carrier's part of a 1024 x 32 burst buffer as their samples are written, and the Gardner loop runs over the 32 header symbols.
#. Preamble. With a preamble credit (2 after reset, one back per ``lre_pre_cred``) and ``hdr_free[c]``, det pulses ``det_bst_*`` and then sends the L0 PRE symbols on consecutive clocks. ``tag`` is ``c(k)`` and ``last`` marks symbol L0 - 1.
#. Estimate wait, until ``lre_est_valid`` for the carrier.
#. Header. The 32 HDR symbols are sent from the burst buffer, ``last`` on the 32nd.
#. Header wait, until ``hdr_res_valid`` for the carrier. A failed header ends the burst with END REJECT.
#. Admission wait, until ``sch_adm_valid`` for the carrier. A denial ends the burst with END DENY.
#. Payload. The S + S/16 PAY symbols are computed and sent as their samples are written, ``last`` on the final one. END DONE follows.

An END symbol has ``i = q = 0``, ``last = 1`` and the end code in ``tag``.
HDR, PAY and END symbols each spend one trk credit of the carrier (136 after reset, one back per ``trk_cred_valid``), and none is sent without one.
``det_bst_*`` carries the window's VNO, slot, length, MODCOD mask and superframe number, the carrier's L0, the timing above and the strobe time stored for that superframe number.
The burst slot is emptied when the context starts the burst, so the engine can detect the carrier's next burst meanwhile.

No sample is read between the Collect phase and the Payload phase, so an overrun can happen only in those two:

* In Collect the burst is dropped before anything is sent, and det counts ``OVERRUN`` on ``det_evt1``.
* In Payload the burst ends with END ABORT after the PAY symbols already sent, and sch counts the drop.

The admission clears the carrier's sample window, so the payload reads its first words from the buffer again.
A word overwritten during the waits therefore ends the burst with END ABORT before any PAY symbol, even though the window still held it.

If the carrier is disabled in Collect or before the PRE run, the burst is dropped as ``CAR_DISABLED``. A carrier disabled during its payload ends the burst with END ABORT.
A disable counts however short it is, because it starts a new epoch in the sample buffer. A detected burst that waits in the burst slot across a disable is dropped as ``CAR_DISABLED`` when it starts, and a burst whose carrier was disabled after its PRE run (during the estimate, header or admission waits) ends with END ABORT as soon as it reaches its payload, before it reads a payload sample.
Once the PRE run is sent, a burst always ends with exactly one END.

Scheduling
~~~~~~~~~~

One operation enters the symbol pipeline per clock, and every operation leaves it after the same number of clocks, so the output order is the issue order.
An operation is one of: compute a symbol (Collect or Payload), send a symbol from the burst buffer (Preamble or Header), or send END.
The scheduler picks round robin over the carriers, starting after the carrier picked last, among those that can issue:

* a PRE run takes the scheduler for L0 consecutive clocks, so the operations issued before it leave first and nothing leaves between its symbols,
* a compute operation needs the words holding samples n - 2 to n + 2 in the carrier's two-word sample window,
* every HDR, PAY and END operation needs a trk credit,
* a carrier is never picked in two consecutive clocks, except within its PRE run, which keeps the Gardner loop's delay of 8 symbols within 16 clocks.

The order of symbols within a carrier is fixed by the rules above. The order across carriers depends on timing and is not part of the specification.
A carrier's sample window is refilled one word at a time, round robin over carriers, in clocks without a buffer write. The acquisition engine reads only in clocks that neither writes nor refills use.
The refill picked in a clock is registered as the request to the sample buffer (``fill_req`` with ``fill_car`` and ``fill_word``).
The buffer checks it in the first clock of the request without a buffer write, in which the request leaves, and answers with ``fill_gnt`` or ``fill_ovr`` in the next clock.
det picks a refill only in a clock in which no request is held or the held one leaves, so the pick clock of a refill is the clock before its request first shows: the clock before ``fill_req`` rises, or the clock in which the previous request leaves.
The engine's reads are answered a clock after their check as well. The engine moves to its next word in every clock in which it owns the port, and a read answered as overwritten ends the window as ``OVERRUN``, even when the carrier is disabled in the clock of the answer.
The det checker carries these signals.

Disable and enable
~~~~~~~~~~~~~~~~~~

In every clock in which ``cfg_car_en[c]`` is low, det ignores the samples of the carrier and returns its buffer state to the values after reset: ``nw`` is 0, the region offset is at ``cfg_car_rbase[c]`` and the region counts as not yet filled.
Its marker entries are missed and ``E(c)`` is unset, as given above.
A window refill of the carrier that is chosen or waiting in such a clock is found overwritten in the first clock without a buffer write, even when the carrier is enabled again by then, and the burst ends as the disable decides, so no ``OVERRUN`` is counted for it.
A CAR_CTRL write whose access clock is the pick clock of a refill lowers ``cfg_car_en[c]`` in the first clock of the request, so that refill is answered as overwritten too.
The first sample after the enable, with ``mf_count`` = 1, starts the new epoch.

Windows still queued at the enable leave as ``CAR_DISABLED``, because their marker entries were missed.
The exception is a window that reaches the head of its queue after a new strobe of its number, which waits for the marker of the new epoch.

Unit test vectors
~~~~~~~~~~~~~~~~~

The testbench reads ``det_stim.txt``, ``det_resp.txt`` and three files of expected results from the directory given by ``+vectors``.
Fields are hexadecimal without prefix and separated by one space, signed fields are two's complement at their port width, and lines starting with ``#`` are ignored.

``det_stim.txt`` holds one transaction per line, applied in order. The first field is an operation letter:

.. list-table::
   :header-rows: 1

   * - Line
     - Action
   * - ``C car en uwsel l0 win rbase rsize loop fdelay``
     - set the carrier fields
   * - ``E eta``
     - set ``cfg_det_eta``
   * - ``T addr data err``
     - configuration write, expecting ``det_cfg_err = err``
   * - ``R addr data err``
     - configuration read, expecting ``det_cfg_rdata = data`` and ``err``
   * - ``S sfn time``
     - ``ddc_sf_pulse`` with ``ddc_sfn`` and ``ddc_sf_time``
   * - ``M car i q count sf sfn``
     - one ``mf`` sample
   * - ``B car vno slot start len mcmask sfn``
     - one window on ``btp_win_*``
   * - ``W n``
     - n idle clocks
   * - ``K car en``
     - set ``cfg_car_en[car]`` in the clock of the next ``M`` or ``S`` line, which must follow
   * - ``L``
     - the test fails unless the Gardner loop reaches its full depth of symbols in flight at least once
   * - ``H car n``
     - trk returns only the first n credits of the carrier and keeps the rest
   * - ``U car n``
     - trk returns the kept credits, and the test fails unless exactly n were kept

``C``, ``E``, ``S``, ``M`` and ``B`` take one clock each. ``K``, ``L`` and ``H`` take none. ``T`` and ``R`` take until the answer plus one clock.

``det_resp.txt`` holds one line per burst that reaches its header wait, in the order of the carrier's bursts: ``car pass mc grant hdelay adelay``.
The testbench acts as lre, hdr, sch and trk:

* lre returns the preamble credit 40 clocks after the last PRE symbol and pulses ``lre_est_valid`` 100 clocks after it.
* hdr clears ``hdr_free[c]`` in the clock after ``det_bst_valid`` and answers ``hdelay`` clocks after the last HDR symbol with ``pass`` and ``mc``. It sets ``hdr_free[c]`` again with the answer.
* sch answers ``adelay`` clocks after a passing header with ``grant``.
* trk returns every credit 20 clocks after the symbol that spent it.

The expected files:

* ``det_sym.txt``: one line per symbol, ``car kind last i q tag``. The order within a carrier is checked exactly, the order across carriers is free.
* ``det_bst.txt``: one line per burst context, ``car vno slot len mcmask l0 timing sfn sftime``, checked in order within a carrier.
* ``det_evt.txt``: one line per event, ``port vno code``. The testbench compares the number of events of each (port, vno, code).

The outcome of a full queue, an overrun and a wait for a marker depends on when things happen.
Test cases that exercise them leave a margin of at least 2,000 clocks, for example a window whose span was overwritten long before it arrives, or an admission delayed until the first payload word is overwritten, which gives END ABORT with no PAY symbol before it.
The test passes when every expected line has been matched, no other output appeared, every configuration answer matched, the credits returned equal those spent, and the stimulus has been followed by its final idle period.

Matched filter
--------------

``dbd_mf`` turns the 8 decimated streams of ``dbd_ddc`` into one merged stream at exactly 2 samples per symbol.
One cubic Farrow resampler and one 33-tap root-raised-cosine filter are shared by all carriers through a 64-entry calendar, and each carrier keeps its own input FIFO, Farrow phase, sample history and RRC delay line.
The engine produces at most one output per clock.

Notation follows the down-converter: ``x >> n`` is an arithmetic shift, ``sat_w`` clips to w-bit signed, and every rounding is round-half-up, written ``(x + 2^(n-1)) >> n``.

Input FIFOs
~~~~~~~~~~~

Each carrier has a FIFO of 16 samples holding I, Q, ``ddc_mf_sf`` and ``ddc_mf_sfn``.
A sample is written in the clock in which ``ddc_mf_valid[c]`` and ``cfg_car_en[c]`` are high.
A sample that finds its FIFO holding 16 samples at the start of the clock is dropped, and ``mf_ovf[c]`` is high for one clock, the clock after.
Samples read in the same clock do not make room for it.
A correct calendar never lets a FIFO fill, so an overflow is a configuration error that ``dbd_out`` counts.

The superframe marker is timing state and is never dropped with its sample.
When a dropped sample has ``ddc_mf_sf`` set, the FIFO holds the mark and its ``ddc_mf_sfn``, and the next sample of the carrier that is written carries the mark.
If that sample has its own mark, or a later dropped sample is marked, the newer number is kept.
A held mark is cleared with the rest of the carrier state while ``cfg_car_en[c]`` is low.
A moved mark sits on a later sample than the filter delay below assumes, so the windows of that superframe are placed late by the dropped samples, and ``mf_ovf`` already reports the cause.

Calendar
~~~~~~~~

A 6-bit slot counter runs freely from reset and reads calendar entry e = counter in every clock.
An entry names one carrier and has an enable bit (see the calendar registers).
The entry read is registered, so it governs the clock after its read, and a rewritten entry takes effect one clock later than its write.
That clock belongs to the entry's carrier, and an output is due when all of these hold:

* the entry is enabled and ``cfg_car_en`` of its carrier is high,
* the carrier's FIFO holds at least ``need`` samples (below).

A clock with no output due is idle.
Software gives carrier c, at symbol rate Rs, n_c entries with

  n_c >= ceil(64 x 2 Rs / 80 MHz) + 1

and spreads them evenly, so that two consecutive entries of c are never more than ceil(64 / (n_c - 1)) entries apart, counted around the calendar.
The spare entry lets a carrier that missed a clock catch up, so its FIFO stays below 16 samples.
A carrier with no entry produces nothing, and its FIFO fills and then overflows on every further sample.
Entries may be rewritten in mid-stream as long as every enabled carrier keeps to the rule at every moment.

Farrow resampler
~~~~~~~~~~~~~~~~

``cfg_car_mfstep`` is the number of input samples per output sample, unsigned Q2.30, from 1.0 (0x4000_0000) to 2.0 (0x8000_0000).
Software must keep the step in this range. A step below 1.0 is used as 1.0 and a step above 2.0 as 2.0, so an illegal step gives the outputs of the nearer limit and never reads three samples or none.
The carrier keeps a 30-bit fraction mu (Q0.30), a count ``need`` (1 or 2) and the last four input samples h3, h2, h1, h0 (h0 newest).
At the start of every epoch mu = 0, ``need`` = 2 and the history is zero.

When an output is due, the engine reads ``need`` samples from the FIFO in order and shifts them into the history.
Then, with x_m1 = h3, x_0 = h2, x_1 = h1, x_2 = h0 and mu16 = mu >> 14 (unsigned, 16 bits), it forms the Catmull-Rom cubic in Horner form, once for I and once for Q:

  d1 = x_1 - x_m1

  d2 = 2 x_m1 - 5 x_0 + 4 x_1 - x_2

  d3 = x_2 - x_m1 + 3 (x_0 - x_1)

  a = d2 + ((mu16 d3 + 2^15) >> 16)

  b = d1 + ((mu16 a + 2^15) >> 16)

  y = sat_16((2 x_0 + ((mu16 b + 2^15) >> 16) + 1) >> 1)

so y approximates the input at position x_0 + mu.
Then the phase moves on: with t = mu + step (32 bits, Q2.30, the step limited as above), the next ``need`` is t >> 30 and the next mu is t mod 2^30.

In input sample numbers j (0 at the start of the epoch, negative samples zero), output k reads samples up to j_k = need_0 + ... + need_k - 1 and interpolates at j_k - 2 + mu_k.
The first output is interpolated between two zero samples at mu = 0, so it is always zero.

RRC filter
~~~~~~~~~~

The filter runs at the output rate, 2 samples per symbol, with 33 taps r[0] .. r[32], r[32 - m] = r[m].
With z[0] = y of output k and z[m] = y of output k - m (zero before the epoch):

  acc = sum over m = 0 .. 32 of r[m] z[m]

  ``mf_i``, ``mf_q`` = sat_16((acc + 2^14) >> 15)

The taps are the RRC impulse response sampled at half-symbol spacing over 16 symbols and scaled to a DC gain of 1.0 (about 2^15 in sum), rounded to the nearest integer.
``cfg_car_rolloff`` selects the set of the carrier, and code 3 uses the 0.35 set.

.. list-table:: RRC taps r[0] .. r[16] (r[16] is the centre)
   :header-rows: 1

   * - Roll-off
     - Taps
   * - 0.20 (code 0)
     - -48, 119, -19, -111, 130, 21, -278, 200, 448, -621, -617, 1389, 762, -3023, -860, 10263, 17260
   * - 0.25 (code 1)
     - -83, 48, 88, -124, -25, 153, -123, -48, 348, -300, -616, 1072, 871, -2795, -1054, 10206, 17535
   * - 0.35 (code 2)
     - 51, -64, 4, 61, -96, 45, 123, -190, 33, 157, -417, 419, 935, -2213, -1387, 9952, 17940

Output stream
~~~~~~~~~~~~~

Every due clock leads to one sample on the merged stream (``mf_valid``, ``mf_car``, ``mf_i``, ``mf_q``, ``mf_count``, ``mf_sf``, ``mf_sfn``) exactly 17 clocks later.
Samples of one carrier leave in order.
The interleaving of carriers follows the calendar and the FIFO levels, and it is not part of the bit-exact contract.

``mf_count`` is the number of samples of the carrier since reset or since its last enable, this one included, so the first sample of an epoch carries 1.
The count is 32 bits and wraps.

An output carries the superframe mark when one of the samples read for it had ``ddc_mf_sf`` set or received a held mark, and ``mf_sfn`` is that sample's number.
If both samples read for it are marked, the newer one gives the number.

Disable and enable
~~~~~~~~~~~~~~~~~~

In every clock in which ``cfg_car_en[c]`` is low, the carrier's FIFO is emptied, its phase, history and count return to the start values, its RRC delay line counts as zero, and its samples inside the pipeline are dropped.
``mf_valid`` can still show one sample of the carrier in the first clock with EN low and never later.
The first due clock after EN rises starts the new epoch.
Software changes ``cfg_car_rolloff`` and ``cfg_car_mfstep`` only while the carrier is disabled.

Filter delay
~~~~~~~~~~~~

The marked mf sample leaves soon after its strobe, but its content is older by the group delay of the whole chain.
For a carrier with D halfband stages, symbol period T (in clocks, ``cfg_car_cps``) and ddc output period 2^D clocks, that delay is

  tau = (L_HB - 3)/2 x (2^D - 1) + r + (2 - mu - e) x 2^D + (N_RRC - 1)/4 x T

in clocks, with L_HB = 19 and N_RRC = 33, so tau = 8 (2^D - 1) + r + (2 - mu - e) 2^D + 8 T.
The first term is the centre delay of the halfband chain.
r = n mod 2^D, with n the number of the strobe sample in the epoch, is the rounding of the mark to the next ddc output.
mu is the Farrow fraction of the marked output, and e is 1 when the marked ddc sample was the older of two samples read for it, otherwise 0.
The last term is the centre of the RRC filter.
A burst that starts S symbols after the strobe at the ADC therefore appears at ``mf_count`` close to the marked count + 2 S + 2 tau / T, and its samples leave the matched filter about tau plus the pipeline latency after they reached the ADC.
The pipeline adds 6 + 6 D clocks in ``dbd_ddc`` (plus short waits for its halfband engine), 17 clocks in ``dbd_mf`` and the calendar wait, which is at most ceil(64 / (n_c - 1)) clocks per queued sample.
Software sets ``CAR_DUEOFS`` from tau, this latency and the search half-width.

Arithmetic stages
~~~~~~~~~~~~~~~~~

Every multiplier and every accumulation of products is spread over at least two clocks.
The Farrow figures hold for I and for Q, since each has its own interpolator.

.. list-table::
   :header-rows: 1

   * - Operation
     - Widths
     - Clocks
   * - Farrow phase, T(k) = k step
     - two 32-bit words per carrier, each advanced by twice the step in two 16-bit halves
     - 2
   * - Farrow differences d1, d2, d3
     - 2, 5 and 4 shifted 16-bit terms to 17, 20 and 19 bits
     - 1
   * - Farrow products mu d3, mu a, mu b
     - 17 x 19, 17 x 21 and 17 x 21 signed to 36, 38 and 38 bits, two partial products and their sum
     - 2 each
   * - Horner sums a, b and 2 y
     - rounded product plus one term, 21 and 22 bits
     - 1 each, after the product
   * - RRC pre-add (16 pairs, I and Q)
     - 16 + 16 to 17 bits
     - 1
   * - RRC products (17, I and Q)
     - 17 x 16 signed to 33 bits, two partial products and their sum
     - 2
   * - RRC accumulation (I and Q)
     - 17 products to 38 bits, four group sums of up to five, then the sum of the groups
     - 2
   * - Sample count
     - 32-bit increment per output
     - 1

The phase of output k is kept as T(k) = k step mod 4, which gives the mu and ``need`` of the rule above, because a carrier can be due in two consecutive clocks and a 32-bit step would otherwise have to finish in one.
Even and odd outputs have their own word, each word moves on by twice the step with its high half one clock after its low half, and it is read again only two outputs later.
mu of output k is T(k) mod 1, and need of output k + 1 is the difference of the integer parts of T(k + 1) and T(k), registered at the due clock of output k.
The Farrow differences are narrow sums of shifted copies of four samples, well inside a clock.

Storage
~~~~~~~

Per-carrier state is placed by its access pattern:

.. list-table::
   :header-rows: 1

   * - State
     - Bits
     - Access
     - Where
   * - Input FIFOs
     - 8 x 16 x 35 = 4,480
     - up to eight writes in one clock (one per carrier), the two oldest samples of the slot's carrier read in the decision clock
     - flops
   * - Farrow phase words, need and history
     - 8 x 196 = 1,568
     - read and written on every due clock of the carrier, which can be every clock
     - flops
   * - RRC delay lines
     - 32 lanes x 8 x 32 = 8,192
     - each output reads 32 samples of its carrier and writes them back shifted, one lane per sample
     - 32 ``dbd_ram_1r1w`` of 8 x 32 bits
   * - Calendar
     - 64 x 4 = 256
     - one entry read every clock, and read or written by the configuration port
     - flops
   * - Sample counts
     - 8 x 32 = 256
     - read and incremented on every output
     - flops

Each RRC lane is below the 4,096 bits from which the wrapper uses an SRAM macro, so the lanes are flops in layout too.
One wrapper of 8 words of 1,024 bits would need 32 two-port macros of 64 x 32 bits, each holding 256 bits, and one such macro (about 0.053 mm2) is four times the area of 256 flops.
A FIFO RAM shared by the carriers would need eight write ports, and per-carrier FIFOs of 560 bits stay flops either way.

Unit test vectors
~~~~~~~~~~~~~~~~~

The testbench reads two text files from the ``+vectors=`` folder, with the conventions of the down-converter vectors (hexadecimal without prefix, one space between fields, signed fields in two's complement).

``mf_stim.txt`` has one transaction per line, applied in order:

.. list-table::
   :header-rows: 1

   * - Line
     - Fields
     - Meaning
   * - ``K c rolloff step``
     - 1, 1, 8 digits
     - set ``cfg_car_rolloff`` and ``cfg_car_mfstep`` of carrier c
   * - ``E mask``
     - 2 digits
     - set ``cfg_car_en``
   * - ``W addr data err``
     - 4, 8, 1 digits
     - configuration write with the expected ``mf_cfg_err``
   * - ``R addr data err``
     - 4, 8, 1 digits
     - configuration read with the expected ``mf_cfg_rdata`` and ``mf_cfg_err``
   * - ``S vmask sfmask sfn i q ...``
     - 2, 2, 4 digits, then 4 and 4 digits per sample
     - one clock of ``ddc_mf_valid``, ``ddc_mf_sf`` and ``ddc_mf_sfn`` (carrier c at bits 2c+1:2c), followed by one I and Q pair for each bit set in vmask, lowest carrier first
   * - ``I n``
     - 1 to 8 digits
     - n clocks with no input sample

``K`` and ``E`` lines take effect in the clock of the next ``S`` or ``I`` clock.
A ``W`` or ``R`` line starts a configuration access at that point while the sample clocks go on, and the next ``W`` or ``R`` waits until the previous one is answered.
The stimulus keeps every carrier's input rate at or below one sample per 2 clocks.
After the last line the testbench runs 2,000 idle clocks.

``mf_expect.txt`` holds the expected results:

.. list-table::
   :header-rows: 1

   * - Line
     - Fields
     - Meaning
   * - ``O c epoch i q count sf sfn opt``
     - 1, 2, 4, 4, 8, 1, 1, 1 digits
     - output of carrier c in its epoch (0 for the first enable after reset)
   * - ``V c epoch n``
     - 1, 2, 4 digits
     - number of ``mf_ovf[c]`` pulses during that epoch, one line per epoch of every carrier

``O`` lines of one carrier are in output order.
``opt`` is 1 when the output may be missing because EN falls soon after it: its newest input sample is in a clock fewer than 128 clocks before the first clock with the carrier disabled.
An epoch in which the carrier has no calendar entry from start to end has no ``O`` line, and its ``V`` count is the number of input samples beyond 16.
A carrier can also start an epoch with no calendar entry and get its entries by ``W`` lines in a pause of its input that is long enough to empty the FIFO.
Its first 16 samples are then accepted, the samples up to the pause are dropped and counted in ``V``, and the ``O`` lines follow from the accepted samples with their marks moved as above.
In every other epoch the calendar keeps to the rule above and the ``V`` count is 0.
The testbench compares every output bit-exact and in order per carrier, checks each configuration answer and counts overflow pulses per epoch.
When an epoch ends, its unmatched ``O`` lines must all have ``opt`` set, and at the end of the run every line must be matched.

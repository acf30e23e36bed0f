Digital down-converter
----------------------

``dbd_ddc`` has 8 carrier slots that all see the same ADC sample stream.
Each slot mixes the stream to baseband with its own 32-bit NCO and decimates it by 2^D with a chain of D identical halfband stages (D = ``cfg_car_decim``, 1 to 7).
One halfband engine per slot serves all of its stages, so a slot produces at most one filter output per clock and sustains one ADC sample per clock.
The superframe strobe travels with its sample through the mixer and every stage.

All arithmetic below is on signed two's complement integers.
``x >> n`` is an arithmetic shift (floor division by 2^n), and ``sat_w(x)`` clips x to the range of a w-bit signed integer.
Rounding is always round-half-up, written ``(x + 2^(n-1)) >> n``.

Sample acceptance and carrier epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Carrier c accepts the ADC sample of a clock in which ``adc_valid`` and ``cfg_car_en[c]`` are both high.
In every clock in which ``cfg_car_en[c]`` is low, the slot clears all of its state: NCO phase, filter histories, pending work, strobe marks and pipeline valids.
An enabled interval of a carrier is called an epoch, and accepted samples are numbered n = 0, 1, 2 ... from the start of each epoch.
Every sample before n = 0 counts as zero, so each epoch is computed as if the filters had just been reset.

Outputs still inside the pipeline when EN falls are lost.
``ddc_mf_valid[c]`` can be high in the first clock with EN low (the registered output of the previous clock) and never after it.
Software changes ``cfg_car_decim`` and ``cfg_car_nco`` only while the carrier is disabled.
A ``cfg_car_decim`` of 0 is taken as 1.

NCO and mixer
~~~~~~~~~~~~~

The phase of sample n is P(n) = n x ``cfg_car_nco`` mod 2^32, in units of 2^-32 cycles.
Only the top 10 bits are used: m = P(n) >> 22, with quadrant q = m[9:8] and index k = m[7:0].
The quarter-wave table is

  S[k] = floor(32767 sin(2 pi (k + 0.5) / 1024) + 0.5),  k = 0 .. 255

so S[0] = 101 and S[255] = 32767.
The table stands for the angle 2 pi (m + 0.5) / 1024, which gives cos and sin of every m from S with no extra entry:

.. list-table::
   :header-rows: 1

   * - q
     - cos
     - sin
   * - 0
     - S[255 - k]
     - S[k]
   * - 1
     - -S[k]
     - S[255 - k]
   * - 2
     - -S[255 - k]
     - -S[k]
   * - 3
     - S[k]
     - -S[255 - k]

The mixer multiplies by exp(-j theta).
With the accepted sample (i, q_in) from ``adc_i``, ``adc_q``:

  acc_i = i cos + q_in sin

  acc_q = q_in cos - i sin

  u_i = (acc_i + 2^12) >> 13,  u_q = (acc_q + 2^12) >> 13

The mixer output u(n) has 2 fraction bits (units of 1/4 ADC LSB) and always fits 20 bits, so no saturation is applied.
The constant phase offset of half a table step (0.176 degrees) is a property of the table, not an error.

Halfband stages
~~~~~~~~~~~~~~~

Every stage is the same 19-tap halfband filter with coefficients in units of 2^-16.
The centre tap is 32768, and the taps at distance 2m - 1 from the centre are a_m:

.. list-table::
   :header-rows: 1

   * - m
     - 1
     - 2
     - 3
     - 4
     - 5
   * - a_m
     - 20403
     - -5703
     - 2341
     - -905
     - 248

The coefficients sum to 65536, so the DC gain is exactly 1.
The passband is flat to 0.0014 up to 0.169 of the stage input rate, and the stopband from 0.331 of the input rate is at least 57 dB down, which covers a carrier at 2 samples per symbol with roll-off 0.35 at the last stage.

The Farrow resampler behind the down-converter has no anti-alias filter, so anything that the last stage passes beside a carrier's own band can fold into it.
Two carriers a and b are therefore supported only when their centres lie at least ``0.662 F_a + 0.675 R_b`` apart, and at least ``0.662 F_b + 0.675 R_a``, where ``F = 80 MHz / 2^D`` is a carrier's down-converter output rate and R its symbol rate.
The neighbour's band then lies wholly in the stopband of the carrier's last stage (0.331 of its input rate ``2 F``), and ``0.675 R`` is half the occupied band at roll-off 0.35.
The spacing holds between the centres as offset by the terminals' frequency errors.
Two carriers of 10 Msym/s at D = 2 (F = 20 MHz), for example, need centres 20 MHz apart.

Stage s takes the sequence u_s(n) (stage 1 takes the mixer output) and produces u_(s+1)(k), computed once u_s(2k + 1) has arrived:

  acc = 32768 u_s(2k - 8) + sum over m = 1 .. 5 of a_m (u_s(2k - 8 + 2m - 1) + u_s(2k - 8 - 2m + 1))

  u_(s+1)(k) = sat_20((acc + 2^15) >> 16)

Both I and Q are filtered this way, with u_s(n) = 0 for n < 0.
Stage data are 20 bits with 2 fraction bits.

The engine serves its stages from pending flags, lowest stage first.
A stage becomes pending when its odd-numbered input arrives, and the engine runs one stage per clock, so stage 1 runs on every second clock of a full-rate stream, stage 2 on every fourth and so on.
The schedule changes only latency, never a value.

The stage store is cleared from a registered copy of EN, one clock after EN falls.
The engine takes no stage in that clock and no input reaches a stage, so no value differs from the rule above.

Output and gain
~~~~~~~~~~~~~~~

After D stages the slot sends

  ``ddc_mf_i``, ``ddc_mf_q`` = sat_16((u_(D+1) + 4) >> 3)

so the passband gain from ``adc_i``, ``adc_q`` to the output is exactly 1/2 (-6.02 dB).
A narrowband input at full scale in the passband (I and Q each within 16 bits, so a magnitude up to 46,341) leaves with a magnitude of at most 23,171 plus the passband ripple, well inside 16 bits.
Only a wideband input built against the filters (their L1 gain is 1.40 per stage) can reach the saturation, at the output or at a stage.
Output k of an epoch is the value u_(D+1)(k).
Its last input is ADC sample 2^D (k + 1) - 1 of the epoch.

Superframe strobe
~~~~~~~~~~~~~~~~~

A strobe is accepted in a clock with ``adc_valid`` and ``tmr_sf_strobe`` high, whether or not any carrier is enabled.
The strobe counter is 2 bits, zero after reset, and the first accepted strobe is number 1.
One clock after each accepted strobe, ``ddc_sf_pulse`` is high for one clock with ``ddc_sfn`` (the new number) and ``ddc_sf_time`` (the ``tmr_timestamp`` of the strobe sample).

In each enabled carrier, the strobe marks the sample n it arrived with.
Each stage passes a mark on its input u_s(n) to output floor(n / 2), the first output computed at or after that input, so the mark on ADC sample n reaches output floor(n / 2^D).
That output has ``ddc_mf_sf`` set and ``ddc_mf_sfn`` equal to the strobe number.
If more than one strobe marks the inputs of one output, the output carries the number of the last one.
A strobe accepted while the carrier is disabled marks nothing in it.

Latency and filter delay
~~~~~~~~~~~~~~~~~~~~~~~~

The content of output k is centred on ADC sample 2^D k - 8 (2^D - 1), and the output is computed once sample 2^D (k + 1) - 1 has arrived.
The content therefore lags the newest input of the output by 9 (2^D - 1) clocks at 80 MHz.

The pipeline adds a fixed delay per stage.
The mixer takes 6 clocks from the ADC ports to the stage 1 input, and each stage takes 6 clocks from its odd input to the next stage input (or to the output) when the engine is free.
An output therefore leaves 6 + 6 D clocks after its last ADC sample, plus a few clocks in which a stage waits for the engine while lower stages are served.
The NCO phase is added in two 16-bit halves one clock apart, and the halfband sum of the centre and five pair products is added in two clocks, so each costs one of these clocks.

Arithmetic stages
~~~~~~~~~~~~~~~~~

Every multiplier and every accumulation is spread over at least two clocks.
The table lists them for one slot, and each slot has its own copy.

.. list-table::
   :header-rows: 1

   * - Operation
     - Widths
     - Clocks
   * - NCO phase accumulator
     - 32 bits as two 16-bit halves, the high half with the carry one clock later
     - 2
   * - Mixer products (4)
     - 16 x 16 signed to 32 bits, two partial products and their sum
     - 2
   * - Mixer sum and rounding
     - two 32-bit products to 33 bits
     - 1, after the products
   * - Halfband pre-add (5 pairs, I and Q)
     - 20 + 20 to 21 bits
     - 1
   * - Halfband coefficient products (5 pairs, I and Q)
     - 21 bits times a constant to 38 bits, a high and a low group of shifted terms, then their sum
     - 2
   * - Halfband accumulation (I and Q)
     - centre and five products to 40 bits, two partial sums of three terms, then their sum
     - 2
   * - Rounding and saturation
     - 40 to 20 bits, and 20 to 16 bits at the output
     - 1, after the sum

Storage
~~~~~~~

All state of a slot is in flops, and none of it is worth a RAM wrapper:

* The NCO phase and the mixer pipeline change on every ADC sample.
* The stage store holds 16 taps of I and Q at 20 bits per stage, 4,480 bits per slot and 35,840 bits for the block, which is most of its flops.
  The engine reads the ten odd taps and the centre of one stage in a single clock for every output, and stage 1 shifts on every sample.
  In a RAM the store would need a 640-bit word per stage with a read-modify-write per stage input, or eleven banks of seven words, each far below the 4,096 bits from which the wrapper uses an SRAM macro.
  One RAM shared by the eight slots cannot serve eight engines and their inputs in one clock.
* The lane copies of the enable, odd and pending flags (about 300 bits per slot) exist to limit fanout into the stage store.

Unit test vectors
~~~~~~~~~~~~~~~~~

The testbench reads two text files from the ``+vectors=`` folder.
Every field is hexadecimal without prefix, fields are separated by one space, and signed values are two's complement in the field width.

``ddc_stim.txt`` has one transaction per line, applied in order:

.. list-table::
   :header-rows: 1

   * - Line
     - Fields
     - Meaning
   * - ``K c decim nco``
     - 1, 1, 8 digits
     - set ``cfg_car_decim`` and ``cfg_car_nco`` of carrier c
   * - ``E mask``
     - 2 digits
     - set ``cfg_car_en``
   * - ``S v sf i q ts``
     - 1, 1, 4, 4, 12 digits
     - one clock: ``adc_valid``, ``tmr_sf_strobe``, ``adc_i``, ``adc_q``, ``tmr_timestamp``

``K`` and ``E`` lines take effect in the clock of the next ``S`` line, and each ``S`` line is one clock.
After the last line the testbench runs 2,000 clocks with ``adc_valid`` low.

``ddc_expect.txt`` holds the expected results:

.. list-table::
   :header-rows: 1

   * - Line
     - Fields
     - Meaning
   * - ``O c epoch i q sf sfn opt``
     - 1, 2, 4, 4, 1, 1, 1 digits
     - output of carrier c in its epoch (0 for the first enable after reset)
   * - ``F sfn time``
     - 1, 12 digits
     - one ``ddc_sf_pulse`` with ``ddc_sfn`` and ``ddc_sf_time``

``O`` lines of one carrier are in output order, and ``F`` lines are in strobe order.
``opt`` is 1 when the output may be missing because EN falls soon after it: its last ADC sample is in an ``S`` line fewer than 128 ``S`` lines before the first ``S`` line with the carrier disabled.
The testbench compares every output and every strobe pulse bit-exact and in order per carrier.
When an epoch ends, its unmatched ``O`` lines must all have ``opt`` set, and at the end of the run every line must be matched.

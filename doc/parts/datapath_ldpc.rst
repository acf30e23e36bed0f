LDPC decoder (dbd_ldpc)
-----------------------

``dbd_ldpc`` decodes one codeword at a time by layered offset min-sum.
Its 64 lanes are the 64 check rows of a layer, and it processes one circulant (one edge of the base matrix) per clock.
The result is defined below as a sequential algorithm. The pipelined decoder gives exactly the same bits, iterations and flags, and only its clock count depends on the pipeline.

Number formats
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Range
   * - channel LLR (LLR buffer)
     - 6, signed
     - -32 to 31, one step is a quarter of a natural-log unit, positive favours 0
   * - posterior P
     - 8, signed
     - -127 to 127, saturated symmetrically
   * - variable-to-check value Q
     - 9, signed
     - -157 to 157, never saturated
   * - check message R
     - 1 sign, 5 magnitude
     - -30 to 30
   * - offset beta_l of layer l
     - 3, unsigned
     - 1 to 4, OFFSET + 1 of the layer's last matrix entry

We chose the widths and the offset by simulating the rate-1/2 N = 1536 default code on QPSK and AWGN against floating-point layered belief propagation at the same iteration cap.
With the LLR step of the demapper, the loss at 1% block error rate was under 0.1 dB for that code. An offset of 2 was no better than 1, and 6 message magnitude bits were worse than 5 at high Es/N0.

The offset is held per layer in the matrix RAM, because the best one depends on the code.
With offset 1 everywhere, rate 1/3 at N = 6144 lost 0.29 dB against the target of 0.25 dB, and rate 1/3 at N = 1536 0.17 dB.
Rate 1/3 decodes near -0.5 dB Es/N0, where the mean channel LLR is about 7 steps (1.8 natural-log units), and there min-sum overestimates the check messages by more than 1 step.
On the N = 6144 code at -0.55 dB (2,000 frames each), offset 1 gave a block error rate of 3.3%, offset 2 0.3%, offset 3 36% and no offset 97%. Floating-point belief propagation on the same 6-bit LLRs had no error.
With offset 1, a 6-bit message magnitude gave 3.4% and a 9-bit posterior 3.3%, so neither saturation limits it.
One more fraction bit in the decoder (posterior 9 bits, message 6 bits) with offsets of 0.5, 1, 1.5 and 2.5 steps gave 38%, 3.3%, 0.3% and 3.1%, so a finer offset gains nothing over 2 whole steps.
At rate 1/2, offset 2 was worse than 1 (N = 6144 at 1.50 dB: 2.0% against 1.4%) or equal (N = 1536 at 1.80 dB, 4,000 frames: 1.4% for both).
The default rate-1/3 codes therefore use offset 2 and the others 1 (format note). With it, ``make model`` measures a loss of 0.10 dB at N = 1536 and 0.17 dB at N = 6144, and the other codes keep 0.03 to 0.15 dB.

Sequential decoder
~~~~~~~~~~~~~~~~~~

The decoder keeps a posterior ``P[n]`` for every codeword bit n and a message ``R[l][e][r]`` for every edge e of every layer l and row r.
At the start ``P[n]`` is the channel LLR of bit n, sign-extended, and every R is 0.

One iteration processes the layers in order 0 to L - 1. For layer l with edges (c_0, s_0) to (c_(d-1), s_(d-1)) in matrix RAM order, every row r does the following, with ``v_j = 64 c_j + (r + s_j) mod 64``:

#. ``Q_j = P[v_j] - R[l][j][r]`` for j = 0 to d - 1.
#. ``m_j = min(|Q_j|, 31)``, and ``sign_j`` is 1 when ``Q_j < 0``.
#. ``min1`` is the smallest ``m_j``, ``idx`` the first j that holds it, and ``min2`` the smallest ``m_j`` over j other than ``idx`` (equal to ``min1`` when the smallest value occurs twice, and 31 in a layer of one edge). ``parity`` is the XOR of all ``sign_j``.
#. ``R[l][j][r]`` becomes ``max(min2 - beta_l, 0)`` if j = idx and ``max(min1 - beta_l, 0)`` otherwise, negated when ``parity XOR sign_j`` is 1.
#. ``P[v_j] = sat(Q_j + R[l][j][r])``, saturated to -127 .. 127.

The hard decision of bit n is 1 when ``P[n] < 0``. ``HD(t)`` is the vector of hard decisions after iteration t, and ``HD(0)`` is that of the channel LLRs.

Stopping and iteration count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cap T is ``sch_dec_icap``, with 0 taken as 1. For t = 0, 1, 2 and so on:

* if the syndrome of ``HD(t)`` is zero (every check of the code holds), the decoder stops and reports t iterations with syndrome zero set,
* otherwise, if t = T, it stops and reports T iterations with syndrome zero clear,
* otherwise it runs iteration t + 1.

So a codeword whose channel hard decisions already satisfy every check is reported with 0 iterations, and the output always belongs to the iteration whose syndrome was checked.

CRC and write-back
~~~~~~~~~~~~~~~~~~

The output is the K information bits of ``HD(t)``, bits 0 to K - 1.
The CRC check runs the CRC-16 of the burst format over all K bits, from bit 0, including the 16 CRC bits at the end. CRC good is set when the register is 0 afterwards, which holds exactly when the last 16 bits are the CRC of the first K - 16.

The bits are written into the first page of the codeword, in words 0 to ceil(K/384) - 1. Bit j of word w is information bit 384 w + j, and the bits of the last word beyond K are 0.
Words after the last one are not written and keep their LLRs.

.. list-table:: Report (``ldpc_done_*``, one clock after the last write)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``desc``
     - 7
     - ``sch_dec_desc`` of the dispatch
   * - ``iters``
     - 6
     - t above, 0 to T
   * - ``clocks``
     - 20
     - clocks from the dispatch transfer to the last write grant, both counted, saturating at 2^20 - 1
   * - ``synd_ok``
     - 1
     - the syndrome of the output is zero
   * - ``crc_ok``
     - 1
     - CRC good

Pipeline and stalls
~~~~~~~~~~~~~~~~~~~

The decoder reads the posterior column of one edge per clock, rotates it by the shift so that lane r holds ``P[v_j]``, forms Q and updates min1, min2, idx and parity per lane.
Q goes into a layer FIFO. When the layer's last edge is done, its new message is written to the check RAM, and the layer is replayed from the FIFO: R and the new posterior are formed per edge, rotated back and written, one edge per clock, while later layers are read.
Check storage per layer and lane is min1 and min2 with the offset applied, idx and parity (16 bits), plus the sign of R per edge and lane.
The OFFSET field of every edge travels with its read to the lanes, which apply that of the layer's last edge when they form the new message.

A posterior read and its write are apart by the layer's length plus the pipeline, so a later layer may read a column whose new value is not written yet.
A scoreboard marks every column between its read and its write, and a read of a marked column waits until the clock after the write.
A column is therefore never read while a write to it is pending, every read sees the value the sequential decoder would see, and the result does not depend on the edge order or on the stalls.
The check message and the edge signs are covered by the same rule, because they are written no later than the posterior columns of their layer.

The timing, in clocks from the read of an edge (issue):

.. list-table::
   :header-rows: 1

   * - Event
     - Clock
   * - read of the last edge of a layer
     - k
   * - new check message written
     - k + 3
   * - earliest replay of the layer's first edge
     - k + 4, and after the previous layer's replay, and not in a clock that reads the first edge of a layer
   * - posterior write of replay edge j
     - replay start + j + 2
   * - earliest read of that column
     - replay start + j + 3

The check RAM has one read port, so a replay that would start in the clock of a layer's first read waits one clock.
The issue also waits when the layer FIFO (64 entries) is full, which never happens with the default codes.
A configuration access to the matrix RAM takes its port for one clock and can delay a read by that clock.

Syndrome check
~~~~~~~~~~~~~~

The syndrome of ``HD(t)`` is formed while iteration t + 1 reads the same columns.
At the first read of a column in a pass the posterior still holds its value at the end of iteration t, and its signs are kept in one of two hard-decision banks (pass parity). Later reads of the column in the pass take the kept signs.
Each layer XORs the rotated sign vectors of its edges, and the pass fails when a layer's result is not all zero.

The decision on ``HD(t)`` is taken three clocks after the last read of pass t + 1. If it stops the decoder, the partial work of iteration t + 1 is discarded and the output comes from the bank of pass t + 1.
When iteration T ends without a stop, pass T + 1 only reads (no updates, no stalls of its own) to check ``HD(T)``.

Clocks
~~~~~~

With every LLR buffer request granted at once and no configuration access to the matrix RAM:

* the load requests words 0 to C - 1 on consecutive clocks from the clock after the dispatch, writes each word into the posterior RAM in the clock its read data arrives, and the first read follows C + 4 clocks after the dispatch,
* pass p starts with the clock after the last read of pass p - 1, when its first column allows,
* the stop decision is taken three clocks after the last read of the final pass,
* the write-back reads one information column per clock from the clock after the decision, and the last write is granted C_K + 2 clocks after the decision,
* when the last word holds a single column (C_K mod 6 = 1), the read of that column waits for the grant of the word before, and the last write is granted C_K + 3 clocks after the decision.

``scripts/gen_codes.py`` models this timing to order the edges and compute C(v) and A(v).

Unit test vectors
~~~~~~~~~~~~~~~~~

The unit testbench reads its vectors from the directory given by ``+vectors``. The files are text, fields separated by one space, numbers decimal unless stated, ``#`` lines ignored.

``codes.txt`` has the format of ``ldpc_codes.txt``. The testbench loads every code into the directory entry named by its ``code`` line, with edges from its ``layers``, and the matrix lines into the matrix RAM.
Besides the ten defaults it may hold extra codes in entries 10 to 15.

``cases.txt`` holds one case per codeword, in the order in which they are dispatched:

* ``case N CODE CAP ITERS SYND CRC``: case number, directory entry, the ``sch_dec_icap`` value (0 to 63), and the expected iterations, syndrome-zero and CRC-good flags.
* ``llr W HEX``: word W (0 to C - 1) of the codeword's LLRs, 96 hexadecimal digits, LLR i in bits [6i+5:6i].
* ``hd W HEX``: expected write-back word W, 96 hexadecimal digits, bit j is information bit 384 W + j.
* ``endcase``.

The expected values follow the sequential decoder above. Clocks are not in the file. The testbench checks that they are at most A(v) + (i + 1) x C(v), plus the clocks it held a grant back, and exactly A(v) + T x C(v) for a codeword that reaches the cap while every request is granted at once.
The vector set must cover every default code, codewords at several Es/N0 including some that reach the cap, caps of 0 and 1, one code whose edge order makes every layer stall, and one code whose neighbouring layers share no column (three edges per layer), where replays meet first reads on the check RAM port.
The LLRs of the last two need not be codewords, because only agreement with the sequential decoder is checked.

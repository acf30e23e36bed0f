Datapath
========

This note defines the arithmetic of every stage exactly, so that the reference model matches the RTL bit for bit.
Samples and symbols are signed two's complement. Each stage states its own rounding and saturation.

.. include:: parts/datapath_ddc.rst

.. include:: parts/datapath_mf.rst

.. include:: parts/datapath_btp.rst

.. include:: parts/datapath_det.rst

.. include:: parts/datapath_lre.rst

.. include:: parts/datapath_hdr.rst

.. include:: parts/datapath_trk.rst

.. include:: parts/datapath_dmp.rst

.. include:: parts/datapath_sch.rst

.. include:: parts/datapath_ldpc.rst

.. include:: parts/datapath_out.rst

Multipliers and accumulators
----------------------------

Every multiplier and accumulator of the block is listed below with its pipeline stages.
Unless the row says otherwise, a multiplier uses ``dbd_mult`` (two partial products in one clock, their sum in the next), and an accumulator splits its add into a low and a high half with the carry registered between them.

.. list-table::
   :header-rows: 1
   :widths: 8 44 26 22

   * - Unit
     - Operation
     - Widths
     - Stages
   * - ddc
     - NCO phase accumulator
     - 32 bits as 2 x 16
     - 2
   * - ddc
     - mixer products, 4 per carrier
     - 16 x 16
     - 2, then sum and round
   * - ddc
     - halfband constant products
     - 21 x constant, shift-add
     - 2
   * - ddc
     - halfband accumulation, centre tap and 5 products
     - 40 bits
     - 2
   * - mf
     - Farrow phase accumulator, even and odd words per carrier
     - 32 bits in halves
     - 2
   * - mf
     - Farrow products mu d3, mu a, mu b
     - 17 x 19, 17 x 21, 17 x 21
     - 2 each
   * - mf
     - RRC products, 17 per output, I and Q
     - 17 x 16
     - 2
   * - mf
     - RRC accumulation of 17 products
     - 38 bits, groups of 5 then the group sum
     - 2
   * - btp
     - due time, start times clocks per symbol
     - 24 x 24 as three 24 x 8 partial products, 50-bit sum
     - 2
   * - det
     - correlator products ii, qq, qi, iq
     - 16 x 16
     - 2
   * - det
     - correlator adder tree, 95 terms
     - 18 to 25 bits
     - 3
   * - det
     - power sums, even and odd (accumulator)
     - 25 bits, the step registered a clock before the add
     - 2
   * - det
     - squares of C and P, threshold eta P squared
     - 13 x 13 partial products, 50 bits; four 25 x 8 partial products, 66 bits
     - 3; 4
   * - det
     - interpolator products (16) and Gardner products (2)
     - 16 x 16; 16 x 17
     - 2
   * - det
     - Gardner integrator and position update (accumulators)
     - 17 bits saturating, its term registered a clock before the add; 48 bits, an 18-bit add that picks the high part or its increment registered a clock ahead
     - 2
   * - det
     - parabola fraction and divider
     - 54 bits in 27-bit halves
     - 6; 2 clocks per quotient bit
   * - lre
     - lane products, 32 in all
     - 10 x 10
     - 2, then the complex combine
   * - lre
     - lane sums A(m), 8 lanes, re and im
     - 27 bits, split 14 and 13
     - 2
   * - lre
     - lane weighting and weighted sum S
     - 27 x 14; 44 bits split 22 and 22
     - 2; 2
   * - lre
     - phase-pass rotation, its even and odd phase accumulators, and phase sum P
     - 10 x 16; 24 bits split 14 and 10; 33 bits split 17 and 16
     - 2; 2; 2
   * - lre
     - frequency scale
     - 20 x 18
     - 2
   * - lre
     - derotator products and phase accumulator, 8 carriers
     - 16 x 16; 24 bits split 14 and 10
     - 2; 2
   * - lre
     - CORDIC angle
     - 20 bits split 10 and 10
     - 2
   * - hdr
     - distance count
     - two 16-bit counts, then a 6-bit add
     - 2
   * - trk
     - symbol squares
     - 16 x 16
     - 2
   * - trk
     - preamble, pilot, header and burst sums (accumulators)
     - 25 to 44 bits in halves
     - 2
   * - trk
     - block powers of the preamble and the pilots: magnitude squares, then the preamble square times ``RC``
     - 27 x 27 and 22 x 22; 54 x 19
     - 2; 2
   * - trk
     - estimator products: magnitude sum times 39797, header magnitude squared, energy sum times 355444, ``n Q``, ``k T``, Es/N0 in dB
     - 28 x 17, 27 x 27, 33 x 20, 45 x 10, 45 x 8, 20 x 16
     - 2 each, inside the 13 clocks that follow the CORDIC
   * - trk
     - rotator step, products and gain
     - 16 x 17; 16 x 16; 18 x 17
     - 2, then sum
   * - dmp
     - demapper projections and ring products
     - 16 x 16; 17 x 15; 15 x 15
     - 2, then sum
   * - dmp
     - Es/N0 scaling, 4 bits a symbol
     - 25 x 17
     - 2
   * - ldpc
     - posterior plus check message, with clip
     - 10 bits to 8
     - 2
   * - out
     - ring index times stride plus ring base
     - 15 x 4, 23-bit sum
     - 2
   * - out
     - statistics counters, events of one clock summed first
     - 128 x 32 bits, the sum registered a clock before the add
     - 2

A few adds stay in one clock because they are not accumulators or have no clock to spare:

* The CORDIC micro-rotations of lre and trk are one shift-add per clock. Their direction depends on the sign of the previous step, and a two-clock step would take lre's estimate past its 600-clock budget.
* The det interpolator sum of four products and its rounding constant is one 34-bit add, because the Gardner loop has no spare clock between issue and ring write.
* The sch DRR deficit adds the quantum or subtracts the decoder clocks in one 22-bit add, once per visit or completion, with 4.3 ns of slack. A second stage would move the dispatch in the clock a visit begins, which the wait-bound proof relies on.
* The ldpc running minimum and parity are one compare and select per edge, inside the layer's single-clock loop.
* Counters that step by one (sample counts, FIFO levels, indices) are not listed.

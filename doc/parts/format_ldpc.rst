Codewords are N = 1,536 or 6,144 bits from quasi-cyclic base matrices of 24 or 96 columns lifted by Z = 64.
A base matrix has L rows (layers) and C columns. Every non-empty entry is a circulant ``P^s``, the 64 x 64 identity rotated by the shift s (0 to 63), so ``P^s`` has a one in row r at column (r + s) mod 64.
Column c of the base matrix holds codeword bits 64 c to 64 c + 63, and row r of layer l is check 64 l + r.
The information columns come first: with C_K information columns, K = 64 C_K and the codeword is the K information bits followed by the N - K parity bits.

We write ``u_c`` for the 64 bits of column c as a vector, and ``P^s u`` for the vector whose element r is element (r + s) mod 64 of u.
Check row r of layer l is then element r of the sum over the entries (c, s) of the layer of ``P^s u_c``, and a codeword satisfies every check.

Parity part
~~~~~~~~~~~

The parity part is dual-diagonal, in the style of the LDPC codes of IEEE 802.11n. It needs L >= 3.
Its first column (column C_K, parity block 0) has weight 3, with shift 1 in layers 0 and L - 1 and shift 0 in layer x = floor(L/2).
Parity block j, for j = 1 to L - 1, is column C_K + j and has shift 0 in layers j - 1 and j.

The encoder forms, for every layer l, the sum ``lambda_l`` of ``P^s u_c`` over the layer's information entries.
Adding all layers cancels every staircase block and leaves ``P^1 + P^0 + P^1 = P^0`` on block 0, so:

* ``p_0`` is the sum of ``lambda_l`` over all layers,
* ``p_1 = lambda_0 + P^1 p_0``,
* ``p_(l+1) = lambda_l + p_l``, plus ``p_0`` when l = x, for l = 1 to L - 2.

Layer L - 1 then holds by construction.

Matrix RAM and code directory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A code is stored as its edges (non-empty entries) in the matrix RAM, layer by layer in processing order, one 16-bit word per edge from the code's base address.
The order of the layers is the order of the base matrix rows, and the order of the edges inside a layer is free, because the decoder's result does not depend on it (see the LDPC decoder section of the datapath note).
It only sets how often the decoder stalls.

.. list-table:: Matrix RAM entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [5:0]
     - SHIFT
     - circulant shift s
   * - [7:6]
     - OFFSET
     - min-sum offset of the layer minus 1 (offsets 1 to 4 LLR steps). The decoder reads it from the layer's last entry and ignores it in the others.
   * - [14:8]
     - COL
     - base matrix column, 0 to C - 1
   * - [15]
     - EOL
     - last edge of its layer

A directory entry names a code to the rest of the block. The copy that travels with a burst (``DBD_DIR_*``) has these fields:

.. list-table:: Code directory entry copy
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [11:0]
     - BASE
     - matrix RAM address of the first edge
   * - [18:12]
     - LAYERS
     - L, 1 to 64, or 0 for an invalid entry
   * - [25:19]
     - COLS
     - C, 2 to 96
   * - [32:26]
     - KCOLS
     - C_K, 1 to C - 1

The register view of the directory adds the edge count, which only the write protection uses (see the LDPC region of the register map).

Limits of a loaded code
~~~~~~~~~~~~~~~~~~~~~~~

The decoder takes any code within these limits:

* at most 96 columns and 64 layers,
* at most 32 edges in a layer, and at most 1024 edges in the code,
* every column in at least one layer, and no column twice in one layer.

A layer also ends after 32 edges when EOL is missing, so a bad matrix can give wrong bits but never stops the decoder.

Default codes
~~~~~~~~~~~~~

The ten default codes fill matrix RAM addresses 0 to 1775 and directory entries 0 to 9. They are written by ``scripts/gen_codes.py`` into ``dv/tests/cases/ldpc_codes.txt``, which software and the testbenches load as they are.
The information columns have degrees 3 to 8, with the higher degrees at the lower rates, and are placed on balanced rows with shifts drawn from a fixed seed.
No two rows share two columns with equal shift differences, so no code has a 4-cycle and the girth is at least 6.
Each layer's edges are then ordered to avoid read-after-write stalls (a column written early in one layer's replay and read late in the next).
Every entry of a default code carries the code's min-sum offset in OFFSET: 2 for the two rate-1/3 codes and 1 for the others (the datapath note gives the reason).

The table gives the clocks per iteration C(v) and the clocks of a codeword that reaches the cap, A(v) + cap x C(v), with every LLR buffer request granted at once.
A(v) covers the load, the final syndrome pass, the stop decision and the write-back.
A codeword that stops after ``i`` iterations takes at most A(v) + (i + 1) x C(v) clocks.

.. list-table:: Default codes
   :header-rows: 1

   * - Entry
     - Name
     - Rate
     - N
     - K
     - Layers
     - Edges
     - C(v)
     - A(v)
     - Offset
   * - 0
     - n1536_r1_3
     - 1/3
     - 1536
     - 512
     - 16
     - 77
     - 115
     - 118
     - 2
   * - 1
     - n1536_r1_2
     - 1/2
     - 1536
     - 768
     - 12
     - 71
     - 88
     - 116
     - 1
   * - 2
     - n1536_r2_3
     - 2/3
     - 1536
     - 1024
     - 8
     - 69
     - 70
     - 118
     - 1
   * - 3
     - n1536_r3_4
     - 3/4
     - 1536
     - 1152
     - 6
     - 69
     - 73
     - 120
     - 1
   * - 4
     - n1536_r5_6
     - 5/6
     - 1536
     - 1280
     - 4
     - 69
     - 72
     - 123
     - 1
   * - 5
     - n6144_r1_3
     - 1/3
     - 6144
     - 2048
     - 64
     - 321
     - 449
     - 458
     - 2
   * - 6
     - n6144_r1_2
     - 1/2
     - 6144
     - 3072
     - 48
     - 281
     - 336
     - 434
     - 1
   * - 7
     - n6144_r2_3
     - 2/3
     - 6144
     - 4096
     - 32
     - 273
     - 273
     - 442
     - 1
   * - 8
     - n6144_r3_4
     - 3/4
     - 6144
     - 4608
     - 24
     - 273
     - 273
     - 450
     - 1
   * - 9
     - n6144_r5_6
     - 5/6
     - 6144
     - 5120
     - 16
     - 273
     - 273
     - 458
     - 1

Code file
~~~~~~~~~

``ldpc_codes.txt`` is a text file of lines with fields separated by one space. Its first line is a comment naming the script that generated it, and lines starting with ``#`` are comments.

* ``code I NAME cols C kcols K layers L base B edges E dir D clocks T overhead A beta O``: directory entry I, its name, shape, base, edge count, the directory entry copy D in hexadecimal (``0x`` prefix), C(v), A(v), and the min-sum offset O of every layer, or one offset per layer separated by commas. A file without ``beta`` has offset 1. The offsets must match the OFFSET fields of the matrix words.
* ``layer l c:s c:s ...``: the edges of layer l of the last code, column and shift in decimal, in processing order.
* ``matrix A w w ...``: matrix RAM words from address A (decimal), up to 16 per line, each four hexadecimal digits.
* ``end``: the last line.

// Widths and constants of the frequency and phase estimator.

// PREAMBLE BUFFERS
localparam LRE_NBUF       = 2;
localparam LRE_BUF_AW     = 7;     // 96 entries
// A layout run may set fewer buffer entries from syn/config.mk. The address width stays at
// full size, so the decode and the ports do not change, and the buffers take the low
// LRE_BUF_IW address bits. A reduced depth that is not a power of two also wraps an address
// past the depth back by the depth.
`ifdef DBD_LAYOUT_LRE_BUF_DEPTH
localparam LRE_BUF_DEPTH  = `DBD_LAYOUT_LRE_BUF_DEPTH;
`else
localparam LRE_BUF_DEPTH  = 96;
`endif
localparam LRE_BUF_IW     = (LRE_BUF_DEPTH > 1) ? $clog2(LRE_BUF_DEPTH) : 1;
localparam LRE_BUF_WRAP   = (LRE_BUF_DEPTH < 96) && (LRE_BUF_DEPTH < (1 << LRE_BUF_IW));
localparam [LRE_BUF_IW:0] LRE_BUF_COUNT = LRE_BUF_DEPTH;
localparam LRE_BUF_W      = 34;    // {tag, q, i}
localparam LRE_EXP_W      = 4;     // block exponent e
localparam LRE_MAG_W      = 16;    // largest |i| or |q|, up to 32768

// CORRELATOR
// The layout run of the correlator alone may set fewer lanes from syn/config.mk. The
// sequencer and the weighting step assume 8 lanes, so no run that holds them may set it.
`ifdef DBD_LAYOUT_LRE_LANES
localparam LRE_LANES      = `DBD_LAYOUT_LRE_LANES;
`else
localparam LRE_LANES      = 8;
`endif
localparam LRE_WQ_W       = 10;    // normalized preamble component
localparam LRE_WQ_MAX     = 511;
localparam LRE_PROD_W     = 20;    // lane product, one part
localparam LRE_LANE_W     = 27;    // lane sum over up to 95 lags
localparam LRE_LANE_LOW_W = 14;    // lane sum, low half
localparam LRE_WEIGHT_W   = 13;    // round(2^16 / d)
localparam LRE_WSUM_W     = 41;    // weighted lane sum, full product width
localparam LRE_SUM_W      = 44;    // S, one part
localparam LRE_SUM_LOW_W  = 22;    // S, low half
localparam LRE_N_W        = 6;     // lags N, 16 to 48

// PHASE PASS
localparam LRE_TRIG_W     = 16;    // table cosine or sine, signed
localparam LRE_PTERM_W    = 27;    // one rotated symbol, one part
localparam LRE_PAIR_W     = 28;    // two rotated symbols, one part
localparam LRE_PSUM_W     = 33;    // P, one part
localparam LRE_PSUM_LOW_W = 17;    // P, low half

// CORDIC
localparam LRE_CORDIC_IN_W = 44;   // widest input, S
localparam LRE_CORDIC_W   = 24;    // x and y
localparam LRE_CORDIC_NB  = 21;    // normalized bit length
localparam LRE_ANGLE_W    = 20;    // 2^-20 cycles
localparam LRE_ANGLE_LOW_W = 10;   // angle sum, low half
localparam LRE_ITER       = 18;
localparam LRE_ITER_W     = 5;
localparam LRE_SCALE_W    = 17;    // round(2^21 / (N + 1))

// DEROTATOR AND TABLE
localparam LRE_ACC_W      = 24;    // phase and step, 2^-24 cycles
localparam LRE_ACC_LOW_W  = 14;    // phase, low half below the table bits
localparam LRE_TAB_W      = 10;    // table phase index
localparam LRE_QUARTER_W  = 15;

// FORWARD QUEUE
localparam LRE_FWD_DEPTH  = 256;
localparam LRE_FWD_AW     = 8;
localparam LRE_FWD_PEAK   = 193;   // most symbols ever queued, 2 x 96 + 1

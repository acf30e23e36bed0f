// Widths and constants of the phase tracker.

// SYMBOL STORE
localparam TRK_REGION       = 136;   // entries per carrier, one per det credit
localparam TRK_PTR_W        = 8;
localparam TRK_STORE_DEPTH  = 1088;
localparam TRK_STORE_AW     = 11;
localparam TRK_STORE_W      = 32;    // {q, i}

// UNITS
localparam TRK_UNIT_HDR     = 2'd0;
localparam TRK_UNIT_SEG     = 2'd1;
localparam TRK_UNIT_END     = 2'd2;
localparam TRK_UQ_DEPTH     = 16;    // per carrier, flops
localparam TRK_UQ_AW        = 4;
localparam TRK_PART_W       = 7;     // left-over entries before END, 0 to 67
localparam TRK_UNIT_W       = 11;    // {partial, code, type}
localparam TRK_RQ_AW        = 2;     // header results per carrier
localparam TRK_PQ_AW        = 1;     // pilot blocks per carrier

// EVENTS INTO THE WRITE-SIDE CORDIC
localparam TRK_EV_PRE       = 2'd0;
localparam TRK_EV_PIL       = 2'd1;
localparam TRK_EV_HDR       = 2'd2;
localparam TRK_EV_END       = 2'd3;

// PAY POSITIONS
localparam TRK_POS_W        = 7;
localparam TRK_POS_PILOT    = 7'd64;
localparam TRK_POS_LAST     = 7'd67;
localparam TRK_HCNT_W       = 6;

// BLOCK STATISTICS
localparam TRK_Z_W          = 18;    // one part of r conj(p)
localparam TRK_E1_W         = 24;    // (r_i^2 + r_q^2) >> 8
localparam TRK_C_W          = 25;    // one part of a block sum
localparam TRK_PRE_E_W      = 30;
localparam TRK_PIL_E_W      = 26;
localparam TRK_PRE_N_W      = 7;
localparam TRK_PRE_LEAD_W   = $clog2(TRK_PRE_N_W);  // leading-one position of a preamble count
localparam TRK_CORDIC_W     = 28;
localparam TRK_CORDIC_ITER  = 15;
localparam TRK_MAG_W        = 26;    // raw CORDIC magnitude
localparam TRK_PIL_MAG_W    = 21;
localparam TRK_PHASE_W      = 16;

// BURST TOTALS AND ESTIMATES
localparam TRK_MSUM_W       = 27;
localparam TRK_QSUM_W       = 44;    // block powers and energy term, with the CORDIC gain squared
localparam TRK_KSUM_W       = 7;     // blocks
localparam TRK_RECIP_W      = 18;
localparam TRK_RECIP_AW     = TRK_PRE_N_W - 1;      // RC[f], f = 64 to 127
localparam TRK_HDR_E_W      = 29;    // header energy sum
localparam TRK_PSUM_W       = 32;
localparam TRK_NSUM_W       = 9;
localparam TRK_MC_W         = 27;    // magnitude sum without CORDIC gain
localparam TRK_U_W          = 56;    // n Q - k T
localparam TRK_LG_W         = 18;    // log2 in 1/4096
localparam TRK_LR_W         = 20;
localparam TRK_GAIN_W       = 16;    // EX mantissa, 2^15 .. 2^16
localparam TRK_SHIFT_W      = 5;
localparam TRK_CORDIC_GAIN  = 39797; // round(2^16 / 1.64676)
localparam TRK_CORDIC_GAIN_SQ = 355444; // round(2^17 * 2.711819)
localparam TRK_DB_PER_LG    = 12330; // round(2^16 * 256 * 10 log10(2) / 4096)
localparam TRK_SCALE_OFS    = 36864; // log2(512) in 1/4096
localparam TRK_GAIN_OFS     = 51200; // log2(4096 sqrt(2)) in 1/4096
localparam TRK_ESNO_NONE    = 16'h8000;

// SEGMENT PATH
localparam TRK_TRIG_W       = 16;    // cos or sin, Q1.14 signed
localparam TRK_DEROT_W      = 18;

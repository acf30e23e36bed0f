// Detection and symbol timing constants.

// SAMPLE BUFFER
localparam DET_RAM_DEPTH  = 2048;
localparam DET_RAM_AW     = 11;
localparam DET_LANES      = 4;
localparam DET_SAMPLE_W   = 32;    // {Q, I}
localparam DET_WORD_W     = DET_LANES * DET_SAMPLE_W;
localparam DET_WIDX_W     = 30;    // word index, count / 4
localparam DET_RSIZE_W    = 12;

// WINDOW QUEUES
localparam DET_QDEPTH     = 4;
localparam DET_QPTR_W     = 2;
localparam DET_QCNT_W     = 3;
localparam DET_WENTRY_W   = 64;    // {sfn, mcmask, len, start, slot, vno}
localparam DET_WE_VNO     = 0;
localparam DET_WE_SLOT    = 3;
localparam DET_WE_START   = 14;
localparam DET_WE_LEN     = 38;
localparam DET_WE_MCMASK  = 54;
localparam DET_WE_SFN     = 62;

// CORRELATOR
// A layout run may build a shorter correlator, set from syn/config.mk. The tap count must be
// one less than a multiple of 16, which the adder tree groups by 4 and then by 4 again.
`ifdef DBD_LAYOUT_DET_TAPS
localparam DET_TAPS       = `DBD_LAYOUT_DET_TAPS;
`else
localparam DET_TAPS       = 95;    // k = 1 .. 95
`endif
localparam DET_DLINE      = 2 * DET_TAPS + 1;  // d(n) .. d(n+190)
localparam DET_D_W        = 18;
localparam DET_D_SHIFT    = 14;
localparam DET_D_MAX      = 131071;
localparam DET_C_W        = 25;
localparam DET_G_W        = 50;    // C and P squared at full width
localparam DET_TAU_W      = 10;    // signed hypothesis offset
localparam DET_DELTA_W    = 9;     // signed fraction, -128 .. 128
localparam DET_DIV_W      = 54;
localparam DET_FDELAY_W   = 8;     // filter delay in samples
localparam DET_OFS_W      = 10;    // signed span offsets from 2 start

// SYMBOL TIMING
localparam DET_POS_W      = 48;    // 2^-16 sample
localparam DET_FRAC_W     = 16;
localparam DET_MU_W       = 6;
localparam DET_COEF_W     = 16;    // Q1.14
localparam DET_COEF_FRAC  = 14;
// A layout run may build the interpolator's on-time point alone, set from syn/config.mk.
`ifdef DBD_LAYOUT_DET_POINTS
localparam DET_POINTS     = `DBD_LAYOUT_DET_POINTS;
`else
localparam DET_POINTS     = 2;     // on-time and mid-point
`endif
localparam DET_ERR_SHIFT  = 8;
localparam DET_ERR_W      = 26;
localparam DET_V_W        = 17;    // -2^15 .. 2^15
localparam DET_V_MAX      = 32768;
localparam DET_RING       = 8;     // loop delay in symbols
localparam DET_SYM_W      = 13;    // symbol index in a burst
localparam DET_PAY_W      = 12;

// BURST BUFFER
localparam DET_BB_DEPTH   = 1024;
localparam DET_BB_AW      = 10;
localparam DET_BB_SYMS_W  = 7;     // 128 symbols per carrier

// CREDITS
localparam DET_PRE_CRED   = 2;
localparam DET_TRK_CRED   = 136;
localparam DET_CRED_W     = 8;
localparam DET_INFL_W     = 4;

// BURST PHASES
localparam DET_PH_W       = 4;
localparam DET_PH_IDLE    = 4'd0;
localparam DET_PH_COLLECT = 4'd1;
localparam DET_PH_READY   = 4'd2;
localparam DET_PH_PRE     = 4'd3;
localparam DET_PH_EST     = 4'd4;
localparam DET_PH_HDR     = 4'd5;
localparam DET_PH_RES     = 4'd6;
localparam DET_PH_ADM     = 4'd7;
localparam DET_PH_PAY     = 4'd8;
localparam DET_PH_END     = 4'd9;
localparam DET_PH_DROP    = 4'd10;

// SYMBOL OPERATIONS
localparam DET_OP_W       = 2;
localparam DET_OP_KEEP    = 2'd0;  // compute into the burst buffer
localparam DET_OP_COMPUTE = 2'd1;  // compute and send
localparam DET_OP_SEND    = 2'd2;  // send from the burst buffer
localparam DET_OP_END     = 2'd3;

// UW TABLE
localparam DET_UW_WORDS   = 6;     // words used per entry
localparam DET_UW_BITS    = 192;

// SAMPLE PICK
localparam DET_PICK_COPIES = 16;   // registered copies of the issued carrier
localparam DET_PICK_SLICE_W = 2 * DET_WORD_W / DET_PICK_COPIES;

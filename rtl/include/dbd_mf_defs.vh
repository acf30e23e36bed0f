// Widths and constants of the matched filter.

// INPUT FIFOS
localparam MF_FIFO_DEPTH  = 16;
localparam MF_FIFO_AW     = 4;
localparam MF_FIFO_CNT_W  = 5;

// CALENDAR
localparam MF_CAL_DEPTH   = 64;
localparam MF_CAL_AW      = 6;
localparam MF_CAL_W       = 4;     // {en, carrier}
localparam MF_CAL_EN_BIT  = 3;
localparam MF_INDEX_W     = (DBD_NCAR > 4) ? 3 : (DBD_NCAR > 2) ? 2 : 1;  // carrier array index
localparam MF_SLOT_COPIES = 7;     // registered carrier copies, one per state bank
localparam MF_COPY_CTRL   = 0;     // due, pops, phase and state update
localparam MF_COPY_HEAD0  = 1;
localparam MF_COPY_HEAD1  = 2;
localparam MF_COPY_HIST_I = 3;
localparam MF_COPY_HIST_Q = 4;
localparam MF_COPY_PHASE  = 5;     // mu, step and roll-off
localparam MF_COPY_WORD   = 6;     // Farrow phase words

// FARROW
localparam MF_STEP_W      = 32;    // Q2.30
localparam MF_FRAC_W      = 30;
localparam MF_MU_W        = 16;    // mu used by the multipliers
localparam MF_D1_W        = 17;
localparam MF_D2_W        = 20;
localparam MF_D3_W        = 19;
localparam MF_HORNER_W    = 21;    // a and b of the Horner chain
localparam MF_FAR_SHIFT   = 16;

// RRC
// A layout run may build a shorter filter, set from syn/config.mk. Every product lane and
// line lane is the same at any length.
`ifdef DBD_LAYOUT_MF_RRC_TAPS
localparam MF_RRC_TAPS    = `DBD_LAYOUT_MF_RRC_TAPS;
`else
localparam MF_RRC_TAPS    = 33;
`endif
localparam MF_RRC_HALF    = (MF_RRC_TAPS - 1) / 2;  // centre tap index
localparam MF_RRC_STORE   = MF_RRC_TAPS - 1;  // samples kept per carrier, one line lane each
localparam MF_COEF_W      = 16;
localparam MF_PAIR_W      = 17;
localparam MF_RRC_PROD_W  = 33;
localparam MF_RRC_ACC_W   = 38;
localparam MF_RRC_SHIFT   = 15;

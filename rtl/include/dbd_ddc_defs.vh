// Widths and constants of the digital down-converter.

// NCO AND MIXER
localparam DDC_PHASE_W    = 32;    // NCO phase, 2^-32 cycles
localparam DDC_LUT_W      = 10;    // phase bits used by the table
localparam DDC_ROM_AW     = 8;     // quarter-wave table index
localparam DDC_TRIG_W     = 16;    // cos and sin, Q1.15
localparam DDC_PROD_W     = 32;    // one mixer product
localparam DDC_MIX_SHIFT  = 13;    // mixer result to 1/4 LSB units

// HALFBAND CHAIN
localparam DDC_DECIM_W    = 3;
// A layout run may build fewer stages into each engine, set from syn/config.mk. The
// decimation field and the stage index keep their full widths.
`ifdef DBD_LAYOUT_DDC_NSTAGE
localparam DDC_NSTAGE     = `DBD_LAYOUT_DDC_NSTAGE;
`else
localparam DDC_NSTAGE     = 7;     // halfband stages per engine
`endif
localparam DDC_STAGE_W    = 3;     // stage index
localparam DDC_DATA_W     = 20;    // stage data, 2 fraction bits
localparam DDC_PAIR_W     = 21;    // symmetric pre-add
localparam DDC_TERM_W     = 38;    // one coefficient product
localparam DDC_ACC_W      = 40;
localparam DDC_ODD_TAPS   = 10;    // odd polyphase branch
localparam DDC_EVEN_TAPS  = 5;     // even branch up to the centre tap
localparam DDC_NPAIR      = 5;
localparam DDC_HB_SHIFT   = 16;    // coefficients in 2^-16 units
localparam DDC_CENTER_SHIFT = 15;  // centre tap 32768

// OUTPUT
localparam DDC_OUT_SHIFT  = 3;     // 1/4 LSB units and gain 1/2

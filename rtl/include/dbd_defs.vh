// Shared widths, fields and codes of the Dumai-BDM units.

// SIZES
// A layout run of a unit past 40,000 cells may set a smaller count from syn/config.mk. The
// widths below stay at full size, so ports and fields do not change.
`ifdef DBD_LAYOUT_NCAR
localparam DBD_NCAR       = `DBD_LAYOUT_NCAR;
`else
localparam DBD_NCAR       = 8;     // carrier slots
`endif
localparam DBD_CAR_W      = 3;
`ifdef DBD_LAYOUT_NVNO
localparam DBD_NVNO       = `DBD_LAYOUT_NVNO;
`else
localparam DBD_NVNO       = 8;     // virtual network operators
`endif
localparam DBD_VNO_W      = 3;
localparam DBD_SAMP_W     = 16;    // I or Q of every sample and symbol stream
localparam DBD_TIME_W     = 48;    // sample timestamp
localparam DBD_SFN_W      = 2;     // superframe number
localparam DBD_CNT_W      = 32;    // free-running 2-sps sample count per carrier
localparam DBD_SLOT_W     = 11;    // plan entry index
localparam DBD_START_W    = 24;    // slot start in carrier symbols
localparam DBD_LEN_W      = 16;    // slot length in symbols
localparam DBD_MCMASK_W   = 8;     // permitted-MODCOD mask
localparam DBD_MODCOD_W   = 3;
localparam DBD_CODE_W     = 4;     // code directory index
localparam DBD_NCODE      = 16;
localparam DBD_FREQ_W     = 24;    // cycles per symbol, 2^-24 units, signed
localparam DBD_PHASE_W    = 16;    // cycles, 2^-16 units
localparam DBD_TIMING_W   = 32;    // 1/256 of a 2-sps sample, signed
localparam DBD_ESNO_W     = 16;    // dB, 1/256 units, signed
localparam DBD_SCALE_W    = 16;    // LLR scale, unsigned Q4.12
localparam DBD_L0_W       = 7;     // preamble length, 32 to 96
localparam DBD_WIN_W      = 5;     // search half-width in symbols
localparam DBD_UWSEL_W    = 2;
localparam DBD_NUW        = 4;
localparam DBD_UW_MAX     = 96;
localparam DBD_HDR_SYMS   = 32;
localparam DBD_SEG_SYMS   = 64;    // data symbols between pilot blocks
localparam DBD_PILOT_SYMS = 4;

// LLR BUFFER AND CODEWORDS
localparam DBD_Z          = 64;    // lifting size, also lanes and LLRs per word
localparam DBD_LLR_W      = 6;
localparam DBD_WORD_W     = DBD_Z * DBD_LLR_W;   // 384
localparam DBD_LLR_DEPTH  = 2048;
localparam DBD_LLR_AW     = 11;
localparam DBD_PAGE_WORDS = 24;
localparam DBD_NPAGE      = 85;
localparam DBD_PAGE_W     = 7;
localparam DBD_CW_WORD_W  = 7;     // word index inside a codeword, 0 to 95
localparam DBD_DESC_W     = 7;     // descriptor index
localparam DBD_NDESC      = 128;
localparam DBD_ITER_W     = 6;     // iteration count and cap
localparam DBD_DCLK_W     = 20;    // decoder clocks of one codeword
localparam DBD_QUOTA_W    = 7;
localparam DBD_QUANTUM_W  = 20;
localparam DBD_DEFICIT_W  = 22;    // signed

// CODE DIRECTORY ENTRY
localparam DBD_MTX_AW     = 12;    // matrix RAM, 4096 entries of 16 bits
localparam DBD_MTX_W      = 16;
localparam DBD_COLS_W     = 7;
localparam DBD_LAYERS_W   = 7;
localparam DBD_DIR_W      = 33;    // {kcols, cols, layers, base}
localparam DBD_DIR_BASE_LSB   = 0;
localparam DBD_DIR_LAYERS_LSB = 12;
localparam DBD_DIR_COLS_LSB   = 19;
localparam DBD_DIR_KCOLS_LSB  = 26;

// MATRIX RAM ENTRY
localparam DBD_MTX_SHIFT_LSB = 0;  // 6 bits
localparam DBD_MTX_COL_LSB   = 8;  // 7 bits
localparam DBD_MTX_EOL_BIT   = 15;

// MODCOD TABLE ENTRY (copied into the burst context at header pass)
localparam DBD_MOD_QPSK   = 2'd0;
localparam DBD_MOD_8PSK   = 2'd1;
localparam DBD_MOD_16APSK = 2'd2;
localparam DBD_MC_W          = 17;  // {valid, ring, code, mod}
localparam DBD_MC_MOD_LSB    = 0;   // 2 bits
localparam DBD_MC_CODE_LSB   = 2;   // 4 bits
localparam DBD_MC_RING_LSB   = 6;   // 8 bits, ring ratio Q3.5
localparam DBD_MC_LONG_BIT   = 14;  // N = 6144
localparam DBD_MC_VALID_BIT  = 16;

// PAYLOAD PLUS PILOTS, S + S/16
localparam DBD_PAY_QPSK_SHORT   = 816;
localparam DBD_PAY_QPSK_LONG    = 3264;
localparam DBD_PAY_8PSK_SHORT   = 544;
localparam DBD_PAY_8PSK_LONG    = 2176;
localparam DBD_PAY_16APSK_SHORT = 408;
localparam DBD_PAY_16APSK_LONG  = 1632;

// SYMBOL STREAM KINDS
localparam DBD_KIND_W     = 2;
localparam DBD_KIND_PRE   = 2'd0;
localparam DBD_KIND_HDR   = 2'd1;
localparam DBD_KIND_PAY   = 2'd2;
localparam DBD_KIND_END   = 2'd3;

// BURST END CODES (carried in the tag of an END marker)
localparam DBD_END_W      = 2;
localparam DBD_END_DONE   = 2'd0;  // last payload symbol sent
localparam DBD_END_ABORT  = 2'd1;  // overrun after admission
localparam DBD_END_REJECT = 2'd2;  // header error or mismatch
localparam DBD_END_DENY   = 2'd3;  // admission refused

// STATISTICS EVENTS
localparam DBD_EVT_W            = 4;
localparam DBD_EVT_WINDOW       = 4'd0;
localparam DBD_EVT_DETECT       = 4'd1;
localparam DBD_EVT_NO_DETECT    = 4'd2;
localparam DBD_EVT_PLAN_CONFLICT= 4'd3;
localparam DBD_EVT_CAR_DISABLED = 4'd4;
localparam DBD_EVT_OVERRUN      = 4'd5;
localparam DBD_EVT_HDR_ERROR    = 4'd6;
localparam DBD_EVT_HDR_MISMATCH = 4'd7;
localparam DBD_EVT_QUOTA        = 4'd8;
localparam DBD_EVT_FLUSHED      = 4'd9;
localparam DBD_EVT_BUS_ERROR    = 4'd10;
localparam DBD_EVT_RECORD       = 4'd11;
localparam DBD_EVT_CRC_FAIL     = 4'd12;
localparam DBD_NEVT             = 13;

// CONFIGURATION BUS
localparam DBD_CFG_AW     = 14;    // word address inside a unit region
localparam DBD_APB_AW     = 20;

// AXI
localparam DBD_AXI_AW     = 32;
localparam DBD_AXI_DW     = 64;
localparam DBD_AXI_IDW    = 3;
localparam DBD_REC_META_BYTES = 64;

// RAM READ LATENCY OF EVERY WRAPPER
localparam DBD_RAM_LAT    = 1;

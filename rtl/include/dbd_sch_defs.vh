// Scheduler widths, descriptor layout and states.

// DESCRIPTORS
// A layout run may set fewer descriptors from syn/config.mk. The descriptor width and the
// search width stay at full size, so the page search and the ports do not change.
`ifdef DBD_LAYOUT_NDESC
localparam SCH_NDESC      = `DBD_LAYOUT_NDESC;
`else
localparam SCH_NDESC      = DBD_NDESC;
`endif

// DESCRIPTOR ENTRIES
// The per-descriptor arrays and RAMs take the low SCH_DESC_IW bits of a descriptor number,
// every bit at full size. With a count that is not a power of two, a number past the count
// takes entry 0.
localparam SCH_DESC_IW    = (SCH_NDESC > 1) ? $clog2(SCH_NDESC) : 1;
localparam SCH_DESC_GUARD = (SCH_NDESC < (1 << SCH_DESC_IW));
localparam [DBD_DESC_W:0] SCH_DESC_COUNT = SCH_NDESC;

// PAGES AND PAGE TABLE
localparam SCH_LONG_PAGES = 4;     // pages of an N = 6144 codeword
localparam SCH_PIDX_W     = 2;     // position in a page list
localparam SCH_PWORD_W    = 5;     // word inside a page
localparam SCH_PT_AW      = SCH_DESC_IW + SCH_PIDX_W;
localparam SCH_PT_DEPTH   = SCH_NDESC * SCH_LONG_PAGES;
localparam SCH_USED_W     = DBD_PAGE_W;

// LOWEST-BIT SEARCH over pages, free descriptors and pending descriptors
localparam SCH_SEARCH_W   = DBD_DESC_W;
localparam SCH_SEARCH_N   = DBD_NDESC;

// DESCRIPTOR METADATA WORD, written at admission
localparam SCH_META_CAR_LSB    = 0;
localparam SCH_META_SLOT_LSB   = SCH_META_CAR_LSB + DBD_CAR_W;
localparam SCH_META_MODCOD_LSB = SCH_META_SLOT_LSB + DBD_SLOT_W;
localparam SCH_META_MC_LSB     = SCH_META_MODCOD_LSB + DBD_MODCOD_W;
localparam SCH_META_DIR_LSB    = SCH_META_MC_LSB + DBD_MC_W;
localparam SCH_META_TIMING_LSB = SCH_META_DIR_LSB + DBD_DIR_W;
localparam SCH_META_SFN_LSB    = SCH_META_TIMING_LSB + DBD_TIMING_W;
localparam SCH_META_SFTIME_LSB = SCH_META_SFN_LSB + DBD_SFN_W;
localparam SCH_META_FREQ_LSB   = SCH_META_SFTIME_LSB + DBD_TIME_W;
localparam SCH_META_W          = SCH_META_FREQ_LSB + DBD_FREQ_W;

// END REASONS OF A DESCRIPTOR
localparam SCH_REASON_W       = 2;
localparam SCH_REASON_RELEASE = 2'd0;  // record released by out, no event
localparam SCH_REASON_QUOTA   = 2'd1;
localparam SCH_REASON_OVERRUN = 2'd2;
localparam SCH_REASON_FLUSHED = 2'd3;

// ADMISSION STATES
localparam SCH_ADM_W     = 2;
localparam SCH_ADM_IDLE  = 2'd0;
localparam SCH_ADM_CHECK = 2'd1;
localparam SCH_ADM_ALLOC = 2'd2;

// FREE ENGINE STATES
localparam SCH_FREE_W     = 2;
localparam SCH_FREE_IDLE  = 2'd0;
localparam SCH_FREE_PAGES = 2'd1;
localparam SCH_FREE_END   = 2'd2;

// SCHEDULER STATES
localparam SCH_DRR_W    = 2;
localparam SCH_DRR_SCAN = 2'd0;
localparam SCH_DRR_DISP = 2'd1;
localparam SCH_DRR_BUSY = 2'd2;

// RECORD REQUEST STATES
localparam SCH_REC_W    = 2;
localparam SCH_REC_IDLE = 2'd0;
localparam SCH_REC_READ = 2'd1;
localparam SCH_REC_PAGE = 2'd2;
localparam SCH_REC_OFFER = 2'd3;

// Widths, fields and limits of the LDPC decoder.

// DATAPATH
// A layout run may set fewer lanes from syn/config.mk. The shift field and the LLR buffer word
// stay at full width, so only the lane rows, rotators, CRC and RAM widths shrink.
`ifdef DBD_LAYOUT_LDPC_LANES
localparam LDPC_LANES      = `DBD_LAYOUT_LDPC_LANES;
`else
localparam LDPC_LANES      = 64;    // check rows of a layer, one per lane
`endif
localparam LDPC_LANE_AW    = 6;
localparam LDPC_CH_W       = 6;     // channel LLR
localparam LDPC_POST_W     = 8;     // posterior
localparam LDPC_POST_MAX   = 127;
localparam LDPC_Q_W        = 9;     // posterior minus old message, never saturated
localparam LDPC_MAG_W      = 5;     // check message magnitude
localparam LDPC_MAG_MAX    = 31;
localparam LDPC_BETA_W     = 3;     // min-sum offset of a layer, 1 to 4
localparam LDPC_POST_ROW_W = LDPC_LANES * LDPC_POST_W;   // 512
localparam LDPC_Q_ROW_W    = LDPC_LANES * LDPC_Q_W;      // 576
localparam LDPC_LLR_ROW_W  = LDPC_LANES * LDPC_CH_W;     // 384, one LLR buffer word at full size

// CODE LIMITS
localparam LDPC_MAX_COLS   = 96;
localparam LDPC_COL_W      = 7;
localparam LDPC_SHIFT_W    = 6;
localparam LDPC_OFF_W      = 2;     // offset field of a matrix word, offset minus 1
localparam LDPC_MTX_OFF_LSB = 6;    // in the spare bits between shift and column
localparam LDPC_MAX_LAYERS = 64;
localparam LDPC_LAYER_AW   = 6;
localparam LDPC_MAX_DEG    = 32;    // edges in one layer
localparam LDPC_POS_W      = 5;
localparam LDPC_MAX_EDGES  = 1024;  // edges in one code
localparam LDPC_EDGE_AW    = 10;
localparam LDPC_PASS_W     = 7;     // pass number, 1 to cap + 1

// CHECK STORAGE PER LANE {parity, idx, min2, min1}, offset applied to both minima
localparam LDPC_CHK_LANE_W   = 16;
localparam LDPC_CHK_MIN1_LSB = 0;
localparam LDPC_CHK_MIN2_LSB = 5;
localparam LDPC_CHK_IDX_LSB  = 10;
localparam LDPC_CHK_PAR_BIT  = 15;
localparam LDPC_CHK_ROW_W    = LDPC_LANES * LDPC_CHK_LANE_W;   // 1024

// LANE CONTROL COPIES
localparam LDPC_CTRL_COPIES = LDPC_LANES / 4;    // one per group of four lanes
localparam LDPC_CTRL_GROUP  = LDPC_LANES / LDPC_CTRL_COPIES;

// LAYER FIFO ENTRY {edge, col, shift, Q}
localparam LDPC_FIFO_DEPTH     = 64;
localparam LDPC_FIFO_AW        = 6;
localparam LDPC_FIFO_SHIFT_LSB = LDPC_Q_ROW_W;
localparam LDPC_FIFO_COL_LSB   = LDPC_FIFO_SHIFT_LSB + LDPC_SHIFT_W;
localparam LDPC_FIFO_EDGE_LSB  = LDPC_FIFO_COL_LSB + LDPC_COL_W;
localparam LDPC_FIFO_W         = LDPC_FIFO_EDGE_LSB + LDPC_EDGE_AW;  // 599

// MATRIX PREFETCH
localparam LDPC_FETCH_DEPTH = 4;
localparam LDPC_FETCH_AW    = 2;

// CODE DIRECTORY REGISTERS
localparam LDPC_USE_W          = 8;     // in-use count
localparam LDPC_EDGES_W        = 13;
localparam LDPC_DIR_WORD_BASE  = 2'd0;
localparam LDPC_DIR_WORD_SHAPE = 2'd1;
localparam LDPC_DIR_WORD_EDGES = 2'd2;
localparam LDPC_DIR_WORD_USE   = 2'd3;
localparam LDPC_CFG_DIR_ADDR   = 14'h1000;   // word address of entry 0
localparam LDPC_SHAPE_COLS_LSB  = 8;
localparam LDPC_SHAPE_KCOLS_LSB = 16;

// WRITE-BACK AND CRC
localparam LDPC_WB_COLS     = 6;    // information columns per LLR buffer word
localparam LDPC_WB_ROW_W    = LDPC_WB_COLS * LDPC_LANES;   // 384
localparam LDPC_CRC_W       = 16;
localparam LDPC_CRC_POLY    = 16'h1021;
localparam LDPC_CRC_INIT    = 16'hFFFF;

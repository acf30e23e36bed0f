// Output unit widths, register offsets, record layout and states.

// ARRAY INDEX WIDTHS
// These equal the field widths at full size. At a reduced layout size the per-VNO and
// per-carrier arrays are indexed by the low bits of the field, a number from outside past the
// count takes entry 0 and reads as zero, and the VNO round robins wrap at the count.
localparam OUT_VNO_IW         = (DBD_NVNO > 1) ? $clog2(DBD_NVNO) : 1;
localparam OUT_CAR_IW         = (DBD_NCAR > 1) ? $clog2(DBD_NCAR) : 1;
localparam OUT_VNO_FEW        = (DBD_NVNO < (1 << DBD_VNO_W));  // reduced size only
localparam OUT_CAR_FEW        = (DBD_NCAR < (1 << DBD_CAR_W));
localparam [DBD_VNO_W:0] OUT_VNO_COUNT = DBD_NVNO;
localparam [DBD_CAR_W:0] OUT_CAR_COUNT = DBD_NCAR;
localparam [DBD_VNO_W-1:0] OUT_VNO_LAST = OUT_VNO_COUNT[DBD_VNO_W-1:0] - 1'b1;

// APB REGIONS AND REGION 0 OFFSETS
localparam OUT_REGION_W       = 4;
localparam OUT_REGION_REGS    = 4'd0;
localparam OUT_REGION_MF      = 4'd1;
localparam OUT_REGION_BTP     = 4'd2;
localparam OUT_REGION_DET     = 4'd3;
localparam OUT_REGION_HDR     = 4'd4;
localparam OUT_REGION_LDPC    = 4'd5;
localparam OUT_OFS_W          = 16;
localparam OUT_REG_ID         = 16'h0000;
localparam OUT_REG_CTRL       = 16'h0004;
localparam OUT_REG_STATUS     = 16'h0008;
localparam OUT_REG_DET_ETA    = 16'h000C;
localparam OUT_REG_HDR_DMAX   = 16'h0010;
localparam OUT_REG_MF_OVF     = 16'h0014;
localparam OUT_REG_IRQ        = 16'h0018;
localparam OUT_CAR_BASE       = 16'h0100;  // plus 0x20 per carrier
localparam OUT_VNO_BASE       = 16'h0400;  // plus 0x40 per VNO
localparam OUT_STAT_BASE      = 16'h0800;  // plus 0x40 per VNO
localparam OUT_ID_VALUE       = 32'h4442_4D01;

// CARRIER REGISTER WORDS (offset / 4)
localparam OUT_CAR_CTRL       = 3'd0;
localparam OUT_CAR_NCO        = 3'd1;
localparam OUT_CAR_MFSTEP     = 3'd2;
localparam OUT_CAR_CPS        = 3'd3;
localparam OUT_CAR_DUEOFS     = 3'd4;
localparam OUT_CAR_REGION     = 3'd5;
localparam OUT_CAR_OVF_COUNT  = 3'd6;
localparam OUT_CAR_FDELAY     = 3'd7;

// VNO REGISTER WORDS (offset / 4)
localparam OUT_VNO_CTRL       = 4'd0;
localparam OUT_VNO_STATUS     = 4'd1;
localparam OUT_VNO_IRQ_MASK   = 4'd2;
localparam OUT_VNO_QUOTA      = 4'd3;
localparam OUT_VNO_QUANTUM    = 4'd4;
localparam OUT_VNO_ICAP       = 4'd5;
localparam OUT_RING_BASE      = 4'd6;
localparam OUT_RING_CFG       = 4'd7;
localparam OUT_RING_PROD      = 4'd8;
localparam OUT_RING_CONS      = 4'd9;
localparam OUT_VNO_PAGES      = 4'd10;

// VNO STATUS BITS
localparam OUT_ST_RECORD      = 0;
localparam OUT_ST_BUS_ERROR   = 1;
localparam OUT_ST_DROP        = 2;
localparam OUT_ST_W           = 3;

// COUNTERS
localparam OUT_NCNT           = 16;
localparam OUT_CNT_IDX_W      = 4;
localparam OUT_CNT_W          = 32;
localparam OUT_CNT_CLOCKS     = 13;
localparam OUT_CNT_ITERS      = 14;
localparam OUT_CNT_OOO        = 15;
localparam OUT_OVF_W          = 16;
localparam OUT_FDELAY_W       = 8;     // carrier filter delay in 2-sps samples

// APB STATES AND TABLE TIMEOUT
localparam OUT_APB_W          = 2;
localparam OUT_APB_IDLE       = 2'd0;
localparam OUT_APB_WAIT       = 2'd1;
localparam OUT_APB_RESP       = 2'd2;
localparam OUT_TIMEOUT        = 64;
localparam OUT_TIMEOUT_W      = 7;

// RINGS
localparam OUT_IDX_W          = 16;    // producer and consumer index
localparam OUT_LOG2_W         = 4;
localparam OUT_STRIDE_W       = 8;
localparam OUT_RCOUNT_W       = 8;     // reservations or accepted records, at most 128
localparam OUT_SLOTS          = 2;     // records started per VNO

// RECORD STORE WORD
localparam OUT_RM_VNO_LSB     = 0;
localparam OUT_RM_CAR_LSB     = OUT_RM_VNO_LSB + DBD_VNO_W;
localparam OUT_RM_SFN_LSB     = OUT_RM_CAR_LSB + DBD_CAR_W;
localparam OUT_RM_SLOT_LSB    = OUT_RM_SFN_LSB + DBD_SFN_W;
localparam OUT_RM_MODCOD_LSB  = OUT_RM_SLOT_LSB + DBD_SLOT_W;
localparam OUT_RM_MOD_LSB     = OUT_RM_MODCOD_LSB + DBD_MODCOD_W;
localparam OUT_RM_CODE_LSB    = OUT_RM_MOD_LSB + 2;
localparam OUT_RM_LONG_BIT    = OUT_RM_CODE_LSB + DBD_CODE_W;
localparam OUT_RM_SFTIME_LSB  = OUT_RM_LONG_BIT + 1;
localparam OUT_RM_ESNO_LSB    = OUT_RM_SFTIME_LSB + DBD_TIME_W;
localparam OUT_RM_TIMING_LSB  = OUT_RM_ESNO_LSB + DBD_ESNO_W;
localparam OUT_RM_FREQ_LSB    = OUT_RM_TIMING_LSB + DBD_TIMING_W;
localparam OUT_RM_ITERS_LSB   = OUT_RM_FREQ_LSB + DBD_FREQ_W;
localparam OUT_RM_SYND_BIT    = OUT_RM_ITERS_LSB + DBD_ITER_W;
localparam OUT_RM_CRC_BIT     = OUT_RM_SYND_BIT + 1;
localparam OUT_RM_CLOCKS_LSB  = OUT_RM_CRC_BIT + 1;
localparam OUT_RM_BYTES_LSB   = OUT_RM_CLOCKS_LSB + DBD_DCLK_W;
localparam OUT_RM_PAGE_LSB    = OUT_RM_BYTES_LSB + 16;
localparam OUT_RM_W           = OUT_RM_PAGE_LSB + DBD_PAGE_W;

// BURSTS
localparam OUT_BEAT_W         = 7;     // beat index inside a record, at most 88
localparam OUT_META_BEATS     = 8;
localparam OUT_BURST_MAX      = 16;
localparam OUT_LEN_W          = 5;     // 1 to 16
localparam OUT_SUB_BEATS      = 6;     // beats in one LLR buffer word
localparam OUT_SUB_W          = 3;
localparam OUT_BWORD_W        = 4;     // payload word of the first page, at most 13
localparam OUT_NBURST_W       = 4;     // bursts of one record awaiting responses
localparam OUT_WFIFO_DEPTH    = 32;
localparam OUT_WFIFO_AW       = 5;
localparam OUT_AWQ_DEPTH      = 4;
localparam OUT_AWQ_AW         = 2;

// BUILDER STATES
localparam OUT_BLD_W          = 3;
localparam OUT_BLD_IDLE       = 3'd0;
localparam OUT_BLD_START1     = 3'd1;
localparam OUT_BLD_START2     = 3'd2;
localparam OUT_BLD_START3     = 3'd3;
localparam OUT_BLD_SETUP      = 3'd4;
localparam OUT_BLD_BEATS      = 3'd5;
localparam OUT_BLD_ADDR       = 3'd6;

// PAYLOAD WORD FETCH
localparam OUT_WORDQ_DEPTH    = 2;     // LLR buffer words held or in flight
localparam OUT_WORDQ_AW       = 1;
localparam OUT_NEED_W         = 5;     // payload beats of a burst from its first word, at most 21

// AXI FIXED FIELDS
localparam OUT_AXI_SIZE       = 3'd3;
localparam OUT_AXI_INCR       = 2'b01;
localparam OUT_AXI_CACHE      = 4'b0010;

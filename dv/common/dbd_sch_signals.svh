// ADMISSION
logic hdr_adm_valid;
logic sch_adm_ready;
logic [DBD_CAR_W-1:0] hdr_adm_car;
logic [DBD_VNO_W-1:0] hdr_adm_vno;
logic [DBD_SLOT_W-1:0] hdr_adm_slot;
logic [DBD_MODCOD_W-1:0] hdr_adm_modcod;
logic [DBD_MC_W-1:0] hdr_adm_mc;
logic [DBD_DIR_W-1:0] hdr_adm_dir;
logic [DBD_TIMING_W-1:0] hdr_adm_timing;
logic [DBD_SFN_W-1:0] hdr_adm_sfn;
logic [DBD_TIME_W-1:0] hdr_adm_sftime;
logic [DBD_FREQ_W-1:0] hdr_adm_freq;
logic sch_adm_valid;
logic [DBD_CAR_W-1:0] sch_adm_car;
logic sch_adm_grant;
logic [DBD_DESC_W-1:0] sch_adm_desc;

// DEMAPPER
logic dmp_wr_req;
logic sch_dmp_gnt;
logic [DBD_DESC_W-1:0] dmp_wr_desc;
logic [DBD_CW_WORD_W-1:0] dmp_wr_word;
logic [DBD_WORD_W-1:0] dmp_wr_data;
logic dmp_end_valid;
logic [DBD_DESC_W-1:0] dmp_end_desc;
logic [DBD_END_W-1:0] dmp_end_code;
logic [DBD_ESNO_W-1:0] dmp_end_esno;

// DECODER
logic ldpc_rd_req;
logic sch_ldpc_rgnt;
logic [DBD_CW_WORD_W-1:0] ldpc_rd_word;
logic sch_ldpc_rvalid;
logic [DBD_WORD_W-1:0] sch_ldpc_rdata;
logic ldpc_wr_req;
logic sch_ldpc_wgnt;
logic [DBD_CW_WORD_W-1:0] ldpc_wr_word;
logic [DBD_WORD_W-1:0] ldpc_wr_data;
logic sch_dec_valid;
logic ldpc_dec_ready;
logic [DBD_DESC_W-1:0] sch_dec_desc;
logic [DBD_DIR_W-1:0] sch_dec_dir;
logic [DBD_ITER_W-1:0] sch_dec_icap;
logic ldpc_done_valid;
logic [DBD_DESC_W-1:0] ldpc_done_desc;
logic [DBD_ITER_W-1:0] ldpc_done_iters;
logic [DBD_DCLK_W-1:0] ldpc_done_clocks;
logic ldpc_done_synd_ok;
logic ldpc_done_crc_ok;
logic sch_code_rel_valid;
logic [DBD_CODE_W-1:0] sch_code_rel_id;

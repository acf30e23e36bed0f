`verilator_config
// Waivers of make lint for Verilator, each under its reason.

// INCLUDE FILES
// Every module includes the shared localparam files and uses few of their constants.
// Without -match, Verilator 5.052 applies a -file waiver to the first inclusion of the file only.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// COMMON
// The synchronizer's last stage is the asynchronous reset of the block, which is its purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/common/dbd_rst_sync.v"
// Bits above WIDTH in the last macro slice are padding and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dbd_ram_sp.v" -match "*'rdata_pad'*"
// Bits above WIDTH in the last macro slice of the two-port wrapper are padding and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dbd_ram_1r1w.v" -match "*'macro_rdata_pad'*"
// The read word of the two-port macro branch has the same padding above WIDTH.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dbd_ram_1r1w.v" -match "*'read_word_pad'*"

// TOP LEVEL
// The preamble phase estimate is applied inside the lre derotator, and no later unit needs it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dbd_top.v" -match "*'lre_est_phase'*"

// BTP
// A window is issued whatever the state of its carrier, and det drops it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/btp/dbd_btp.v" -match "*'cfg_car_en'*"
// The due time keeps the integer clocks, so the fraction bits of the sum are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/btp/dbd_btp_due.v" -match "*'sum_total'*"

// TRK
// The tracker measures every decided header, so the header pass flag is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk.v" -match "*'hdr_res_pass'*"
// The unit queue fills are read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk.v" -match "*'unit_count'*"
// The header result queue fills are read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk.v" -match "*'result_count'*"
// The CORDIC magnitude never reaches the two guard bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_cordic.v" -match "*'final_x'*"
// The magnitude sum without CORDIC gain keeps the rounded quotient bits of the product.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'mc_rounded'*"
// The Es/N0 in dB keeps the rounded quotient bits of the product.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'esno_rounded'*"
// The derotated I keeps the rounded quotient bits of the product sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'sum_i'*"
// The derotated Q keeps the rounded quotient bits of the product sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'sum_q'*"
// The header block power keeps bits 48:5 of the squared magnitude, which never reaches bit 49.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'hdr_square_bits'*"
// The energy term keeps the rounded quotient bits of the product, which never reaches bit 52.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'tk_rounded'*"
// The pilot block power is the squared magnitude over 4, so the two lowest bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rd_burst.v" -match "*'pilot_square'*"
// Bit 6 of the normalized preamble count is the leading one, which the table index leaves out.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rd_req.v" -match "*'pre_norm'*"
// The preamble block power never reaches bit 44, the width of the power sums.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rd_req.v" -match "*'pre_shifted'*"
// The exponent table index drops the four lowest bits of the gain logarithm.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'gain_log10'*"
// The scale keeps bits 30:15 of the shifted mantissa.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'scale_wide'*"
// Only the seven bits below the leading one index the logarithm table.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_lg.v" -match "*'aligned'*"
// The header symbol energy keeps bits 31:8, and the carry bit is never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rd_hdr.v" -match "*'square_sum'*"
// The stream symbol energy keeps bits 31:8, and the carry bit is never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_wr.v" -match "*'square_sum'*"
// The interpolated phase keeps bits 31:16 of the product, modulo one cycle.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'step_product'*"
// The sine table takes the ten top bits of the rounded phase.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'phase_rounded'*"
// Bit 0 of the rounded I is the dropped half.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'bumped_i'*"
// Bit 0 of the rounded Q is the dropped half.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'bumped_q'*"

// DMP
// The full-queue flags are read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp_stage.v" -match "*'end_pending'*"
// The projection keeps the rounded middle bits of the sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp_proj.v" -match "*'proj_sum'*"
// The fixed shift drops the low bits of the metric difference.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp_demap.v" -match "*'diff'*"
// The rounding bits below the LLR step are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp_demap.v" -match "*'rounded'*"

// DDC
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ddc/dbd_ddc_hb.v" -match "*'round_i'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ddc/dbd_ddc_hb.v" -match "*'round_q'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ddc/dbd_ddc_hb.v" -match "*'out_round_i'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ddc/dbd_ddc_hb.v" -match "*'out_round_q'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ddc/dbd_ddc_mixer.v" -match "*'round_i'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ddc/dbd_ddc_mixer.v" -match "*'round_q'*"

// MF
// d1 and d3 need 17 and 19 bits and are formed at the width of d2.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_farrow.v" -match "*'d1_next'*"
// d1 and d3 need 17 and 19 bits and are formed at the width of d2.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_farrow.v" -match "*'d3_next'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_farrow.v" -match "*'round3'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_farrow.v" -match "*'round2'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_farrow.v" -match "*'round1'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_farrow.v" -match "*'twice_y'*"
// Only the entry bits of a write are stored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_calendar.v" -match "*'cfg_wdata'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_rrc.v" -match "*'round_i'*"
// The fraction bits below the result are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mf/dbd_mf_rrc.v" -match "*'round_q'*"

// LRE
// Rounding bits below the result are dropped after the add.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lre/dbd_lre_ctrl.v" -match "*'freq_rounded'*"
// Rounding bits below the result are dropped after the add.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lre/dbd_lre_ctrl.v" -match "*'phase_rounded'*"
// The normalized value has at most 22 significant bits, so the top bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lre/dbd_lre_cordic.v" -match "*'norm_x'*"
// The normalized value has at most 22 significant bits, so the top bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lre/dbd_lre_cordic.v" -match "*'norm_y'*"

// LDPC
// The widest field of the region ends at bit 22.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/dbd_ldpc_cfg.v" -match "*'cfg_wdata'*"
// Only the code field of the MODCOD copy is used here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/dbd_ldpc_cfg.v" -match "*'hdr_adm_mc'*"
// Only the code field of the MODCOD copy is used here.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/dbd_ldpc_cfg.v" -match "*'hdr_code_pend'*"
// The old message's parity is not needed, because the edge sign RAM holds each old sign.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/dbd_ldpc_lane.v" -match "*'lane_old_msg'*"
// Observed by the bound checker and the testbench.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/dbd_ldpc.v" -match "*'raw_stall'*"

// DET
// The scaling shift drops the low bits of the error sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_gardner.v" -match "*'err_sum'*"
// The remainder stays below the divisor, so its top bit is always clear.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_div.v" -match "*'remainder'*"
// The carrier numbers of the two read requests are observed by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det.v" -match "*'fill_car'*"
// The carrier numbers of the two read requests are observed by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det.v" -match "*'acq_car'*"
// The queue levels and the interpolator valid are observed by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det.v" -match "*'queue_count'*"
// The queue levels and the interpolator valid are observed by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det.v" -match "*'y_valid'*"
// The rounding shift drops the fraction bits of the sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_interp.v" -match "*'round_sat'*"
// The rounding shift drops the fraction bits of the sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_interp.v" -match "*'acc'*"
// The rounding shift drops the fraction bits of the sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_interp.v" -match "*'shifted'*"
// The bits below the shift are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_taps.v" -match "*'sum_re'*"
// The bits below the shift are dropped by the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_taps.v" -match "*'sum_im'*"
// The sum of two squares is below 2^50, so the carry out of bit 49 is always zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_metric.v" -match "*'g_hi'*"
// eta P is below 2^66 and the threshold keeps bits 65:16, so the low part and the top carry are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_metric.v" -match "*'t_lo'*"
// eta P is below 2^66 and the threshold keeps bits 65:16, so the low part and the top carry are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_metric.v" -match "*'t_mid'*"
// eta P is below 2^66 and the threshold keeps bits 65:16, so the low part and the top carry are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_metric.v" -match "*'t_hi'*"
// eta P is below 2^66 and the threshold keeps bits 65:16, so the low part and the top carry are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_metric.v" -match "*'eta_p'*"
// An available word lies at most rsize words back, so its offset is below 2048 and the carry bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_buf.v" -match "*'fill_back'*"
// An available word lies at most rsize words back, so its offset is below 2048 and the carry bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_buf.v" -match "*'fill_ofs'*"
// An available word lies at most rsize words back, so its offset is below 2048 and the carry bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_buf.v" -match "*'acq_back'*"
// An available word lies at most rsize words back, so its offset is below 2048 and the carry bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_buf.v" -match "*'acq_ofs'*"
// The span keeps every hypothesis offset within 10 bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_acq.v" -match "*'feed_tau'*"
// a + c is below 2^51, so the top bit of the high half is always clear.
lint_off -rule UNUSEDSIGNAL -file "*rtl/det/dbd_det_peak.v" -match "*'sum_hi'*"

// SCH
// The offset is below 24, so its upper bits are always zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch/dbd_sch_port.v" -match "*'grant_offset_full'*"
// A grant only starts with free_count >= need, so a free page always exists when one is taken.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sch/dbd_sch_adm.v" -match "*'page_any_next'*"

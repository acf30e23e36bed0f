rtl/ddc/dbd_ddc_sine_rom.v
rtl/ddc/dbd_ddc_mixer.v
rtl/ddc/dbd_ddc_hb.v
rtl/ddc/dbd_ddc.v
rtl/common/dbd_ram_1r1w.v
rtl/common/dbd_mult.v
rtl/mf/dbd_mf_rrc_rom.v
rtl/mf/dbd_mf_fifo.v
rtl/mf/dbd_mf_calendar.v
rtl/mf/dbd_mf_farrow.v
rtl/mf/dbd_mf_rrc.v
rtl/mf/dbd_mf_ctl.v
rtl/mf/dbd_mf.v
rtl/common/dbd_ram_sp.v
rtl/btp/dbd_btp_due.v
rtl/btp/dbd_btp_scan.v
rtl/btp/dbd_btp.v
rtl/det/dbd_det_buf.v
rtl/det/dbd_det_winq.v
rtl/det/dbd_det_taps.v
rtl/det/dbd_det_metric.v
rtl/det/dbd_det_corr.v
rtl/det/dbd_det_div.v
rtl/det/dbd_det_frac_rom.v
rtl/det/dbd_det_peak.v
rtl/det/dbd_det_acq.v
rtl/det/dbd_det_samp.v
rtl/det/dbd_det_interp_rom.v
rtl/det/dbd_det_interp.v
rtl/det/dbd_det_gardner.v
rtl/det/dbd_det_ctx.v
rtl/det/dbd_det_sym.v
rtl/det/dbd_det_regs.v
rtl/det/dbd_det.v
rtl/lre/dbd_lre_sincos_rom.v
rtl/lre/dbd_lre_weight_rom.v
rtl/lre/dbd_lre_freq_rom.v
rtl/lre/dbd_lre_atan_rom.v
rtl/lre/dbd_lre_conj_mult.v
rtl/lre/dbd_lre_sincos.v
rtl/lre/dbd_lre_norm.v
rtl/lre/dbd_lre_cordic.v
rtl/lre/dbd_lre_lane.v
rtl/lre/dbd_lre_corr.v
rtl/lre/dbd_lre_weigh.v
rtl/lre/dbd_lre_phase.v
rtl/lre/dbd_lre_ctrl.v
rtl/lre/dbd_lre_engine.v
rtl/lre/dbd_lre_queue.v
rtl/lre/dbd_lre_buf.v
rtl/lre/dbd_lre_derot.v
rtl/lre/dbd_lre.v
rtl/hdr/dbd_hdr_fht.v
rtl/hdr/dbd_hdr_table.v
rtl/hdr/dbd_hdr_admq.v
rtl/hdr/dbd_hdr.v
rtl/trk/dbd_trk_lg_rom.v
rtl/trk/dbd_trk_ex_rom.v
rtl/trk/dbd_trk_qs_rom.v
rtl/trk/dbd_trk_weight_rom.v
rtl/trk/dbd_trk_recip_rom.v
rtl/trk/dbd_trk_cordic.v
rtl/trk/dbd_trk_lg.v
rtl/trk/dbd_trk_wr.v
rtl/trk/dbd_trk_rd_sched.v
rtl/trk/dbd_trk_rd_burst.v
rtl/trk/dbd_trk_rd_hdr.v
rtl/trk/dbd_trk_rd_req.v
rtl/trk/dbd_trk_rd.v
rtl/trk/dbd_trk_est.v
rtl/trk/dbd_trk_rot.v
rtl/trk/dbd_trk_store.v
rtl/trk/dbd_trk.v
rtl/dmp/dbd_dmp_ring_rom.v
rtl/dmp/dbd_dmp_proj.v
rtl/dmp/dbd_dmp_metric.v
rtl/dmp/dbd_dmp_demap.v
rtl/dmp/dbd_dmp_stage.v
rtl/dmp/dbd_dmp.v
rtl/sch/dbd_sch_port.v
rtl/sch/dbd_sch_adm.v
rtl/sch/dbd_sch_fifo.v
rtl/sch/dbd_sch_drr.v
rtl/sch/dbd_sch.v
rtl/ldpc/dbd_ldpc_rotate.v
rtl/ldpc/dbd_ldpc_lane.v
rtl/ldpc/dbd_ldpc_core.v
rtl/ldpc/dbd_ldpc_synd.v
rtl/ldpc/dbd_ldpc_issue.v
rtl/ldpc/dbd_ldpc_fetch.v
rtl/ldpc/dbd_ldpc_cfg.v
rtl/ldpc/dbd_ldpc_ctrl.v
rtl/ldpc/dbd_ldpc.v
rtl/out/dbd_out_apb.v
rtl/out/dbd_out_regs.v
rtl/out/dbd_out_stats.v
rtl/out/dbd_out_ring.v
rtl/out/dbd_out_rec.v
rtl/out/dbd_out_track.v
rtl/out/dbd_out_axi.v
rtl/out/dbd_out.v
rtl/common/dbd_rst_sync.v
rtl/dbd_top.v

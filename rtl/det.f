rtl/common/dbd_ram_sp.v
rtl/common/dbd_ram_1r1w.v
rtl/common/dbd_mult.v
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

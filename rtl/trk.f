rtl/common/dbd_ram_1r1w.v
rtl/trk/dbd_trk_lg_rom.v
rtl/trk/dbd_trk_ex_rom.v
rtl/trk/dbd_trk_qs_rom.v
rtl/trk/dbd_trk_weight_rom.v
rtl/trk/dbd_trk_recip_rom.v
rtl/common/dbd_mult.v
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

rtl/common/dbd_ram_1r1w.v
rtl/common/dbd_mult.v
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

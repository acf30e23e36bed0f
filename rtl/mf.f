rtl/common/dbd_ram_1r1w.v
rtl/mf/dbd_mf_rrc_rom.v
rtl/common/dbd_mult.v
rtl/mf/dbd_mf_fifo.v
rtl/mf/dbd_mf_calendar.v
rtl/mf/dbd_mf_farrow.v
rtl/mf/dbd_mf_rrc.v
rtl/mf/dbd_mf_ctl.v
rtl/mf/dbd_mf.v

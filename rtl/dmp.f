rtl/dmp/dbd_dmp_ring_rom.v
rtl/common/dbd_mult.v
rtl/dmp/dbd_dmp_proj.v
rtl/dmp/dbd_dmp_metric.v
rtl/dmp/dbd_dmp_demap.v
rtl/dmp/dbd_dmp_stage.v
rtl/dmp/dbd_dmp.v

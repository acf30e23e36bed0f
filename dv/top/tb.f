dv/common/dbd_vector_pkg.sv
dv/common/dbd_adc_bfm.sv
dv/common/dbd_timer_bfm.sv
dv/common/dbd_apb_bfm.sv
dv/top/dbd_axi_mem.sv
dv/top/dbd_bus_monitor.sv
dv/top/dbd_port_log.sv
dv/checkers/dbd_top_sva.sv
dv/checkers/dbd_top_cover.sv
dv/checkers/dbd_ddc_sva.sv
dv/checkers/dbd_mf_sva.sv
dv/checkers/dbd_btp_sva.sv
dv/checkers/dbd_det_sva.sv
dv/checkers/dbd_lre_sva.sv
dv/checkers/dbd_hdr_sva.sv
dv/checkers/dbd_trk_sva.sv
dv/checkers/dbd_dmp_sva.sv
dv/checkers/dbd_sch_sva.sv
dv/checkers/dbd_sch_release_sva.sv
dv/checkers/dbd_sch_leave_sva.sv
dv/checkers/dbd_ldpc_sva.sv
dv/checkers/dbd_out_sva.sv
dv/checkers/dbd_out_release_sva.sv
dv/top/tb_top.sv

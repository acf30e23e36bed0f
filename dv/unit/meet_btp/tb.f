dv/checkers/dbd_btp_sva.sv
dv/unit/meet_btp/tb_meet_btp.sv

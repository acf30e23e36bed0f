dv/checkers/dbd_hdr_sva.sv
dv/unit/meet_hdr/tb_meet_hdr.sv

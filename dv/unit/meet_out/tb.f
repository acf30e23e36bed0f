dv/checkers/dbd_out_sva.sv
dv/checkers/dbd_out_formal_sva.sv
dv/checkers/dbd_out_probe.sv
dv/unit/meet_out/tb_meet_out.sv

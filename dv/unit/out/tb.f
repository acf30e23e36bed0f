dv/checkers/dbd_out_sva.sv
dv/checkers/dbd_out_formal_sva.sv
dv/checkers/dbd_out_release_sva.sv
dv/unit/out/tb_out.sv

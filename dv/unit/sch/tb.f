dv/checkers/dbd_sch_sva.sv
dv/checkers/dbd_sch_formal_sva.sv
dv/checkers/dbd_sch_release_sva.sv
dv/checkers/dbd_sch_leave_sva.sv
dv/unit/sch/tb_sch.sv

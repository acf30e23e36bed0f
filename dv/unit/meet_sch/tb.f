dv/checkers/dbd_sch_sva.sv
dv/checkers/dbd_sch_formal_sva.sv
dv/unit/meet_sch/tb_meet_sch.sv

dv/checkers/dbd_det_sva.sv
dv/unit/meet_det/tb_meet_det.sv

dv/checkers/dbd_ldpc_sva.sv
dv/checkers/dbd_ldpc_probe.sv
dv/unit/meet_ldpc/tb_meet_ldpc.sv

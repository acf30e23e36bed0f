dv/checkers/dbd_ldpc_sva.sv
dv/checkers/dbd_ldpc_probe.sv
dv/unit/ldpc/tb_ldpc.sv

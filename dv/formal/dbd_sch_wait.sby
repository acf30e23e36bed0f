[tasks]
wait
wait_reach

[options]
timeout 1800
wait: mode prove
wait: depth 36
wait_reach: mode bmc
wait_reach: depth 36
wait_reach: expect fail

[engines]
wait: smtbmc yices
wait_reach: abc bmc3

[script]
exec -expect-return 0 -- sh small_defs.sh 2 1 6 8 full/dbd_defs.vh
wait: read_slang -D FORMAL -I small -I . dbd_ram_1r1w.v dbd_sch_drr.v dbd_sch_wait.sv --top dbd_sch_wait
wait_reach: read_slang -D FORMAL -D REACH -I small -I . dbd_ram_1r1w.v dbd_sch_drr.v dbd_sch_wait.sv --top dbd_sch_wait
prep -top dbd_sch_wait
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
full/dbd_defs.vh rtl/include/dbd_defs.vh
dv/formal/small_defs.sh
rtl/include/dbd_sch_defs.vh
rtl/common/dbd_ram_1r1w.v
rtl/sch/dbd_sch_drr.v
dv/formal/dbd_sch_wait.sv

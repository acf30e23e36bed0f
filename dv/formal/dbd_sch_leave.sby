[tasks]
leave
leave_reach

[options]
timeout 1800
leave: mode prove
leave: depth 2
leave_reach: mode bmc
leave_reach: depth 17
leave_reach: expect fail

[engines]
leave: smtbmc bitwuzla
leave_reach: abc bmc3

[script]
exec -expect-return 0 -- sh small_defs.sh 2 1 6 8 full/dbd_defs.vh
leave: read_slang -D FORMAL -I small -I . dbd_ram_1r1w.v dbd_ram_sp.v dbd_sch_port.v dbd_sch_adm.v dbd_sch_leave.sv --top dbd_sch_leave
leave_reach: read_slang -D FORMAL -D REACH -I small -I . dbd_ram_1r1w.v dbd_ram_sp.v dbd_sch_port.v dbd_sch_adm.v dbd_sch_leave.sv --top dbd_sch_leave
prep -top dbd_sch_leave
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
rtl/common/dbd_ram_sp.v
rtl/sch/dbd_sch_port.v
rtl/sch/dbd_sch_adm.v
dv/formal/dbd_sch_leave.sv

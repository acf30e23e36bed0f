[tasks]
order
order_reach

[options]
timeout 1800
order: mode prove
order: depth 4
order_reach: mode bmc
order_reach: depth 34
order_reach: expect fail

[engines]
order: smtbmc yices
order_reach: abc bmc3

[script]
exec -expect-return 0 -- sh small_defs.sh 2 1 6 8 full/dbd_defs.vh
order: read_slang -D FORMAL -I small -I . dbd_ram_1r1w.v dbd_sch_fifo.v dbd_sch_drr.v dbd_sch_order.sv --top dbd_sch_order
order_reach: read_slang -D FORMAL -D REACH -I small -I . dbd_ram_1r1w.v dbd_sch_fifo.v dbd_sch_drr.v dbd_sch_order.sv --top dbd_sch_order
prep -top dbd_sch_order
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
rtl/sch/dbd_sch_fifo.v
rtl/sch/dbd_sch_drr.v
dv/formal/dbd_sch_order.sv

[tasks]
records
reach

[options]
timeout 1800
records: mode bmc
records: depth 20
reach: mode cover
reach: depth 24

[engines]
records: abc bmc3
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . dbd_ram_1r1w.v dbd_out_apb.v dbd_out_regs_free.v dbd_out_stats.v dbd_out_ring.v dbd_out_rec.v dbd_out_track.v dbd_out_axi.v dbd_out.v dbd_out_formal.sv --top dbd_out_formal
# The outputs of the free register stand-in are undriven. They are made free before prep, whose
# check would otherwise report each of them.
setundef -undriven -anyseq
prep -top dbd_out_formal
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/dbd_defs.vh
rtl/include/dbd_out_defs.vh
rtl/common/dbd_ram_1r1w.v
rtl/out/dbd_out_apb.v
dv/formal/dbd_out_regs_free.v
rtl/out/dbd_out_stats.v
rtl/out/dbd_out_ring.v
rtl/out/dbd_out_rec.v
rtl/out/dbd_out_track.v
rtl/out/dbd_out_axi.v
rtl/out/dbd_out.v
dv/formal/dbd_out_formal.sv

[tasks]
release
release_reach

[options]
timeout 1800
release: mode bmc
release: depth 28
release_reach: mode bmc
release_reach: depth 28
release_reach: expect fail

[engines]
abc bmc3

[script]
exec -expect-return 0 -- sh small_defs.sh 2 1 6 8 full/dbd_defs.vh
release: read_slang -D FORMAL -I small -I . dbd_ram_1r1w.v dbd_out_apb.v dbd_out_regs_free.v dbd_out_stats.v dbd_out_ring.v dbd_out_rec.v dbd_out_track.v dbd_out_axi.v dbd_out.v dbd_out_release.sv --top dbd_out_release
release_reach: read_slang -D FORMAL -D REACH -I small -I . dbd_ram_1r1w.v dbd_out_apb.v dbd_out_regs_free.v dbd_out_stats.v dbd_out_ring.v dbd_out_rec.v dbd_out_track.v dbd_out_axi.v dbd_out.v dbd_out_release.sv --top dbd_out_release
prep -top dbd_out_release
setundef -undriven -anyseq
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
full/dbd_defs.vh rtl/include/dbd_defs.vh
dv/formal/small_defs.sh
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
dv/formal/dbd_out_release.sv

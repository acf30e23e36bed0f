# The loop writes tau_pipe[STAGES], one past the array, which the language drops, so the reset
# block is unchanged. Arrays are kept as flops, because memory inference of the delay line
# stalls Yosys. eqy's partitioning of the whole correlator takes over 20 minutes, so the
# whole-module proof is the equiv_make, equiv_struct, equiv_simple and equiv_induct run in
# the gate script, which fails the read unless every output and flop is proved equal. eqy
# then compares the cone of out_tau, the only output the mutated loop can reach.

[gold]
read_slang -Irtl/include --no-implicit-memories rtl/common/dbd_mult.v rtl/det/dbd_det_taps.v rtl/det/dbd_det_metric.v rtl/det/dbd_det_corr.v --top dbd_det_corr
hierarchy -top dbd_det_corr
proc -norom
flatten
opt_clean
select -set tau o:out_tau %ci*
select -set rest * @tau %d
delete @rest
opt_clean

[gate]
exec -expect-return 0 -- python3 scripts/mutants.py --apply M12 build/eqy/M12.gate
read_slang -Irtl/include --no-implicit-memories rtl/common/dbd_mult.v rtl/det/dbd_det_taps.v rtl/det/dbd_det_metric.v rtl/det/dbd_det_corr.v --top dbd_det_corr
proc -norom
flatten
opt_clean
rename dbd_det_corr gold
design -stash gold
read_slang -Irtl/include --no-implicit-memories rtl/common/dbd_mult.v rtl/det/dbd_det_taps.v rtl/det/dbd_det_metric.v build/eqy/M12.gate/rtl/det/dbd_det_corr.v --top dbd_det_corr
proc -norom
flatten
opt_clean
rename dbd_det_corr gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
design -reset
read_slang -Irtl/include --no-implicit-memories rtl/common/dbd_mult.v rtl/det/dbd_det_taps.v rtl/det/dbd_det_metric.v build/eqy/M12.gate/rtl/det/dbd_det_corr.v --top dbd_det_corr
hierarchy -top dbd_det_corr
proc -norom
flatten
opt_clean
select -set tau o:out_tau %ci*
select -set rest * @tau %d
delete @rest
opt_clean

[strategy sat]
use sat
depth 5

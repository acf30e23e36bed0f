# A value of exactly LRE_WQ_MAX is passed through unchanged, which is the clamped value as well.
# Every submodule outside the path dbd_lre_engine, dbd_lre_ctrl, dbd_lre_norm has the same source in both designs, so it is kept
# as a black box whose inputs are compared and whose outputs are shared. RAM macros are black
# boxes too.

[gold]
read_slang -Irtl/include -DDBD_SRAM_MACROS --empty-blackboxes --keep-hierarchy -f rtl/lre.f dv/mutants/sram_blackbox.v --top dbd_lre
hierarchy -top dbd_lre
blackbox * dbd_lre %d dbd_lre_engine$* %d dbd_lre_ctrl$* %d dbd_lre_norm$* %d
proc -norom
memory_map
opt_clean

[gate]
exec -expect-return 0 -- python3 scripts/mutants.py --apply M13 build/eqy/M13.gate
read_slang -Irtl/include -DDBD_SRAM_MACROS --empty-blackboxes --keep-hierarchy -f build/eqy/M13.gate/lre.f dv/mutants/sram_blackbox.v --top dbd_lre
hierarchy -top dbd_lre
blackbox * dbd_lre %d dbd_lre_engine$* %d dbd_lre_ctrl$* %d dbd_lre_norm$* %d
proc -norom
memory_map
opt_clean

[strategy sat]
use sat
depth 5

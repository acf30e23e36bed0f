# OpenROAD flow configuration for one unit at a time: make pnr UNIT=hdr
export PLATFORM = ihp-sg13g2
export UNIT ?= hdr
export DESIGN_NAME = dbd_$(UNIT)
export DESIGN_NICKNAME = dbd_$(UNIT)

# SOURCES
# SRC_ROOT is the snapshot of the repository that scripts/pnr.sh takes, so later edits
# do not change a run in progress.
SRC_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
LAYOUT_LIST_$(UNIT) ?= $(UNIT)
export VERILOG_FILES = $(addprefix $(SRC_ROOT)/,$(shell grep -v '^ *\#' $(SRC_ROOT)/rtl/$(LAYOUT_LIST_$(UNIT)).f))
export VERILOG_INCLUDE_DIRS = $(SRC_ROOT)/rtl/include
export VERILOG_DEFINES = -D DBD_SRAM_MACROS $(LAYOUT_DEFINES_$(UNIT))

# REDUCED SIZES AND SUB-UNITS
# A unit past 40,000 cells is laid out at a smaller size, set here and nowhere else, so the RTL
# default stays full size. LAYOUT_DEFINES_<unit> overrides sizes of the include files (the
# DBD_LAYOUT_ macros), and LAYOUT_LIST_<sub-unit> names the unit file list that holds a sub-unit
# laid out alone (make pnr UNIT=<sub-unit>). The layout notes give each choice and its reason.
# LAYOUT_UNITS lists the runs of the README table (make pnr_report).
LAYOUT_UNITS = hdr btp ddc mf_farrow mf_rrc mf_ctl det_regs det_ctx det_sym det_winq det_gardner det_samp det_buf det_interp det_acq det_metric det_taps dmp_stage dmp_proj dmp_metric dmp_demap lre_derot lre_weigh lre_phase lre_ctrl lre_buf lre_corr trk_store trk_est trk_rd_sched trk_rd_burst trk_rd_hdr trk_rd_req trk_rot trk_wr sch ldpc out

# lre and trk: their shared engines alone are past 40,000 cells, so their parts are laid out one
# by one. The CORDIC at the top of trk is the same module as the one inside trk_est, and
# trk_store holds the rest of the trk top with its two symbol store macros. The lre engine runs
# as lre_ctrl, lre_corr, lre_weigh and lre_phase, and the lre top as lre_buf (preamble buffers,
# replay and the forward queue with its two macros). The preamble buffers are flop arrays, so
# lre_buf keeps 32 of their 96 entries (96,454 cells at full depth), and lre_corr keeps 4 of its
# 8 identical lanes (78,778 cells with 8). The CORDIC, the lanes and the conjugate multiplier
# are laid out inside lre_ctrl, lre_corr and lre_phase.
LAYOUT_LIST_trk_store = trk
LAYOUT_LIST_trk_est = trk
LAYOUT_LIST_trk_rd_sched = trk
LAYOUT_LIST_trk_rd_burst = trk
LAYOUT_LIST_trk_rd_hdr = trk
LAYOUT_LIST_trk_rd_req = trk
# The reader is 59,518 cells in the flow's synthesis, and its queue stage alone 41,180, nearly
# all in the flops of the per-carrier queues. That stage runs at full size, because at fewer
# carriers its 3-bit carrier index could point past the per-carrier queues.
LAYOUT_LIST_trk_rot = trk
LAYOUT_LIST_trk_wr = trk
LAYOUT_LIST_lre_derot = lre
LAYOUT_LIST_lre_buf = lre
# At 32 entries the buffers take the low 5 bits of their 7-bit addresses (LRE_BUF_IW).
LAYOUT_DEFINES_lre_buf = -D DBD_LAYOUT_LRE_BUF_DEPTH=32
LAYOUT_LIST_lre_ctrl = lre
LAYOUT_LIST_lre_corr = lre
LAYOUT_DEFINES_lre_corr = -D DBD_LAYOUT_LRE_LANES=4
LAYOUT_LIST_lre_weigh = lre
LAYOUT_LIST_lre_phase = lre

# ABC's speed script buffers the wide arithmetic of lre, trk and the det correlator until buffers
# are over half of the cells (107,725 of 203,617 in lre, 51,392 of 100,915 in the correlator at
# 31 taps), so their runs map for area and leave buffering and sizing to the timing repair of the flow.
ABC_AREA_UNITS = trk_store trk_est trk_rd_sched trk_rd_burst trk_rd_hdr trk_rd_req trk_rot trk_wr lre_derot lre_buf lre_ctrl lre_corr lre_weigh lre_phase det_taps det_metric
export ABC_AREA = $(if $(filter $(UNIT),$(ABC_AREA_UNITS)),1,0)


# ldpc: the 64 lanes and their rotators are the bulk, so 8 lanes (two lane groups) with the full code limits.
LAYOUT_DEFINES_ldpc = -D DBD_LAYOUT_LDPC_LANES=8

# The global router stopped on ldpc with GRT-0183 (heap underflow in 3D maze routing) while it
# rerouted after the repair that follows global routing, so ldpc skips that repair. Its clock-tree
# result had +0.61 ns, and the layout check times the final wires at both corners.
SKIP_INCREMENTAL_REPAIR_UNITS = ldpc
export SKIP_INCREMENTAL_REPAIR = $(if $(filter $(UNIT),$(SKIP_INCREMENTAL_REPAIR_UNITS)),1,0)

# out: per-VNO rings, statistics and registers are the bulk, so two VNOs and two carriers.
# The per-VNO and per-carrier arrays take the low bits of the VNO and carrier numbers, a number
# past the count reads as zero, and the round robins wrap at the count (OUT_VNO_IW, OUT_CAR_IW).
LAYOUT_DEFINES_out = -D DBD_LAYOUT_NVNO=2 -D DBD_LAYOUT_NCAR=2

# sch: 32 of the 128 descriptors, so the descriptor flop arrays shrink and the metadata RAM stays in macros.
# The per-descriptor arrays take the low 5 bits of a descriptor number (SCH_DESC_IW). sch keeps
# 3-bit VNO numbers into its per-VNO arrays, so it runs only with all 8 VNOs.
LAYOUT_DEFINES_sch = -D DBD_LAYOUT_NDESC=32

# dmp: its demapper datapath alone is past 40,000 cells and has no size of its own, so the unit is
# laid out as its four parts, each at full size.
LAYOUT_LIST_dmp_stage = dmp
LAYOUT_LIST_dmp_proj = dmp
LAYOUT_LIST_dmp_metric = dmp
LAYOUT_LIST_dmp_demap = dmp

# det: each shared engine is near or past the limit alone, so det is laid out module by module.
# The unit top holds instances, wires and one valid decode. The correlator alone is 81,200 cells at 15 taps,
# so its tap array and its metric run alone, the tap array with 15 of its 95 taps, because every
# tap is the same delay pair, term select and adder input.
LAYOUT_LIST_det_taps = det
LAYOUT_DEFINES_det_taps = -D DBD_LAYOUT_DET_TAPS=15
LAYOUT_LIST_det_metric = det
LAYOUT_LIST_det_acq = det
LAYOUT_LIST_det_regs = det
LAYOUT_LIST_det_sym = det
# det_interp: the on-time point only, because the mid-point is the same circuit.
LAYOUT_LIST_det_interp = det
LAYOUT_DEFINES_det_interp = -D DBD_LAYOUT_DET_POINTS=1
# The per-carrier modules at full size.
LAYOUT_LIST_det_samp = det
LAYOUT_LIST_det_ctx = det
LAYOUT_LIST_det_gardner = det
LAYOUT_LIST_det_buf = det
LAYOUT_LIST_det_winq = det

# ddc holds 8 identical slots, and one slot with 2 of its 7 stages is 40,050 cells, so the unit
# runs whole with one slot whose engine has one stage (35,816 cells).
LAYOUT_DEFINES_ddc = -D DBD_LAYOUT_NCAR=1 -D DBD_LAYOUT_DDC_NSTAGE=1

# mf is 217,273 cells even at 2 carriers, nearly all in the multipliers of its shared engines,
# so one Farrow interpolator is laid out alone, and the RRC filter at 2 carriers and 9 taps.
LAYOUT_LIST_mf_farrow = mf
LAYOUT_LIST_mf_rrc = mf
LAYOUT_DEFINES_mf_rrc = -D DBD_LAYOUT_NCAR=2 -D DBD_LAYOUT_MF_RRC_TAPS=9
# The rest of mf (calendar, input FIFOs, Farrow phase, sample history and stage tags) is
# dbd_mf_ctl, 37,665 cells at 8 carriers, so it runs alone at full size. At 6 carriers its
# 3-bit carrier index could point past the per-carrier arrays.
LAYOUT_LIST_mf_ctl = mf


export SDC_FILE = $(SRC_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The flow's memory check also counts constant tables, the largest being the 256 x 30 sine and
# cosine table of lre (7,680 bits). Every writable array over 4,096 bits is a macro behind the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 8192

# SRAM MACROS
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_1P_8192x32_c4 RM_IHPSG13_2P_64x32_c2 RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export PDN_TCL = $(SRC_ROOT)/syn/pdn.tcl
export FASTROUTE_TCL = $(SRC_ROOT)/syn/fastroute.tcl

# TIMING
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(UNIT)),0.2)

# HOLD REPAIR
# A small design around an SRAM macro reaches the buffer limit of repair_timing (a fifth of the
# instances) before the macro data inputs, which need 0.65 ns of hold, reach the margin, and the
# flow stops (det_sym at 270 buffers with +0.07 ns, det_winq at 1,725 with +0.17 ns, out at 7,438 with +0.10 ns). These runs repair
# to a small margin in the flow's own steps, and syn/hold_repair.tcl runs one more hold repair
# after the clock tree, to a wider margin under a higher buffer limit. hdr met hold with the 0.2 ns
# margin on global-route wires and missed it by 0.10 ns on three inputs of its soft-bit macro after
# detailed routing, and its flow repair to 0.35 ns stopped at the buffer limit, so it keeps the
# flow's margin and takes the wider one from the same hook.
# sch met hold with the 0.2 ns margin at the clock tree and after global routing, and missed it by
# 0.23 ns after detailed routing on the data inputs of its metadata macros, where the routed clock
# latency of the register tree came out 0.36 ns lower, against the macro tree, than the placement
# estimate. Its hook keeps the flow's margin and repairs the paths into the macros under 0.5 ns of
# hold uncertainty at the macro clock pins (785 more buffers on the earlier clock-tree result).
# With 0.5 ns sch still missed hold by 0.08 ns after detailed routing, on an LLR buffer macro input
# that needed no hold buffer at the clock tree, with +0.94 ns estimated there. det_buf missed hold
# the same way, by 0.23 ns on the data inputs of its sample buffer macros. With the hook at 1.5 ns
# its hold buffers on the macro address inputs left -0.11 ns of setup after global routing, whose
# last incremental pass then stopped on congestion, so det_buf keeps the flow's repair.
# ldpc met hold at the clock tree and missed it by 0.07 ns after detailed routing at the fast
# corner on the address inputs of a posterior macro. It repairs the inputs of its posterior and
# FIFO macros under 0.4 ns at the clock tree. The hook left out its matrix macro, because hold
# buffers on the matrix address, which the hdr_code_pend input reaches through the directory lock
# and the fetch select, cost that path 1.3 ns of setup (-0.41 ns after global routing).
HOLD_HOOK_UNITS = det_sym out hdr det_winq sch ldpc
HOLD_MARGIN_det_sym = 0.05
HOLD_MARGIN_det_winq = 0.05
HOLD_MARGIN_out = 0.05
HOLD_HOOK_MARGIN_sch = 0.2
HOLD_MACRO_UNCERTAINTY_sch = 0.5
HOLD_HOOK_MARGIN_ldpc = 0.2
HOLD_MACRO_UNCERTAINTY_ldpc = 0.4
HOLD_MACRO_CELLS_ldpc = u_core.u_post.* u_core.u_fifo.*
export HOLD_HOOK_MARGIN = $(or $(HOLD_HOOK_MARGIN_$(UNIT)),0.35)
export HOLD_HOOK_MACRO_UNCERTAINTY = $(HOLD_MACRO_UNCERTAINTY_$(UNIT))
export HOLD_HOOK_MACRO_CELLS = $(HOLD_MACRO_CELLS_$(UNIT))
export HOLD_HOOK_BUFFER_PERCENT = 60
export POST_CTS_TCL = $(if $(filter $(UNIT),$(HOLD_HOOK_UNITS)),$(SRC_ROOT)/syn/hold_repair.tcl)

# det_buf missed hold after detailed routing on its sample buffer macro inputs, which had +0.20 ns
# or more on the global-route wires, because that estimate puts the register clock tree later,
# against the macro tree, than the routed wires do. It repairs once more on the global-route wires
# with 0.6 ns of extra hold uncertainty at the macro clock pins (syn/hold_repair_grt.tcl) and meets
# hold. The same step at 0.45 ns left sch at -0.09 ns and out at -0.16 ns, because on their worst
# macro inputs the estimate was off by more than 0.65 ns. out repairs under 0.9 ns and meets hold,
# and sch repairs under the same 0.9 ns, on top of its clock-tree hook.
HOLD_GRT_UNITS = det_buf out sch
HOLD_GRT_UNCERTAINTY_det_buf = 0.6
HOLD_GRT_UNCERTAINTY_out = 0.9
HOLD_GRT_UNCERTAINTY_sch = 0.9
export HOLD_GRT_MACRO_UNCERTAINTY = $(HOLD_GRT_UNCERTAINTY_$(UNIT))
export POST_GLOBAL_ROUTE_TCL = $(if $(filter $(UNIT),$(HOLD_GRT_UNITS)),$(SRC_ROOT)/syn/hold_repair_grt.tcl)
export TNS_END_PERCENT = 100

# FLOORPLAN AND ROUTING
# Decap cells break rule M1.b of the SG13G2 deck, so only fill cells are used.
# sch (12 macros), out (7) and det_buf (2) overflowed in global routing around their macros at
# 30 um halos, so they get the platform's halo and a larger core.
WIDE_MACRO_UNITS = sch out det_buf
export CORE_UTILIZATION = $(if $(filter $(UNIT),$(WIDE_MACRO_UNITS)),30,40)
export PLACE_DENSITY ?= 0.60
# At 40 um halos the macro placer put two of the sch LLR buffer macros pin edge to pin edge with a
# 114 um channel between them, and global routing overflowed along it (13,823 overflow, GRT-0116),
# so sch gets 120 um halos and every channel between facing pin edges is 240 um wide. det_buf
# overflowed the same way between its two 2048 x 64 macros (29,101 overflow at 40 um), and out
# (73 overflow at 40 um) in the channels between its record store macros and the core edge.
MACRO_HALO_sch = 120 120
MACRO_HALO_det_buf = 120 120
MACRO_HALO_out = 120 120
export MACRO_PLACE_HALO = $(or $(MACRO_HALO_$(UNIT)),$(if $(filter $(UNIT),$(WIDE_MACRO_UNITS)),40 40,30 30))
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# ldpc's global route ended with 11 overflow in a few Metal3 to Metal5 cells (GRT-0116) after its
# write-back change, where the run before had none, and the incremental route after power recovery
# stops on any overflow. With upper layers at 20% to 3% of their capacity, ldpc keeps 85% of them
# for signals instead of 80% (syn/fastroute.tcl, sourced again before global routing, because the
# floorplan step keeps the adjustments it set).
ifeq ($(UNIT),ldpc)
export GRT_UPPER_ADJUSTMENT = 0.15
export PRE_GLOBAL_ROUTE_TCL = $(SRC_ROOT)/syn/fastroute.tcl
endif
export USE_FILL = 1

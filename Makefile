# Dumai-BDM build and check targets.
SHELL := /bin/bash
export TMPDIR := /tmp
TOP_F := rtl/dbd_top.f
INC := -Irtl/include

.PHONY: all lint test elab model mutants pnr pnr_report subunit_ports synth coverage gl_reset gl_test clean

all: lint elab test

# LINT
# Verilator -Wall and slang -Weverything on the top level and on every unit file list that layout takes.
# Any warning fails. Waivers are kept in rtl/dbd_lint.vlt, rtl/dbd_lint_slang.f and rtl/dbd_lint_slang_macros.f, each with its reason,
# so a waiver comment or diagnostic pragma in the RTL fails too.
# sw/dbd_regs.h is compiled with cc and its values compared with the register map of the model.
LINT_UNITS := ddc mf btp det lre hdr trk dmp sch ldpc out
# The top as laid out, with the RAM wrappers on the PDK's SRAM macros and their simulation models.
SRAM_MODELS := $(sort $(wildcard dv/models/*.sv))
lint:
	@mkdir -p build/lint
	@status=0; \
	grep -rn -e 'lint_off' -e 'pragma *diagnostic' rtl --include='*.v' --include='*.vh' >build/lint/source_waivers.txt; \
	case $$? in \
	  0) cat build/lint/source_waivers.txt; echo "FAIL lint: waivers in the RTL source"; status=1 ;; \
	  1) ;; \
	  *) echo "FAIL lint: cannot search rtl"; status=1 ;; \
	esac; \
	for build in top $(LINT_UNITS); do \
	  if [ $$build = top ]; then list=$(TOP_F); top=dbd_top; else list=rtl/$$build.f; top=dbd_$$build; fi; \
	  verilator --lint-only -Wall $(INC) rtl/dbd_lint.vlt -f $$list --top-module $$top \
	    >build/lint/$$build.verilator.log 2>&1 || { cat build/lint/$$build.verilator.log; echo "FAIL lint: verilator $$list"; status=1; }; \
	  slang $(INC) -f $$list --top $$top -Weverything -Werror --error-limit 0 -f rtl/dbd_lint_slang.f -q \
	    >build/lint/$$build.slang.log 2>&1 || { cat build/lint/$$build.slang.log; echo "FAIL lint: slang $$list"; status=1; }; \
	done; \
	verilator --lint-only -Wall $(INC) rtl/dbd_lint.vlt -DDBD_SRAM_MACROS $(SRAM_MODELS) -f $(TOP_F) --top-module dbd_top \
	  >build/lint/macros.verilator.log 2>&1 || { cat build/lint/macros.verilator.log; echo "FAIL lint: verilator macro build"; status=1; }; \
	slang $(INC) -DDBD_SRAM_MACROS $(SRAM_MODELS) -f $(TOP_F) --top dbd_top -Weverything -Werror --error-limit 0 \
	  -f rtl/dbd_lint_slang.f -f rtl/dbd_lint_slang_macros.f -q \
	  >build/lint/macros.slang.log 2>&1 || { cat build/lint/macros.slang.log; echo "FAIL lint: slang macro build"; status=1; }; \
	scripts/check_regs.py >build/lint/regs.log 2>&1 || { cat build/lint/regs.log; echo "FAIL lint: register header"; status=1; }; \
	[ $$status = 0 ] && echo "PASS lint: top, $(words $(LINT_UNITS)) units, the top with SRAM macros and the register header"; \
	exit $$status

# ELABORATION
# Any warning of the log fails unless syn/elab_waivers.txt waives it with its reason.
elab:
	@mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -c syn/elab.tcl
	@scripts/check_warnings.sh syn/elab_waivers.txt -- build/elab/yosys.log || { echo "FAIL elab: warnings"; exit 1; }

# TESTS
# Coverage counters are built in by default, so make coverage can report this run's data.
COVERAGE ?= 1
test:
	COVERAGE=$(COVERAGE) scripts/run_tests.sh

# COVERAGE
# Line, branch and cover-point counts of the last make test, checked in build/coverage/report.txt.
coverage:
	scripts/coverage.sh

# MODEL TARGET MEASUREMENTS (outside CI)
model:
	PYTHONPATH=dv/model python3 dv/model/measure_freq.py
	PYTHONPATH=dv/model python3 dv/model/measure_ldpc.py
	PYTHONPATH=dv/model python3 dv/model/measure_esno_timing.py --jobs 2

# MUTANTS
# A unit joins the list in the landing where its own tests first pass.
MUTANT_UNITS := ddc mf btp det lre hdr trk dmp sch ldpc out
mutants:
	scripts/mutants.py $(MUTANT_UNITS)

# SYNTHESIS AND TIMING
# Every unit, then the whole block linked from the unit netlists, at the slow corner.
# SYNTH_UNITS=top rebuilds only the block from the last unit netlists. The block step runs under
# an address-space limit of SYNTH_BLOCK_MEM_GB, and SYNTH_BLOCK=models times only the paths between
# units, against the unit timing models.
SYNTH_UNITS ?=
SYNTH_JOBS ?= 3
SYNTH_BLOCK ?= full
SYNTH_BLOCK_MEM_GB ?= 18
synth:
	SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_BLOCK=$(SYNTH_BLOCK) SYNTH_BLOCK_MEM_GB=$(SYNTH_BLOCK_MEM_GB) scripts/synth.sh $(SYNTH_UNITS)

# LAYOUT (outside CI)
# One unit per run through the OpenROAD flow, in build/pnr/$(UNIT).
UNIT ?= hdr
PNR_TARGET ?= finish
pnr:
	scripts/pnr.sh $(UNIT) $(PNR_TARGET)

# The final figures of the layout runs into the README table: every unit of LAYOUT_UNITS, or
# only the rows of PNR_UNITS when it is set.
pnr_report:
	scripts/pnr_report.sh $(PNR_UNITS)

# Ports between the sub-units of a unit laid out in parts that have logic on both sides, or logic
# at the unit top, must match syn/subunit_ports.txt. SUBUNIT_UNITS=det checks one unit.
subunit_ports:
	scripts/subunit_ports.py $(SUBUNIT_UNITS)

# GATE LEVEL (outside CI)
# The synthesized netlist through reset from unknown state in Icarus, and one top-level test.
# GL_UNIT=<unit> runs both with that unit's netlist inside the RTL top.
# GL_BUFFERS=0 removes the buffers first, and the block is then linked from the unit netlists.
GL_UNIT ?= top
GL_NETLIST ?= build/synth/$(GL_UNIT)/netlist_buffered.v
gl_reset:
	scripts/gl_reset.sh $(GL_NETLIST) $(GL_UNIT)

gl_test:
	scripts/gl_test.sh $(GL_NETLIST) $(GL_UNIT)

# FORMAL: every SymbiYosys task of dv/formal, two at a time, logs in build/formal
.PHONY: formal
formal:
	dv/formal/run_formal.sh

clean:
	rm -rf build

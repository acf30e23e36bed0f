# Dumai-BDM build and check targets.
SHELL := /bin/bash
export TMPDIR := /tmp
TOP_F := rtl/dbd_top.f
INC := -Irtl/include

.PHONY: all lint test elab model mutants pnr synth coverage gl_reset gl_test clean

all: lint elab test

# LINT
# Verilator waivers are in rtl/dbd_lint.vlt, each with its reason.
lint:
	verilator --lint-only -Wall $(INC) rtl/dbd_lint.vlt -f $(TOP_F) --top-module dbd_top
	slang $(INC) -f $(TOP_F) --top dbd_top -Weverything -Wno-unused -Wno-padded-struct -Wno-implicit-net-port -q

# ELABORATION
elab:
	@mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -c syn/elab.tcl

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

# MUTANTS
# A unit joins the list in the landing where its own tests first pass.
MUTANT_UNITS := ddc mf btp det lre hdr trk dmp sch ldpc out
mutants:
	scripts/mutants.py $(MUTANT_UNITS)

# SYNTHESIS AND TIMING
# Every unit present, and the whole block once rtl/dbd_top.f exists, at the slow corner.
SYNTH_UNITS ?=
synth:
	scripts/synth.sh $(SYNTH_UNITS)

# LAYOUT (outside CI)
# One unit per run through the OpenROAD flow, in build/pnr/$(UNIT).
UNIT ?= hdr
PNR_TARGET ?= finish
pnr:
	scripts/pnr.sh $(UNIT) $(PNR_TARGET)

# GATE LEVEL (outside CI)
# The synthesized netlist through reset from unknown state in Icarus, and one top-level test.
# GL_UNIT=<unit> runs both with that unit's netlist inside the RTL top.
GL_UNIT ?= top
GL_NETLIST ?= build/synth/$(GL_UNIT)/netlist.v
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

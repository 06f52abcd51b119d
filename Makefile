BUILD    ?= full
TEST     ?=
SEED     ?= 1
JOBS     ?= $(shell nproc)
FORMAL_JOBS ?= 2
BUILDDIR ?= build
SYNTH_HIERARCHICAL ?= 0
NETLIST  ?= $(BUILDDIR)/synth/flow/results/asap7/pk_top/base/1_2_yosys.v
GATE_TEST ?= strobe_short
XCHECK_CYCLES ?= 20000
XCHECK_GATE_CYCLES ?= 4000
PNR_UNITS ?= pk_tbase pk_rpt pk_ctx pk_stat pk_notice pk_map pk_plan pk_brx pk_dba pk_range pk_mon pk_csr
UNIT     ?=

ifeq ($(filter $(BUILD),full min),)
$(error BUILD must be full or min)
endif

FLIST := rtl/pk_$(BUILD).f

.PHONY: all lint elab test test-both test-long test-long-both coverage coverage-report formal mutants synth pnr gate xcheck xcheck-gate clean

all: lint test elab

# LINT
lint:
	scripts/lint.sh $(BUILD) $(BUILDDIR)/lint-$(BUILD)

# ELABORATION
elab:
	scripts/elab.sh $(BUILD) $(BUILDDIR)/elab-$(BUILD)

# SIMULATION
test:
	JOBS=$(JOBS) scripts/test.sh $(BUILD) $(BUILDDIR) "$(TEST)" $(SEED) ci

# Both builds in one run, so that the two simulator builds overlap.
test-both:
	JOBS=$(JOBS) scripts/test.sh full,min $(BUILDDIR) "" $(SEED) ci

test-long:
	JOBS=$(JOBS) scripts/test.sh $(BUILD) $(BUILDDIR) "$(TEST)" $(SEED) long

test-long-both:
	JOBS=$(JOBS) scripts/test.sh full,min $(BUILDDIR) "" $(SEED) long

# COVERAGE
# One instrumented run of the CI list of both builds decides the tests and
# feeds the report. coverage-report prints the report of the last run again.
coverage:
	JOBS=$(JOBS) scripts/coverage.sh $(BUILDDIR)/cov

coverage-report:
	scripts/coverage.sh $(BUILDDIR)/cov report

# IMPLEMENTATION
synth:
	SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) scripts/synth.sh $(BUILDDIR)/synth

# GATE LEVEL
# The netlist of make synth under one top-level test, and the start-from-X check
# on the RTL and on the netlist.
gate:
	NETLIST=$(NETLIST) dv/tb/run_top.sh $(BUILDDIR) gate $(or $(TEST),$(GATE_TEST)) $(SEED)

xcheck:
	scripts/xcheck.sh rtl $(BUILDDIR)/xcheck-rtl $(XCHECK_CYCLES)

xcheck-gate:
	NETLIST=$(NETLIST) scripts/xcheck.sh gate $(BUILDDIR)/xcheck-gate $(XCHECK_GATE_CYCLES)

# LAYOUT
# One layout per unit, or only UNIT when given.
pnr:
	scripts/pnr.sh $(BUILDDIR)/pnr $(or $(UNIT),$(PNR_UNITS))

# PROOFS
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) scripts/formal.sh $(BUILDDIR)/formal

# MUTANTS
mutants:
	JOBS=$(JOBS) scripts/mutant_run.sh $(BUILDDIR)/mutants

clean:
	rm -rf $(BUILDDIR)

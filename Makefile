BUILD    ?= full
TEST     ?=
SEED     ?= 1
JOBS     ?= $(shell nproc)
BUILDDIR ?= build
SYNTH_HIERARCHICAL ?= 0
PNR_UNITS ?= pk_tbase pk_rpt pk_ctx pk_stat pk_notice pk_map pk_plan pk_brx pk_dba
UNIT     ?=

ifeq ($(filter $(BUILD),full min),)
$(error BUILD must be full or min)
endif

FLIST := rtl/pk_$(BUILD).f

.PHONY: all lint elab test test-both test-long test-long-both mutants synth pnr clean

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

# IMPLEMENTATION
synth:
	SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) scripts/synth.sh $(BUILDDIR)/synth

# One layout per unit, or only UNIT when given.
pnr:
	scripts/pnr.sh $(BUILDDIR)/pnr $(or $(UNIT),$(PNR_UNITS))

# MUTANTS
mutants:
	JOBS=$(JOBS) scripts/mutant_run.sh $(BUILDDIR)/mutants

clean:
	rm -rf $(BUILDDIR)

BUILD    ?= full
TEST     ?=
SEED     ?= 1
JOBS     ?= $(shell nproc)
FORMAL_JOBS ?= 2
BUILDDIR ?= build
SYNTH_HIERARCHICAL ?= 0

ifeq ($(filter $(BUILD),full min),)
$(error BUILD must be full or min)
endif

FLIST := rtl/pk_$(BUILD).f

.PHONY: all lint elab test test-both test-long test-long-both formal mutants synth clean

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

# PROOFS
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) scripts/formal.sh $(BUILDDIR)/formal

# MUTANTS
mutants:
	JOBS=$(JOBS) scripts/mutant_run.sh $(BUILDDIR)/mutants

clean:
	rm -rf $(BUILDDIR)

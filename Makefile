# Cheonan-RBE build and verification targets.

BUILDS := large small
OUT    := build

include tools/tools.mk
include dv/unit/regs/regs.mk

.PHONY: all lint test elab tables synth pnr model formal coverage mutants mutants-ci clean \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module chr_rbe rtl/lint/waivers.vlt -f rtl/chr_$*.f
	slang --quiet --top chr_rbe -f rtl/chr_$*.f

# SYNTHESIS LINT
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(call elab_cmd,rtl/chr_$*.f)

# TESTS
test: regs-header
	$(sim_tests) dv/tests/tests.list $(OUT)/sim

# GENERATED TABLES
tables:
	python3 rtl/common/gen_lut_tables.py --out rtl/common

clean:
	rm -rf $(OUT)

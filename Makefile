# Cheonan-RBE build and verification targets.

BUILDS := large small
OUT    := build

include tools/tools.mk
include dv/unit/regs/regs.mk
include dv/model/model.mk
include dv/cov/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

.PHONY: all lint test elab tables synth synth-unit gate clean

all: lint elab test

# LINT
lint:
	for build in $(BUILDS); do \
	  verilator --lint-only -Wall --top-module chr_rbe rtl/lint/waivers.vlt -f rtl/chr_$$build.f || exit 1; \
	  slang --quiet --top chr_rbe -f rtl/chr_$$build.f || exit 1; \
	done

# SYNTHESIS LINT
elab:
	for build in $(BUILDS); do $(call elab_cmd,rtl/chr_$$build.f) || exit 1; done

# TESTS
test: regs-header
	$(sim_tests) dv/tests/tests.list $(OUT)/sim

# SYNTHESIS (outside CI)
# Both builds, then the worst slack of each unit
synth:
	for build in $(BUILDS); do $(call synth_cmd,rtl/chr_$$build.f,$(OUT)/synth/$$build) || exit 1; done
	for build in $(BUILDS); do $(call synth_table_cmd,$(OUT)/synth/$$build) || exit 1; done

# One unit, for example make synth-unit UNIT=chr_rop, of the large build or with BUILD=small
# of the small one (into build/synth/<unit>_small)
BUILD ?= large
synth-unit:
	test -n "$(UNIT)"
	test -f rtl/chr_$(BUILD).f
	$(call synth_unit_cmd,rtl/chr_$(BUILD).f,$(OUT)/synth/$(UNIT)$(subst _large,,_$(BUILD)),$(UNIT))

# GATE LEVEL (outside CI)
# The reset check and a render test with texturing and blending on the large build's netlist.
# GATE_UNITS="chr_setup chr_rop" runs those units' netlists from make synth-unit inside the
# RTL of the rest of the block instead.
GATE_TESTS ?= gate_reset_known,render_texture_random
ifneq ($(GATE_UNITS),)
GATE_NETLIST := $(foreach unit,$(GATE_UNITS),$(OUT)/synth/$(unit)/$(unit).v)
GATE_RTL     := rtl/chr_large.f
else
GATE_NETLIST ?= $(OUT)/synth/large/chr_rbe.v
GATE_RTL     :=
endif
gate:
	$(call gate_cmd,$(GATE_NETLIST),$(OUT)/gate,$(GATE_TESTS),$(GATE_RTL))

# GENERATED TABLES
tables:
	python3 rtl/common/gen_lut_tables.py --out rtl/common

clean:
	rm -rf $(OUT)

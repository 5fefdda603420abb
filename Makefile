# Cheonan-RBE build and verification targets.

BUILDS := large small
OUT    := build

include tools/tools.mk
include dv/unit/regs/regs.mk
include dv/model/model.mk
include dv/cov/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

.PHONY: all lint test elab tables synth synth-unit gate pnr pnr-unit clean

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
# The reset check and a render test with texturing and blending on the large build's netlist
# from make synth, or with GATE_BUILD=small on the small build's. GATE_UNITS="chr_setup
# chr_rop" runs those units' netlists from make synth-unit inside the RTL of the rest of the
# large build instead.
GATE_TESTS ?= gate_reset_known,render_texture_random
GATE_BUILD ?= large
ifneq ($(GATE_UNITS),)
GATE_NETLIST := $(foreach unit,$(GATE_UNITS),$(OUT)/synth/$(unit)/$(unit).v)
GATE_RTL     := rtl/chr_large.f
GATE_OUT     := $(OUT)/gate
GATE_TB      := dv/gate/tb_gate.f
else
GATE_NETLIST ?= $(OUT)/synth/$(GATE_BUILD)/chr_rbe.v
GATE_RTL     :=
GATE_OUT     := $(OUT)/gate$(subst _large,,_$(GATE_BUILD))
GATE_TB      := dv/gate/tb_gate$(subst _large,,_$(GATE_BUILD)).f
endif
gate:
	$(call gate_cmd,$(GATE_NETLIST),$(GATE_OUT),$(GATE_TESTS),$(GATE_RTL),$(GATE_TB))

# LAYOUT (outside CI)
# Each unit of the top is placed and routed alone at both corners and its routed netlist is
# proved equal to the RTL, in order of size. Most units are far past 40,000 cells and have no
# parameter that shrinks them, so they are laid out whole. chr_order has 228,000 cells and keeps
# 78,000 even at 16 entries and 16 positions, so it is laid out whole too. The reset
# synchronizer (two flops) has no layout of its own. PNR_PARAMETERS_<unit> and PNR_SMALL lay a
# unit out at a reduced size, by its parameters or from the small build. chr_rop is too large
# for one equivalence check, so synthesis keeps the modules of PNR_PARTS_chr_rop with the ports
# of the RTL. Each is proved against its own RTL, the rest of the unit against its RTL with them
# as black boxes, and the routed netlist against the synthesized one. chr_tex_unit has 573,634
# cells, too many for one layout on the shared machine, so it is laid out unit by unit as
# chr_tex_addr, chr_tex_filter and chr_tex_cache, which hold all of its logic, with its request
# and return channels at the block's budget. Runs go one at a time on PNR_CORES threads.
PNR_UNITS := chr_cmd chr_regs chr_hiz chr_ctx_sched chr_tile_fetch chr_zs chr_dispatch \
             chr_order chr_mem_port chr_raster chr_setup chr_tile_buf chr_rop \
             chr_tex_addr chr_tex_filter chr_tex_cache
PNR_SMALL :=
PNR_CORES ?= 2
PNR_PARTS_chr_rop := chr_srgb_dec_table chr_srgb_enc_table chr_rop_fp16 chr_rop_unorm
pnr_list = rtl/chr_$(if $(filter $(1),$(PNR_SMALL)),small,large).f

pnr:
	status=0; \
	$(foreach unit,$(PNR_UNITS),$(call pnr_unit_cmd,$(call pnr_list,$(unit)),$(unit),$(OUT)/pnr/$(unit),$(PNR_PARAMETERS_$(unit)),$(PNR_PARTS_$(unit))) || status=1;) \
	$(call pnr_table_cmd,$(addprefix $(OUT)/pnr/,$(PNR_UNITS))) && exit $$status

# One unit, for example make pnr-unit UNIT=chr_rop
pnr-unit:
	test -n "$(UNIT)"
	$(call pnr_unit_cmd,$(call pnr_list,$(UNIT)),$(UNIT),$(OUT)/pnr/$(UNIT),$(PNR_PARAMETERS_$(UNIT)),$(PNR_PARTS_$(UNIT)))
	$(call pnr_table_cmd,$(OUT)/pnr/$(UNIT))

# GENERATED TABLES
tables:
	python3 rtl/common/gen_lut_tables.py --out rtl/common

clean:
	rm -rf $(OUT)

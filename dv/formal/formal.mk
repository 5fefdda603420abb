FORMAL_OUT  ?= $(or $(OUT),build)/formal
FORMAL_JOBS ?= $(shell nproc)
FORMAL_TIME ?= 600
FORMAL_SBY  := $(sort $(wildcard dv/formal/*/*.sby))

.PHONY: formal

# Sources in a .sby are relative to its own folder, so sby runs there, for at most
# FORMAL_TIME seconds. A proof passes only when sby returns 0 and every task reports
# PASS, so an unknown, a timeout or a missing status fails. The depth printed is the
# one in the task's own config.sby.
formal:
	@test -n "$(FORMAL_SBY)" || { echo "formal: no .sby files under dv/formal"; exit 1; }
	@mkdir -p $(FORMAL_OUT)
	@failed=0; \
	for sby_file in $(FORMAL_SBY); do \
	  name=$$(basename $$sby_file .sby); \
	  rm -rf $(FORMAL_OUT)/$$name; mkdir -p $(FORMAL_OUT)/$$name; \
	  echo "formal: $$sby_file"; \
	  ( cd $$(dirname $$sby_file) && \
	    timeout $(FORMAL_TIME) sby -f -j $(FORMAL_JOBS) --prefix $(abspath $(FORMAL_OUT))/$$name/run $$name.sby ) \
	    > $(FORMAL_OUT)/$$name.log 2>&1; \
	  rc=$$?; \
	  tasks=0; \
	  for work in $(FORMAL_OUT)/$$name/run*/; do \
	    [ -f $$work/config.sby ] || continue; \
	    tasks=$$((tasks + 1)); \
	    task=$$(basename $$work); task=$${task#run}; task=$${task#_}; \
	    status=$$(head -n 1 $$work/status 2>/dev/null | awk '{print $$1}'); \
	    mode=$$(awk '/^\[/{s=$$0} s=="[options]" && $$1=="mode"{print $$2}' $$work/config.sby); \
	    depth=$$(awk '/^\[/{s=$$0} s=="[options]" && $$1=="depth"{print $$2}' $$work/config.sby); \
	    case $$mode in \
	      bmc) bound="bounded, depth $${depth:-20}";; \
	      cover) bound="cover, depth $${depth:-20}";; \
	      prove) bound="unbounded, induction depth $${depth:-20}";; \
	      *) bound="mode $$mode, depth $${depth:-20}";; \
	    esac; \
	    printf '  %-28s %-8s %s\n' "$$name$${task:+:$$task}" "$${status:-NONE}" "$$bound"; \
	    [ "$$status" = PASS ] || failed=1; \
	  done; \
	  if [ $$rc -ne 0 ] || [ $$tasks -eq 0 ]; then \
	    echo "  $$name: sby returned $$rc with $$tasks task(s), see $(FORMAL_OUT)/$$name.log"; \
	    failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ] && echo "formal: all proofs passed" || { echo "formal: FAILED"; exit 1; }

COV_OUT   ?= $(or $(OUT),build)/cov
COV_LIST  ?= dv/cov/runs.list
COV_TESTS ?= dv/tests/tests.list
COV_MIN   ?= 90

.PHONY: coverage coverage-all coverage-points coverage-unmeasured

# Line and branch coverage of rtl/ with the test plan's cover points over the runs of
# dv/cov/runs.list, the cheapest set of listed runs found to meet the targets. Coverage only
# grows with more runs, so a pass here holds for the whole list too.
coverage: regs-header
	COV_MIN=$(COV_MIN) COV_TESTS=$(COV_TESTS) bash dv/cov/cov_run.sh $(COV_LIST) $(COV_OUT)

# The same over every listed test not marked xfail
coverage-all: regs-header
	COV_MIN=$(COV_MIN) COV_TESTS=$(COV_TESTS) bash dv/cov/cov_run.sh $(COV_TESTS) $(COV_OUT)_all

# The same over the runs of the tests that the test plan names for its cover points, on both
# builds
coverage-points: regs-header
	mkdir -p $(COV_OUT)_points
	python3 dv/cov/plan_runs.py doc/test_plan.rst $(COV_TESTS) >$(COV_OUT)_points/runs.list
	COV_MIN=$(COV_MIN) COV_TESTS=$(COV_TESTS) bash dv/cov/cov_run.sh $(COV_OUT)_points/runs.list \
	  $(COV_OUT)_points

# Lines, branches and cover points that only the large build elaborates, which make coverage
# does not measure. It runs Verilator on both builds and compiles nothing.
coverage-unmeasured:
	rm -rf $(COV_OUT)_unmeasured
	mkdir -p $(COV_OUT)_unmeasured
	for build in tb_small tb; do \
	  verilator -f dv/cov/cov_verilator.f -f dv/$$build.f dv/cov/cov.vlt --top-module tb_top \
	    -Mdir $(COV_OUT)_unmeasured/$$build >$(COV_OUT)_unmeasured/$$build.log 2>&1 || \
	    { echo "coverage-unmeasured: Verilator failed ($(COV_OUT)_unmeasured/$$build.log)"; exit 1; }; \
	done
	python3 dv/cov/unmeasured.py $(COV_OUT)_unmeasured/tb_small $(COV_OUT)_unmeasured/tb \
	  --exclusions dv/cov/exclusions.txt --out $(COV_OUT)_unmeasured

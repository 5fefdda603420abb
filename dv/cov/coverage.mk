COV_OUT   ?= $(or $(OUT),build)/cov
COV_LIST  ?= dv/cov/runs.list
COV_TESTS ?= dv/tests/tests.list
COV_MIN   ?= 90

.PHONY: coverage coverage-all coverage-points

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

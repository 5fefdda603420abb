COV_OUT  ?= $(or $(OUT),build)/cov
COV_LIST ?= dv/tests/tests.list
COV_MIN  ?= 90

.PHONY: coverage coverage-points

# Line and branch coverage of rtl/ over every listed test not marked xfail
coverage: regs-header
	COV_MIN=$(COV_MIN) bash dv/cov/cov_run.sh $(COV_LIST) $(COV_OUT)

# The same over the runs of the tests that the test plan names for its cover points, on both
# builds. Coverage only grows with more runs, so a pass here holds for the whole list too.
coverage-points: regs-header
	mkdir -p $(COV_OUT)_points
	python3 dv/cov/plan_runs.py doc/test_plan.rst $(COV_LIST) >$(COV_OUT)_points/runs.list
	COV_MIN=$(COV_MIN) bash dv/cov/cov_run.sh $(COV_OUT)_points/runs.list $(COV_OUT)_points

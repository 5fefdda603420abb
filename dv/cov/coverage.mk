COV_OUT  ?= $(or $(OUT),build)/cov
COV_LIST ?= dv/tests/tests.list
COV_MIN  ?= 90

.PHONY: coverage

# Line and branch coverage of rtl/ over every listed test not marked xfail
coverage: regs-header
	COV_MIN=$(COV_MIN) bash dv/cov/cov_run.sh $(COV_LIST) $(COV_OUT)

# ORDERING MODEL
OUT ?= build
MODEL_DIR := $(OUT)/model
MODEL_SRC := dv/model/ordering.m
MODEL_TIMEOUT := 300
MODEL_CC := cc -O2 -mcx16

# Seeded faults and the failure each must raise.
MODEL_MUTANTS := 1 2 3 4 6
model_expect_1 := slot idle never reported with a plane write pending
model_expect_2 := stale read
model_expect_3 := stale read
model_expect_4 := retirement out of submission order|deadlock|quad not retired
model_expect_6 := pending-late count not zero at slot idle

.PHONY: model model-deep model-mutants model-check-tool

model-check-tool:
	@command -v rumur >/dev/null 2>&1 || \
	  { echo "model: rumur is not installed (package rumur)" >&2; exit 1; }

# The verifier runs on one thread, which was faster than several on this model.
model: model-check-tool
	@mkdir -p $(MODEL_DIR)
	rumur --threads 1 --output $(MODEL_DIR)/ordering.c $(MODEL_SRC)
	$(MODEL_CC) -o $(MODEL_DIR)/ordering $(MODEL_DIR)/ordering.c -lpthread
	@rc=0; timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/ordering > $(MODEL_DIR)/ordering.log 2>&1 || rc=$$?; \
	  grep -v -e '^[[:space:]]*$$' -e 'states explored' $(MODEL_DIR)/ordering.log | tail -n 8; \
	  if [ $$rc -eq 124 ]; then echo "model: run did not complete in $(MODEL_TIMEOUT) s" >&2; exit 1; fi; \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/ordering.log; then \
	    echo "model: FAIL, see $(MODEL_DIR)/ordering.log" >&2; exit 1; fi; \
	  echo "model: PASS"

model-mutants: model-check-tool
	@mkdir -p $(MODEL_DIR)
	@for m in $(MODEL_MUTANTS); do \
	  sed -e 's/^  Mutant : 0;/  Mutant : '$$m';/' \
	    $(MODEL_SRC) > $(MODEL_DIR)/mutant$$m.m || exit 1; \
	  grep -q "^  Mutant : $$m;" $(MODEL_DIR)/mutant$$m.m || { echo "model: cannot seed mutant $$m" >&2; exit 1; }; \
	  rumur --threads 1 --quiet --output $(MODEL_DIR)/mutant$$m.c $(MODEL_DIR)/mutant$$m.m || exit 1; \
	  $(MODEL_CC) -o $(MODEL_DIR)/mutant$$m $(MODEL_DIR)/mutant$$m.c -lpthread || exit 1; \
	  rc=0; timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/mutant$$m > $(MODEL_DIR)/mutant$$m.log 2>&1 || rc=$$?; \
	  case "$$m" in \
	    1) want='$(model_expect_1)';; 2) want='$(model_expect_2)';; \
	    3) want='$(model_expect_3)';; 4) want='$(model_expect_4)';; \
	    6) want='$(model_expect_6)';; esac; \
	  if [ $$rc -ne 1 ] || ! grep -q -E "$$want" $(MODEL_DIR)/mutant$$m.log; then \
	    echo "model: mutant $$m was not caught, see $(MODEL_DIR)/mutant$$m.log" >&2; exit 1; fi; \
	  echo "model: mutant $$m caught"; \
	done

# Three free quads at one depth. This run takes several minutes and is not part of model.
model-deep: model-check-tool
	@mkdir -p $(MODEL_DIR)
	sed -e 's/^  FreeQuads : 2;/  FreeQuads : 3;/' -e 's/^  FreeZMax : 2;/  FreeZMax : 1;/' \
	  $(MODEL_SRC) > $(MODEL_DIR)/deep.m
	grep -q '^  FreeQuads : 3;' $(MODEL_DIR)/deep.m
	rumur --threads 1 --output $(MODEL_DIR)/deep.c $(MODEL_DIR)/deep.m
	$(MODEL_CC) -o $(MODEL_DIR)/deep $(MODEL_DIR)/deep.c -lpthread
	@rc=0; timeout 900 $(MODEL_DIR)/deep > $(MODEL_DIR)/deep.log 2>&1 || rc=$$?; \
	  grep -v -e '^[[:space:]]*$$' -e 'states explored' $(MODEL_DIR)/deep.log | tail -n 8; \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/deep.log; then \
	    echo "model-deep: FAIL, see $(MODEL_DIR)/deep.log" >&2; exit 1; fi; \
	  echo "model-deep: PASS"

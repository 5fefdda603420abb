# Planted-fault mutants, run on copies of the RTL by tools/mutants.sh.

MUTANTS_TABLE := dv/mutants/mutants.tsv
MUTANTS_OUT   := $(OUT)/mutants

.PHONY: mutants mutants-ci mutants-equiv

# Every row: the proofs of the rows marked equivalent, then the simulations of the rest
mutants: regs-header
	dv/mutants/equiv.sh $(MUTANTS_TABLE) $(MUTANTS_OUT)/equiv
	tools/mutants.sh --proofs $(MUTANTS_OUT)/equiv/results.txt $(MUTANTS_TABLE) $(MUTANTS_OUT)

# Rows whose ci column is yes
mutants-ci: regs-header
	dv/mutants/equiv.sh $(MUTANTS_TABLE) $(MUTANTS_OUT)/equiv
	tools/mutants.sh --ci --proofs $(MUTANTS_OUT)/equiv/results.txt $(MUTANTS_TABLE) $(MUTANTS_OUT)

# The proofs alone
mutants-equiv:
	dv/mutants/equiv.sh $(MUTANTS_TABLE) $(MUTANTS_OUT)/equiv
	@! grep -v '^PROVED ' $(MUTANTS_OUT)/equiv/results.txt

# Planted-fault mutants, run on copies of the RTL by tools/mutants.sh.

MUTANTS_TABLE := dv/mutants/mutants.tsv
MUTANTS_OUT   := $(OUT)/mutants
MUTANTS_EQUIV := m03
MUTANTS_JOBS  ?= $(shell nproc)

.PHONY: mutants mutants-ci mutants-equiv

mutants: regs-header
	tools/mutants.sh $(MUTANTS_TABLE) $(MUTANTS_OUT)

# Rows whose ci column is yes
mutants-ci: regs-header
	tools/mutants.sh --ci $(MUTANTS_TABLE) $(MUTANTS_OUT)

# Equivalence of the survivors that no test can kill, each on its own copy of the RTL
mutants-equiv:
	@set -e; for id in $(MUTANTS_EQUIV); do \
	  dir=$(abspath $(MUTANTS_OUT))/equiv/$$id; \
	  rm -rf $$dir; mkdir -p $$dir; cp -r rtl $$dir/rtl; \
	  awk -F'\t' -v id=$$id '$$1 == id { print $$3 "\t" $$4 }' $(MUTANTS_TABLE) > $$dir/where; \
	  file=$$(cut -f1 $$dir/where); line=$$(cut -f2 $$dir/where); \
	  awk -F'\t' -v id=$$id '$$1 == id { print $$14 }' $(MUTANTS_TABLE) > $$dir/old; \
	  awk -F'\t' -v id=$$id '$$1 == id { print $$15 }' $(MUTANTS_TABLE) > $$dir/new; \
	  sed -n "$${line}p" $$file | cmp -s - $$dir/old || { echo "$$id: line gone"; exit 1; }; \
	  awk -v n=$$line 'NR == FNR { text = $$0; next } FNR == n { print text; next } { print }' \
	    $$dir/new $$file > $$dir/$$file; \
	  sed -e 's#@ROOT@#$(CURDIR)#g' -e "s#@GATE@#$$dir#g" dv/mutants/$$id.eqy > $$dir/$$id.eqy; \
	  echo "mutants-equiv: $$id"; \
	  eqy -j $(MUTANTS_JOBS) -f $$dir/$$id.eqy -d $$dir/work > $$dir/eqy.log 2>&1 || { tail -5 $$dir/eqy.log; exit 1; }; \
	done

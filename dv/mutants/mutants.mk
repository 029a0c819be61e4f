# Deliberate one-line test bugs of dv/mutants/mutants.tsv, each planted in a copy of the tree. Included
# by the Makefile.

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS ?=

.PHONY: mutants mutants-draw

mutants-draw:
	scripts/mutants draw --table $(MUTANT_TABLE)

mutants:
	scripts/mutants run --table $(MUTANT_TABLE) --jobs $(JOBS) --build $(BUILD)/mutants \
	  $(if $(strip $(MUTANT_IDS)),--ids "$(MUTANT_IDS)")

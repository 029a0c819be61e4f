# Deliberate one-line test bugs of dv/mutants/mutants.tsv, each planted in a copy of the tree. Included
# by the Makefile.

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS ?=

# the skew calibrator's own table; the rows of a unit join the run once its own tests pass
SKEW_MUTANT_TABLE := dv/skew/mutants/mutants.tsv
SKEW_MUTANT_UNITS ?= fir stats update params regs
SKEW_MUTANT_IDS ?=

.PHONY: mutants mutants-ost mutants-skew mutants-draw

mutants-draw:
	scripts/mutants draw --table $(MUTANT_TABLE)

# both tables run even when the first has a survivor
mutants:
	@status=0; \
	$(MAKE) --no-print-directory mutants-ost || status=1; \
	$(MAKE) --no-print-directory mutants-skew || status=1; \
	exit $$status

mutants-ost:
	scripts/mutants run --table $(MUTANT_TABLE) --jobs $(JOBS) --build $(BUILD)/mutants \
	  $(if $(strip $(MUTANT_IDS)),--ids "$(MUTANT_IDS)")

mutants-skew:
	scripts/mutants run --table $(SKEW_MUTANT_TABLE) --proofs dv/skew/mutants/equivalent.txt \
	  --waivers dv/skew/mutants/waived.txt \
	  --jobs $(JOBS) --build $(BUILD)/mutants-skew --units "$(SKEW_MUTANT_UNITS)" \
	  $(if $(strip $(SKEW_MUTANT_IDS)),--ids "$(SKEW_MUTANT_IDS)")

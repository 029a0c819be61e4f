# The update program's constant table is assembled from its source. Lint of the skew calibrator
# fails when the committed table is not what the source assembles to.

program:
	scripts/skew_program

program-check:
	scripts/skew_program --check

lint-verilator-skew lint-slang-skew: program-check

.PHONY: program program-check

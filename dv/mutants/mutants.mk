# deliberate one-line faults, each run on its own copy of the tree
.PHONY: mutants
mutants:
	@dv/mutants/run.sh

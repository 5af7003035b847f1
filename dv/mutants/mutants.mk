# MUTANTS
.PHONY: mutants

mutants:
	@dv/mutants/run.sh all

mutants-%:
	@dv/mutants/run.sh $*

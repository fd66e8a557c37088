# make mutants (doc/test-plan.rst, "Mutants"): every fault of dv/mutants/mutants.tsv behind a
# run-time guard in one copy of rtl/ under $(BUILD)/mutants/src (mutant schemata), each bench
# with mutants built once from it at Sensor-Hub and its mutants' tests run there unmutated
# first (dv/mutants/run.py build); then each mutant runs its tests with +pip_mutant=<id> in one
# of make's job slots. The build's test runner takes part in make's jobserver (+). The summary
# prints `mutants: N killed, N survived, N equivalent, N waived` and fails on a survivor that is
# neither proved equivalent nor waived.
MUT_DIR := $(BUILD)/mutants
MUT_RUN := python3 dv/mutants/run.py --dir $(MUT_DIR)
# <id>:<bench> of every mutant; an unreadable table leaves it empty and the check fails.
MUT_LIST := $(shell python3 dv/mutants/run.py list 2>/dev/null)
MUT_IDS := $(foreach m,$(MUT_LIST),$(word 1,$(subst :, ,$(m))))

.PHONY: mutants mutants-check mutants-build $(MUT_IDS:%=mutant-%)

mutants: $(MUT_IDS:%=mutant-%)
	$(MUT_RUN) summary

mutants-check:
	@rm -f $(MUT_DIR)/M*.json
	$(MUT_RUN) check

mutants-build: mutants-check
	+$(MUT_RUN) build

$(MUT_IDS:%=mutant-%): mutant-%: mutants-build
	$(MUT_RUN) one $*

# make mutants (doc/test-plan.rst, "Mutants"): every fault of dv/mutants/mutants.tsv planted in
# a copy of the tree under $(BUILD)/mutants/<id>/, its unit's bench built once and its tests run
# at Sensor-Hub (dv/mutants/run.py); the unmutated bench runs first and sets the time-out.
# The mutants run in make's job slots, most expensive bench first; the test runner takes part in
# make's jobserver (+). The summary prints `mutants: N killed, N survived, N equivalent, N waived`
# and fails on a survivor that is neither proved equivalent nor waived.
MUT_DIR := $(BUILD)/mutants
MUT_RUN := python3 dv/mutants/run.py --dir $(MUT_DIR)
# <id>:<bench> of every mutant; an unreadable table leaves it empty and the check fails.
MUT_LIST := $(shell python3 dv/mutants/run.py list 2>/dev/null)
mut_id = $(word 1,$(subst :, ,$(1)))
mut_bench = $(word 2,$(subst :, ,$(1)))
MUT_IDS := $(foreach m,$(MUT_LIST),$(call mut_id,$(m)))
MUT_BENCHES := $(sort $(foreach m,$(MUT_LIST),$(call mut_bench,$(m))))

.PHONY: mutants mutants-check $(MUT_IDS:%=mutant-%) $(MUT_BENCHES:%=mutant-base-%)

mutants: $(MUT_IDS:%=mutant-%)
	$(MUT_RUN) summary

mutants-check:
	@rm -f $(MUT_DIR)/M*.json
	$(MUT_RUN) check

$(MUT_BENCHES:%=mutant-base-%): mutant-base-%: mutants-check
	+$(MUT_RUN) base $*

$(foreach m,$(MUT_LIST),$(eval mutant-$(call mut_id,$(m)): mutant-base-$(call mut_bench,$(m))))

$(MUT_IDS:%=mutant-%): mutant-%:
	+$(MUT_RUN) one $*

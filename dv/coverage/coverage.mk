# Coverage target and the boundary checker's lint (included by the top Makefile).
#   make coverage  line and branch coverage of rtl/ per unit and in total, and the cover-point
#                  bins, from the data files of the test run (dv/coverage/cov_report.py,
#                  doc/test-plan.rst "Coverage"). The test builds carry the instrumentation, so
#                  nothing is built twice: with `make test coverage` in one make, coverage waits
#                  for the test run; alone, it runs only the tests whose data is missing or older
#                  than their bench's build.
# The boundary checker rtl/top/pip_top_checker.sv is linted with the configuration's packages
# as part of make lint (Verilator -Wall and slang); it is in no synthesis file list.

COV_AFTER := $(filter test,$(MAKECMDGOALS))
CHECKER_PKGS = rtl/pkg/$*/pip_cfg_pkg.sv rtl/pkg/pip_isa_pkg.sv rtl/pkg/pip_pkg.sv
LINT_CHECKER := $(CONFIG:%=lint-checker-verilator-%) $(CONFIG:%=lint-checker-slang-%)

.PHONY: coverage $(LINT_CHECKER)

coverage: traces $(COV_AFTER)
	+python3 dv/coverage/cov_report.py --build-dir $(BUILD) --timeout $(TIMEOUT) \
	  $(CONFIG:%=--config %)

lint: $(LINT_CHECKER)

$(CONFIG:%=lint-checker-verilator-%): lint-checker-verilator-%:
	verilator --lint-only --quiet-stats -Wall --top-module pip_top_checker $(VLT) \
	  $(CHECKER_PKGS) -f rtl/top/pip_top_checker.f

$(CONFIG:%=lint-checker-slang-%): lint-checker-slang-%:
	slang --quiet -f lint/slang.f --top pip_top_checker $(CHECKER_PKGS) -f rtl/top/pip_top_checker.f

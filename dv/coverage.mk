# =============================================================================
# coverage.mk : Verilator runs and RTL coverage
# =============================================================================

COV_LISTS    ?= dv/tests/regression.list dv/tests/soft.list dv/tests/scrub.list \
                dv/tests/bound.list dv/unit/regression.list
COV_JOBS     ?= $(shell nproc)
COV_RUN_JOBS ?= $(COV_JOBS)

.PHONY: coverage vtest

# Line and branch coverage over the regression lists
coverage:
	OUT=$(OUT) JOBS=$(COV_JOBS) RUN_JOBS=$(COV_RUN_JOBS) bash dv/coverage.sh $(COV_LISTS)

# One test in the same Verilator build, made on first use and reused
vtest:
	OUT=$(OUT) JOBS=$(COV_JOBS) bash dv/coverage.sh --test $(or $(TEST),smoke) $(SEED) $(BUILD)

# =============================================================================
# coverage.mk : Verilator runs and RTL coverage
# =============================================================================

COV_LISTS    ?= dv/tests/regression.list dv/tests/soft.list dv/tests/scrub.list \
                dv/tests/bound.list dv/tests/review.list dv/tests/cover.list \
                dv/tests/ports4.list dv/tests/stage.list dv/unit/regression.list
COV_JOBS     ?= $(shell nproc)

# The min:4 lines of ports4.list run in the simulator only. Their build costs
# about 670 s of compile time, and its runs reached no line, branch or cover
# point that the other three builds miss. full:4 stays, as the build that
# make pnr lays out.
COV_SKIP_BUILDS ?= min:4

.PHONY: coverage coverage-cases vtest

# Line, branch and cover point coverage over the regression lists of every
# build, the four-port ones included. Fails on a failed build or run, a build
# without figures, a unit or total under 90 %, or a cover point not hit.
coverage: coverage-cases
	OUT=$(OUT) JOBS=$(COV_JOBS) COV_SKIP_BUILDS="$(COV_SKIP_BUILDS)" PORTS_UNITS="$(PORTS_UNITS)" \
	  bash dv/coverage.sh $(COV_LISTS)

# Small cases behind the tool limits that the waivers name
coverage-cases:
	@mkdir -p $(OUT)/coverage_cases
	cd $(OUT)/coverage_cases && verilator --binary --coverage-line -Wno-fatal \
	  --top-module return_arms -Mdir obj $(CURDIR)/dv/coverage_cases/return_arms.sv > build.log 2>&1 \
	  || { cat build.log; exit 1; }
	cd $(OUT)/coverage_cases && ./obj/Vreturn_arms +verilator+coverage+file+return_arms.dat > run.log
	python3 dv/coverage_cases/check.py $(OUT)/coverage_cases/return_arms.dat \
	  dv/coverage_cases/return_arms.sv

# One test in the same Verilator build, made on first use and reused
vtest:
	OUT=$(OUT) JOBS=$(COV_JOBS) PORTS_UNITS="$(PORTS_UNITS)" bash dv/coverage.sh \
	  --test $(or $(TEST),smoke) $(SEED) $(BUILD)$(if $(PORTS_TAG),:$(PORTS))

# =============================================================================
# synth.mk : synthesis and layout targets
# =============================================================================

.PHONY: synth pnr pnr-block pnr-eq pnr-gls

SYN_OUT      ?= $(OUT)/synth
SYN_TOP      ?= vd_ddrc
SYN_FLIST    ?= rtl/vd_ddrc.f
SYN_SDC      ?= syn/vd_ddrc.sdc
SYN_DEFINES  ?= VD_NO_ASSERT VD_ASAP7
SYN_THREADS  ?= 4
SYN_CONFIG   := $(CURDIR)/syn/config.mk

empty        :=
space        := $(empty) $(empty)
comma        := ,

# Libraries and barred cells come from the layout settings, so both steps use
# the slow corner with the macros' Liberty last.
FLOW_MAKE     = $(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(abspath $(OUT))/flow_query
flow_var      = $(strip $(subst $(1):,,$(shell $(FLOW_MAKE) print-$(1) 2>/dev/null | grep '^$(1):')))

SYN_LIBS      = $(eval SYN_LIBS := $(call flow_var,WC_LIB_FILES))$(SYN_LIBS)
SYN_DONT_USE  = $(eval SYN_DONT_USE := $(call flow_var,DONT_USE_CELLS))$(SYN_DONT_USE)

# Arguments of tools/synth.tcl for block $(1), sources $(2), output folder $(3)
syn_args = -top $(1) -flist $(2) -sdc $(SYN_SDC) -out $(3) -threads $(SYN_THREADS) \
           $(foreach d,$(SYN_DEFINES),-define $(d)) \
           $(foreach l,$(SYN_LIBS),-lib $(l)) \
           $(foreach c,$(SYN_DONT_USE),-dont_use '$(c)')

# Run synthesis of $(1) from $(2) into $(3), stages in $(4) if given. A port
# left without a delay (SDC-006) or a constraint that did not apply fails.
define syn_run
	@mkdir -p $(3)
	@rm -f $(3)/*.rpt $(3)/synth.log $(3)/run.json
	@test -n "$(SYN_LIBS)" || { echo "synthesis: no library list from syn/config.mk" >&2; exit 1; }
	@set -o pipefail; start=$$(date +%s); \
	  gatesyn --run-record $(3)/run.json $(CURDIR)/tools/synth.tcl \
	    $(call syn_args,$(1),$(2),$(3)) $(if $(4),-stages $(4)) 2>&1 | tee $(3)/synth.log; \
	  status=$$?; echo "wall time $$(( $$(date +%s) - start )) s" | tee -a $(3)/summary.rpt; \
	  exit $$status
	@! grep -q 'SDC-006' $(3)/synth.log || { grep 'SDC-006' $(3)/synth.log >&2; \
	  echo "synthesis: ports without delay" >&2; exit 1; }
	@! grep -q 'SDC-002' $(3)/synth.log || { grep 'SDC-002' $(3)/synth.log >&2; \
	  echo "synthesis: constraints that did not apply" >&2; exit 1; }
endef

# -----------------------------------------------------------------------------
# Full controller at the slow corner
# -----------------------------------------------------------------------------
# The run fails on negative slack at ideal clocks and on negative slack by the
# layout estimate, which counts the buffering and sizing that layout adds.
# Both figures are printed.
synth:
	$(call syn_run,$(SYN_TOP),$(SYN_FLIST),$(abspath $(SYN_OUT)))
	@if grep -q 'FLOW-042' $(SYN_OUT)/synth.log; then \
	  echo "synthesis: a clock is out of reach (FLOW-042)" >&2; exit 1; fi
	@status=0; \
	  awk '/^WNS all/ { found = 1; if ($$4 < 0) { print "synthesis: paths miss at ideal clocks, WNS " $$4 " ps, see timing.rpt" > "/dev/stderr"; bad = 1 } } \
	    END { if (!found) { print "synthesis: no ideal-clock WNS in summary.rpt" > "/dev/stderr"; exit 1 } if (bad) exit 1 }' \
	    $(SYN_OUT)/summary.rpt || status=1; \
	  awk '/^WNS estimate/ { found = 1; if ($$4 < 0) { print "synthesis: setup violated by the layout estimate, WNS " $$4 " ps" > "/dev/stderr"; bad = 1 } } \
	    END { if (!found) { print "synthesis: no layout estimate in summary.rpt" > "/dev/stderr"; exit 1 } if (bad) exit 1 }' \
	    $(SYN_OUT)/summary.rpt || status=1; \
	  exit $$status

# -----------------------------------------------------------------------------
# Layout of each block, then equivalence of the routed netlist
# -----------------------------------------------------------------------------
PNR_OUT      ?= $(OUT)/pnr
PNR_BLOCKS   ?= vd_map vd_init vd_ref vd_pwr vd_hcmd vd_dfi vd_csr vd_dp vd_arb \
                vd_axi_port
PNR_THREADS  ?= 4
PNR_EXE      ?= $(shell command -v laypnr)
EQ_WALL      ?= 3600

PNR_DIR       = $(abspath $(PNR_OUT))/$(BLOCK)
PNR_RESULTS   = $(PNR_DIR)/flow/results/asap7/$(BLOCK)/base
EQ_DIR        = $(realpath $(PNR_OUT))/$(BLOCK)/eq
EQ_CLOCKS     = $(if $(filter vd_csr,$(BLOCK)),clk_i pclk_i,clk_i)

FLOW_RUN      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=$(BLOCK) \
                WORK_HOME=$(PNR_DIR)/flow OPENROAD_EXE=$(PNR_EXE) \
                SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/$(BLOCK).v NUM_CORES=$(PNR_THREADS) \
                POST_FINAL_REPORT_TCL=$(CURDIR)/syn/signoff.tcl

pnr:
	@mkdir -p $(PNR_OUT)
	@status=0; for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-block BLOCK=$$block || status=1; \
	done; \
	python3 tools/pnr_table.py $(abspath $(PNR_OUT)) $(PNR_BLOCKS) || status=1; \
	exit $$status

pnr-block:
	@test -n "$(BLOCK)" || { echo "pnr-block: BLOCK not set" >&2; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr-block: router not found" >&2; exit 1; }
	@rm -rf $(PNR_OUT)/$(BLOCK) && mkdir -p $(PNR_OUT)/$(BLOCK)
	@date +%s > $(PNR_OUT)/$(BLOCK)/start
	$(call syn_run,$(BLOCK),$(SYN_FLIST),$(PNR_DIR)/synth,$(PNR_DIR)/eq/in/stages)
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_DIR)/synth/$(BLOCK).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	set -o pipefail; $(FLOW_RUN) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  finish 2>&1 | tee $(PNR_DIR)/flow.log > /dev/null
	@date +%s > $(PNR_DIR)/routed
	@status=0; \
	  $(if $(wildcard syn/gls/tb_$(BLOCK).sv),$(MAKE) --no-print-directory pnr-gls BLOCK=$(BLOCK) || status=1;) \
	  $(MAKE) --no-print-directory pnr-eq BLOCK=$(BLOCK) || status=1; \
	  exit $$status

# Synthesized netlist from X with the cell and macro models, through reset
GLS_CELLS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

pnr-gls:
	@mkdir -p $(PNR_DIR)/gls
	cd $(PNR_DIR)/gls && $(SIM) $(SIM_FLAGS) -nospecify +incdir+$(CURDIR)/rtl/include \
	  $(addprefix $(CURDIR)/rtl/pkg/,vd_pkg.sv vd_axi_pkg.sv vd_dfi_pkg.sv vd_reg_pkg.sv) \
	  $(addprefix -v ,$(GLS_CELLS)) $(wildcard $(CURDIR)/syn/models/*.sv) $(PNR_DIR)/synth/$(BLOCK).v \
	  $(CURDIR)/syn/gls/tb_$(BLOCK).sv $(SIM_TOP) tb_$(BLOCK) $(SIM_SEED) > sim.log 2>&1; \
	  status=$$?; echo $$status > status; tail -n 1 sim.log; exit $$status

# The checker refuses inputs in its working folder, so they sit one below
pnr-eq:
	@mkdir -p $(EQ_DIR)/in
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	gatesyn ref --top $(BLOCK) $(foreach d,$(SYN_DEFINES),+define+$(d)) \
	  $(foreach l,$(SYN_LIBS),--lib $(l)) -F $(CURDIR)/$(SYN_FLIST) \
	  --findings $(EQ_DIR)/in/ref.found -o $(EQ_DIR)/in/ref.v > $(EQ_DIR)/ref.log 2>&1
	@{ echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(BLOCK)'"; \
	   echo "verilog_design2_top: '$(BLOCK)'"; \
	   echo "liberty_files: [$(subst $(space),$(comma)$(space),$(foreach l,$(SYN_LIBS),'$(l)'))]"; \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: [$(subst $(space),$(comma)$(space),$(foreach c,$(EQ_CLOCKS),'$(c)'))]"; \
	   $(if $(word 2,$(EQ_CLOCKS)),echo "control_rule: off";) \
	   echo "hints: ['in/stages']"; \
	   echo "budget_wall_s: $(EQ_WALL)"; \
	   echo "threads: $(PNR_THREADS)"; \
	   echo "report_json: 'eq.json'"; \
	   echo "log_file: 'eq.log'"; } > $(EQ_DIR)/job.yaml
	cd $(EQ_DIR) && eqcheck --config job.yaml > eqcheck.out 2>&1; \
	  status=$$?; echo $$status > $(EQ_DIR)/status; date +%s > $(EQ_DIR)/done; \
	  tail -n 1 eqcheck.out; exit $$status


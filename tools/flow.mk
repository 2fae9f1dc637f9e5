# =============================================================================
# flow.mk : tool commands behind the Makefile targets
# =============================================================================

# Simulator
SIM          ?= poppy sim
SIM_FLAGS    ?= --timescale 1ns/1ps
SIM_SEED      = --seed $(SEED)
SIM_TOP       = --top
SIM_PLUS      = +

# Synthesis lint: latches, loops, undriven and multiply driven nets
ELAB         ?= gatesyn lint --rules chip --no-latches --blackbox vd_clkgate

# Synthesis
SYNTH        ?= gatesyn

# ============================================================================
# tools.mk : command lines of the simulator and synthesis
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------
SIM_TOOL     := poppy
SIM_SEED     ?= 1
SIM_TIMEOUT  ?= 1800
# Every flop of the top starts from a random two-state value
SIM_RANDOM_STATE = --two-state=random:$(SIM_SEED) --two-state-module $(TOP)
SIM_RUN       = SIM_SEED=$(SIM_SEED) SIM_TIMEOUT=$(SIM_TIMEOUT) PYTHON=$(PYTHON) \
                bash tools/cocotb_poppy.sh
# Compile option that defines a macro, as $(call sim_define,NAME)
sim_define    = -D$(1)

# ----------------------------------------------------------------------------
# Gate-level simulation
# ----------------------------------------------------------------------------
# The netlist starts from X on the kit's RVT cell models, with their specify
# blocks off. The models set 10 ps precision, which cannot hold the bench's
# clock period, so the timescale is overridden.
GLS_CELL_DIR   = $(or $(ASAP7_DIR),$(FLOW_HOME)/platforms/asap7)/verilog/stdcell
GLS_CELLS      = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(wildcard $(GLS_CELL_DIR)/empty.v)
GLS_SIM_FLAGS := -nospecify --timescale-override 1ns/1ps

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
ELAB_TOOL    := gatesyn
ELAB_TIMEOUT ?= 900
ELAB_CMD      = timeout $(ELAB_TIMEOUT) gatesyn lint --top $(TOP) --rules chip \
                --no-latches -I$(INCLUDE) -f $(TOP_LIST)

# An error line in the log fails the check even if the exit code is 0.
ELAB_ERROR   := ^ERROR

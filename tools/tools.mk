# Vendor tool commands used by the top-level Makefile

SYNTH_LINT = gatesyn lint --rules chip --no-latches --blackbox kd_clock_gate
SIM4 = poppy sim
SIM4_TESTS = bash tools/sim4.sh

# Synthesis with gatesyn on ASAP7's slow corner, standard cells ahead of the macros.
# SYNTH_BY_INSTANCE also counts the cells of every instance, for the figures by unit.
SYNTH = gatesyn tools/synth.tcl $(SYNTH_THREADS) "$(SYNTH_LIBERTY)"
SYNTH_BY_INSTANCE = gatesyn tools/synth.tcl -by_instance $(SYNTH_THREADS) "$(SYNTH_LIBERTY)"
SYNTH_REPORT := python3 tools/synth_summary.py
SYNTH_THREADS ?= 4
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
include syn/macros.mk
SYNTH_LIBERTY := $(addprefix $(ASAP7_LIB_DIR)/, \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(addsuffix .lib,$(KD_MACROS)))

# Place and route with laypnr in place of openroad inside OpenROAD-flow-scripts
ROUTER_EXE := $(shell command -v laypnr)

# Equivalence of a netlist and its RTL with eqcheck, guided by the stages that synthesis keeps
EQUIV = bash tools/equiv.sh "$(SYNTH_LIBERTY)"

# Top-level test of a synthesized netlist in poppy, with the PDK's cell models
GATE_SIM = bash tools/gate_sim.sh

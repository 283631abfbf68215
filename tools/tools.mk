# Tool commands of the flow; every call that names a vendor tool lives here.

# SYNTHESIS LINT
# Reads the whole design and refuses latches, combinational loops, undriven
# and multiply driven nets.
ELAB_TOOL  ?= gatesyn
ELAB_FLAGS ?= lint --rules chip --no-latches --clock clk --reset rst_n

# elab_run(top, file list, log)
elab_run = $(ELAB_TOOL) $(ELAB_FLAGS) --top $(1) -f $(2) > $(3) 2>&1

# SYNTHESIS
# The large build with its RAM macros, flat, at the clock of the SDC. The log
# holds the results, the memories, the area and the worst endpoints; the
# summary lists the worst path of each unit.
SYNTH_TOOL ?= gatesyn

# synth_run(top, sdc, output folder, file lists)
synth_run = $(SYNTH_TOOL) tools/synth.tcl build $(1) $(3) $(2) $(4) > $(3)/synth.log 2>&1 && \
  $(PYTHON) tools/synth_units.py $(3)/synth.log > $(3)/units.txt

# SIMULATOR CHECK RUN
# One top-level test on Poppy with every bound checker, by hand or from the
# SVA runs of make formal. Poppy
# exits 0 when a cocotb test fails, so the script reads the results file and
# the simulator's own status (an assertion failure exits 1).
SIM_CHECK_BUILD ?= small
SIM_CHECK_TEST  ?= test_flow.HandshakeAlertCloseTest

sim-check:
	$(call sim_check_run,$(SIM_CHECK_BUILD),$(SIM_CHECK_TEST),$(BUILD_DIR)/sim-check)

# sim_check_run(build, MODULE.TEST, output folder)
sim_check_run = bash tools/sim_check.sh $(1) $(2) $(3)

# LAYOUT AND EQUIVALENCE
# pnr_unit.sh synthesizes one unit with gatesyn (--same-polarity, --stages),
# lays it out under the OpenROAD flow scripts with laypnr as OPENROAD_EXE,
# times it after routing and proves the routed netlist against the RTL with
# eqcheck. Only an eqcheck exit of 0 counts as proved.
# pnr_run(unit, build, steps)
pnr_run = bash tools/pnr_unit.sh $(1) $(2) $(3)

eqcheck: equivalence
.PHONY: eqcheck

# NETLIST SIMULATION
# The small build with its RAM macros, synthesized flat at the clock of the
# SDC, with every register in its own polarity so that its name and value
# match the source. Poppy then runs each test against the netlist, the kit's
# RVT cell models without timing and our views of the macros, four-state
# from X. The script reads the results file of each run.
GATE_SIM_BUILD ?= small
GATE_SIM_TESTS ?= test_gate.control_outputs_known_after_reset test_flow.HandshakeAlertCloseTest
GATE_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz
GATE_MACRO_LIBS = $(sort $(wildcard $(GATE_LIB_DIR)/fakeram*.lib $(GATE_LIB_DIR)/fakeregfile*.lib))
GATE_SYNTH_FLAGS ?= --same-polarity --threads 4 --profile \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'

# gate_synth_run(top, sdc, netlist, file lists): the log and the cell counts
# go beside the netlist, and the line with the cell count and slack is shown.
# Standard cells come first, as they set the time unit.
gate_synth_run = ( $(SYNTH_TOOL) --top $(1) \
  $(addprefix --lib $(GATE_LIB_DIR)/asap7sc7p5t_,$(GATE_CELL_LIBS)) \
  $(addprefix --lib ,$(GATE_MACRO_LIBS)) \
  --sdc $(2) $(GATE_SYNTH_FLAGS) --stat $(dir $(3))cells.txt -o $(3) \
  $(addprefix -f ,$(4)) > $(dir $(3))synth.log 2>&1 && \
  grep -h '^Note: \[FLOW-040\]' $(dir $(3))synth.log )

# gate_sim_run(build, netlist, output folder, tests)
gate_sim_run = bash tools/gate_sim.sh $(1) $(2) $(3) $(4)

# gate_rtl_run(build, output folder): the start-up test on the RTL, also from
# X. Synthesis gives some registers without a reset a power-up value, so the
# netlist alone can show a bit known that the RTL leaves at X.
GATE_RTL_TEST ?= test_gate.control_outputs_known_after_reset
gate_rtl_run = bash tools/sim_check.sh $(1) $(GATE_RTL_TEST) $(2)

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
# One top-level test on Poppy with every bound checker, outside CI. Poppy
# exits 0 when a cocotb test fails, so the script reads the results file and
# the simulator's own status (an assertion failure exits 1).
SIM_CHECK_BUILD ?= small
SIM_CHECK_TEST  ?= test_flow.HandshakeAlertCloseTest

sim-check:
	bash tools/sim_check.sh $(SIM_CHECK_BUILD) $(SIM_CHECK_TEST) $(BUILD_DIR)/sim-check

# LAYOUT AND EQUIVALENCE
# pnr_unit.sh synthesizes one unit with gatesyn (--same-polarity, --stages),
# lays it out under the OpenROAD flow scripts with laypnr as OPENROAD_EXE,
# times it after routing and proves the routed netlist against the RTL with
# eqcheck. Only an eqcheck exit of 0 counts as proved.
# pnr_run(unit, build, steps)
pnr_run = bash tools/pnr_unit.sh $(1) $(2) $(3)

eqcheck: equivalence
.PHONY: eqcheck

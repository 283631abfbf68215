# Tool commands of the flow; every call that names a vendor tool lives here.

# SYNTHESIS LINT
# Reads the whole design and refuses latches, combinational loops, undriven
# and multiply driven nets.
ELAB_TOOL  ?= gatesyn
ELAB_FLAGS ?= lint --rules chip --no-latches --clock clk --reset rst_n

# elab_run(top, file list, log)
elab_run = $(ELAB_TOOL) $(ELAB_FLAGS) --top $(1) -f $(2) > $(3) 2>&1

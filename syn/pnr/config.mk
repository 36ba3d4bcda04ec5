# Sylvite-LSR unit layout on ASAP7

# Synthesis, corners and macro settings come from the synthesis config.
include $(SLR_ROOT)/syn/asap7/config.mk

# One layout of syn/pnr/layouts.txt per flow run. PNR_LAYOUT names its work
# folders, PNR_PARAMS sets parameters of the module and PNR_DEFINES adds
# the defines of a reduced size.
export DESIGN_NICKNAME = $(or $(PNR_LAYOUT),$(SLR_UNIT))
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export VERILOG_DEFINES += $(PNR_DEFINES)

# The glue of a unit is laid out with its parts, named by PNR_PARTS, taken
# out and their connections made ports.
export SYNTH_BLACKBOXES = $(strip $(SLR_BLACKBOXES) $(PNR_PARTS))
export SYNTH_CANONICALIZE_TCL = $(if $(PNR_PARTS),$(SLR_ROOT)/syn/pnr/glue.tcl)

export SDC_FILE = $(SLR_ROOT)/syn/pnr/constraint.sdc

# floorplan with room for the register-file tiles and their halos
export CORE_UTILIZATION ?= $(or $(PNR_UTILIZATION),40)
export PLACE_DENSITY_LB_ADDON = 0.20

# write the slack of each corner apart after the final report
export POST_FINAL_REPORT_TCL = $(SLR_ROOT)/syn/pnr/corners.tcl

# Sylvite-LSR unit layout on ASAP7

# Synthesis, corners and macro settings come from the synthesis config.
include $(SLR_ROOT)/syn/asap7/config.mk

export SDC_FILE = $(SLR_ROOT)/syn/pnr/constraint.sdc

# floorplan with room for the register-file tiles and their halos
export CORE_UTILIZATION ?= $(or $(PNR_UTILIZATION_$(SLR_UNIT)),40)

# These units have more ports than the die edge holds at 40%, so their
# core is made larger until the pins fit at the default pin spacing.
PNR_UTILIZATION_slr_ctxq = 30
export PLACE_DENSITY_LB_ADDON = 0.20

# write the slack of each corner apart after the final report
export POST_FINAL_REPORT_TCL = $(SLR_ROOT)/syn/pnr/corners.tcl

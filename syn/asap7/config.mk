# Sylvite-LSR unit synthesis on ASAP7

# One unit per flow run. SLR_UNIT names the module, SLR_BLACKBOXES the units
# that the top-level glue run leaves as instances.
export DESIGN_NAME = $(SLR_UNIT)
export DESIGN_NICKNAME = $(SLR_UNIT)
export PLATFORM = asap7

# expand the shipped file list
SLR_UNIT_LISTS := $(shell sed -n 's/^-F //p' $(SLR_ROOT)/rtl/slr.f)
export VERILOG_FILES = $(foreach list,$(SLR_UNIT_LISTS),$(addprefix $(SLR_ROOT)/rtl/$(dir $(list)),$(shell cat $(SLR_ROOT)/rtl/$(list))))
export VERILOG_DEFINES = -D SLR_ASAP7_MACROS
export SDC_FILE = $(SLR_ROOT)/syn/asap7/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
export SYNTH_BLACKBOXES = $(SLR_BLACKBOXES)

# Small arrays are kept in flops on purpose, and every deep one sits behind
# the RAM wrappers. The flow's RAM check stops any inferred memory above
# this size that was left outside them.
export SYNTH_MEMORY_MAX_BITS = 8192

# register-file tiles behind slr_ram_1r1w
SLR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SLR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SLR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The tiles come with a typical view only (tt_1.0_25.0, flat tables), so
# both corners time them with that one model.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE =

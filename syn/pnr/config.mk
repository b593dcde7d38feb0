# Layout of one block on ASAP7. The block comes from DESIGN_NAME, and its
# constraints from syn/<block>.sdc or else the shared unit file.

export DESIGN_NAME ?= gnl_top
export PLATFORM = asap7

SYN_DIR = $(abspath $(dir $(DESIGN_CONFIG))..)
export SDC_FILE = $(firstword $(wildcard $(SYN_DIR)/$(DESIGN_NAME).sdc) $(SYN_DIR)/gnl_unit.sdc)

# Slow corner for the build, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every RAM macro that the wrappers may pick
RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The fakeram views carry no layout, so their GDS cells stay empty
export GDS_ALLOW_EMPTY = fake.*

export PLACE_DENSITY = 0.60

export MACRO_PLACE_HALO = 2 2

# The register files of gnl_trk go in two columns with their pin edge facing
# the core, because the macro placer can turn that edge to the core boundary
POST_MACRO_PLACE_TCL_gnl_trk = $(SYN_DIR)/pnr/macro_columns.tcl
export POST_MACRO_PLACE_TCL = $(POST_MACRO_PLACE_TCL_$(DESIGN_NAME))

# gnl_code holds two 2048x39 macros of 167 um, which a square core at 40% is too small for
CORE_UTILIZATION_gnl_code = 20
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(DESIGN_NAME)),40)

# The 28 register files of gnl_trk need 14 a column, about 266 um, where a
# square core would be 174 um high
CORE_ASPECT_RATIO_gnl_trk = 2.6
export CORE_ASPECT_RATIO = $(or $(CORE_ASPECT_RATIO_$(DESIGN_NAME)),1.0)

# Hold fixes made before routing lose a few ps to the routed wires. gnl_loop
# keeps 12 ps. With 10 ps routing took 14 ps of hold from its state RAM's
# address pins, and with 15 ps the hold buffers on the path from i_seed_valid
# to the hand-off register missed setup. gnl_acq keeps 20 ps, because with
# 10 ps routing left the data pins of its snapshot RAM short of hold.
HOLD_SLACK_MARGIN_gnl_loop = 12
HOLD_SLACK_MARGIN_gnl_acq = 20
export HOLD_SLACK_MARGIN = $(or $(HOLD_SLACK_MARGIN_$(DESIGN_NAME)),10)

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr/signoff.tcl

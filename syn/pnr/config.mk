# Layout of one unit at a time: DESIGN names the unit's top module and NS its width

PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
DESIGN ?= tg_seq
NS ?= 8

export PLATFORM = asap7
export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)_ns$(NS)
export SDC_FILE = $(PNR_DIR)../constraints.sdc
export ABC_CLOCK_PERIOD_IN_PS = 1875

# Slow and fast corners for repair and sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired to 5 ps, because extraction after routing took up to 1 ps from hold paths that
# repair had just met at the fast corner. A larger margin makes repair pad nearly every endpoint
# and stop at its buffer limit before the last ones are met.
export HOLD_SLACK_MARGIN = 5

# tg_cpr lost 11 ps of hold between global and detailed routing and ended 5.8 ps short at the fast
# corner with 5 ps. Its repair after clock tree synthesis stops at the buffer limit with either
# margin, and the repair after global routing meets 15 ps within its own limit. tg_tr on the
# determinant detector lost 5.8 ps the same way and ended 0.2 ps short.
ifneq ($(filter tg_cpr tg_tr,$(DESIGN)),)
export HOLD_SLACK_MARGIN = 15
endif

# Floorplan
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.65

# RAM macros appear only in tg_demap at full width
ifeq ($(DESIGN)_$(NS),tg_demap_128)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
	$(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
endif

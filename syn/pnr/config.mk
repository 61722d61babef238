# ============================================================================
# config.mk  OpenROAD flow settings for one unit of opk_tmr_top
# ============================================================================

# Set by syn/pnr.mk: PNR_REPO, PNR_BUILD (large or small), PNR_UNIT (instance
# path below the vote path or the control part of opk_tmr_top, such as
# u_fault_class or u_bus_voter.u_w_lane), PNR_TOP (opk_tmr_top, or the layout
# harness of a unit at reduced size)

PNR_TOP ?= opk_tmr_top

PNR_FILE_LIST := $(PNR_REPO)/rtl/opk_$(PNR_BUILD).f

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM        = asap7
export DESIGN_NICKNAME = $(PNR_BUILD)_$(patsubst u_%,%,$(PNR_UNIT))
export PNR_UNIT

# The flow elaborates the whole top, so that each unit gets the parameters of
# its build, and the synthesis hook then makes the unit the top under the
# flow's design name. A unit at reduced size is elaborated inside its harness
# instead, which sets the reduced configuration.
export DESIGN_NAME            = $(PNR_TOP)
export SYNTH_CANONICALIZE_TCL = $(PNR_REPO)/syn/pnr/unit.tcl

PNR_HARNESS_FILES = $(if $(filter-out opk_tmr_top,$(PNR_TOP)), \
                      $(PNR_REPO)/syn/pnr/opk_pnr_pkg.sv $(PNR_REPO)/syn/pnr/$(PNR_TOP).sv)

# A unit above 40,000 cells is laid out as its listed sub-instances, each at
# the size of the build, and the unit itself keeps only the logic between
# them. The hook cuts the sub-instances out at their ports.
PNR_CUT_u_bus_voter = u_aw_lane u_w_lane u_ar_lane u_iack_lane
PNR_CUT_u_rollback  = u_read_merge u_store_hold

export PNR_CUT = $(PNR_CUT_$(PNR_UNIT))

export VERILOG_FILES        = $(addprefix $(PNR_REPO)/,$(shell grep '\.sv$$' $(PNR_FILE_LIST))) \
                              $(PNR_HARNESS_FILES)
export VERILOG_INCLUDE_DIRS = $(PNR_REPO)/rtl
export VERILOG_DEFINES      = -D OPK_ASAP7 $(shell sed -n 's/^+define+/-D /p' $(PNR_FILE_LIST))
export SDC_FILE             = $(PNR_REPO)/syn/pnr/opk_unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# The W lane keeps 3 x 16 records of 73 bits in flops, as in make synth. The
# flow's memory check counts the ring as 4 rows of 1,168 bits (4,672), one
# row more than is written, so the limit is raised for that unit only.
PNR_MEMORY_BITS                      = 4096
PNR_MEMORY_BITS_u_bus_voter.u_w_lane = 4672

export SYNTH_MEMORY_MAX_BITS = $(or $(PNR_MEMORY_BITS_$(PNR_UNIT)),$(PNR_MEMORY_BITS))

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------

export CORNER           = WC
export CORNERS          = WC BC
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE   =

# ----------------------------------------------------------------------------
# Floorplan and placement per unit
# ----------------------------------------------------------------------------

PNR_UTILIZATION                       = 50
PNR_DENSITY_ADDON                     = 0.20
PNR_UTILIZATION_u_bus_voter.u_aw_lane = 45
PNR_UTILIZATION_u_bus_voter.u_w_lane  = 45
PNR_UTILIZATION_u_bus_voter.u_ar_lane = 45
PNR_UTILIZATION_u_retire_align        = 45

# The logic left between cut sub-instances is small, but every port of a cut
# sub-instance becomes a pin of the unit. Its die is therefore sized by the
# pin count (5,333 and 1,506 pin bits on the small build, about 0.1 um of edge
# per pin), and the utilization is not set.
PNR_DIE_u_rollback    = 0 0 140 140
PNR_CORE_u_rollback   = 2 2 138 138
PNR_DIE_u_bus_voter   = 0 0 44 44
PNR_CORE_u_bus_voter  = 2 2 42 42

PNR_DIE  = $(PNR_DIE_$(PNR_UNIT))
PNR_CORE = $(PNR_CORE_$(PNR_UNIT))

ifneq ($(PNR_DIE),)
export DIE_AREA               = $(PNR_DIE)
export CORE_AREA              = $(PNR_CORE)
else
export CORE_UTILIZATION       = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),$(PNR_UTILIZATION))
endif
export CORE_ASPECT_RATIO      = 1
export CORE_MARGIN            = 2
export PLACE_DENSITY_LB_ADDON = $(or $(PNR_DENSITY_ADDON_$(PNR_UNIT)),$(PNR_DENSITY_ADDON))

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# The flow repairs hold only on estimated parasitics, before detailed routing,
# and extraction took up to 11 ps off a hold slack in the routed units. Hold
# is therefore repaired to 15 ps. In the sequence engine that margin needs
# more hold buffers than repair_timing may insert (a fifth of the unit's
# cells) on the inputs that go straight into the copy registers, so it is
# repaired to 6 ps there, above the 5.3 ps that extraction took off there.
PNR_HOLD_MARGIN          = 15
PNR_HOLD_MARGIN_u_resync = 6

export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),$(PNR_HOLD_MARGIN))

# The read merge missed setup by 12.5 ps at the slow corner on the path from
# the AR input to the hit output, where the flow's repair had stopped at zero
# slack on the parasitics of global routing. Its repair aims 30 ps
# higher. The other units keep the flow's default of no margin.
PNR_SETUP_MARGIN_u_rollback.u_read_merge = 30

ifneq ($(PNR_SETUP_MARGIN_$(PNR_UNIT)),)
export SETUP_SLACK_MARGIN = $(PNR_SETUP_MARGIN_$(PNR_UNIT))
endif

# ============================================================================
# config.mk  OpenROAD flow configuration for ASAP7
# ============================================================================

# syn/run.sh sets WD_RTL_DIR to its snapshot of rtl/ and WD_TOP to the block
# (wd_lsu, or one unit for the unit-by-unit layout). WD_FILES is a file list
# with paths relative to WD_RTL_DIR.
WD_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
WD_RTL_DIR ?= $(WD_SYN_DIR)../rtl
WD_TOP     ?= wd_lsu
WD_FILES   ?= $(WD_RTL_DIR)/wd_lsu.f

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = $(WD_TOP)
export DESIGN_NICKNAME    = $(WD_TOP)

export VERILOG_FILES     := $(addprefix $(WD_RTL_DIR)/,$(shell grep -v '^\s*\(//\|$$\)' $(WD_FILES)))
export SDC_FILE           = $(WD_SYN_DIR)constraint.sdc
export VERILOG_DEFINES    = -D SYNTHESIS

ifeq ($(WD_TOP),wd_lsu)
export VERILOG_TOP_PARAMS = TRACK_ALL_GPRS 1 STACK_CACHE 1 FED 1
endif

# ----------------------------------------------------------------------------
# Reduced sizes for the layout
# ----------------------------------------------------------------------------

# A unit past 40,000 cells at full size is laid out with these overrides of
# its own parameters. syn/run.sh pnr sets WD_REDUCED, and make synth leaves
# every unit at full size. A unit without a line here is laid out at full
# size. A sizing trial may set WD_REDUCED_<unit> in the environment.
#
# Cells after synthesis at the reduced size (WD_REDUCED=1 syn/run.sh unit)
# and at full size (make synth) are listed below.
#
#   unit        reduced        full
#   wd_rvt       29,491     387,886
#   wd_lq        50,195     296,719
#   wd_sq        27,657     198,491
#   wd_mhu       33,009     185,569
#   wd_eau       30,516      84,933
#   wd_sc        27,429      68,267
#   wd_dtlb      29,996      55,639
#   wd_dc        27,842      43,064
#
# The tracker keeps sp and s0, one checkpoint, two decode slots and the first
# three learn ports. The load queue is at its smallest build. The miss
# handling unit has 40,912 cells with two MSHRs, so it keeps one. The stack
# cache keeps its four ways and both read ports with 8 of its 32 sets, and
# its data banks move to the 64-row register file. The data cache keeps 4 of
# its 8 ways, which leaves less than half of its flop-held MESI, pin and
# pseudo-LRU state and half of its data macros, and every RAM keeps the macro
# shape of the full size.
WD_REDUCED_wd_rvt        ?= TRACK_ALL_GPRS 0 NUM_CKPT 1 DECODE_SLOTS 2 LEARN_PORTS 3
WD_REDUCED_wd_lq         ?= ENTRIES 8
WD_REDUCED_wd_sq         ?= ENTRIES 4 CB_DEPTH 1
WD_REDUCED_wd_mhu        ?= MSHR_DEPTH 1 WB_DEPTH 2
WD_REDUCED_wd_eau        ?= UTLB_DEPTH 4 EIQ_DEPTH 8 FED_DEPTH 8
WD_REDUCED_wd_sc         ?= SETS 8
WD_REDUCED_wd_dtlb       ?= ENTRIES 24
WD_REDUCED_wd_dc         ?= WAYS 4

ifeq ($(WD_REDUCED),1)
ifneq ($(WD_REDUCED_$(WD_TOP)),)
export VERILOG_TOP_PARAMS = $(WD_REDUCED_$(WD_TOP))
endif
endif

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Every top is mapped module by module, so that repeated units (slots,
# entries, ports) are mapped once and ABC runs on pieces of a tractable size.
# The block shell keeps its units as black boxes, filled in by syn/run.sh with
# the netlists of the unit runs.
ifeq ($(WD_BLACKBOX_UNITS),)
export SYNTH_HIERARCHICAL ?= 1
else
export SYNTH_HIERARCHICAL = 0
export SYNTH_BLACKBOXES   = $(WD_BLACKBOX_UNITS)
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------

WD_MACROS                 = fakeram_256x64 fakeram7_64x256 fakeregfile_128x64 \
                            fakeregfile_64x64
export ADDITIONAL_LEFS    = $(foreach m,$(WD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(WD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# Lower utilization and density for every unit, to cut detailed-routing passes
export CORE_UTILIZATION  ?= 30
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.45

# The units below pass nets from an input to an output in the same cycle
# through windows of 100 to 700 ps. Placement puts a buffer at every port,
# which takes 150 to 200 ps of such a path, while in the joined block these
# nets meet no port. Their ports are left unbuffered, and the driving cell
# and load of the constraint file stand for the unit on the far side.
WD_UNBUFFERED_UNITS       = wd_mhu wd_sc wd_dc
ifneq ($(filter $(WD_TOP),$(WD_UNBUFFERED_UNITS)),)
export DONT_BUFFER_PORTS  = 1
endif

# Clock tree buffers up to x8, since a BUFx24 leaf buffer of the stack cache
# could not be legalized between its macros (DPL-0036)
export CTS_BUF_LIST      ?= BUFx4_ASAP7_75t_R BUFx8_ASAP7_75t_R

# Hold is repaired at the WC corner on global-route parasitics and never
# after detailed routing, so it is repaired to 30 ps to cover the change to
# the extracted parasitics and to the BC clock tree of the final layout.
export HOLD_SLACK_MARGIN ?= 30

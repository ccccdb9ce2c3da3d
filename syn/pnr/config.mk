# IMD_TOP names the unit, or its reduced wrapper (imd_<unit>_small)
export DESIGN_NAME     = $(IMD_TOP)
export DESIGN_NICKNAME = $(IMD_TOP)
export PLATFORM        = asap7

export VERILOG_FILES   = $(addprefix $(IMD_ROOT)/,$(shell cat $(IMD_ROOT)/rtl/imd.f)) \
                         $(wildcard $(IMD_ROOT)/syn/pnr/$(IMD_TOP).sv)
export VERILOG_DEFINES = -D IMD_FAKERAM
export SDC_FILE        = $(IMD_ROOT)/syn/pnr/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The response slots and segment read slots stay in flops up to 8,192 bits,
# as in the unit synthesis. Every RAM wrapper over 4,096 bits is a macro.
export SYNTH_MEMORY_MAX_BITS = 8192

# MACROS
IMD_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach m,$(IMD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(IMD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# CLOCK AT THE PORTS
# Insertion delay in ps expected at a unit's flops, the source latency of
# the virtual clock that times its ports. 400 ps is the tree that the
# reduced scheduler built on a 40% floorplan (421 ps), the largest unit
# laid out that had no macro walls across its flops.
export IMD_CLOCK_LATENCY ?= 400

# PER-UNIT SETTINGS
# The scheduler's first layout met setup by only 1.8 ps after global routing,
# which detailed routing does not keep, so its repair aims 40 ps past zero.
ifeq ($(IMD_TOP),imd_sched_small)
export SETUP_SLACK_MARGIN = 40
endif

# The DMA's ports are left without buffers. Its paths from a handshake input
# straight to an output have 60 to 70 ps between the two budgets, and the
# buffers that placement puts on both ports take about 50 ps of it. The
# budgets were measured on netlists without port buffers.
ifeq ($(IMD_TOP),imd_dma)
export DONT_BUFFER_PORTS = 1
endif

# The rule memory's first layout failed hold repair after the clock tree, at
# -517 ps. Its 16 RAM macros and 3,497 port bits spread the flops over a
# 350 um die, so the clock tree reached up to 880 ps of insertion delay
# against the 100 ps minimum input delay. A denser floorplan and the clock
# pin at the middle of an edge shorten the tree. Its ports are timed for a
# tree of 800 ps, the middle of the 724 to 882 ps that it reached.
ifeq ($(IMD_TOP),imd_rulemem_small)
export CORE_UTILIZATION = 65
export IO_CONSTRAINTS   = $(IMD_ROOT)/syn/pnr/imd_rulemem_small.io.tcl
export IMD_CLOCK_LATENCY = 800
endif


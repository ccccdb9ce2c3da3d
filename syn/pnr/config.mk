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
# A unit without a die of its own is sized by utilization (set at the end).
export PLACE_DENSITY ?= 0.60

# CLOCK AT THE PORTS
# The ports are timed against the clock pin of the flop with the median
# insertion delay once the tree is built (constraint.sdc), and the clock-tree
# stage's timing repair runs after that move.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(IMD_ROOT)/syn/pnr/cts_ports.tcl

# PER-UNIT SETTINGS
# The scheduler's first layout met setup by only 1.8 ps after global routing,
# which detailed routing does not keep, so its repair aims 40 ps past zero.
ifeq ($(IMD_TOP),imd_sched_small)
export SETUP_SLACK_MARGIN = 40
endif

# MACRO FLOORPLANS
# Units with RAM macros place them with syn/pnr/macros.tcl in columns of
# two whose pin edges face a channel, and put the clock pin at the middle of
# the bottom edge (syn/pnr/clock_pin.tcl), the point of an edge nearest the
# centre of the tree. The automatic macro placer took over 20 minutes on the
# rule memory, and its run on the completion unit was stopped for memory.

# The rule memory holds 16 fakeram7_256x256 (33.25 by 84 um), four to a
# bank. Each bank takes one channel of 30 um for the about 2,100 signal
# pins of its macros, and the two halves of a bank stand above and below a
# strip of 60 um that holds the crossbar. The core leaves 11 um beside the
# 398 by 228 um array for the port logic, and the die a further 5 um for
# pin access, because the macros block M1 to M4. The crossbar joins the read
# data of all four channels, much of it over the lower row between the two
# middle channels on M6 alone, so the strip is wider than the crossbar's
# cells need and the global router keeps less reserve on M4 and M6.
ifeq ($(IMD_TOP),imd_rulemem_small)
export DIE_AREA          = 0 0 430 260
export CORE_AREA         = 5 5 425 255
export IMD_MACRO_COLUMNS = 8
export IMD_MACRO_CHANNEL = 30
export IMD_MACRO_STRIP   = 60
export FASTROUTE_TCL     = $(IMD_ROOT)/syn/pnr/imd_rulemem_small_fastroute.tcl
endif

# The completion unit holds eight fakeregfile_128x64 (8.36 by 33.6 um), six
# of the record table and two of the drop counts, in two rows of two pairs
# with 10 um channels and a strip of 10 um between the rows. One row of
# eight is 118.9 um wide, more than the core of about 116 um at 40%
# utilization.
ifeq ($(IMD_TOP),imd_cpl_small)
export IMD_MACRO_COLUMNS = 4
export IMD_MACRO_CHANNEL = 10
export IMD_MACRO_STRIP   = 10
endif

# The flow store at the reduced configuration holds three fakeram7_2048x39
# (20.33 by 166.6 um), which stand in one row as one pair and a single
# column, because a second row would make the array over 330 um tall.
ifeq ($(IMD_TOP),imd_flowctx_small)
export IMD_MACRO_COLUMNS = 4
export IMD_MACRO_CHANNEL = 15
endif

# Ingress holds the cutter's block ring of 512 entries in four
# fakeregfile_128x64 (8.36 by 33.6 um), in one row of two pairs with 10 um
# channels, in the middle of a core sized by utilization.
ifeq ($(IMD_TOP),imd_ingress_small)
export IMD_MACRO_COLUMNS = 4
export IMD_MACRO_CHANNEL = 10
endif

# The segment buffer holds its eight banks in fakeram7_64x256 (33.25 by
# 46.8 um), in two rows of two pairs with 20 um channels and a strip of
# 30 um for the lane fetch ports between the rows.
ifeq ($(IMD_TOP),imd_segbuf_small)
export IMD_MACRO_COLUMNS = 4
export IMD_MACRO_CHANNEL = 20
export IMD_MACRO_STRIP   = 30
endif

# The scheduler holds twelve fakeregfile_128x64 in two rows of three pairs,
# with a strip of 20 um for the dispatch logic between the rows, because one
# row of twelve is wider than its core at 40% utilization.
ifeq ($(IMD_TOP),imd_sched_small)
export IMD_MACRO_COLUMNS = 6
export IMD_MACRO_CHANNEL = 10
export IMD_MACRO_STRIP   = 20
endif

# The register block holds the record counters in 40 fakeregfile_32x46
# (6.08 by 16.8 um), in four rows of five pairs with 12 um channels. Each
# channel takes about 1,200 pins of eight macros on M4 at a pitch of 0.1 um,
# so the core is sized at 30% utilization to leave room around the array.
ifeq ($(IMD_TOP),imd_regs_small)
export IMD_MACRO_COLUMNS = 10
export IMD_MACRO_CHANNEL = 12
export IMD_MACRO_STRIP   = 10
export CORE_UTILIZATION  = 30
endif

# REPAIR MARGINS
# Every unit repairs slew to 20% inside the limit, which is the transition
# that the port budgets give each unit input. The flow repairs on parasitics
# estimated up to global routing, and the check reads the extracted ones
# after detailed routing. The report path, the completion unit and the
# register block therefore also repair hold to 20 ps past zero at either
# corner, and the last two setup to 20 ps and capacitance to 20%.
export SLEW_MARGIN = 20
ifneq ($(filter $(IMD_TOP),imd_report_small imd_cpl_small imd_regs_small),)
export HOLD_SLACK_MARGIN = 20
endif
ifneq ($(filter $(IMD_TOP),imd_cpl_small imd_regs_small),)
export SETUP_SLACK_MARGIN = 20
export CAP_MARGIN         = 20
endif

ifdef IMD_MACRO_COLUMNS
export MACRO_PLACEMENT_TCL = $(IMD_ROOT)/syn/pnr/macros.tcl
export IO_CONSTRAINTS      = $(IMD_ROOT)/syn/pnr/clock_pin.tcl
endif

ifndef DIE_AREA
export CORE_UTILIZATION ?= 40
endif

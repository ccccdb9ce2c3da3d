export DESIGN_NAME     = $(IMD_TOP)
export DESIGN_NICKNAME = $(IMD_TOP)
export PLATFORM        = asap7

export VERILOG_FILES   = $(addprefix $(IMD_ROOT)/,$(shell cat $(IMD_ROOT)/rtl/imd.f))
export VERILOG_DEFINES = -D IMD_FAKERAM
export SDC_FILE        = $(IMD_ROOT)/syn/synth/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ABC's speed script had not mapped the rule memory crossbar after 45 minutes
# on this machine, so that unit is mapped with the area script. Its timing is
# pessimistic, never optimistic.
IMD_AREA_UNITS = imd_rulemem
export ABC_AREA = $(if $(filter $(IMD_TOP),$(IMD_AREA_UNITS)),1,0)

# The crossbar response slots and the segment read slots are register files
# of 16 entries read by every lane at once, so they stay in flops although
# the widest holds 8,192 bits. Every RAM wrapper over 4,096 bits is a macro.
export SYNTH_MEMORY_MAX_BITS = 8192

# MACROS
IMD_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39 \
             fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(IMD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(IMD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

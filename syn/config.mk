export PLATFORM    = asap7
export DESIGN_NAME = dcf_top

export SYN_DIR  := $(realpath $(dir $(DESIGN_CONFIG)))
export REPO_DIR := $(realpath $(SYN_DIR)/..)

export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/top.f))
export SDC_FILE      = $(SYN_DIR)/constraint.sdc

# macro branch of the RAM wrappers
export VERILOG_DEFINES = -D DCF_SYNTH_MACROS

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# ABC maps each kept unit on its own. The flat design ran for more than 45 minutes in one ABC
# call and did not finish, so units over the keep size stay separate modules in the netlist.
export SYNTH_HIERARCHICAL      ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 10000

# The limit was raised for the read tracker's 256 x 31-bit PPA table, which is now a packed array
# and no longer inferred as a memory. It stays raised until a dcf_top run shows that no other
# inferred memory is over 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 8192

# the flow's adder map is not used
export ADDER_MAP_FILE :=

export FAKERAMS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
  fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
  fakeram_256x128 fakeram_256x64 fakeram_512x8 fakeram_64x22 fakeram_64x20 fakeram_32x46 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY = fake.*

export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION  = 40
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2

export TMPDIR = /tmp

export CKD_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
export CKD_RTL_DIR := $(abspath $(CKD_SYN_DIR)/../rtl)

export DESIGN_NAME ?= ckd_top
export PLATFORM = asap7

# source list, with nested -F lists expanded and paths taken relative to rtl/
ckd_file_list = $(if $(1),$(call ckd_file_words,$(file <$(CKD_RTL_DIR)/$(1))))
ckd_file_words = $(if $(1),$(if $(filter -F -f,$(firstword $(1))),$(call ckd_file_list,$(word 2,$(1))) $(call ckd_file_words,$(wordlist 3,$(words $(1)),$(1))),$(CKD_RTL_DIR)/$(firstword $(1)) $(call ckd_file_words,$(wordlist 2,$(words $(1)),$(1)))))

# A unit run also reads the files of its own unit that the list does not name
# yet, so a unit can be measured before it joins the top level.
CKD_LISTED_FILES := $(call ckd_file_list,ckd_top.f)
CKD_UNIT_FILES := $(filter-out $(CKD_LISTED_FILES),$(wildcard $(CKD_RTL_DIR)/$(DESIGN_NAME)_*.sv))
export VERILOG_FILES = $(CKD_LISTED_FILES) $(CKD_UNIT_FILES)

# the flow defines SYNTHESIS for slang already, so this only states it
export VERILOG_DEFINES = -D SYNTHESIS

export SDC_FILE = $(CKD_SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
# Booth encoding halves the partial products of every multiplier, and the
# multipliers hold most of the datapath cells.
export SYNTH_ARGS = -noabc -booth
# Flat synthesis lets abc work across module boundaries. Flops and macros
# keep their instance path, which is enough to sort paths by unit.
export SYNTH_HIERARCHICAL = 0

# abc's area script maps the largest units in 8 to 12 minutes, where the
# speed script took 30 minutes for ckd_ls alone. Set ABC_AREA=0 for the
# faster netlist.
export ABC_AREA ?= 1

# every RAM macro the wrappers can pick
CKD_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
             fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(CKD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CKD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# empty adder map, so adders stay yosys carry-lookahead logic instead of
# chains of full-adder cells
export ADDER_MAP_FILE :=

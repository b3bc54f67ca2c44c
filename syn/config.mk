# Grassquit-PTP synthesis on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = gq_ptp_top
export DESIGN_NICKNAME = gq_ptp_top

# Paths
GQ_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
export GQ_SYN_DIR ?= $(GQ_ROOT)/build/syn
export GQ_SYN_SRC ?= $(GQ_SYN_DIR)/src
export WORK_HOME = $(GQ_SYN_DIR)

# Sources from the snapshot that make synth takes of rtl/gq_ptp.f
export VERILOG_FILES = $(addprefix $(GQ_SYN_SRC)/,$(shell cat $(GQ_SYN_SRC)/rtl/gq_ptp.f))
export SDC_FILE = $(GQ_ROOT)/syn/constraints.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -DGQ_RAM_MACROS
export ADDER_MAP_FILE :=

# Raise the memory limit for two arrays that are not RAMs. Yosys infers the
# servo program table (256 x 37) as a ROM and the tx rewrite pipe stages
# (16 x 293) as a memory, and both become logic and flops. Every RAM goes
# through gq_ram_1r1w, which maps arrays over 4,096 bits to the macros, and
# report.py flags a wrapper array over 4,096 bits that stays in flops.
export SYNTH_MEMORY_MAX_BITS = 10000

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Machine share
export NUM_CORES = 4

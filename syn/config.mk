# Grassquit-PTP synthesis and layout on ASAP7

export PLATFORM = asap7

# Design
# GQ_UNIT names one unit (gq_fup) to build alone through its block in
# syn/blocks. Left empty, the whole core gq_ptp_top is built.
export GQ_UNIT ?=
export DESIGN_NAME = $(if $(GQ_UNIT),$(GQ_UNIT)_blk,gq_ptp_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Paths
GQ_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)
export GQ_SYN_DIR ?= $(GQ_ROOT)/build/syn
export GQ_SYN_SRC ?= $(GQ_SYN_DIR)/src
export WORK_HOME = $(GQ_SYN_DIR)

# Sources from the snapshot that make synth or make pnr takes
export VERILOG_FILES = $(addprefix $(GQ_SYN_SRC)/,$(shell cat $(GQ_SYN_SRC)/rtl/gq_ptp.f) \
                         $(if $(GQ_UNIT),syn/blocks/$(GQ_UNIT)_blk.sv))
export SDC_FILE = $(GQ_SYN_SRC)/syn/constraints.sdc

# Reduced sizes
# GQ_PARAMS_<unit> holds top parameters of a block, as name value pairs, for a
# unit that is too large to route whole. A block takes such a parameter only
# if it declares it and passes it to its unit.
# The match store is laid out with 8 of its 64 entries. Its entry data and
# key copy RAMs keep all 64 words, so that they stay in the same macros as in
# the full store instead of falling into flops.
GQ_PARAMS_gq_match ?= ENTRIES 8 DATA_WORDS 64
export VERILOG_TOP_PARAMS = $(GQ_PARAMS_$(GQ_UNIT))

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -DGQ_RAM_MACROS
export ADDER_MAP_FILE :=

# Raise the memory limit for an array that is not a RAM. Yosys infers the
# servo program table (256 x 37) as a ROM, which becomes logic. Every RAM goes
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

# Floorplan and placement
# The blocks carry every interface signal as a pin, more than a thousand on
# the stream units, so the core is kept roomy for pins and for routing.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55

# Keep one free site on each side of every cell. The router's pin access runs
# a rule check on every pair of abutting cells for each pair of their access
# patterns, which took 20 minutes on gq_tod before global routing and again
# before detailed routing. Without abutment it takes under a minute.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT ?= 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT ?= 1

# Repair hold with a margin. The gq_tx layout without it met hold after clock
# tree synthesis, but after routing and extraction 48 write pins of the egress
# pipe's RAM macros, fed from tx_in, were up to 12.6 ps short of hold at BC.
export HOLD_SLACK_MARGIN ?= 20

# Count unrouted nets and report slack per corner after the final report
export POST_FINAL_REPORT_TCL = $(GQ_ROOT)/syn/signoff.tcl

# Machine share
GQ_MAX_CORES ?= 4
export NUM_CORES := $(shell n=$$(nproc); echo $$(( n < $(GQ_MAX_CORES) ? n : $(GQ_MAX_CORES) )))

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
# syn/syn.mk passes SYN_DESIGN. A single unit is read from the whole file list with
# itself as top, so it gets the same sources and the same SDC as rfa_top.
SYN_DESIGN ?= rfa_top
SYN_FILE_LIST ?= $(SYN_ROOT)/rtl/rfa.f
SYN_FILES ?= $(addprefix $(SYN_ROOT)/,$(filter-out +incdir+%,$(shell cat $(SYN_FILE_LIST))))
SYN_INCLUDE_DIRS ?= $(SYN_ROOT)/rtl

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_DESIGN)
export DESIGN_NICKNAME = $(SYN_DESIGN)
export VERILOG_FILES = $(SYN_FILES)
export VERILOG_INCLUDE_DIRS = $(SYN_INCLUDE_DIRS)
export SDC_FILE = $(SYN_ROOT)/syn/constraint.sdc

# REDUCED SIZES
# make pnr lays out the units past 40,000 cells at these sizes, with fewer requesters,
# entries, miss buffers or sets but every pick, CAM and queue of the full unit.
# syn/syn.mk sets SYN_REDUCED for make pnr only, so make synth stays at full size.
# The RAM wrappers build any array of at most 4,096 bits from flops. At these sizes the
# cache data banks (32 x 73) and the writeback RAM of rfa_coh (8 x 270) are therefore
# flops, where the full units use macros. The tracker operand RAM (16 x 266) and the
# two response pools of rfa_dedupe (256 x 140, not reduced) stay macros, and rfa_resp
# has no RAM.
PNR_PARAMS_rfa_cache = NUM_SET 8
PNR_PARAMS_rfa_dedupe = NUM_RID 32
PNR_PARAMS_rfa_coh = NUM_MB 4 NUM_SNP_SLOT 2
PNR_PARAMS_rfa_tracker = NUM_ENTRY 16
PNR_PARAMS_rfa_resp = NUM_ENTRY 16

SYN_REDUCED ?= 0
export VERILOG_TOP_PARAMS = $(if $(filter 1,$(SYN_REDUCED)),$(PNR_PARAMS_$(SYN_DESIGN)))

# SYNTHESIS
# With no abc pass and no adder map, Yosys keeps the Kogge-Stone adders of the flow's
# extra map instead of extracting full-adder cells.
export SYNTH_HDL_FRONTEND = slang
# FSM extraction is off because the fsm_extract pass of this Yosys stops on an
# internal assertion (consteval) when it reads rfa_top. It only re-encodes state
# registers, so the netlist stays correct without it.
export SYNTH_ARGS = -noabc -nofsm
export ADDER_MAP_FILE :=

# The whole block is synthesized with its hierarchy kept, so ABC maps one module at a
# time. Flattened, ABC did not finish within hours. Units are flattened as before.
export SYNTH_HIERARCHICAL = $(if $(filter rfa_top,$(SYN_DESIGN)),1,0)

# FLOP ARRAYS
# The completion queue (68 x 161) and a few other queues are flop arrays by
# design, and Yosys maps them to flops. The limit is raised past the largest of
# them so that the flow's memory check only stops a real RAM left behind a
# wrapper.
export SYNTH_MEMORY_MAX_BITS = 12000

# RAM MACROS
# The RAM wrappers tile their arrays from these three macros under SYNTHESIS. The macro
# libraries have a single corner, so both timing corners read the same file.
SYN_MACROS = fakeram7_256x32 fakeregfile_32x46 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# HOLD REPAIR
# Timing repair after clock tree synthesis and global routing keeps a hold margin of
# 20 ps for rfa_tracker. Its path from the input port al_opnd into the operand RAM
# macro (40 ps input delay, 50 ps macro hold) ended 1.3 ps short at the BC corner after
# detailed routing without one. The other units are repaired to zero slack.
HOLD_SLACK_MARGIN_rfa_tracker = 20
export HOLD_SLACK_MARGIN = $(HOLD_SLACK_MARGIN_$(SYN_DESIGN))

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# RUN
NUM_CORES ?= 2
export NUM_CORES

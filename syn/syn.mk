FLOW_HOME   ?= /opt/orfs/flow
SYN_DESIGN  ?= rfa_top
SYN_WORK    ?= $(abspath $(BUILD))/syn
SYN_RUN      = $(SYN_WORK)/$(SYN_DESIGN)
NUM_CORES   ?= 2
SYN_VARIANT ?= base
SYN_REDUCED ?= 0
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_SDC     := $(abspath syn/constraint.sdc)
SYN_RESULTS  = $(SYN_RUN)/results/asap7/$(SYN_DESIGN)/$(SYN_VARIANT)
SYN_REPORTS  = $(SYN_RUN)/reports/asap7/$(SYN_DESIGN)/$(SYN_VARIANT)
SYN_LOGS     = $(SYN_RUN)/logs/asap7/$(SYN_DESIGN)/$(SYN_VARIANT)

SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_RUN) SYN_DESIGN=$(SYN_DESIGN) \
  FLOW_VARIANT=$(SYN_VARIANT) SYN_REDUCED=$(SYN_REDUCED) NUM_CORES=$(NUM_CORES)

# Library lists of both corners, as the flow builds them from config.mk.
SYN_WC_LIBS = $(shell $(SYN_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
SYN_BC_LIBS = $(shell $(SYN_FLOW) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')

.PHONY: synth pnr pnr-unit netlist-check boundary-check

# SYNTHESIS
synth:
	@test -d $(FLOW_HOME)/platforms/asap7 || { echo "make synth: no ASAP7 platform in $(FLOW_HOME)"; exit 1; }
	mkdir -p $(SYN_RUN)
	rm -f $(SYN_RUN)/synth_metrics.txt
	cd $(SYN_RUN) && $(SYN_FLOW) synth
	test -s $(SYN_RESULTS)/1_2_yosys.v
	SYN_NETLIST=$(SYN_RESULTS)/1_2_yosys.v SYN_DESIGN=$(SYN_DESIGN) SYN_SDC=$(SYN_SDC) \
	  SYN_METRICS=$(SYN_RUN)/synth_metrics.txt SYN_PATHS=$(SYN_RUN)/synth_paths.txt \
	  WC_LIB_FILES="$(SYN_WC_LIBS)" BC_LIB_FILES="$(SYN_BC_LIBS)" \
	  sta -no_init -no_splash -exit syn/sta_synth.tcl > $(SYN_RUN)/synth_sta.log 2>&1 \
	  || { cat $(SYN_RUN)/synth_sta.log; exit 1; }
	$(PYTHON) syn/summary.py --target synth --design $(SYN_DESIGN) \
	  --log $(SYN_RUN)/synth_sta.log $(SYN_RUN)/synth_metrics.txt

# LAYOUT
# Runs outside CI. The whole block is past 40,000 cells, so make pnr lays out the units
# one after another, each in its own run folder from the same config.mk and SDC.
# SYN_DESIGN=<unit> on the command line lays out that unit alone. The flow's finish
# target runs every stage up to the final report. A layout is kept apart from the
# full-size synthesis of the same unit (flow variant pnr), because the large units are
# laid out at the reduced sizes of config.mk.
PNR_ALL_UNITS = rfa_ingress rfa_regs rfa_err rfa_alu rfa_sync rfa_dedupe rfa_coh rfa_tracker \
                rfa_cache rfa_resp
PNR_UNITS ?= $(if $(filter command line,$(origin SYN_DESIGN)),$(SYN_DESIGN),$(PNR_ALL_UNITS))

pnr:
	set -e; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit SYN_DESIGN=$$unit; \
	done

pnr-unit: SYN_VARIANT = pnr
pnr-unit: SYN_REDUCED = 1
pnr-unit:
	@test -d $(FLOW_HOME)/platforms/asap7 || { echo "make pnr: no ASAP7 platform in $(FLOW_HOME)"; exit 1; }
	mkdir -p $(SYN_RUN)
	rm -f $(SYN_RUN)/pnr_metrics.txt
	cd $(SYN_RUN) && $(SYN_FLOW) finish
	SYN_DESIGN=$(SYN_DESIGN) SYN_RESULTS=$(SYN_RESULTS) SYN_REPORTS=$(SYN_REPORTS) \
	  SYN_LOGS=$(SYN_LOGS) SYN_METRICS=$(SYN_RUN)/pnr_metrics.txt \
	  PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  WC_LIB_FILES="$(SYN_WC_LIBS)" BC_LIB_FILES="$(SYN_BC_LIBS)" \
	  openroad -no_init -no_splash -exit syn/pnr_check.tcl > $(SYN_RUN)/pnr_check.log 2>&1 \
	  || { cat $(SYN_RUN)/pnr_check.log; exit 1; }
	$(PYTHON) syn/summary.py --target pnr --design $(SYN_DESIGN) \
	  --log $(SYN_RUN)/pnr_check.log $(SYN_RUN)/pnr_metrics.txt

# NETLIST CHECK
# Runs outside CI on the netlist that make synth left, on the routed netlist of make pnr
# with SYN_VARIANT=pnr, or on NETLIST. A unit named by SYN_DESIGN gets the reset check alone.
NETLIST ?= $(if $(filter pnr,$(SYN_VARIANT)),$(SYN_RESULTS)/6_final.v,$(SYN_RESULTS)/1_2_yosys.v)

netlist-check:
	@test -s "$(NETLIST)" || { echo "make netlist-check: no netlist $(NETLIST), run make synth or make pnr first"; exit 1; }
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) dv/gate/run_gate.py --top $(SYN_DESIGN) \
	  --build $(SYN_RUN)/gate_$(SYN_VARIANT) $(NETLIST)

# BOUNDARY CHECK
# Runs outside CI on the whole-block netlist of make synth, or on NETLIST. Every signal
# between two units must arrive by 700 ps at the slow corner, or by its share where
# constraint.sdc gives it a larger one.
boundary-check:
	@test -s "$(NETLIST)" || { echo "make boundary-check: no netlist $(NETLIST), run make synth first"; exit 1; }
	mkdir -p $(SYN_RUN)
	rm -f $(SYN_RUN)/boundary_metrics.txt
	SYN_NETLIST=$(NETLIST) SYN_DESIGN=$(SYN_DESIGN) SYN_SDC=$(SYN_SDC) \
	  SYN_METRICS=$(SYN_RUN)/boundary_metrics.txt WC_LIB_FILES="$(SYN_WC_LIBS)" \
	  sta -no_init -no_splash -exit syn/boundary.tcl > $(SYN_RUN)/boundary_sta.log 2>&1 \
	  || { cat $(SYN_RUN)/boundary_sta.log; exit 1; }
	$(PYTHON) syn/summary.py --target boundary --design $(SYN_DESIGN) \
	  --log $(SYN_RUN)/boundary_sta.log $(SYN_RUN)/boundary_metrics.txt

# Layout block on ASAP7: synthesis, place and route, sign-off figures, equivalence, gate-level test

LAYPNR ?= laypnr
PNR_JOBS ?= 4
PNR_DIR ?= $(BUILD)/pnr
PNR_SYN_DIR = $(PNR_DIR)/syn
PNR_FLOW_DIR = $(PNR_DIR)/flow
PNR_SYN_NETLIST ?= $(PNR_SYN_DIR)/lt_l2.v
PNR_SYN_STAGES ?= $(PNR_SYN_DIR)/stages
PNR_FLOW_RESULTS = $(PNR_FLOW_DIR)/results/asap7/lt_l2_layout/base
PNR_ROUTED_NETLIST ?= $(PNR_FLOW_RESULTS)/6_final.v
PNR_CONFIG = syn/layout/config.mk

# Units kept as modules by synthesis, each proved against its own RTL by pnr-eq
PNR_UNITS ?= lt_csr lt_ras lt_maint lt_umon lt_part lt_csr_counters lt_ingress lt_egress lt_fabric \
             lt_tagpipe lt_dir lt_mshr lt_data lt_evict lt_bank_err lt_prefetch

# Give every macro its full halo on every side. Without -use_full_halo the macro placer of laypnr
# lets macros abut on the side of their pins, and the router then cannot reach those pins.
PNR_HALO = $(shell sed -n 's/^export MACRO_PLACE_HALO *= *//p' $(PNR_CONFIG))
PNR_DENSITY = $(shell sed -n 's/^export PLACE_DENSITY *= *//p' $(PNR_CONFIG))
PNR_MACRO_ARGS = -halo_width $(word 1,$(PNR_HALO)) -halo_height $(word 2,$(PNR_HALO)) \
                 -target_util $(PNR_DENSITY) -use_full_halo

.PHONY: pnr pnr-syn pnr-flow pnr-report

# Run every step of the release check in order and stop at the first that fails
pnr:
	@$(MAKE) --no-print-directory pnr-syn
	@$(MAKE) --no-print-directory pnr-flow
	@$(MAKE) --no-print-directory pnr-report
	@$(MAKE) --no-print-directory pnr-eq
	@$(MAKE) --no-print-directory pnr-gate
	@echo "pnr: every step passed"

# Synthesize the layout block at the slow corner against syn/lt_l2.sdc
pnr-syn:
	@bash tools/check_tools.sh
	@rm -rf $(PNR_SYN_DIR) && mkdir -p $(PNR_SYN_DIR)
	@echo "pnr-syn: gatesyn on rtl/lt_l2_layout.f, log in $(PNR_SYN_DIR)/synth.log"
	@start=$$(date +%s); \
	  TMPDIR=/tmp LT_JOBS=$(PNR_JOBS) LT_SYN_STAGES=$(PNR_SYN_STAGES) LT_SYN_KEEP="$(PNR_UNITS)" timeout 3600 \
	    $(GATESYN) tools/synth.tcl $(PNR_SYN_DIR) rtl/lt_l2_layout.f syn/lt_l2.sdc lt_l2 LT_ASAP7_MACROS=1 \
	    > $(PNR_SYN_DIR)/synth.log 2>&1 || { tail -n 20 $(PNR_SYN_DIR)/synth.log; exit 1; }; \
	  echo "pnr-syn: $$(( $$(date +%s) - start )) s" | tee $(PNR_SYN_DIR)/time.txt
	@python3 tools/synth_report.py $(PNR_SYN_DIR)/synth.log > $(PNR_SYN_DIR)/summary.txt; status=$$?; \
	  cat $(PNR_SYN_DIR)/summary.txt; exit $$status

# Place and route the synthesized netlist with the stock flow, to a filled layout and GDS
pnr-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "pnr-flow: FLOW_HOME names no flow"; exit 1; }
	@command -v $(LAYPNR) > /dev/null 2>&1 || { echo "pnr-flow: $(LAYPNR) not found"; exit 1; }
	@test -f $(PNR_SYN_NETLIST) || { echo "pnr-flow: no netlist $(PNR_SYN_NETLIST), run make pnr-syn"; exit 1; }
	@rm -rf $(PNR_FLOW_DIR) && mkdir -p $(PNR_FLOW_DIR)
	@echo "pnr-flow: laypnr in the flow on $(PNR_JOBS) threads, log in $(PNR_FLOW_DIR)/flow.log"
	@start=$$(date +%s); \
	  cd $(PNR_FLOW_DIR) && timeout 10800 $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=. \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_SYN_NETLIST)) RTLMP_ARGS="$(strip $(PNR_MACRO_ARGS))" \
	    OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_JOBS) finish > flow.log 2>&1; \
	  status=$$?; \
	  echo "pnr-flow: $$(( $$(date +%s) - start )) s, exit $$status" | tee time.txt; \
	  if [ $$status -ne 0 ]; then tail -n 30 flow.log; exit 1; fi
	@test -f $(PNR_FLOW_RESULTS)/6_final.gds || { echo "pnr-flow: no GDS written"; exit 1; }

# Print the sign-off figures and fail on a miss or an unreadable report
pnr-report:
	@python3 syn/layout/layout_report.py $(PNR_FLOW_DIR) > $(PNR_DIR)/report.txt; status=$$?; \
	  cat $(PNR_DIR)/report.txt; exit $$status

# Team tool invocations (synthesis read-in, simulator)

GATESYN ?= gatesyn
ELAB_BUILDS ?= lt_l2 lt_l2_layout lt_l2_proof

# Simulator wrapper that dv/run_tests.sh calls for the top-level list
TB_SIM := tools/tb_sim.sh

include tools/gate.mk

.PHONY: elab synth

# Read each build into gatesyn and refuse latches, loops, undriven and multiply driven nets
elab:
	@bash tools/check_tools.sh
	@for build in $(ELAB_BUILDS); do \
	  echo "elab: gatesyn lint on $$build"; \
	  timeout 600 $(GATESYN) lint --top lt_l2 --rules chip --no-latches --check-all --portable -f rtl/$$build.f || exit 1; \
	done

# Synthesize the default configuration on ASAP7 with the RAM macros, against syn/lt_l2.sdc,
# and fail on a missing report section or a line the summary cannot read
synth:
	@bash tools/check_tools.sh
	@mkdir -p $(BUILD)/syn
	@echo "synth: gatesyn on lt_l2, log in $(BUILD)/syn/synth.log"
	@TMPDIR=/tmp timeout 3600 $(GATESYN) tools/synth.tcl $(BUILD)/syn rtl/lt_l2.f syn/lt_l2.sdc lt_l2 \
	  LT_ASAP7_MACROS=1 > $(BUILD)/syn/synth.log 2>&1 || { tail -n 20 $(BUILD)/syn/synth.log; exit 1; }
	@python3 tools/synth_report.py $(BUILD)/syn/synth.log > $(BUILD)/syn/summary.txt; status=$$?; \
	  cat $(BUILD)/syn/summary.txt; exit $$status

include tools/pnr.mk

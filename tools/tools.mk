# Team tool invocations (synthesis read-in, simulator)

GATESYN ?= gatesyn
ELAB_BUILDS ?= lt_l2 lt_l2_layout lt_l2_proof

# Simulator wrapper that dv/run_tests.sh calls for the top-level list
TB_SIM := tools/tb_sim.sh

.PHONY: elab

# Read each build into gatesyn and refuse latches, loops, undriven and multiply driven nets
elab:
	@bash tools/check_tools.sh
	@for build in $(ELAB_BUILDS); do \
	  echo "elab: gatesyn lint on $$build"; \
	  timeout 600 $(GATESYN) lint --top lt_l2 --rules chip --no-latches --check-all --portable -f rtl/$$build.f || exit 1; \
	done

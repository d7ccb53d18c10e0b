# Equivalence and gate-level checks of the layout block

PNR_DIR ?= $(BUILD)/pnr
PNR_SYN_NETLIST ?= $(PNR_DIR)/syn/lt_l2.v
PNR_SYN_STAGES ?= $(PNR_DIR)/syn/stages
PNR_ROUTED_NETLIST ?= $(PNR_DIR)/flow/results/asap7/lt_l2_layout/base/6_final.v

# The routed netlist is proved by default; PNR_EQ_NETLIST=$(PNR_SYN_NETLIST) proves the synthesized one
PNR_EQ_NETLIST ?= $(PNR_ROUTED_NETLIST)
PNR_EQ_WALL ?= 7200
PNR_EQ_THREADS ?= 2
PNR_GATE_TESTS ?= smoke_read_miss rand_shared
PNR_GATE_SEED ?= 1

.PHONY: pnr-eq pnr-gate

# Prove the netlist equal to the RTL of rtl/lt_l2_layout.f, with the macros compared at their pins
pnr-eq:
	@bash tools/pnr_eq.sh $(PNR_EQ_NETLIST) $(PNR_SYN_STAGES) $(PNR_DIR)/eq $(PNR_EQ_WALL) $(PNR_EQ_THREADS)

# Run top-level tests on the synthesized netlist from X, with the cell and macro models
pnr-gate:
	@passed=0; failed=0; \
	  for test in $(PNR_GATE_TESTS); do \
	    if bash tools/pnr_gate.sh $(PNR_SYN_NETLIST) $(PNR_DIR)/gate/$$test $$test $(PNR_GATE_SEED); then \
	      passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	  done; \
	  echo "pnr-gate: $$passed passed, $$failed failed"; \
	  [ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Latur-L2 build and test

BUILD ?= build
BUILDS := lt_l2 lt_l2_layout lt_l2_proof
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: all lint lint-verilator lint-slang lint-format test test-unit test-top test-top-verilator elab model formal formal-ci mutants clean

all: lint test elab

# Lint every shipped build
lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint: verilator -Wall on $$build"; \
	  $(VERILATOR) --lint-only -Wall --top-module lt_l2 rtl/lint/verilator.vlt -f rtl/$$build.f || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint: slang on $$build"; \
	  $(SLANG) --top lt_l2 -Wextra -Werror -f rtl/$$build.f || exit 1; \
	done

lint-format:
	@echo "lint: format check"
	@status=0; for file in $$(git ls-files 'rtl/*.v' 'rtl/*.sv' 'rtl/*.vh'); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; status=1; }; \
	done; exit $$status

# Unit and top-level tests
# The unit benches and the top-level list run in the team's simulator (wrapper in
# tools/), and a short top-level list runs in Verilator so that the testbench keeps
# building there.
test: test-unit test-top test-top-verilator

test-unit:
	LT_SIM=$(TB_SIM) bash dv/unit/run_units.sh

test-top:
	LT_SIM=$(TB_SIM) bash dv/run_tests.sh

# The short list names no test of the error, partitioning, maintenance and protocol-error groups, so
# its build leaves them out (LT_TB_BASE_TESTS). That cuts Verilator's translation from
# about six minutes to under two and the testbench module's largest C++ file from
# 23 MB to 4 MB, so the build runs at -O0 on every core. Verilator first parses and
# elaborates the whole testbench (JSON output only, a few seconds), so a construct
# that it cannot read still fails in any group. The C++ of the whole testbench is
# not built here.
test-top-verilator:
	@mkdir -p $(BUILD)/verilator/whole
	@echo "test-top-verilator: Verilator reads the whole testbench"
	$(VERILATOR) --json-only --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module lt_tb \
	  -Mdir $(BUILD)/verilator/whole -f rtl/lt_l2.f -f rtl/lt_chk.f -f dv/tb/tb.f
	LT_BUILD_DIR=$(BUILD)/verilator LT_TEST_LIST=dv/tests/verilator.list \
	  LT_VERILATOR_ARGS=+define+LT_TB_BASE_TESTS \
	  LT_MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" bash dv/run_tests.sh

# Protocol models, outside CI
# The pipeline model runs twice to fit the time limit of each run: with a clean at two ways, and
# with a snoop at one way, where every miss evicts.
model:
	@command -v rumur > /dev/null 2>&1 || { apt-get update -qq && DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur; }
	@status=0; \
	  bash dv/protocol/run_model.sh dv/protocol/lt_msg.m || status=1; \
	  bash dv/protocol/run_model.sh dv/protocol/lt_pipe.m || status=1; \
	  MODEL_NAME=lt_pipe_snoop bash dv/protocol/run_model.sh dv/protocol/lt_pipe.m NWAY=1 SNP_BUDGET=1 CLEAN_BUDGET=0 || status=1; \
	  exit $$status

# Proofs at the proof configuration, outside CI for now
formal:
	bash dv/formal/run_formal.sh

# Every proof task and cover at the shorter depths of CI
formal-ci:
	bash dv/formal/run_formal.sh --ci

# Deliberate test bugs of the units in CI, each applied to a copy
mutants:
	LT_SIM=$(abspath $(TB_SIM)) bash dv/mutants/run.sh --ci

clean:
	rm -rf $(BUILD)

# Tool-specific targets (synthesis read-in, simulator runs)
include tools/tools.mk

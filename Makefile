# Latur-L2 build and test

BUILD ?= build
BUILDS := lt_l2 lt_l2_layout lt_l2_proof
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format

.PHONY: all lint lint-verilator lint-slang lint-format test test-unit test-top test-top-verilator coverage elab model formal formal-ci mutants clean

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
	@grep -v '^#' dv/tests/configs.list | while read -r config cores ways banks sets mshrs pa; do \
	  [ -n "$$config" ] || continue; \
	  echo "lint: slang on the testbench, configuration $$config"; \
	  $(SLANG) --top lt_tb -Wextra -Werror +define+LT_NUM_CORES=$$cores +define+LT_NUM_WAYS=$$ways \
	    +define+LT_NUM_BANKS=$$banks +define+LT_SETS_PER_BANK=$$sets +define+LT_MSHRS_PER_BANK=$$mshrs \
	    +define+LT_PA_WIDTH=$$pa -f rtl/lt_l2.f -f rtl/lt_chk.f -f dv/tb/tb.f || exit 1; \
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

# The Verilator list runs tests of every group in two configurations on the whole
# testbench. Tests and timed steps are class methods, so Verilator builds each as a
# function of its own, and the split C++ compiles at -O0 on LT_JOBS jobs, which for
# this short list costs less than the slower runs.
test-top-verilator:
	LT_BUILD_DIR=$(BUILD)/verilator LT_TEST_LIST=dv/tests/verilator.list \
	  LT_MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" bash dv/run_tests.sh

# Line and branch coverage of the shipped RTL and the test plan's cover points, in Verilator
coverage:
	LT_BUILD_DIR=$(abspath $(BUILD)) bash dv/coverage/run_coverage.sh

# Protocol models, outside CI
# Each run is cut down to stay well inside the 300 s limit of run_model.sh on a loaded machine.
# Message model: the clean with both kinds of peer read, the double-bit error once with the clean
# and the peer's unique reads and once with the peer's shared reads, the stash with every core
# request and no peer, and the stash with the peer's shared reads.
# Pipeline model: the clean with the double-bit error, a snoop with three lines and one request
# per L1, and a snoop with one way and two requests per L1.
MODEL_RUN = bash dv/protocol/run_model.sh
model:
	@command -v rumur > /dev/null 2>&1 || { apt-get update -qq && DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur; }
	@status=0; \
	  $(MODEL_RUN) dv/protocol/lt_msg.m STASH_BUDGET=0 DBE_BUDGET=0 || status=1; \
	  MODEL_NAME=lt_msg_dbe $(MODEL_RUN) dv/protocol/lt_msg.m STASH_BUDGET=0 PEER=3 SILENT_DROP=0 || status=1; \
	  MODEL_NAME=lt_msg_dbe_shared $(MODEL_RUN) dv/protocol/lt_msg.m STASH_BUDGET=0 CLEAN=0 PEER=1 || status=1; \
	  MODEL_NAME=lt_msg_stash $(MODEL_RUN) dv/protocol/lt_msg.m DBE_BUDGET=0 PEER=0 CLEAN=0 || status=1; \
	  MODEL_NAME=lt_msg_stash_peer $(MODEL_RUN) dv/protocol/lt_msg.m DBE_BUDGET=0 CLEAN=0 PEER=1 \
	    PEER_EXCLUSIVE=0 SILENT_DROP=0 CORE_RD_UNIQUE=0 || status=1; \
	  $(MODEL_RUN) dv/protocol/lt_pipe.m || status=1; \
	  MODEL_NAME=lt_pipe_snoop $(MODEL_RUN) dv/protocol/lt_pipe.m NLINE=3 SNP_BUDGET=1 CLEAN_BUDGET=0 MAX_OUT=1 || status=1; \
	  MODEL_NAME=lt_pipe_snoop_one_way $(MODEL_RUN) dv/protocol/lt_pipe.m NWAY=1 SNP_BUDGET=1 CLEAN_BUDGET=0 MAX_OUT=2 || status=1; \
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

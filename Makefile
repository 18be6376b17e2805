# Marettimo-PTP build and test

SHELL      := /bin/bash
BUILD      ?= build
RTL_F      := rtl/mto.f
DV_F       := dv/dv.f
VERILATOR  ?= verilator
VFLAGS     := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -j 2 \
              -CFLAGS -O1 +incdir+rtl +incdir+dv
RUNFLAGS   := +verilator+rand+reset+2 +verilator+seed+1

UNITS      := $(patsubst dv/unit/tb_%.sv,%,$(wildcard dv/unit/tb_*.sv))
TOP_TESTS  := $(shell cat dv/tests/ci_tests.txt dv/tests/long_tests.txt 2>/dev/null | grep -v '^\#' | awk '{print $$1}')
LONG_TESTS := $(shell cat dv/tests/long_tests.txt 2>/dev/null | grep -v '^\#' | awk '{print $$1}')

.PHONY: all lint test elab unit top long clean regs synth mutants

all: lint test elab

# Lint every shipped build
LINT_PARAMS := "-GNUM_PORTS=4 -GDDMTD_LOG2N=14 -GTS_FIFO_DEPTH=16" \
               "-GNUM_PORTS=1 -GDDMTD_LOG2N=10 -GTS_FIFO_DEPTH=8" \
               "-GNUM_PORTS=8 -GDDMTD_LOG2N=16 -GTS_FIFO_DEPTH=64"
lint:
	@set -e; for g in $(LINT_PARAMS); do \
	  echo "lint: verilator -Wall $$g"; \
	  $(VERILATOR) --lint-only -Wall -Wno-MULTITOP $$g --top-module mto_top -f $(RTL_F) -f dv/models/models.f rtl/lint_waivers.vlt; \
	  echo "lint: slang $$g"; \
	  slang --top mto_top $$(echo $$g | sed 's/-G/-G /g') -f $(RTL_F) -f dv/models/models.f --error-limit=50; \
	done

# Unit testbenches
unit: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	@mkdir -p $(BUILD)/unit_$*
	@echo "unit-$*: build"
	@$(VERILATOR) $(VFLAGS) --top-module tb_$* -Mdir $(BUILD)/unit_$* \
	  -f $(RTL_F) -f $(DV_F) $$(test -f dv/unit/tb_$*.f && echo -f dv/unit/tb_$*.f) \
	  dv/unit/tb_$*.sv -o sim > $(BUILD)/unit_$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit_$*/build.log; exit 1; }
	@echo "unit-$*: run"
	@$(BUILD)/unit_$*/sim $(RUNFLAGS) | tee $(BUILD)/unit_$*/run.log; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q ' 0 failed' $(BUILD)/unit_$*/run.log

# Edited one-step Syncs of tb_txts decoded by tshark, which must be installed
.PHONY: pcap-check
pcap-check:
	@test -x $(BUILD)/unit_txts/sim && test -z "$$(find rtl dv -newer $(BUILD)/unit_txts/sim -name '*.*v' | head -1)" \
	  || $(MAKE) --no-print-directory unit-txts
	@mkdir -p $(BUILD)/pcap
	@echo "pcap-check: capture"
	@$(BUILD)/unit_txts/sim $(RUNFLAGS) +pcap=$(BUILD)/pcap/one_step.pcap > $(BUILD)/pcap/run.log 2>&1; \
	  rc=$$?; grep 'tb_txts:' $(BUILD)/pcap/run.log; test $$rc -eq 0 && grep -q ' 0 failed' $(BUILD)/pcap/run.log
	@python3 dv/pcap_check.py $(BUILD)/pcap/one_step.pcap $(BUILD)/pcap/one_step.exp --out $(BUILD)/pcap

# Top-level closed-loop tests, one line each in dv/tests/ci_tests.txt: name params plusargs
TOP_BUILDS := $(shell cat dv/tests/ci_tests.txt 2>/dev/null | grep -v '^\#' | awk '{print $$2}' | sort -u)

$(BUILD)/top_%/sim: $(shell cat $(RTL_F) rtl/*/*.f rtl/*.f 2>/dev/null | grep '\.v$$') $(wildcard rtl/*.vh) $(wildcard dv/tb/*.sv dv/tb/*.svh dv/model/*.sv dv/model/*.svh dv/checkers/*.sv)
	@mkdir -p $(BUILD)/top_$*
	@echo "top build $*"
	@$(VERILATOR) $(VFLAGS) --output-groups 32 --top-module tb_top -Mdir $(BUILD)/top_$* \
	  $$(echo $* | tr '_' '\n' | sed -n 's/^P\([0-9]*\)$$/-GNUM_PORTS=\1/p;s/^N\([0-9]*\)$$/-GDDMTD_LOG2N=\1/p;s/^D\([0-9]*\)$$/-GTS_FIFO_DEPTH=\1/p') \
	  -f $(RTL_F) -f $(DV_F) -f dv/tb/tb.f -o sim > $(BUILD)/top_$*.log 2>&1 \
	  || { tail -30 $(BUILD)/top_$*.log; exit 1; }

$(addprefix top-,$(TOP_TESTS)): top-%:
	@line=$$(grep -h "^$* " dv/tests/ci_tests.txt dv/tests/long_tests.txt | head -1); cfg=$$(echo $$line | awk '{print $$2}'); \
	  args=$$(echo $$line | cut -d' ' -f3-); \
	  $(MAKE) -s $(BUILD)/top_$$cfg/sim && \
	  echo "top-$*: run $$args" && \
	  $(BUILD)/top_$$cfg/sim $(RUNFLAGS) +TEST=$* $$args | tee $(BUILD)/top-$*.log; \
	  test $${PIPESTATUS[0]} -eq 0 && grep -q ' 0 failed' $(BUILD)/top-$*.log

top: $(addprefix top-,$(TOP_TESTS))

# Parameter-range and resolution runs, outside CI
long: $(addprefix top-,$(LONG_TESTS))

test:
	@bash dv/run_tests.sh

# Yosys structural check of the whole design
elab:
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@bash syn/elab_check.sh $(BUILD)/elab/yosys.log

# Mutation testing on copies under build/mutants
mutants:
	@python3 scripts/mutants.py run $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# Yosys synthesis for ASAP7 and OpenSTA timing, outside CI
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/synth
	@echo "synth: ORFS synthesis, log in $(BUILD)/synth/orfs.log"
	@TMPDIR=/tmp TERM=xterm $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(abspath $(BUILD))/synth synth > $(BUILD)/synth/orfs.log 2>&1 \
	  || { tail -30 $(BUILD)/synth/orfs.log; exit 1; }
	@echo "synth: OpenSTA, log in $(BUILD)/synth/sta.log"
	@SYNTH_DIR=$(BUILD)/synth sta -no_splash -exit syn/sta.tcl 2>&1 | tee $(BUILD)/synth/sta.log; \
	  test $${PIPESTATUS[0]} -eq 0

# Generated register files
regs:
	python3 scripts/gen_regs.py

clean:
	rm -rf $(BUILD)

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := all

# TOOLS AND PATHS
PYTHON3   ?= python3
VENV      ?= .venv
PYTHON    := $(VENV)/bin/python
BUILD     := build
FILELIST  := rtl/hum.f
MACRO_F   := syn/hum_macros.f
VLT       := rtl/lint/verilator.vlt
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PY_PINS   := cocotb==2.1.0 cocotbext-axi==0.1.28 cocotbext-apb==1.1.0 \
             cocotb-coverage==2.0 pytest==9.2.0 pytest-xdist==3.8.0
# Job counts follow the cores this run may use (nproc honours taskset). One test
# worker per core, as long as each has about 2.5 GB of memory.
CORES     := $(shell nproc)
TEST_JOBS ?= $(shell n=$(CORES); m=$$(awk '/MemTotal/ {print int($$2 / 2500000)}' /proc/meminfo); \
               j=$$(( n < m ? n : m )); echo $$(( j > 0 ? j : 1 )))

export TMPDIR := /tmp

# BUILDS
# The large build is hum_top with its default configuration. The small build is
# the thin top in syn/, because Verilator cannot set a struct parameter.
BUILDS      := large small
TOP_large   := hum_top
SRC_large   :=
TOP_small   := hum_top_small
SRC_small   := syn/hum_top_small.sv

need = @command -v $(1) >/dev/null 2>&1 || { echo "make: $(1) not found on PATH, so $@ cannot run" >&2; exit 127; }

.PHONY: all venv lint lint-% test coverage elab elab-% elab-macros-% formal formal-% mutants clean

all: lint test elab coverage

# PYTHON ENVIRONMENT
venv: $(VENV)/.pins

$(VENV)/.pins: Makefile
	$(call need,$(PYTHON3))
	$(PYTHON3) -m venv $(VENV)
	$(PYTHON) -m pip install --quiet --disable-pip-version-check $(PY_PINS)
	echo "$(PY_PINS)" > $@

# LINT
# The layout wrappers of make pnr are read too, so that a port change of the
# units they wrap fails here and not hours into a layout.
PNR_WRAPPERS := hum_pnr_host_sched hum_pnr_port_sched hum_pnr_pfc_wdog hum_pnr_read_engine_tx \
                hum_pnr_tokens hum_pnr_fetch_sched hum_pnr_admission hum_pnr_csr

lint: $(addprefix lint-,$(BUILDS))
	$(call need,slang)
	$(foreach top,$(PNR_WRAPPERS),slang -q -Werror -f $(FILELIST) syn/pnr/$(top).sv --top $(top) &&) true
	@echo "lint: passed for $(BUILDS) and the layout wrappers"

lint-%:
	$(call need,verilator)
	$(call need,slang)
	verilator --lint-only -Wall $(VLT) -f $(FILELIST) $(SRC_$*) --top-module $(TOP_$*)
	slang -q -Werror -f $(FILELIST) $(SRC_$*) --top $(TOP_$*)

# TESTS
# pytest exits non-zero when a test fails and when none was collected. The suite is
# built with line, branch and cover property counts unless COVERAGE=0, and the data of
# an earlier run is removed first so that make coverage reports this run alone. Each
# pytest test runs its own simulation, so the tests are handed out one by one, and a worker
# that runs out takes tests queued on another.
COVERAGE ?= 1

test:
	@test -x $(PYTHON) || { echo "make: $(PYTHON) missing, run make venv first" >&2; exit 127; }
	$(call need,verilator)
	rm -rf $(BUILD)/coverage
	HUM_COVERAGE=$(COVERAGE) $(PYTHON) -m pytest -p no:cacheprovider -n $(TEST_JOBS) --dist worksteal \
	  -rfE --durations=20 dv

# COVERAGE
# Reports the data of the last make test and fails below the floors, on a missing
# section and on a cover point bin never hit that is not listed as not yet reached.
COVER_MIN ?= 90

coverage:
	@test -x $(PYTHON) || { echo "make: $(PYTHON) missing, run make venv first" >&2; exit 127; }
	$(call need,verilator_coverage)
	$(PYTHON) scripts/coverage.py --build $(BUILD)/coverage --min $(COVER_MIN)

# ELABORATION
# No latch is intended anywhere, so any latch from proc fails, and check -assert
# fails on combinational loops, undriven nets and multiple drivers. read_slang
# ties a variable that nothing drives to all-x through a $buf, which check does
# not report, so those buffers are dumped and looked for as well. The check pass
# runs on the small build only: on the large build it spent over an hour in its
# cell edge database without finishing, so the large build is read, processed
# and searched for latches and undriven variables, and loops and drivers are
# checked on the small build, which is the same RTL at smaller sizes.
ELAB_READ = hierarchy -check -top $(TOP_$*); proc; \
            select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
            select -set constant_bufs t:$$buf w:* %co1:+$$buf[A] %d; \
            dump -o $(BUILD)/elab/$@.il @constant_bufs
ELAB_CHECKS_small = $(ELAB_READ); flatten; check -assert
ELAB_CHECKS_large = $(ELAB_READ)
UNDRIVEN_X = connect .A [0-9]+'x+$$

define elab_undriven
	@if grep -qE "$(UNDRIVEN_X)" $(BUILD)/elab/$@.il; then \
	  echo "elab: variables with no driver in $@:" >&2; \
	  grep -A1 -E "$(UNDRIVEN_X)" $(BUILD)/elab/$@.il | grep "connect .Y" >&2; \
	  exit 1; \
	fi
endef

# The four elaborations are independent, so they run side by side.
ELAB_JOBS ?= $(shell echo $$(( $(CORES) < 4 ? $(CORES) : 4 )))

elab:
	@$(MAKE) --no-print-directory -j$(ELAB_JOBS) $(addprefix elab-,$(BUILDS)) $(addprefix elab-macros-,$(BUILDS))
	@echo "elab: passed for $(BUILDS), behavioural and macro RAM views (check pass on the small build only)"

elab-%:
	$(call need,yosys)
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$@.log -p \
	  'read_slang -D SYNTHESIS -f $(FILELIST) $(SRC_$*) --top $(TOP_$*); $(ELAB_CHECKS_$*)'
	$(elab_undriven)

# Macro view: RAMs over 4,096 bits become ASAP7 macros, read as blackboxes.
MACRO_LIBS = $(foreach lib,$(wildcard $(ASAP7_LIB)/fakeram7_*.lib $(ASAP7_LIB)/fakeregfile_*.lib),read_liberty -lib $(lib);)

elab-macros-%:
	$(call need,yosys)
	@test -d $(ASAP7_LIB) || { echo "make: ASAP7 macro libraries not found under FLOW_HOME" >&2; exit 127; }
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$@.log -p \
	  '$(MACRO_LIBS) read_slang -D SYNTHESIS -D HUM_RAM_MACROS -f $(FILELIST) -f $(MACRO_F) $(SRC_$*) --top $(TOP_$*); $(ELAB_CHECKS_$*)'
	$(elab_undriven)

# FORMAL
# One sby file per proof, run side by side. sby exits non-zero on FAIL, ERROR,
# UNKNOWN and TIMEOUT, and every task must also leave PASS in its status file,
# so a proof that did not run fails the target. The outer timeout catches a
# solver that ignores the sby one. Task folders are named from the tasks that
# sby lists, because a glob on one proof's prefix also matches a proof whose
# name extends it (cell_buffer and cell_buffer_full), which runs beside it.
FORMAL_PROOFS := selector acct cell_buffer cell_buffer_full queue_mgr
FORMAL_JOBS   ?= $(CORES)
FORMAL_LIMIT  ?= 1800

formal:
	@status=0; $(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)) || status=$$?; \
	  grep -h "DONE" $(FORMAL_PROOFS:%=$(BUILD)/formal/%.log) | sed 's/^SBY [0-9:]* //'; exit $$status

formal-%:
	$(call need,sby)
	$(call need,yosys-smtbmc)
	$(call need,boolector)
	$(call need,timeout)
	mkdir -p $(BUILD)/formal
	tasks=$$(sby --dumptasks formal/$*.sby) && test -n "$$tasks" && \
	  for task in $$tasks; do rm -rf $(BUILD)/formal/$*_$$task; done
	timeout $(FORMAL_LIMIT) sby -f --sequential --prefix $(BUILD)/formal/$* formal/$*.sby \
	  > $(BUILD)/formal/$*.log 2>&1 || { tail -n 20 $(BUILD)/formal/$*.log >&2; exit 1; }
	@tasks=$$(sby --dumptasks formal/$*.sby) && test -n "$$tasks" || { echo "formal: no tasks in formal/$*.sby" >&2; exit 1; }; \
	for task in $$tasks; do \
	  grep -q "^PASS" $(BUILD)/formal/$*_$$task/status || { echo "formal: $*_$$task did not pass" >&2; exit 1; }; \
	done

# MUTANTS
# The baseline runs take the coverage setting of make test, so that after it they reuse
# its builds. The mutants themselves build without coverage.
mutants:
	@test -x $(PYTHON) || { echo "make: $(PYTHON) missing, run make venv first" >&2; exit 127; }
	HUM_COVERAGE=$(COVERAGE) $(PYTHON) scripts/mutants.py run

clean:
	rm -rf $(BUILD)

# SYNTHESIS AND TIMING
# Every unit is synthesized on its own onto the ASAP7 RVT cells of the slow
# corner and timed register to register at 2,777 ps (360 MHz), with RAMs over
# 4,096 bits as macros, before and after fanout buffering. A unit with a .tx
# suffix is the TX instance of a unit both directions share. The small build
# is also run whole. A unit fails when a tool step fails or times out, and the
# table fails on negative slack after buffering. The longest runs come first.
SYN_UNITS    := hum_tx_fetch_sched hum_tx_port_sched hum_queue_mgr hum_rx_host_sched \
                hum_tx_acct hum_tx_tokens hum_cell_buffer hum_csr hum_acct hum_pfc_wdog \
                hum_queue_mgr.tx hum_cell_buffer.tx hum_rx_ingress hum_rx_admission \
                hum_tx_ingress hum_read_engine hum_read_engine.tx hum_egress hum_wfq_selector \
                hum_stats hum_flr
SYN_BUILDS   ?= small large
SYNTH_JOBS   ?= $(shell echo $$(( $(CORES) < 4 ? $(CORES) : 4 )))
SYNTH_LIMIT  ?= 600
SYN_DIR      := $(BUILD)/synth
SYN_GZ_LIBS  := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
                OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
SYN_LIBS     := $(foreach lib,$(SYN_GZ_LIBS),$(SYN_DIR)/lib/asap7sc7p5t_$(lib).lib) \
                $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_MACROS    = $(wildcard $(ASAP7_LIB)/fakeram7_*.lib $(ASAP7_LIB)/fakeregfile_*.lib)
ASAP7_LEF    := $(FLOW_HOME)/platforms/asap7/lef
SYN_LEFS      = $(ASAP7_LEF)/asap7_tech_1x_201209.lef $(ASAP7_LEF)/asap7sc7p5t_28_R_1x_220121a.lef \
                $(wildcard $(ASAP7_LEF)/fakeram7_*.lef $(ASAP7_LEF)/fakeregfile_*.lef)
SYN_RUNS     := $(if $(filter small,$(SYN_BUILDS)),synth-small-hum_top) \
                $(foreach build,$(SYN_BUILDS),$(addprefix synth-$(build)-,$(SYN_UNITS)))

.PHONY: synth synth-libs $(SYN_RUNS)

# Units run side by side with -k, then the table reports every gap and failure.
synth: synth-libs
	$(call need,yosys)
	$(call need,openroad)
	$(call need,timeout)
	@status=0; $(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(SYN_RUNS) || status=$$?; \
	  $(PYTHON3) syn/timing_table.py $(SYN_DIR) $(subst -,/,$(SYN_RUNS:synth-%=%)) && exit $$status

# abc reads plain Liberty, so the compressed cell libraries are unpacked once.
# Each unpack writes its own temporary file, because single units started side
# by side from separate make calls can unpack the same library at once. Unpack
# and rename share one shell, so that both see the same process number.
synth-libs: $(SYN_LIBS)

$(SYN_DIR)/lib/%.lib: $(ASAP7_LIB)/%.lib.gz
	mkdir -p $(@D)
	gunzip -c $< > $@.$$$$.tmp && mv $@.$$$$.tmp $@

$(SYN_RUNS): synth-%: synth-libs
	@test -n "$(SYN_MACROS)" || { echo "make: ASAP7 macro libraries not found under FLOW_HOME" >&2; exit 127; }
	@test -f "$(firstword $(SYN_LEFS))" || { echo "make: ASAP7 LEF files not found under FLOW_HOME" >&2; exit 127; }
	@echo "synth: $(subst -, ,$*)"
	@HUM_LIBS="$(SYN_LIBS)" HUM_MACRO_LIBS="$(SYN_MACROS)" HUM_LEFS="$(SYN_LEFS)" \
	  bash syn/run_unit.sh $(lastword $(subst -, ,$*)) $(firstword $(subst -, ,$*)) \
	  $(SYN_DIR)/$(subst -,/,$*) $(SYNTH_LIMIT)

# PLACE AND ROUTE
# The OpenROAD flow scripts take every unit of the block at the reduced size of
# syn/pnr/config.mk through to a routed layout, smallest first. Up to PNR_JOBS
# of the smaller units run at once, and the three large ones (the schedulers
# and the queue manager, each near 19 GB in detailed route) then run one at a
# time. The check reads the flow's own reports and fails on any unit that is
# not fully routed, has router DRC violations or negative setup or hold slack
# at either corner, and on any report that is missing.
PNR_SMALL  := flr read_engine_tx pfc_wdog tokens tx_acct read_engine acct stats \
              tx_ingress rx_ingress fetch_sched admission cell_buffer egress csr
PNR_LARGE  := host_sched port_sched queue_mgr queue_mgr_rx
PNR_UNITS  ?= $(PNR_SMALL) $(PNR_LARGE)
PNR_CORES  ?= 2
PNR_JOBS   ?= 2
PNR_DIR    := $(BUILD)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_RUNS   := $(addprefix pnr-,$(PNR_SMALL) $(PNR_LARGE))
PNR_GATES  := $(addprefix pnr-gate-,$(PNR_SMALL) $(PNR_LARGE))
# Layout tops, for the gate-level check
PNR_TOP     = $(or $(PNR_MODULE_$(1)),hum_pnr_$(1))
PNR_MODULE_flr          := hum_flr
PNR_MODULE_tx_acct      := hum_tx_acct
PNR_MODULE_read_engine  := hum_read_engine
PNR_MODULE_acct         := hum_acct
PNR_MODULE_stats        := hum_stats
PNR_MODULE_tx_ingress   := hum_tx_ingress
PNR_MODULE_rx_ingress   := hum_rx_ingress
PNR_MODULE_cell_buffer  := hum_cell_buffer
PNR_MODULE_egress       := hum_egress
PNR_MODULE_queue_mgr    := hum_queue_mgr
PNR_MODULE_queue_mgr_rx := hum_queue_mgr

.PHONY: pnr $(PNR_RUNS) $(PNR_GATES)

pnr:
	$(call need,yosys)
	$(call need,openroad)
	$(call need,iverilog)
	@status=0; \
	  $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-gate-,$(filter $(PNR_SMALL),$(PNR_UNITS))) || status=$$?; \
	  $(MAKE) --no-print-directory -k -j1 $(addprefix pnr-gate-,$(filter-out $(PNR_SMALL),$(PNR_UNITS))) pnr-gate-top || status=$$?; \
	  $(PYTHON3) syn/pnr/check.py $(PNR_DIR) $(PNR_UNITS) && exit $$status

$(PNR_RUNS): pnr-%:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "make: FLOW_HOME does not hold the ASAP7 platform" >&2; exit 127; }
	mkdir -p $(PNR_DIR)
	@echo "pnr: $* (log in $(PNR_DIR)/$*.log)"
	nice -n 10 $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(abspath $(PNR_DIR)) PNR_UNIT=$* NUM_CORES=$(PNR_CORES) finish > $(PNR_DIR)/$*.log 2>&1

# The routed netlist in Icarus, from X with every input at zero: every output
# must be known once reset is released, a payload only while its valid is set.
$(PNR_GATES): pnr-gate-%: pnr-%
	@test -x $(PYTHON) || { echo "make: $(PYTHON) missing, run make venv first" >&2; exit 127; }
	@echo "pnr: gate-level reset check of $* (log in $(PNR_DIR)/gate_$*.log)"
	$(PYTHON) syn/pnr/gate_reset.py $(PNR_DIR)/results/asap7/hum_$*/base/6_final.v \
	  $(call PNR_TOP,$*) $(PNR_DIR)/gate/$* > $(PNR_DIR)/gate_$*.log 2>&1

# The synthesized netlist of the whole small build (from make synth, or make
# synth-small-hum_top) runs the smoke tests of both directions in Verilator and
# the reset check in Icarus, with each cell simulated as its Liberty function.
GATE_TOP_NETLIST ?= $(SYN_DIR)/small/hum_top/netlist.v
GATE_TOP_LIMIT   ?= 10800
# Address space of each tool in kilobytes, so that a netlist too large for the
# machine fails this run rather than another job on it.
GATE_TOP_MEMORY  ?= 16000000

.PHONY: pnr-gate-top

pnr-gate-top: synth-libs
	$(call need,yosys)
	$(call need,verilator)
	$(call need,iverilog)
	$(call need,timeout)
	@test -x $(PYTHON) || { echo "make: $(PYTHON) missing, run make venv first" >&2; exit 127; }
	@test -f $(GATE_TOP_NETLIST) || { echo "make: $(GATE_TOP_NETLIST) missing, run make synth-small-hum_top first" >&2; exit 1; }
	mkdir -p $(PNR_DIR)
	@echo "pnr: gate-level top test and reset check (log in $(PNR_DIR)/gate_top.log)"
	@ulimit -v $(GATE_TOP_MEMORY); HUM_SIM_JOBS=2 HUM_LIBS="$(SYN_LIBS)" timeout $(GATE_TOP_LIMIT) $(PYTHON) syn/pnr/gate_top.py $(GATE_TOP_NETLIST) \
	  $(PNR_DIR)/gate/top > $(PNR_DIR)/gate_top.log 2>&1 || { status=$$?; grep "^gate_top:" $(PNR_DIR)/gate_top.log >&2 || true; \
	  test $$status -ne 124 || echo "make: $@ timed out after $(GATE_TOP_LIMIT) s" >&2; exit 1; }
	@grep "^gate_top:" $(PNR_DIR)/gate_top.log

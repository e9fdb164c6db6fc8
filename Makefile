# Idyll-DTS build: lint, elab and test for each shipped configuration.
#   make lint  [CONFIG=main|smallest]   Verilator -Wall, slang, Verible format check
#   make elab  [CONFIG=...]             Yosys (read_slang): no latch, loop, undriven or multi-driven net
#   make test  [CONFIG=...] [FILTER=re] self-checking testbenches in dv/*/tests.list, built
#                                       with line coverage (TEST_COVERAGE=0: without)
#   make cases                          RISC-V test programs and their commit logs (build/cases)
#   make format                         rewrite the sources in the Verible format
#   make synth [CONFIG=main]            whole-design OpenROAD synthesis, timing per clock
#                                       before placement (build/syn_dts)
#   make formal [FORMAL_BUILD=dir]      SymbiYosys proofs of the small control blocks in
#                                       dv/formal (doc/formal.rst); formal-<block> runs one
#   make coverage                       line, branch and cover-point coverage of the RTL from the
#                                       data of make test's runs (doc/coverage.rst);
#                                       coverage-report reports again without running
#   make mutants [MUTANTS=1,2,...]      one-line RTL faults in a copy of rtl/, each run against
#                                       its killing test (dv/mutants, doc/testplan.rst)
#   make info                           information-only runs (dv/bus/info.list), figures only
#   make synth-unit [UNIT="ite funnel pktz fifo_async sink_sram fifo_funnel"] [CONFIG=...]
#                                       per-unit OpenROAD synthesis and pre-placement timing
#                                       on ASAP7 (build/syn; SYN_BUILD= another folder)
#   make pnr [PNR_UNIT="..."] [CONFIG=smallest]  placed and routed units on ASAP7, reports
#                                       checked (build/pnr; PNR_BUILD= another folder)
#   make netlist-sim [NETLIST=file]     the smallest configuration's synthesized netlist in
#                                       simulation: a kernel test and outputs known after reset
# Without CONFIG, lint and elab run on both configurations.
CONFIGS  := main smallest
CONFIG   ?=
SEL      := $(if $(CONFIG),$(CONFIG),$(CONFIGS))
TOP      := idl_dts
FLIST    := rtl/idl_dts.f
JOBS     ?= $(shell nproc)
FILTER   ?=
export TMPDIR := /tmp

cfg_params = $(shell sed -e ':a' -e '/\\$$/N; s/\\\n//; ta' cfg/$(1).mk | sed -n 's/^CFG_PARAMS *:= *//p')

SV_SOURCES = $(wildcard $(shell git ls-files --cached --others --exclude-standard '*.sv' '*.svh' 2>/dev/null))

.PHONY: all lint lint-verilator lint-slang lint-format elab test cases format clean
all: lint elab formal test coverage mutants

lint: lint-verilator lint-slang lint-format

# $(call ...) cannot see the shell loop variable, so expand per configuration explicitly.
lint-verilator: $(addprefix lint-verilator-,$(SEL))
lint-slang: $(addprefix lint-slang-,$(SEL))
elab: $(addprefix elab-,$(SEL))

lint-verilator-%:
	@echo "lint: verilator -Wall, $*"
	verilator --lint-only -Wall lint/verilator.vlt -f $(FLIST) --top-module $(TOP) \
	  $(addprefix -G,$(call cfg_params,$*))

lint-slang-%:
	@echo "lint: slang, $*"
	slang -q --error-limit 50 -f $(FLIST) --top $(TOP) $(addprefix -G ,$(call cfg_params,$*))

lint-format:
	@echo "lint: verible format check on $(words $(SV_SOURCES)) files"
	@test -n "$(SV_SOURCES)" || { echo "lint-format: no sources found"; exit 1; }
	@# verible exits 0 on a file it cannot parse: its syntax error fails the check too.
	@bad=0; for f in $(SV_SOURCES); do \
	  err=$$(verible-verilog-format --flagfile=lint/verible.flags --verify $$f 2>&1 \
	    > /dev/null) || { echo "lint-format: $$f is not in the Verible format"; bad=1; }; \
	  case "$$err" in *"syntax error"*) echo "$$err"; bad=1;; esac; \
	done; test $$bad -eq 0

elab-%:
	@mkdir -p build/$*/elab
	@echo "elab: yosys read_slang, $*"
	sed -e 's|@PARAMS@|$(addprefix -G ,$(call cfg_params,$*))|' lint/elab.ys > build/$*/elab/elab.ys
	yosys -q -l build/$*/elab/elab.log -s build/$*/elab/elab.ys
	@echo "elab: $* clean"

TEST_COVERAGE ?= 1

test: cases
	python3 dv/run_tests.py -j $(JOBS) $(if $(CONFIG),--config $(CONFIG)) \
	  $(if $(FILTER),--filter '$(FILTER)') $(if $(filter 1,$(TEST_COVERAGE)),--coverage)

format:
	verible-verilog-format --flagfile=lint/verible.flags --inplace $(SV_SOURCES)

clean:
	rm -rf build

# Formal: every task of dv/formal/<block>/<block>.sby must end with the status PASS (a proof
# closed, or every cover reached); FAIL, UNKNOWN, TIMEOUT, ERROR or a missing status fails.
FORMAL_BLOCKS := fifo_sync skid reg_arb sink_mem_axi funnel_arb sync_pulse cdc_req_ack auth_lock
FORMAL_BUILD  ?= build/formal

.PHONY: formal
formal: $(addprefix formal-,$(FORMAL_BLOCKS))

formal-%:
	@test -f dv/formal/$*/$*.sby || { echo "formal: no dv/formal/$*/$*.sby"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(abspath $(FORMAL_BUILD))/$*_*
	@echo "formal: $* (log $(FORMAL_BUILD)/$*.log)"
	@cd dv/formal/$* && sby -f -j $(JOBS) --prefix $(abspath $(FORMAL_BUILD))/$* $*.sby \
	  > $(abspath $(FORMAL_BUILD))/$*.log 2>&1; \
	tasks=$$(sby --dumptasks $*.sby); \
	test -n "$$tasks" || { echo "formal: $* has no tasks"; exit 1; }; \
	bad=0; for t in $$tasks; do \
	  st=$$(cat $(abspath $(FORMAL_BUILD))/$*_$$t/status 2>/dev/null | cut -d' ' -f1); \
	  echo "formal: $*/$$t $${st:-NO STATUS}"; test "$$st" = PASS || bad=1; \
	done; test $$bad -eq 0

.PHONY: synth synth-unit
synth:
	$(MAKE) -f syn/synth_dts.mk CONFIG=$(if $(CONFIG),$(CONFIG),main) \
	  $(if $(SYN_BUILD),SYN_BUILD='$(SYN_BUILD)')

synth-unit:
	$(MAKE) -f syn/synth_unit.mk $(if $(UNIT),UNIT='$(UNIT)') CONFIG=$(if $(CONFIG),$(CONFIG),main) \
	  $(if $(SYN_BUILD),SYN_BUILD='$(SYN_BUILD)')

# Layout and netlist checks (doc/synthesis.rst): make pnr runs syn/pnr.mk on each unit in
# turn (every unit, also after one failed) and fails on any check of syn/pnr_check.py;
# make netlist-sim runs syn/netlist_sim.mk.
.PHONY: pnr netlist-sim
pnr:
	$(MAKE) -k -f syn/pnr.mk $(if $(PNR_UNIT),PNR_UNIT='$(PNR_UNIT)') \
	  CONFIG=$(if $(CONFIG),$(CONFIG),smallest) $(if $(PNR_BUILD),PNR_BUILD='$(PNR_BUILD)')

netlist-sim:
	$(MAKE) -f syn/netlist_sim.mk $(if $(NETLIST),NETLIST='$(NETLIST)') \
	  $(if $(NL_BUILD),NL_BUILD='$(NL_BUILD)')

# Coverage: the report of make test's own runs (built with --coverage-line, one data file a
# run in build/<config>/coverage); fails below 90 % of the RTL's lines or branches, on a run
# without its data file, or on a missing report section (dv/coverage.py).
.PHONY: coverage coverage-report mutants info
coverage: test
	python3 dv/coverage.py --no-run --build build

coverage-report:
	python3 dv/coverage.py --no-run --build build

# Mutants: dv/mutants/mutants.tsv applied as schemata to copies of rtl/ in build/mutants.
MUTANTS ?=
mutants: cases
	python3 dv/mutants/mutants.py run -j $(JOBS) $(if $(MUTANTS),--ids $(MUTANTS))

# Information-only runs: figures, no check of their own (doc/testplan.rst, CI time).
info: cases
	python3 dv/run_tests.py -j $(JOBS) --lists dv/bus/info.list --build build/info

include dv/sw.mk

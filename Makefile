# ============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of Kaduna-L2
# ============================================================================

SHELL := bash

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

PRIM_TOPS := kd_fifo kd_rr_arb kd_credit kd_prio_enc kd_rst_sync kd_ram_sp kd_ram_1r1w
LINT_TOPS ?= $(if $(wildcard rtl/top/kd_top.sv),kd_top,$(PRIM_TOPS))
ELAB_TOPS ?= $(LINT_TOPS)
UNITS_F   := $(wildcard rtl/kd_units.f)

DESIGN_FILES = -f rtl/kd_prim.f -f rtl/kd_ram_$(1).f $(if $(UNITS_F),-f $(UNITS_F))
SV_SOURCES   = $(shell find rtl dv -name '*.sv' -o -name '*.svh')

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

.PHONY: lint elab test coverage mutants ci format synth formal model

lint:
	LINT_TOPS="$(LINT_TOPS)" scripts/lint.sh

# Both RAM builds, full size
elab:
	@mkdir -p build/elab
	@status=0; \
	for ram in sim asap7; do \
	  for top in $(ELAB_TOPS); do \
	    files="$(call DESIGN_FILES,$$ram)"; \
	    log=build/elab/$$top.$$ram.log; \
	    if slang -q -DSYNTHESIS -Werror=unassigned-variable -Werror=undriven-port $$files --top $$top > $$log 2>&1 && \
	       ELAB_TOP=$$top ELAB_ARGS="$$files" yosys -q -l $$log -c scripts/elab.tcl > /dev/null 2>&1; then \
	      printf 'elab    %-6s %-24s ok\n' $$ram $$top; \
	    else \
	      printf 'elab    %-6s %-24s FAILED, see %s\n' $$ram $$top $$log; status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

# Every test build carries the coverage counters, and each test writes its
# own database, which make coverage merges
test:
	python3 scripts/run_tests.py $(TESTS)

coverage:
	python3 scripts/coverage_report.py

# Units whose share of the mutant table runs in CI
MUTANT_UNITS ?= l1d scope xbar evict axi csr l2action l2tag mshr atomic epoch journal
MUTANT_TABLE ?= dv/mutants.tsv
# One mutant copy per core, but at most one per 6 GB of memory, because the
# larger testbenches take up to 6 GB each to compile
MUTANT_JOBS  ?= $(shell python3 -c "import os; print(max(1, min(os.cpu_count(), os.sysconf('SC_PAGE_SIZE') * os.sysconf('SC_PHYS_PAGES') // (6 << 30))))")

mutants:
	python3 scripts/mutants_run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS) $(MUTANT_UNITS)

# The proofs run beside the other checks, because each is one process, in a
# detached shell that records its own times. Each step prints its wall and
# CPU time (user and system of its processes), and the test summary is
# repeated last, since the steps after it print more.
CI_STEPS := lint elab $(if $(MUTANT_UNITS),mutants) test coverage

ci:
	@mkdir -p build; rm -f build/ci_formal.done; \
	cpu() { awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
	                       printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $$1; }; \
	ci_start=$$(date +%s); \
	( ( start=$$(date +%s); $(MAKE) --no-print-directory formal > build/ci_formal.log 2>&1; rc=$$?; \
	    times > build/ci_formal_times; echo "$$rc $$(( $$(date +%s) - start ))" > build/ci_formal.done ) & ); \
	status=0; failed=""; report=""; \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); times > build/ci_times; before=$$(cpu build/ci_times); \
	  if [ $$step = test ]; then \
	    $(MAKE) --no-print-directory test 2>&1 | tee build/ci_test.log; result=$${PIPESTATUS[0]}; \
	  else \
	    $(MAKE) --no-print-directory $$step; result=$$?; \
	  fi; \
	  [ $$result -eq 0 ] || { status=1; failed="$$failed $$step"; }; \
	  times > build/ci_times; \
	  report="$$report$$(printf 'ci      %-8s %6d s wall %7d s cpu' $$step $$(( $$(date +%s) - start )) \
	                     $$(( $$(cpu build/ci_times) - before )))\n"; \
	done; \
	while [ ! -e build/ci_formal.done ]; do sleep 5; done; \
	read -r formal_rc formal_wall < build/ci_formal.done; \
	[ "$$formal_rc" -eq 0 ] || { status=1; failed="$$failed formal"; }; \
	cat build/ci_formal.log; \
	printf "$$report"; \
	printf 'ci      %-8s %6d s wall %7d s cpu, beside the steps above\n' formal $$formal_wall \
	       $$(cpu build/ci_formal_times); \
	printf 'ci      %-8s %6d s wall %7d s cpu\n' total $$(( $$(date +%s) - ci_start )) \
	       $$(( $$(cpu build/ci_times) + $$(cpu build/ci_formal_times) )); \
	echo "ci: failed steps:$${failed:- none}"; \
	grep -E '^[0-9]+ passed, [0-9]+ failed$$' build/ci_test.log | tail -n 1; \
	exit $$status

format:
	verible-verilog-format --flagfile=.verible-format --inplace $(SV_SOURCES)

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------

# One line per proof and per mutant proved equivalent
formal:
	@status=0; \
	formal/run_formal.sh || status=1; \
	formal/run_equiv.sh || status=1; \
	exit $$status

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

SYN_DESIGN      ?= kd_top
SYN_FILE_LISTS  ?= rtl/kd_prim.f rtl/kd_ram_asap7.f rtl/kd_units.f
SYN_EXTRA_FILES ?=
SYN_DEFINES     ?=
SYN_WORK         = build/syn/$(SYN_DESIGN)
SYN_RESULTS      = $(SYN_WORK)/results/asap7/$(SYN_DESIGN)/base
FLOW_MAKE        = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                   DESIGN_CONFIG=$(CURDIR)/syn/config.mk KD_ROOT=$(CURDIR) \
                   DESIGN_NAME=$(SYN_DESIGN) SYN_FILE_LISTS="$(SYN_FILE_LISTS)" \
                   SYN_EXTRA_FILES="$(abspath $(SYN_EXTRA_FILES))" VERILOG_DEFINES="$(SYN_DEFINES)"

# The flow compares file dates only, so a run with other file lists or
# defines would reuse an old netlist. Every run starts synthesis afresh.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	mkdir -p $(SYN_WORK)
	cd $(SYN_WORK) && $(FLOW_MAKE) WORK_HOME=. clean_synth > /dev/null
	cd $(SYN_WORK) && $(FLOW_MAKE) WORK_HOME=. synth
	cd $(SYN_WORK) && SYN_DB=$(abspath $(SYN_RESULTS))/1_synth.odb \
	  SYN_SDC=$(CURDIR)/syn/constraints.sdc \
	  SYN_LIBS="$$($(FLOW_MAKE) WORK_HOME=. print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  openroad -no_init -no_splash -exit $(CURDIR)/scripts/syn_timing.tcl > timing.rpt 2>&1
	python3 scripts/syn_report.py $(SYN_WORK)/timing.rpt

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------

model:
	bash model/run.sh

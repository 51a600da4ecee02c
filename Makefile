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

# Both RAM builds, full size, and the boundary path table of the reduced build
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
	python3 scripts/boundary_paths.py --check || status=1; \
	exit $$status

# Paths from an input to an output of each layout block, with their budgets,
# into the table that the Kaduna-L2 Specification includes
.PHONY: boundary-paths
boundary-paths:
	python3 scripts/boundary_paths.py

# Every test build but those marked coverage=no carries the coverage
# counters, and each of its tests writes its own database, which make
# coverage merges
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

# MUTANT_CLEAN names the test_cpu.tsv of a make test of this tree, whose
# results then stand for the clean runs of the mutant tests
MUTANT_CLEAN ?=

mutants:
	python3 scripts/mutants_run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS) \
	  $(if $(MUTANT_CLEAN),--clean $(MUTANT_CLEAN)) $(MUTANT_UNITS)

# The proofs run beside the other checks, because each is one process, in a
# detached shell that records its own times. Each step prints its wall and
# CPU time (user and system of its processes), and the test summary is
# repeated last, since the steps after it print more. The mutants run after
# the tests, so they take the clean results from make test and find its
# builds in the compiler cache.
CI_STEPS := lint elab test coverage $(if $(MUTANT_UNITS),mutants)

ci:
	@mkdir -p build; rm -f build/ci_formal.done build/test/test_cpu.tsv; \
	cpu() { awk 'NR == 2 { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
	                       printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $$1; }; \
	ci_start=$$(date +%s); \
	( ( start=$$(date +%s); $(MAKE) --no-print-directory formal $(if $(MUTANT_UNITS),FORMAL_EQUIV=) > build/ci_formal.log 2>&1; rc=$$?; \
	    times > build/ci_formal_times; echo "$$rc $$(( $$(date +%s) - start ))" > build/ci_formal.done ) & ); \
	status=0; failed=""; report=""; \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); times > build/ci_times; before=$$(cpu build/ci_times); \
	  if [ $$step = test ]; then \
	    $(MAKE) --no-print-directory test 2>&1 | tee build/ci_test.log; result=$${PIPESTATUS[0]}; \
	  elif [ $$step = mutants ] && [ -f build/test/test_cpu.tsv ]; then \
	    $(MAKE) --no-print-directory mutants MUTANT_CLEAN=build/test/test_cpu.tsv; result=$$?; \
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
# Seed sweep (outside CI)
# ----------------------------------------------------------------------------

# SWEEP_ARGS holds plusargs that replace or add to those of each seed. The
# build is compiled without coverage when it is missing.
SWEEP_BUILD ?= top_formal
SWEEP_TEST  ?= allops
SWEEP_COUNT ?= 200
SWEEP_FIRST ?= 0
SWEEP_JOBS  ?= $(shell nproc)
SWEEP_ARGS  ?=

.PHONY: sweep
sweep:
	python3 scripts/sweep.py --build $(SWEEP_BUILD) --test $(SWEEP_TEST) --count $(SWEEP_COUNT) \
	  --first $(SWEEP_FIRST) --jobs $(SWEEP_JOBS) $(SWEEP_ARGS)

# ----------------------------------------------------------------------------
# Formal
# ----------------------------------------------------------------------------

# One line per proof and per mutant proved equivalent. An empty FORMAL_EQUIV
# leaves out the equivalence proofs, which make ci does when the mutant step
# runs, because that step proves its equivalent rows itself and both would
# share one work folder.
FORMAL_EQUIV ?= 1

formal:
	@status=0; \
	formal/run_formal.sh || status=1; \
	$(if $(FORMAL_EQUIV),formal/run_equiv.sh || status=1;) \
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
# defines would reuse an old netlist. Every run starts synthesis afresh. The
# whole kd_top is too large to flatten, so it goes through synth-hier.
ifeq ($(SYN_DESIGN),kd_top)
synth: synth-hier
else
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
endif

# ----------------------------------------------------------------------------
# Hierarchical synthesis of kd_top
# ----------------------------------------------------------------------------

# Each leaf unit is synthesized flat and buffered once. The slice top and
# kd_top (with kd_csr and the core group wiring) are synthesized as shells
# with their units as black boxes. The netlists are then linked in OpenSTA,
# which times the whole top with the wiring between the units. kd_l1d and
# kd_scope put their CORE_ID into every request, so they are synthesized
# once per core. kd_l2slice takes its index on a port, so one slice netlist
# serves all four. OpenSTA needs about 12 GB to link the full top.
SYNH_WORK             =  build/syn/kd_top_hier
SYNH_LEAF_UNITS       ?= kd_xbar kd_mshr kd_l2tag kd_l2data kd_evict kd_axi kd_journal kd_epoch \
                         kd_l2ingress kd_l2rspq
SYNH_CORE_UNITS       ?= kd_l1d kd_scope
SYNH_CORE_IDS         ?= 0 1 2 3 4 5 6 7
SYNH_SHELLS           ?= kd_l2slice kd_top
SYNH_BOXES_kd_l2slice ?= kd_mshr kd_l2tag kd_l2data kd_evict kd_axi kd_journal kd_epoch \
                         kd_l2ingress kd_l2rspq
SYNH_BOXES_kd_top     ?= kd_xbar kd_l2slice $(SYNH_CORE_UNITS)
SYNH_NETLISTS         =  $(SYNH_LEAF_UNITS) $(SYNH_SHELLS) \
                         $(foreach core,$(SYNH_CORE_IDS),$(addsuffix _core$(core),$(SYNH_CORE_UNITS)))
SYNH_UNITS            ?= $(SYNH_NETLISTS)
SYNH_STEPS            ?= units link
SYNH_TOP              ?= kd_top
SYNH_LINKED           =  $(if $(filter kd_top,$(SYNH_TOP)),$(SYNH_NETLISTS),$(SYNH_TOP) $(SYNH_BOXES_$(SYNH_TOP)))
SYNH_FLOW             =  TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                         DESIGN_CONFIG=$(CURDIR)/syn/config.mk KD_ROOT=$(CURDIR) WORK_HOME=. \
                         SYN_FILE_LISTS="$(SYN_FILE_LISTS)" VERILOG_DEFINES="$(SYN_DEFINES)"

# SYNH_STEPS and SYNH_UNITS select part of the run, which then links the
# netlists of the other units as they stand. SYNH_TOP=kd_l2slice links and
# times one slice alone. A unit that fails lets the others run, and the link
# then fails on its missing netlist. The shells are not buffered, because
# OpenROAD cannot load a netlist with black boxes.
.PHONY: synth-hier
synth-hier:
	@test -n "$(FLOW_HOME)" || { echo "synth-hier: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(SYNH_WORK)/netlists; status=0; \
	libs="$$(cd $(SYNH_WORK) && $(SYNH_FLOW) DESIGN_NAME=kd_top print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	if [[ " $(SYNH_STEPS) " == *" units "* ]]; then \
	  for unit in $(SYNH_UNITS); do \
	    design=$${unit%_core*}; params=""; \
	    [[ $$design == $$unit ]] || params="CORE_ID $${unit##*_core}"; \
	    dir=$(SYNH_WORK)/$$unit; results=$$dir/results/asap7/$$design/base; \
	    mkdir -p $$dir; rm -rf $$dir/{results,logs,reports,objects} $(SYNH_WORK)/netlists/$$unit.v; \
	    echo "synth-hier: $$unit"; start=$$(date +%s); \
	    case " $(SYNH_SHELLS) " in \
	      *" $$unit "*) \
	        boxes=""; \
	        $(foreach top,$(SYNH_SHELLS),[[ $$unit == $(top) ]] && boxes="$(SYNH_BOXES_$(top))";) \
	        if ( cd $$dir && $(SYNH_FLOW) DESIGN_NAME=$$design SYNTH_BLACKBOXES="$$boxes" \
	               ./results/asap7/$$design/base/1_2_yosys.v > flow.log 2>&1 ); then \
	          cp $$results/1_2_yosys.v $(SYNH_WORK)/netlists/$$unit.v; \
	        else \
	          echo "synth-hier: synthesis of $$unit failed, see $$dir/flow.log"; status=1; \
	        fi ;; \
	      *) \
	        if ! ( cd $$dir && $(SYNH_FLOW) DESIGN_NAME=$$design VERILOG_TOP_PARAMS="$$params" \
	                 synth > flow.log 2>&1 ); then \
	          echo "synth-hier: synthesis of $$unit failed, see $$dir/flow.log"; status=1; \
	        elif ! SYN_DB=$$results/1_synth.odb SYN_SDC=$(CURDIR)/syn/constraints.sdc \
	               SYN_LIBS="$$libs" SYN_NETLIST_OUT=$(CURDIR)/$(SYNH_WORK)/netlists/$$unit.v \
	               openroad -no_init -no_splash -exit scripts/syn_unit.tcl > $$dir/unit.rpt 2>&1; then \
	          echo "synth-hier: buffering of $$unit failed, see $$dir/unit.rpt"; status=1; \
	        else \
	          python3 scripts/syn_report.py --unit $$dir/unit.rpt || status=1; \
	        fi ;; \
	    esac; \
	    grep -h '^Elapsed time' $$dir/logs/asap7/$$design/base/1_*.log 2>/dev/null | sed 's/^/  /'; \
	    echo "  $$(( $$(date +%s) - start )) s in all"; \
	  done; \
	fi; \
	if [[ " $(SYNH_STEPS) " == *" link "* ]]; then \
	  echo "synth-hier: link and timing of $(SYNH_TOP)"; \
	  link=$(SYNH_WORK)/link_$(SYNH_TOP); rm -rf $$link; \
	  python3 scripts/syn_link.py --top $(SYNH_TOP) --out $$link \
	    $(addprefix $(SYNH_WORK)/netlists/,$(addsuffix .v,$(SYNH_LINKED))) || exit 1; \
	  SYN_NETLISTS="$$(ls $$link/*.v)" SYN_TOP=$(SYNH_TOP) \
	    SYN_SDC=$(CURDIR)/syn/constraints.sdc SYN_LIBS="$$libs" \
	    sta -no_init -no_splash -exit scripts/syn_hier_timing.tcl > $(SYNH_WORK)/timing_$(SYNH_TOP).rpt 2>&1 || \
	    { echo "synth-hier: timing failed, see $(SYNH_WORK)/timing_$(SYNH_TOP).rpt"; exit 1; }; \
	  python3 scripts/syn_report.py --linked $(SYNH_WORK)/timing_$(SYNH_TOP).rpt || status=1; \
	fi; \
	exit $$status

# ----------------------------------------------------------------------------
# Layout of the reduced build
# ----------------------------------------------------------------------------

# One block per unit, smallest first. kd_l2tag holds kd_l2action, kd_l2data
# holds kd_atomic, kd_mshr holds kd_mshr_list and kd_far, and kd_l1d holds
# kd_l1_mshr and kd_l1_rspbuf. kd_mshr is laid out at 8 of its 48 entries and
# kd_evict at 16 of its 32. The slice shell (kd_l2slice) is not a block. It
# keeps the wiring, the error events, the write-back credit counter and the
# far response gate, which are left to the layout of kd_top. The blocks run
# one after another, because detailed routing of kd_l1d and kd_l2data takes
# most of the memory of a 24 GB machine.
PNR_BLOCKS  ?= kd_epoch kd_scope kd_journal kd_l2rspq kd_l2ingress kd_axi kd_l2tag kd_l2data \
               kd_mshr kd_evict kd_l1d
PNR_WORK   ?= build/pnr
PNR_CORES  ?= 3
PNR_MAKE    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/pnr/$$block.mk WORK_HOME=$(abspath $(PNR_WORK))/$$block \
              NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(abspath $(PNR_WORK))/$$block/results/asap7/$$block/base

.PHONY: pnr pnr-report

# Every block starts afresh, for the reason given at synth. A block that
# fails still lets the others run, and the report then fails on its missing
# figures.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	python3 scripts/syn_budget_check.py
	@for block in $(PNR_BLOCKS); do \
	  mkdir -p $(PNR_WORK)/$$block; \
	  rm -rf $(PNR_WORK)/$$block/{results,logs,reports,objects}; \
	  echo "pnr: $$block"; \
	  TMPDIR=/tmp $(PNR_MAKE) finish > $(PNR_WORK)/$$block/flow.log 2>&1 || \
	    echo "pnr: $$block stopped, see $(PNR_WORK)/$$block/flow.log"; \
	  $(MAKE) --no-print-directory pnr-signoff PNR_BLOCK=$$block; \
	 done
	$(MAKE) --no-print-directory pnr-report

# Timing of each corner on the routed block
.PHONY: pnr-signoff
pnr-signoff:
	@block=$(PNR_BLOCK); \
	 libs() { $(PNR_MAKE) print-$$1_LIB_FILES | sed -n "s/^$$1_LIB_FILES: //p"; }; \
	 test -f $(PNR_RESULTS)/6_final.odb || { echo "pnr: $$block has no routed database"; exit 0; }; \
	 KD_RESULTS=$(PNR_RESULTS) KD_WC_LIBS="$$(libs WC)" KD_BC_LIBS="$$(libs BC)" \
	   openroad -no_init -no_splash -exit syn/pnr/signoff.tcl > $(PNR_WORK)/$$block/signoff.rpt 2>&1 || \
	   echo "pnr: signoff of $$block failed, see $(PNR_WORK)/$$block/signoff.rpt"

# Clock tree of one block built to clock-tree synthesis with its timing repair
# skipped, which gives the insertion delay that its SDC takes. The repair adds
# hold buffers on data paths only and leaves the tree as built.
PNR_CLOCK_WORK ?= build/pnr_clock
PNR_CLOCK_CORES ?= 2
.PHONY: pnr-clock
pnr-clock:
	@test -n "$(FLOW_HOME)" || { echo "pnr-clock: FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(PNR_BLOCK)" || { echo "pnr-clock: name one block in PNR_BLOCK" >&2; exit 1; }
	@block=$(PNR_BLOCK); \
	 work=$(abspath $(PNR_CLOCK_WORK))/$$block; \
	 flow="$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/$$block.mk \
	       WORK_HOME=$$work NUM_CORES=$(PNR_CLOCK_CORES) SKIP_CTS_REPAIR_TIMING=1"; \
	 results=$$work/results/asap7/$$block/base; \
	 mkdir -p $$work; \
	 rm -rf $$work/{results,logs,reports,objects}; \
	 echo "pnr-clock: $$block"; \
	 TMPDIR=/tmp $$flow cts > $$work/flow.log 2>&1 || \
	   { echo "pnr-clock: $$block stopped, see $$work/flow.log"; exit 1; }; \
	 for corner in WC BC; do \
	   KD_CORNER=$$corner KD_ODB=$$results/4_1_cts.odb KD_SDC=$$results/4_cts.sdc \
	   KD_RC_TCL=$(FLOW_HOME)/platforms/asap7/setRC.tcl \
	   KD_LIBS="$$($$flow print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p")" \
	     openroad -no_init -no_splash -exit syn/pnr/clocktree.tcl > $$work/clock_$$corner.rpt 2>&1 || \
	     { echo "pnr-clock: measurement of $$block failed, see $$work/clock_$$corner.rpt"; exit 1; }; \
	   grep -E '^(die|clock_port|tree_cells|sinks_|insertion_)' $$work/clock_$$corner.rpt; \
	 done

pnr-report:
	python3 scripts/pnr_report.py --work $(PNR_WORK) $(PNR_BLOCKS)

# Reset check of the routed netlists
.PHONY: gates
gates:
	@test -n "$(FLOW_HOME)" || { echo "gates: FLOW_HOME is not set" >&2; exit 1; }
	python3 scripts/syn_gates.py --work $(PNR_WORK) --out build/gates \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --macros dv/macros $(PNR_BLOCKS)

# Top-level test of the reduced build with the synthesized netlists of the
# core group and slice units in place of their RTL. The shells of
# kd_core_group and kd_l2slice, kd_xbar, kd_csr and kd_top stay RTL.
# kd_l2tag holds kd_l2action, kd_l2data holds kd_atomic, kd_mshr holds
# kd_mshr_list and kd_far, and kd_l1d holds kd_l1_mshr and kd_l1_rspbuf. An
# empty GATES_TOP_UNITS runs the RTL alone on the ASAP7 RAM wrappers, and an
# empty GATES_TOP_RESYNTH keeps the netlists that are already there.
# GATES_TOP_COMPARE runs each unit's RTL beside its netlist and prints the
# outputs where they differ. A unit with a file in syn/gates is synthesized
# from it in place of its layout configuration, so kd_mshr and kd_evict keep
# the 48 and 32 entries of the reduced build. kd_mshr stays RTL by default,
# because its netlist has not finished a run of this test.
GATES_TOP_UNITS   ?= kd_scope kd_l1d kd_l2ingress kd_l2tag kd_l2data kd_l2rspq kd_journal \
                     kd_epoch kd_axi kd_evict
GATES_TOP_TEST    ?= reduced_allops_short
GATES_TOP_WORK    ?= build/gates_top
GATES_TOP_RESYNTH ?= 1
GATES_TOP_TIMEOUT ?= 7200
GATES_TOP_COMPARE ?=

.PHONY: gates-top gates-top-synth gates-synth
gates-top-synth:
	@test -n "$(FLOW_HOME)" || { echo "gates-top-synth: FLOW_HOME is not set" >&2; exit 1; }
	@for unit in $(GATES_TOP_UNITS); do \
	  work=$(abspath $(GATES_TOP_WORK))/syn/$$unit; \
	  netlist=results/asap7/$$unit/base/1_2_yosys.v; \
	  config=$(CURDIR)/syn/gates/$$unit.mk; \
	  [[ -f $$config ]] || config=$(CURDIR)/syn/pnr/$$unit.mk; \
	  [[ -z "$(GATES_TOP_RESYNTH)" && -f $$work/$$netlist ]] && continue; \
	  echo "gates-top: synthesis of $$unit"; \
	  mkdir -p $$work; \
	  rm -rf $$work/{results,logs,reports,objects}; \
	  ( cd $$work && TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	      DESIGN_CONFIG=$$config WORK_HOME=. ./$$netlist > flow.log 2>&1 ) || \
	    { echo "gates-top: synthesis of $$unit failed, see $$work/flow.log" >&2; exit 1; }; \
	done

gates-top: gates-top-synth
	python3 scripts/gates_top.py --syn $(GATES_TOP_WORK)/syn --out $(GATES_TOP_WORK) \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --test $(GATES_TOP_TEST) \
	  --timeout $(GATES_TOP_TIMEOUT) $(if $(GATES_TOP_COMPARE),--compare) $(GATES_TOP_UNITS)

# Reset check of the same netlists before layout, as make gates does for the
# routed blocks
gates-synth: gates-top-synth
	python3 scripts/syn_gates.py --synth --work $(GATES_TOP_WORK)/syn --out $(GATES_TOP_WORK)/reset \
	  --cells $(FLOW_HOME)/platforms/asap7/verilog/stdcell --macros dv/macros $(GATES_TOP_UNITS)

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------

model:
	bash model/run.sh

# Tool commands of the build

NPROC      := $(shell nproc 2>/dev/null || echo 2)
comma      := ,
space      := $(subst x, ,x)
BUILD_JOBS ?= $(NPROC)

# Simulator: poppy (default) or verilator
SIM      ?= poppy
COVERAGE ?= 0

ifeq ($(SIM),poppy)
SIM_TOOL := poppy verilate
else ifeq ($(SIM),verilator)
SIM_TOOL := verilator
else
$(error SIM must be poppy or verilator, not '$(SIM)')
endif

SIM_OPTIONS := --cc --exe --build --assert \
	--x-assign unique --x-initial unique \
	-Wno-fatal --build-jobs $(BUILD_JOBS) \
	-CFLAGS -I$(ROOT)/dv/common

# C++ optimisation of a build
# Builds named in SIM_FAST_BUILDS link with link-time optimisation, which lets the model inline
# the runtime's assertion-control lookups that every bound checker calls on each evaluation.
# The level goes only through OPT_*, because -CFLAGS -O would override it in the model's files.
SIM_CXX_OPTIONS  := -CFLAGS -O2 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"
SIM_FAST_OPTIONS := -O3 -CFLAGS -flto -LDFLAGS -flto=$(BUILD_JOBS) -LDFLAGS -O3 \
	-MAKEFLAGS "OPT_FAST=-O3 OPT_SLOW=-O3 OPT_GLOBAL=-O3"
sim_cxx_options   = $(if $(filter $(call test_build,$(1)),$(SIM_FAST_BUILDS)),$(SIM_FAST_OPTIONS),$(SIM_CXX_OPTIONS))

# Profile-guided optimisation of the builds in SIM_PGO_BUILDS (SIM_PGO=0 turns it off)
# Such a build is first compiled with GCC's instrumentation and run on SIM_PGO_CASE, which must
# pass, and then compiled again from that profile. The profile is kept with a key of the build's
# command and of every source and case file it can read, and a changed key trains again, because GCC refuses a
# profile whose functions no longer match. Coverage builds are never trained.
SIM_PGO        ?= 1
SIM_PGO_BUILDS ?=
SIM_PGO_CASE   ?=
SIM_PGO_LIMIT  ?= 900
SIM_PGO_INPUTS := $(ROOT)/rtl $(ROOT)/dv/common $(ROOT)/dv/top
sim_pgo            = $(and $(filter 1,$(SIM_PGO)),$(filter-out 1,$(COVERAGE)),$(filter verilator,$(call test_sim,$(1))),$(filter $(call test_build,$(1)),$(SIM_PGO_BUILDS)))
sim_pgo_dir        = $(abspath $(call sim_dir,$(1)))/profile
sim_pgo_generate   = -CFLAGS -fprofile-generate=$(call sim_pgo_dir,$(1)) -LDFLAGS -fprofile-generate=$(call sim_pgo_dir,$(1))
sim_pgo_use        = $(if $(call sim_pgo,$(1)),-CFLAGS -fprofile-use=$(call sim_pgo_dir,$(1)) -CFLAGS -fprofile-partial-training \
	-LDFLAGS -fprofile-use=$(call sim_pgo_dir,$(1)) -LDFLAGS -fprofile-partial-training)

# Model threads of a build (NAME_THREADS), which lint never sees
sim_thread_options = $(if $($(1)_THREADS),--threads $($(1)_THREADS))

# Coverage needs Verilator, because Poppy counts no lines or branches
ifeq ($(COVERAGE),1)
ifneq ($(SIM),verilator)
$(error COVERAGE=1 needs SIM=verilator)
endif
SIM_OPTIONS += --coverage-line --coverage-user
SIM_VARIANT := verilator-coverage

# Every coverage build keeps -O2, because link-time optimisation of the instrumented model
# lengthens its build by more than the few coverage runs can save. The model's run-once code
# (OPT_SLOW) builds without optimisation: at -O2 its coverage tables took over 20 minutes a file
# for the whole block.
SIM_CXX_OPTIONS  := -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
SIM_FAST_OPTIONS := $(SIM_CXX_OPTIONS)

# Split model functions at 3,000 statements
# The tracker benches hold functions of 10,000 to 12,000 lines, on which GCC at -O2 took about
# 490 s of processor time a build. Split, a build took 45 s and trk_long gave the same log and
# coverage data.
SIM_OPTIONS += --output-split-cfuncs 3000

# Compile through ccache where it is installed
# Every coverage build compiles the same runtime library files with the same options, about 12 s of
# processor time a build, and the cache in build/ccache compiles them once for the whole run.
ifneq ($(shell command -v ccache),)
export OBJCACHE   := ccache
export CCACHE_DIR := $(ROOT)/build/ccache
endif
else
SIM_VARIANT := $(SIM)
endif

# Start every register and memory from random values
SIM_RUN_OPTIONS = +verilator+rand+reset+2 +verilator+seed+$(SIM_SEED)
SIM_SEED ?= 1

# A test may name its own simulator (NAME_SIM); coverage always builds with Verilator
test_sim     = $(if $(filter 1,$(COVERAGE)),verilator,$(or $($(1)_SIM),$(SIM)))
test_tool    = $(if $(filter verilator,$(call test_sim,$(1))),verilator,poppy verilate)
test_variant = $(if $(filter 1,$(COVERAGE)),verilator-coverage,$(call test_sim,$(1)))

# Tests that name the same NAME_BUILD share one build folder
test_build = $(or $($(1)_BUILD),$(1))
sim_dir    = $(SIM_ROOT)/$(call test_build,$(1))/$(call test_variant,$(1))
sim_binary = $(call sim_dir,$(1))/V$($(1)_TOP)

# Compile a test's model
sim_build_command = $(call test_tool,$(1)) $(SIM_OPTIONS) $(call sim_cxx_options,$(1)) $(call sim_thread_options,$(1)) \
	$($(1)_FLAGS) $(addprefix -CFLAGS ,$($(1)_CFLAGS)) --top-module $($(1)_TOP) --Mdir $(call sim_dir,$(1)) \
	$(ROOT)/rtl/lint_waivers.vlt -F $($(1)_F) $(abspath $($(1)_CPP))

# Train a build's profile unless its key is unchanged
sim_pgo_train = \
	key=$$( { echo '$(call sim_build_command,$(1))'; find $(SIM_PGO_INPUTS) $(SIM_PGO_CASE) -type f \
		\( -name '*.sv' -o -name '*.f' -o -name '*.vlt' -o -name '*.cpp' -o -name '*.h' -o -name '*.case' \) | sort | xargs cat; } \
		| sha1sum | cut -d ' ' -f 1 ); \
	if [ "$$(cat $(call sim_dir,$(1))/profile.key 2>/dev/null)" != "$$key" ]; then \
		echo "train $(call test_build,$(1)) on $(notdir $(SIM_PGO_CASE))"; \
		rm -rf $(call sim_dir,$(1))/profile.key $(call sim_pgo_dir,$(1)) $(call sim_dir,$(1))/train; \
		$(call sim_build_command,$(1)) $(call sim_pgo_generate,$(1)) > $(call sim_dir,$(1))/train_build.log 2>&1 \
			|| { tail -n 40 $(call sim_dir,$(1))/train_build.log; \
			     echo "error: the training build of $(1) failed (log in $(call sim_dir,$(1))/train_build.log)"; exit 1; }; \
		mkdir -p $(call sim_dir,$(1))/train; \
		( cd $(call sim_dir,$(1))/train && timeout -k 10 $(SIM_PGO_LIMIT) ../V$($(1)_TOP) $(SIM_RUN_OPTIONS) \
			+seed=1 +case=$(SIM_PGO_CASE) > sim.log 2>&1 ); \
		grep -q '^PASS' $(call sim_dir,$(1))/train/sim.log \
			|| { tail -n 5 $(call sim_dir,$(1))/train/sim.log; \
			     echo "error: the training run of $(1) did not pass (log in $(call sim_dir,$(1))/train/sim.log)"; exit 1; }; \
		rm -f $(call sim_dir,$(1))/*.o $(call sim_dir,$(1))/V$($(1)_TOP); \
		echo "$$key" > $(call sim_dir,$(1))/profile.key; \
	fi;

# Build a test
# Builds of a shared folder take turns under its lock, and a later one finds the folder up to date.
.PHONY: $(addprefix build-,$(TESTS))
$(addprefix build-,$(TESTS)): build-%:
	$(if $($*_TOP),,$(error test $* declares no $*_TOP))
	$(if $($*_F),,$(error test $* declares no $*_F))
	@mkdir -p $(call sim_dir,$*)
	@echo "build $* ($(call test_variant,$*)$(if $($*_BUILD), in $(call sim_dir,$*)))"
	@{ flock 9 || { echo "error: no lock on $(call sim_dir,$*)"; exit 1; }; \
	   $(if $(call sim_pgo,$*),$(call sim_pgo_train,$*)) \
	   $(call sim_build_command,$*) $(call sim_pgo_use,$*) \
		> $(call sim_dir,$*)/build.log 2>&1 \
		|| { tail -n 40 $(call sim_dir,$*)/build.log; \
		     echo "error: $* did not build (log in $(call sim_dir,$*)/build.log)"; exit 1; }; \
	 } 9> $(call sim_dir,$*).lock
	@test -x $(call sim_binary,$*) || { echo "error: $* built no $(call sim_binary,$*)"; exit 1; }

# Run a test in its own folder, then its check
# With SKIP_BUILD=1 the run takes the build as it stands, because a simulator that
# rebuilds a shared folder removes the binary for a moment while other tests start.
.PHONY: $(addprefix run-,$(TESTS))
$(addprefix run-,$(TESTS)): run-%: $(if $(filter 1,$(SKIP_BUILD)),,build-%)
	@test -x $(call sim_binary,$*) || { echo "error: $* has no build in $(call sim_binary,$*)"; exit 1; }
	@rm -rf $(RUN_ROOT)/$* && mkdir -p $(RUN_ROOT)/$*
	@echo "run $* (time limit $(call test_timeout,$*) s)"
	@cd $(RUN_ROOT)/$* && export RUN_DIR=$(ROOT)/$(RUN_ROOT)/$* && \
	{ timeout -k 10 $(call test_timeout,$*) $(ROOT)/$(call sim_binary,$*) \
		$(SIM_RUN_OPTIONS) $($*_ARGS) 2>&1; echo $$? > sim.rc; } | tee sim.log; \
	status=$$(cat sim.rc); \
	verdict=$$(grep -E '^(PASS|FAIL)\b' sim.log | tail -n 1); \
	if [ "$$status" = 124 ] || [ "$$status" = 137 ]; then \
		echo "error: $* timed out after $(call test_timeout,$*) s"; exit 1; \
	elif [ "$$status" -gt 128 ]; then \
		echo "error: $* ended by signal $$((status - 128))"; exit 1; \
	elif [ "$$status" != 0 ]; then \
		echo "error: $* exited with status $$status"; exit 1; \
	fi; \
	case "$$verdict" in \
		PASS*) ;; \
		FAIL*) echo "error: $* reported $$verdict"; exit 1 ;; \
		*) echo "error: $* printed no PASS or FAIL"; exit 1 ;; \
	esac
	@if [ -n "$(if $($*_POST),yes)" ]; then \
		cd $(ROOT) && export RUN_DIR=$(ROOT)/$(RUN_ROOT)/$* && \
		echo "check $*" && \
		{ timeout -k 10 $(call test_timeout,$*) $($*_POST) 2>&1; echo $$? > $(RUN_ROOT)/$*/post.rc; } \
			| tee $(RUN_ROOT)/$*/post.log; \
		status=$$(cat $(RUN_ROOT)/$*/post.rc); \
		if [ "$$status" != 0 ]; then echo "error: check of $* failed with status $$status"; exit 1; fi; \
	fi

# Lint
VERILATOR_LINT := verilator --lint-only -Wall --quiet-stats --assert $(ROOT)/rtl/lint_waivers.vlt
SLANG_LINT     := slang --quiet

$(addprefix lint-verilator-,$(LINT_BUILDS)): lint-verilator-%:
	@echo "lint $* with Verilator"
	@$(VERILATOR_LINT) --top-module $(TOP) -F $(LINT_LIST_$*)

$(addprefix lint-slang-,$(LINT_BUILDS)): lint-slang-%:
	@echo "lint $* with slang"
	@$(SLANG_LINT) --top $(TOP) -F $(LINT_LIST_$*)

# Lint a testbench with its test's top and file list
.PHONY: $(addprefix lint-test-,$(TESTS))
$(addprefix lint-test-,$(TESTS)): lint-test-%:
	@echo "lint $* testbench with Verilator and slang"
	@$(VERILATOR_LINT) $($*_FLAGS) --top-module $($*_TOP) -F $($*_F)
	@$(SLANG_LINT) $($*_FLAGS) --top $($*_TOP) -F $($*_F)

# Elaboration checks of the shipped build
# Black boxes: the clock gate, whose latch is the only one allowed, and modules that only declare ports
ELAB_DIR := build/elab
elab:
	@mkdir -p $(ELAB_DIR)
	@echo "elab $(TOP): no latch, loop, undriven or multiply driven net"
	@gatesyn lint --top $(TOP) --rules chip --no-latches \
		--blackbox wr_clkgate --empty-blackboxes \
		--lists $(ELAB_DIR)/$(TOP)_ -F $(SHIPPED_LIST) \
		> $(ELAB_DIR)/$(TOP).log 2>&1 \
		|| { cat $(ELAB_DIR)/$(TOP).log; echo "error: elaboration checks failed"; exit 1; }
	@grep -E '^(Warning|ERROR)' $(ELAB_DIR)/$(TOP).log || true
	@echo "elab passed"

.PHONY: elab $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

# Synthesis at the slow corner, with the SRAM macros' libraries after the cells'
KIT_REF   := $(PDK_ROOT)/ihp-sg13g2/libs.ref
CELL_LIB  := $(KIT_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
MACRO_LIBS = $(sort $(wildcard $(KIT_REF)/sg13g2_sram/lib/*_bm_bist_slow_1p08V_125C.lib))
KIT_LEFS   = $(KIT_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
	$(KIT_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
	$(sort $(wildcard $(KIT_REF)/sg13g2_sram/lef/*_bm_bist.lef))

# The layout platform bars these cells too
SYNTH_DONT_USE := sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2

DESIGN      ?= $(TOP)
DESIGN_LIST ?= $(SHIPPED_LIST)
SYNTH_DIR   := build/synth/$(DESIGN)
SYNTH_NETLIST := $(SYNTH_DIR)/$(DESIGN).v

.PHONY: synth
synth:
	@test -n "$(PDK_ROOT)" && test -f $(CELL_LIB) || { echo "error: no cell library under PDK_ROOT"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesize $(DESIGN) from $(DESIGN_LIST)"
	@gatesyn --top $(DESIGN) --threads $(NPROC) \
		--lib $(CELL_LIB) $(addprefix --lib ,$(MACRO_LIBS)) $(addprefix --lef ,$(KIT_LEFS)) \
		$(addprefix --dont-use ,$(SYNTH_DONT_USE)) \
		--sdc $(SDC) --same-polarity -D WR_TECH_CELLS -F $(DESIGN_LIST) \
		--stages $(SYNTH_DIR)/stages --stat $(SYNTH_DIR)/$(DESIGN).stat -o $(SYNTH_NETLIST) \
		> $(SYNTH_DIR)/synth.log 2>&1 \
		|| { tail -n 30 $(SYNTH_DIR)/synth.log; echo "error: synthesis of $(DESIGN) failed"; exit 1; }
	@grep -E '^(Warning|ERROR|Note: \[FLOW-04[06]\])' $(SYNTH_DIR)/synth.log || true
	@grep -E 'Chip area' $(SYNTH_DIR)/$(DESIGN).stat

# Place and route with the stock flow, run by the router on the synthesized netlist
PNR_DIR     := build/pnr/$(DESIGN)
PNR_RESULTS := $(ROOT)/$(PNR_DIR)/results/ihp-sg13g2/$(DESIGN)/base
PNR_FLOW     = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=$(DESIGN) \
	OPENROAD_EXE=$(shell command -v laypnr) NUM_CORES=$(NPROC) \
	SYNTH_NETLIST_FILES=$(ROOT)/$(SYNTH_NETLIST) \
	-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

.PHONY: pnr
pnr: synth
	@test -n "$(FLOW_HOME)" && test -f $(FLOW_HOME)/Makefile || { echo "error: no flow under FLOW_HOME"; exit 1; }
	@command -v laypnr > /dev/null || { echo "error: laypnr not found"; exit 1; }
	@mkdir -p $(PNR_RESULTS)
	@cp $(SYNTH_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "place and route $(DESIGN) in $(PNR_DIR)"
	@$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 \
		|| { tail -n 40 $(PNR_DIR)/flow.log; echo "error: layout of $(DESIGN) failed"; exit 1; }
	@echo "layout of $(DESIGN) done; reports in $(PNR_DIR)/reports"
	@python3 syn/check_layout.py $(PNR_DIR)/logs/ihp-sg13g2/$(DESIGN)/base

# Equivalence of a netlist (the synthesized one unless EQUIV_NETLIST is given) with the RTL.
# The checker refuses inputs in its own folder and paths through links, so the inputs go one folder below.
EQUIV_DIR     := build/equiv/$(DESIGN)
EQUIV_NETLIST ?= $(SYNTH_NETLIST)
EQUIV_WALL_S  ?= 1800

# Reset of the job: the port, its active level and the cycles it is held (16, the minimum of the interface).
# Without it the whole block's proof finds no relation between the registers of the two netlists.
EQUIV_RESET        ?= rst_n
EQUIV_RESET_LEVEL  ?= 0
EQUIV_RESET_CYCLES ?= 16

# Prove a routed netlist through the synthesized one (EQUIV_THROUGH_SYNTH=1), in two jobs.
# The stages of synthesis name the nets of the synthesized netlist, and the layout removes or renames
# many of them, so on the routed wr_trk the single job found too few matching nets and ran out of time.
EQUIV_THROUGH_SYNTH ?= 0
EQUIV_LAYOUT_DIR    := $(EQUIV_DIR)/layout

# Keys that every job shares
equiv_common_keys = \
	echo "verilog_design1_top: '$(DESIGN)'"; \
	echo "verilog_design2_top: '$(DESIGN)'"; \
	echo "liberty_files: [$(subst $(space),$(comma) ,$(foreach lib,$(CELL_LIB) $(MACRO_LIBS),'$(lib)'))]"; \
	echo "mode: replace"; \
	echo "clock: ['clk']"; \
	$(if $(EQUIV_RESET),echo "reset: {$(EQUIV_RESET): $(EQUIV_RESET_LEVEL)}"; \
	echo "reset_cycles: $(EQUIV_RESET_CYCLES)";) \
	echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	echo "threads: $(NPROC)"

# Run the job of a folder and print its verdict, leaving its exit status in $$status
equiv_run = start=$$(date +%s); \
	( cd $(1) && eqcheck --config job.yaml > eqcheck.log 2>&1 ); status=$$?; \
	grep 'Verdict:' $(1)/eqcheck.log || tail -n 5 $(1)/eqcheck.log; \
	echo "$(2): exit status $$status after $$(( $$(date +%s) - start )) s"

.PHONY: equiv
equiv:
	@test -f $(EQUIV_NETLIST) || { echo "error: no netlist $(EQUIV_NETLIST); run make synth first"; exit 1; }
	$(if $(filter 1,$(EQUIV_THROUGH_SYNTH)),@test -f $(SYNTH_NETLIST) || { echo "error: no synthesized netlist $(SYNTH_NETLIST)"; exit 1; })
	$(if $(filter 1,$(EQUIV_THROUGH_SYNTH)),@test ! -f $(PNR_RESULTS)/1_2_yosys.v || cmp -s $(SYNTH_NETLIST) $(PNR_RESULTS)/1_2_yosys.v \
		|| { echo "error: $(SYNTH_NETLIST) is not the netlist that the layout in $(PNR_DIR) started from"; exit 1; })
	@rm -rf $(EQUIV_DIR) && mkdir -p $(EQUIV_DIR)/ref $(EQUIV_DIR)/net
	@cp $(if $(filter 1,$(EQUIV_THROUGH_SYNTH)),$(SYNTH_NETLIST),$(EQUIV_NETLIST)) $(EQUIV_DIR)/net/netlist.v
	@cp -r $(SYNTH_DIR)/stages $(EQUIV_DIR)/stages
	@echo "reference of $(DESIGN)"
	@gatesyn ref --top $(DESIGN) --lib $(CELL_LIB) $(addprefix --lib ,$(MACRO_LIBS)) \
		-D WR_TECH_CELLS -F $(DESIGN_LIST) -o $(EQUIV_DIR)/ref/ref.v \
		--findings $(EQUIV_DIR)/ref/findings.txt > $(EQUIV_DIR)/ref/ref.log 2>&1 \
		|| { tail -n 20 $(EQUIV_DIR)/ref/ref.log; echo "error: no reference for $(DESIGN)"; exit 1; }
	@{ echo "input_paths:"; \
	   echo "  - ['ref/ref.v', 'ref/ref.v.boxes']"; \
	   echo "  - ['net/netlist.v', 'ref/ref.v.boxes']"; \
	   $(equiv_common_keys); \
	   grep -qE '^(x|z|undriven|full_case|parallel_case) ' $(EQUIV_DIR)/ref/findings.txt \
		&& echo "golden_x: dont_care" || echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "hints: ['stages']"; \
	 } > $(EQUIV_DIR)/job.yaml
ifeq ($(EQUIV_THROUGH_SYNTH),1)
	@mkdir -p $(EQUIV_LAYOUT_DIR)/synth $(EQUIV_LAYOUT_DIR)/net
	@cp $(SYNTH_NETLIST) $(EQUIV_LAYOUT_DIR)/synth/netlist.v
	@cp $(EQUIV_DIR)/ref/ref.v.boxes $(EQUIV_LAYOUT_DIR)/synth/
	@cp $(EQUIV_NETLIST) $(EQUIV_LAYOUT_DIR)/net/netlist.v
	@{ echo "input_paths:"; \
	   echo "  - ['synth/netlist.v', 'synth/ref.v.boxes']"; \
	   echo "  - ['net/netlist.v', 'synth/ref.v.boxes']"; \
	   $(equiv_common_keys); \
	   echo "golden_x: free"; \
	 } > $(EQUIV_LAYOUT_DIR)/job.yaml
	@echo "prove $(SYNTH_NETLIST) equal to the RTL of $(DESIGN)"
	@$(call equiv_run,$(EQUIV_DIR),RTL against the synthesized netlist); rtl_status=$$status; \
	echo "prove $(EQUIV_NETLIST) equal to $(SYNTH_NETLIST)"; \
	$(call equiv_run,$(EQUIV_LAYOUT_DIR),synthesized against the given netlist); \
	if [ $$rtl_status = 0 ] && [ $$status = 0 ]; then \
		echo "equivalence of $(EQUIV_NETLIST) and the RTL of $(DESIGN) holds through $(SYNTH_NETLIST)"; \
	else \
		echo "error: one of the two jobs did not prove equality"; exit 1; \
	fi
else
	@echo "prove $(EQUIV_NETLIST) equal to the RTL of $(DESIGN)"
	@$(call equiv_run,$(EQUIV_DIR),RTL against the netlist); exit $$status
endif

# Reset check of the synthesized netlist from unknown state
.PHONY: gls-reset
gls-reset:
	@test -f $(SYNTH_NETLIST) || { echo "error: no netlist $(SYNTH_NETLIST); run make synth first"; exit 1; }
	@mkdir -p build/gls
	@cd build/gls && poppy sim -nospecify --top tb_reset_check -F $(ROOT)/syn/gls/reset_check.f \
		> reset_check.log 2>&1; status=$$?; tail -n 3 reset_check.log; exit $$status

# Reset check and one top-level case on a routed netlist of wr_top.
# The file lists are those of the synthesized netlist, with the routed netlist in its place
# and every other relative path made absolute, because they are written one folder away.
GLS_ROUTED_DIR     := build/gls_routed
GLS_ROUTED_NETLIST ?= $(PNR_RESULTS)/6_final.v
GLS_ROUTED_CASE    ?= top_registers
GLS_ROUTED_TIMEOUT ?= 3600

.PHONY: gls-routed
gls-routed:
	@test -f $(GLS_ROUTED_NETLIST) || { echo "error: no routed netlist $(GLS_ROUTED_NETLIST); run make pnr first"; exit 1; }
	@mkdir -p $(GLS_ROUTED_DIR)
	@for list in reset_check wr_top_gls; do \
		grep -qx '../../build/synth/wr_top/wr_top.v' syn/gls/$$list.f \
			|| { echo "error: syn/gls/$$list.f names no synthesized netlist"; exit 1; }; \
		sed -e 's|^../../build/synth/wr_top/wr_top.v$$|$(abspath $(GLS_ROUTED_NETLIST))|' \
			-e 's|^\([^/$$+ ][^ ]*\)$$|$(ROOT)/syn/gls/\1|' syn/gls/$$list.f > $(GLS_ROUTED_DIR)/$$list.f; \
	done
	@echo "reset check of $(GLS_ROUTED_NETLIST)"
	@cd $(GLS_ROUTED_DIR) && poppy sim -nospecify --top tb_reset_check -F reset_check.f \
		> reset_check.log 2>&1; status=$$?; tail -n 3 reset_check.log; exit $$status
	@echo "$(GLS_ROUTED_CASE) on $(GLS_ROUTED_NETLIST)"
	@$(MAKE) --no-print-directory run-$(GLS_ROUTED_CASE) \
		$(GLS_ROUTED_CASE)_F=$(GLS_ROUTED_DIR)/wr_top_gls.f $(GLS_ROUTED_CASE)_SIM= \
		SIM_ROOT=$(GLS_ROUTED_DIR)/sim RUN_ROOT=$(GLS_ROUTED_DIR)/run \
		$(GLS_ROUTED_CASE)_TIMEOUT=$(GLS_ROUTED_TIMEOUT)

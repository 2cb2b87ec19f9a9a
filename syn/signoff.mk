# Layout sign-off checks

# The kit's KLayout decks, run where they lie
KIT_KLAYOUT  := $(PDK_ROOT)/ihp-sg13g2/libs.tech/klayout/tech
SIGNOFF_DIR  := build/signoff/$(DESIGN)
SIGNOFF_GDS  ?= $(PNR_RESULTS)/6_final.gds
SIGNOFF_DEF  ?= $(PNR_RESULTS)/6_final.def
SIGNOFF_NETLIST ?= $(PNR_RESULTS)/6_final.v
DRC_JOBS     ?= $(NPROC)
DRC_OPTIONS  ?=

# DRC of a routed design's GDS, with a count of violations by rule
.PHONY: drc
drc:
	@test -f $(KIT_KLAYOUT)/drc/run_drc.py || { echo "error: no DRC deck under PDK_ROOT"; exit 1; }
	@test -f $(SIGNOFF_GDS) || { echo "error: no layout $(SIGNOFF_GDS); run make pnr first"; exit 1; }
	@rm -rf $(SIGNOFF_DIR)/drc && mkdir -p $(SIGNOFF_DIR)/drc
	@echo "DRC of $(SIGNOFF_GDS) with $(DRC_JOBS) jobs $(DRC_OPTIONS)"
	@start=$$(date +%s); \
	python3 $(KIT_KLAYOUT)/drc/run_drc.py --path=$(abspath $(SIGNOFF_GDS)) --topcell=$(DESIGN) \
		--mp=$(DRC_JOBS) --run_dir=$(ROOT)/$(SIGNOFF_DIR)/drc $(DRC_OPTIONS) \
		> $(SIGNOFF_DIR)/drc.log 2>&1; status=$$?; \
	echo "DRC ended with status $$status after $$(( $$(date +%s) - start )) s (log in $(SIGNOFF_DIR)/drc.log)"; \
	if grep -q "generated an exception" $(SIGNOFF_DIR)/drc.log; then \
		grep "generated an exception" $(SIGNOFF_DIR)/drc.log; echo "error: a DRC table did not run"; status=1; \
	fi; \
	python3 syn/drc_summary.py $(SIGNOFF_DIR)/drc || status=1; \
	exit $$status

# LVS of a routed design's GDS against the netlist of its DEF.
# The DEF is read over the flow platform's LEFs, whose via rules it names.
PLATFORM_LEF   := $(FLOW_HOME)/platforms/ihp-sg13g2/lef
# The macro list is read once, and only by the targets that need it.
SIGNOFF_MACROS  = $(eval SIGNOFF_MACROS := $(sort $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(SIGNOFF_NETLIST) 2>/dev/null)))$(SIGNOFF_MACROS)
SIGNOFF_LEFS    = $(PLATFORM_LEF)/sg13g2_tech.lef $(PLATFORM_LEF)/sg13g2_stdcell.lef \
	$(foreach macro,$(SIGNOFF_MACROS),$(KIT_REF)/sg13g2_sram/lef/$(macro).lef)
SIGNOFF_MASTERS = $(KIT_REF)/sg13g2_stdcell/cdl/sg13g2_stdcell.cdl \
	$(foreach macro,$(SIGNOFF_MACROS),$(KIT_REF)/sg13g2_sram/cdl/$(macro).cdl)
LVS_LOG         = $(SIGNOFF_DIR)/lvs/$(basename $(notdir $(SIGNOFF_GDS))).log

.PHONY: lvs
lvs:
	@test -f $(KIT_KLAYOUT)/lvs/run_lvs.py || { echo "error: no LVS deck under PDK_ROOT"; exit 1; }
	@for file in $(SIGNOFF_GDS) $(SIGNOFF_DEF) $(SIGNOFF_NETLIST); do \
		test -f $$file || { echo "error: no layout file $$file; run make pnr first"; exit 1; }; done
	@for file in $(SIGNOFF_LEFS) $(SIGNOFF_MASTERS); do \
		test -f $$file || { echo "error: no $$file"; exit 1; }; done
	@rm -rf $(SIGNOFF_DIR)/lvs && mkdir -p $(SIGNOFF_DIR)/lvs
	@echo "netlist of $(SIGNOFF_DEF)"
	@SIGNOFF_LEFS="$(SIGNOFF_LEFS)" SIGNOFF_DEF=$(SIGNOFF_DEF) SIGNOFF_MASTERS="$(SIGNOFF_MASTERS)" \
		SIGNOFF_CDL=$(SIGNOFF_DIR)/$(DESIGN)_routed.cdl \
		openroad -no_init -exit syn/write_cdl.tcl > $(SIGNOFF_DIR)/cdl.log 2>&1 \
		|| { tail -n 20 $(SIGNOFF_DIR)/cdl.log; echo "error: no netlist of $(SIGNOFF_DEF)"; exit 1; }
	@cat $(SIGNOFF_DIR)/$(DESIGN)_routed.cdl $(SIGNOFF_MASTERS) > $(SIGNOFF_DIR)/$(DESIGN).cdl
	@echo "LVS of $(SIGNOFF_GDS)"
	@start=$$(date +%s); \
	python3 $(KIT_KLAYOUT)/lvs/run_lvs.py --layout=$(abspath $(SIGNOFF_GDS)) \
		--netlist=$(ROOT)/$(SIGNOFF_DIR)/$(DESIGN).cdl --topcell=$(DESIGN) --run_mode=deep \
		--run_dir=$(ROOT)/$(SIGNOFF_DIR)/lvs > $(SIGNOFF_DIR)/lvs.log 2>&1; status=$$?; \
	echo "LVS ended with status $$status after $$(( $$(date +%s) - start )) s (log in $(SIGNOFF_DIR)/lvs.log)"; \
	grep -hE "Netlists (match|don't match)" $(LVS_LOG) 2>/dev/null; \
	test $$status = 0 && grep -q "Congratulations! Netlists match." $(LVS_LOG) 2>/dev/null \
		|| { echo "error: LVS of $(DESIGN) failed"; exit 1; }
	@echo "LVS of $(DESIGN) passed"

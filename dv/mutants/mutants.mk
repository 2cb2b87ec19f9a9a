# Mutation testing of the RTL

# Units whose rows run, all when empty (MUTANT_UNITS="dma regs")
MUTANT_UNITS ?=

.PHONY: mutants
mutants:
	@python3 dv/mutants/run_mutants.py --sim $(SIM) --jobs $(NPROC) \
		$(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS))

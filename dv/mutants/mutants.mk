# Mutation testing of the RTL

# Units whose rows run, all when empty (MUTANT_UNITS="dma regs")
MUTANT_UNITS ?=
MUTANT_ROOT  ?= build/mutants

# Rows whose survivor proof a run leaves to make mutants-equiv (MUTANT_DEFER_PROOFS="M28")
MUTANT_DEFER_PROOFS ?=

.PHONY: mutants
mutants:
	@python3 dv/mutants/run_mutants.py --sim $(SIM) --jobs $(NPROC) --work $(MUTANT_ROOT) \
		$(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS)) \
		$(if $(strip $(MUTANT_DEFER_PROOFS)),--defer-proofs $(MUTANT_DEFER_PROOFS))

# Proofs that surviving mutants are equivalent to the design, one folder each in dv/mutants/equiv
# Proofs that run, all when empty (MUTANT_PROOFS="M10 M41")
MUTANT_PROOFS ?=

.PHONY: mutants-equiv
mutants-equiv:
	@python3 dv/mutants/equiv/prove.py --jobs $(NPROC) $(MUTANT_PROOFS)

# Formal proofs
# Each folder formal/NAME holds a formal.mk that adds NAME to FORMAL, and the proof NAME.sby
# (or another file named by NAME_SBY). The proofs run from the repository root, so a .sby file
# names its sources from there. Every task of a proof counts as one verdict.

FORMAL_ROOT    := build/formal
FORMAL_TIMEOUT ?= 1800
FORMAL         :=
include $(sort $(wildcard formal/*/formal.mk))
formal_sby = $(or $($(1)_SBY),formal/$(1)/$(1).sby)

# Print one line per task from the proof's log: task, verdict and elapsed seconds
define formal_verdicts
awk 'match($$0, /\[[^]]*\] summary: Elapsed clock time .*\(([0-9]+)\)$$/) { \
	  split($$0, part, /[][]/); seconds[part[2]] = $$NF; gsub(/[()]/, "", seconds[part[2]]) } \
	match($$0, /\[[^]]*\] DONE \(/) { \
	  split($$0, part, /[][]/); task = part[2]; sub(/.*\//, "", task); \
	  verdict = $$0; sub(/.*DONE \(/, "", verdict); sub(/,.*/, "", verdict); \
	  printf "  %-24s %-8s %6s s\n", task, verdict, seconds[part[2]] }' $(1)
endef

.PHONY: formal list-formal
formal:
	@test -n "$(strip $(FORMAL))" || { echo "error: no proofs declared"; exit 1; }
	@mkdir -p $(FORMAL_ROOT)
	@passed=0; failed=0; \
	for entry in $(foreach proof,$(FORMAL),$(proof):$(call formal_sby,$(proof))); do \
		proof=$${entry%%:*}; file=$${entry#*:}; log=$(FORMAL_ROOT)/$$proof.log; \
		echo "prove $$proof ($$file, time limit $(FORMAL_TIMEOUT) s)"; \
		if [ ! -f "$$file" ]; then \
			echo "error: $$proof has no proof file $$file"; failed=$$((failed + 1)); continue; \
		fi; \
		start=$$(date +%s); \
		timeout -k 10 $(FORMAL_TIMEOUT) sby -f --prefix $(FORMAL_ROOT)/$$proof $$file \
			> $$log 2>&1; status=$$?; \
		echo "  $$proof took $$(( $$(date +%s) - start )) s (log in $$log)"; \
		$(call formal_verdicts,$$log); \
		tasks_passed=$$(grep -c '\] DONE (PASS, rc=0)' $$log); \
		tasks_done=$$(grep -c '\] DONE (' $$log); \
		if [ "$$status" = 124 ] || [ "$$status" = 137 ]; then \
			echo "error: $$proof timed out after $(FORMAL_TIMEOUT) s"; \
			failed=$$((failed + 1 + tasks_done - tasks_passed)); passed=$$((passed + tasks_passed)); \
		elif [ "$$status" != 0 ] || [ "$$tasks_done" = 0 ] || [ "$$tasks_passed" != "$$tasks_done" ]; then \
			echo "error: $$proof did not pass (status $$status)"; \
			failed=$$((failed + tasks_done - tasks_passed)); passed=$$((passed + tasks_passed)); \
			if [ "$$tasks_done" = 0 ] || [ "$$tasks_passed" = "$$tasks_done" ]; then \
				failed=$$((failed + 1)); \
			fi; \
		else \
			passed=$$((passed + tasks_passed)); \
		fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test "$$failed" = 0

list-formal:
	@$(foreach proof,$(FORMAL),echo "$(proof) $(call formal_sby,$(proof))";)

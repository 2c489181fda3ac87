# SymbiYosys proofs, one per .sby file in dv/formal
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))
FORMAL_TIMEOUT ?= 1800
SBY ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# A proof passes only when SymbiYosys reports PASS. A failure, an undecided
# result, a timeout or a tool error all count as failed.
define formal_run
	@mkdir -p $(FORMAL_BUILD)
	@passed=0; failed=0; \
	for proof in $(1); do \
	  start=$$(date +%s); \
	  (cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f $$proof.sby \
	    -d $(FORMAL_BUILD)/$$proof) > $(FORMAL_BUILD)/$$proof.log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(FORMAL_BUILD)/$$proof.log; then \
	    echo "$$proof: PASS in $$seconds s"; passed=$$((passed + 1)); \
	  else \
	    echo "$$proof: FAIL (status $$status) in $$seconds s, see $(FORMAL_BUILD)/$$proof.log"; \
	    grep -m 5 -E 'failed assertion|Assert failed|DONE' $(FORMAL_BUILD)/$$proof.log; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$passed -gt 0 && test $$failed -eq 0
endef

formal:
	$(call formal_run,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	$(call formal_run,$*)

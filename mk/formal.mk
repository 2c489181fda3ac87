# SymbiYosys proofs, one per .sby file in dv/formal
FORMAL_DIR := dv/formal
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_TIMEOUT ?= 1800
SBY ?= sby

# The longest proofs go first, so that parallel jobs finish together
FORMAL_FIRST := fm_router_packet fm_tcdm_data fm_router_packet_cover fm_router_credit
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))
FORMAL_ORDER := $(filter $(FORMAL_FIRST),$(FORMAL_PROOFS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_PROOFS))
FORMAL_RESULTS := $(patsubst %,$(FORMAL_BUILD)/%.result,$(FORMAL_ORDER))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

# A proof passes only when SymbiYosys ends with PASS. A counterexample, an
# induction that does not close (UNKNOWN), a cover that is not reached, a
# time-out or a tool error all fail it. timeout signals the whole process
# group, so the solvers stop with SymbiYosys.
$(FORMAL_RESULTS): $(FORMAL_BUILD)/%.result: FORCE
	@mkdir -p $(FORMAL_BUILD)
	@log=$(FORMAL_BUILD)/$*.log; rm -f $@; TIMEFORMAT='%R %U %S'; \
	{ time { (cd $(FORMAL_DIR) && TMPDIR=/tmp timeout -k 30 $(FORMAL_TIMEOUT) $(SBY) -f $*.sby \
	  -d $(FORMAL_BUILD)/$*) > $$log 2>&1; }; } 2> $(FORMAL_BUILD)/$*.time; \
	status=$$?; read -r wall user system < $(FORMAL_BUILD)/$*.time; \
	times="$${wall%.*} s, $$(echo "$$user $$system" | awk '{printf "%.0f", $$1 + $$2}') CPU s"; \
	done_line=$$(grep -E '\] DONE \(' $$log | tail -n 1); \
	if [ $$status -eq 0 ] && echo "$$done_line" | grep -q 'DONE (PASS'; then \
	  echo "$*: PASS in $$times"; echo pass > $@; \
	else \
	  echo "$*: FAIL (status $$status) in $$times, see $$log"; \
	  grep -m 5 -E 'failed assertion|Assert failed|ERROR' $$log; \
	  echo "$${done_line:-no DONE line}"; echo fail > $@; \
	fi

# Counts the verdicts of $(1). A missing verdict counts as a failure.
define formal_summary
	@passed=0; failed=0; \
	for result in $(1); do \
	  if [ "$$(cat $$result 2>/dev/null)" = pass ]; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$passed -gt 0 && test $$failed -eq 0
endef

formal: $(FORMAL_RESULTS)
	$(call formal_summary,$^)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%: $(FORMAL_BUILD)/%.result
	$(call formal_summary,$^)

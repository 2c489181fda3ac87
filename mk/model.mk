# Murphi protocol models, run with rumur outside CI

MODEL_SRC_DIR := dv/murphi
MODEL_OUT_DIR := build/murphi
MODEL_NAMES := mesh_protocol tcdm_bank
MODEL_TIMEOUT := 300
MODEL_THREADS := 2
MODEL_CFLAGS := -O2 -mcx16

.PHONY: model model-counterexample
.PRECIOUS: $(MODEL_OUT_DIR)/%.c $(MODEL_OUT_DIR)/%.m

# verifier build
$(MODEL_OUT_DIR)/%.c: $(MODEL_OUT_DIR)/%.m
	rumur --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_OUT_DIR)/%: $(MODEL_OUT_DIR)/%.c
	cc $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_OUT_DIR)/%.m: $(MODEL_SRC_DIR)/%.m
	@mkdir -p $(MODEL_OUT_DIR)
	cp $< $@

# The failing variants flip one constant. The grep stops a renamed constant
# from turning the variant back into the passing model.
$(MODEL_OUT_DIR)/mesh_protocol_no_hold.m: $(MODEL_SRC_DIR)/mesh_protocol.m
	@mkdir -p $(MODEL_OUT_DIR)
	sed 's/HOLD_RESET_FOR_STALE: true;/HOLD_RESET_FOR_STALE: false;/' $< > $@
	grep -q 'HOLD_RESET_FOR_STALE: false;' $@

$(MODEL_OUT_DIR)/tcdm_bank_no_hold.m: $(MODEL_SRC_DIR)/tcdm_bank.m
	@mkdir -p $(MODEL_OUT_DIR)
	sed 's/RMW_HOLDS_BANK: true;/RMW_HOLDS_BANK: false;/' $< > $@
	grep -q 'RMW_HOLDS_BANK: false;' $@

# A run passes only with exit code 0 and the verdict line in its log.
model: $(addprefix $(MODEL_OUT_DIR)/,$(MODEL_NAMES))
	@status=0; \
	for name in $(MODEL_NAMES); do \
	  log=$(MODEL_OUT_DIR)/$$name.log; \
	  start=$$(date +%s); \
	  timeout $(MODEL_TIMEOUT) $(MODEL_OUT_DIR)/$$name > $$log 2>&1; \
	  rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -Eo '[0-9]+ states,' $$log | tail -n 1 | tr -d ,); \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $$log; then \
	    echo "model $$name: PASS ($$states, $${seconds}s)"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "model $$name: FAIL (no verdict after $(MODEL_TIMEOUT)s, see $$log)"; status=1; \
	  else \
	    echo "model $$name: FAIL (exit $$rc, see $$log)"; \
	    grep -A2 'error trace for' $$log | tail -n 1; status=1; \
	  fi; \
	done; \
	exit $$status

# Each variant must fail with its own error, so a different failure or a
# pass both fail this target.
model-counterexample: $(MODEL_OUT_DIR)/mesh_protocol_no_hold $(MODEL_OUT_DIR)/tcdm_bank_no_hold
	@status=0; \
	for pair in 'mesh_protocol_no_hold:stale response taken for a new request' \
	            'tcdm_bank_no_hold:SRAM read and RMW write in one cycle'; do \
	  name=$${pair%%:*}; \
	  expected=$${pair#*:}; \
	  log=$(MODEL_OUT_DIR)/$$name.log; \
	  timeout $(MODEL_TIMEOUT) $(MODEL_OUT_DIR)/$$name > $$log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 1 ] && grep -q "Assertion failed: .*$$expected" $$log; then \
	    echo "model $$name: counterexample found ($$expected)"; \
	  else \
	    echo "model $$name: FAIL (exit $$rc, expected counterexample not found, see $$log)"; status=1; \
	  fi; \
	done; \
	exit $$status

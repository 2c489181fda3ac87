# Power unit: Q-channel, cluster reset sequencing and clock enables
POWER_BUILD := $(BUILD)/power
POWER_SEEDS := 1 2 3
POWER_VFLAGS := $(VERILATOR_BINARY) --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2

TEST_TARGETS += test-power test-gating-table

.PHONY: test-power test-gating-table

POWER_SOURCES := rtl/pkg/fm_pkg.sv rtl/common/fm_clock_gate.sv rtl/cluster/fm_power.sv dv/formal/fm_power_sva.sv

$(POWER_BUILD)/tb/Vtb_power: $(POWER_SOURCES) dv/tb/power/tb_power.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(POWER_VFLAGS) -Mdir $(@D) $(POWER_SOURCES) \
		dv/tb/power/tb_power.sv --top-module tb_power -o Vtb_power > $(@D)/build.log 2>&1 \
		|| (tail -n 20 $(@D)/build.log; exit 1)
	$(MAKE) --no-print-directory -C $(@D) -f Vtb_power.mk $(VERILATOR_MAKEFLAGS) \
		>> $(@D)/build.log 2>&1 || (tail -n 20 $(@D)/build.log; exit 1)

# A seed passes only with its PASS line, so a crash or watchdog counts as a failure
test-power: $(POWER_BUILD)/tb/Vtb_power
	@mkdir -p $(COVERAGE_DATA)/power
	@pass=0; fail=0; \
	for seed in $(POWER_SEEDS); do \
	  log=$(POWER_BUILD)/seed$$seed.log; \
	  timeout 120 $< +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    $(call coverage_file,power/$$seed) > $$log 2>&1; \
	  if grep -q "^power: seed $$seed PASS" $$log; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "power: seed $$seed failed, see $$log"; \
	    grep -m 8 -E "ERROR|Assertion|watchdog|%Error" $$log; fi; \
	done; \
	echo "power: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Flop bits per clock domain of one cluster, for the harness's gating figure.
# The count takes two to six minutes per build, so the table is committed and
# make test only checks that it was generated from the RTL as it stands.
GATING_TABLE := syn/fm_gating_bits.tsv

.PHONY: gating-bits

gating-bits:
	@mkdir -p $(POWER_BUILD)/gating
	$(PYTHON) syn/gating_bits.py --work $(POWER_BUILD)/gating -o $(GATING_TABLE)

# The closing line is printed only when the table matches the RTL
test-gating-table:
	$(PYTHON) syn/gating_bits.py --check -o $(GATING_TABLE)
	@echo "gating-table: 1 passed, 0 failed"

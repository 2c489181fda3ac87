# Unit tests of the instruction cache, the event unit and the DMA
CLUSTER_BUILD := $(BUILD)/cluster
# Lint warnings are off for the testbench build only; the RTL is held to -Wall by make lint
CLUSTER_VFLAGS := $(VERILATOR_BINARY) --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2
CLUSTER_SEEDS := 1 2 3

TEST_TARGETS += test-icache test-ebp test-dma

.PHONY: test-icache test-ebp test-dma

# Each seed runs the unit's full scenario list; the summary line counts seeds
define cluster_unit_test
$(CLUSTER_BUILD)/$(1)/Vtb_$(1): $(2) dv/tb/$(1)/tb_$(1).sv $(wildcard rtl/common/*.sv rtl/pkg/*.sv)
	@mkdir -p $(CLUSTER_BUILD)/$(1)
	$(VERILATOR) $(CLUSTER_VFLAGS) -Mdir $(CLUSTER_BUILD)/$(1) -F rtl/common/common.f \
		$(2) dv/tb/$(1)/tb_$(1).sv --top-module tb_$(1) -o Vtb_$(1) > $(CLUSTER_BUILD)/$(1)/build.log
	$$(MAKE) --no-print-directory -C $(CLUSTER_BUILD)/$(1) -f Vtb_$(1).mk $(VERILATOR_MAKEFLAGS) \
		>> $(CLUSTER_BUILD)/$(1)/build.log 2>&1 || (tail -n 30 $(CLUSTER_BUILD)/$(1)/build.log; exit 1)

test-$(1): $(CLUSTER_BUILD)/$(1)/Vtb_$(1)
	@mkdir -p $(COVERAGE_DATA)/$(1)
	@pass=0; fail=0; \
	for seed in $(CLUSTER_SEEDS); do \
	  if $(CLUSTER_BUILD)/$(1)/Vtb_$(1) +verilator+rand+reset+2 +verilator+seed+$$$$seed +seed=$$$$seed \
	      $(call coverage_file,$(1)/$$$$seed) > $(CLUSTER_BUILD)/$(1)/seed$$$$seed.log 2>&1; then pass=$$$$((pass + 1)); \
	  else fail=$$$$((fail + 1)); echo "$(1): seed $$$$seed failed, see $(CLUSTER_BUILD)/$(1)/seed$$$$seed.log"; \
	    grep -m 5 -E "ERROR|FAIL|Assertion|watchdog" $(CLUSTER_BUILD)/$(1)/seed$$$$seed.log; fi; \
	  grep -E "^$(1): " $(CLUSTER_BUILD)/$(1)/seed$$$$seed.log | sed "s/^/  seed $$$$seed /"; \
	done; \
	echo "$(1): $$$$pass passed, $$$$fail failed"; \
	test $$$$fail -eq 0
endef

$(eval $(call cluster_unit_test,icache,rtl/icache/fm_icache.sv))
$(eval $(call cluster_unit_test,ebp,rtl/cluster/fm_power.sv rtl/cluster/fm_ebp.sv dv/formal/fm_ebp_sva.sv))
$(eval $(call cluster_unit_test,dma,rtl/cluster/fm_dma_pkg.sv rtl/cluster/fm_dma_tcdm.sv rtl/cluster/fm_dma_queue.sv \
	rtl/cluster/fm_dma_issuer.sv rtl/cluster/fm_dma_writer.sv rtl/cluster/fm_dma.sv))

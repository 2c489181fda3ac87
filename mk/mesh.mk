# Router and memory tile unit tests
MESH_BUILD := $(BUILD)/mesh
MESH_SEEDS := 1 2 3
MESH_SIM_TIMEOUT := 120
MESH_VERILATOR := $(VERILATOR) $(VERILATOR_BINARY) --assert \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

ROUTER_TB := dv/tb/router/tb_mesh_endpoint.sv dv/tb/router/tb_router.sv
MEMTILE_TB := dv/tb/memtile/tb_axi_memory.sv dv/tb/memtile/tb_memtile.sv dv/tb/memtile/tb_ni_gate_watch.sv
NI_RTL := rtl/cluster/fm_ni_requester.sv rtl/cluster/fm_ni_server.sv rtl/cluster/fm_ni.sv
# The router's formal properties, bound into every router of the benches
ROUTER_SVA := dv/formal/fm_router_sva.sv

TEST_TARGETS += test-router test-memtile

.PHONY: test-router test-memtile

# Runs every bench binary in $(2) with every seed, then prints the closing
# line for $(1). A run that crashes, trips an assertion or times out counts
# as one failure.
define mesh_run
	@mkdir -p $(COVERAGE_DATA)/$(1)
	@passed=0; failed=0; \
	for bench in $(2); do \
	  for seed in $(MESH_SEEDS); do \
	    log=$(MESH_BUILD)/$$bench.seed$$seed.log; \
	    timeout $(MESH_SIM_TIMEOUT) $(MESH_BUILD)/$$bench/tb \
	      +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	      $(call coverage_file,$(1)/$$bench-$$seed) > $$log 2>&1; \
	    status=$$?; \
	    line=$$(grep -E '^tb_[a-z]+: [0-9]+ passed, [0-9]+ failed' $$log | tail -1); \
	    if [ $$status -ne 0 ] || [ -z "$$line" ]; then \
	      echo "$$bench seed $$seed: did not complete (see $$log)"; \
	      grep -m 5 -E 'Error|FAIL|watchdog' $$log; \
	      failed=$$((failed + 1)); \
	    else \
	      grep -E '^FAIL' $$log | sed "s/^/$$bench seed $$seed: /"; \
	      passed=$$((passed + $$(echo "$$line" | awk '{print $$2}'))); \
	      failed=$$((failed + $$(echo "$$line" | awk '{print $$4}'))); \
	    fi; \
	  done; \
	done; \
	echo "$(1): $$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

$(MESH_BUILD)/router_single/tb: rtl/mesh/*.sv $(ROUTER_SVA) $(ROUTER_TB)
	@mkdir -p $(MESH_BUILD)
	$(MESH_VERILATOR) --top-module tb_router -GSINGLE=1 -F rtl/common/common.f -F rtl/mesh/mesh.f \
		$(ROUTER_SVA) $(ROUTER_TB) --Mdir $(MESH_BUILD)/router_single -o tb > $(MESH_BUILD)/router_single.build.log
	$(MAKE) --no-print-directory -C $(MESH_BUILD)/router_single -f Vtb_router.mk $(VERILATOR_MAKEFLAGS) \
		>> $(MESH_BUILD)/router_single.build.log 2>&1 || (tail -n 30 $(MESH_BUILD)/router_single.build.log; exit 1)

$(MESH_BUILD)/router_mesh/tb: rtl/mesh/*.sv $(ROUTER_SVA) $(ROUTER_TB)
	@mkdir -p $(MESH_BUILD)
	$(MESH_VERILATOR) --top-module tb_router -GSINGLE=0 -F rtl/common/common.f -F rtl/mesh/mesh.f \
		$(ROUTER_SVA) $(ROUTER_TB) --Mdir $(MESH_BUILD)/router_mesh -o tb > $(MESH_BUILD)/router_mesh.build.log
	$(MAKE) --no-print-directory -C $(MESH_BUILD)/router_mesh -f Vtb_router.mk $(VERILATOR_MAKEFLAGS) \
		>> $(MESH_BUILD)/router_mesh.build.log 2>&1 || (tail -n 30 $(MESH_BUILD)/router_mesh.build.log; exit 1)

test-router: $(MESH_BUILD)/router_single/tb $(MESH_BUILD)/router_mesh/tb
	$(call mesh_run,router,router_single router_mesh)

$(MESH_BUILD)/memtile/tb: rtl/mesh/*.sv rtl/memtile/*.sv $(NI_RTL) $(ROUTER_SVA) $(MEMTILE_TB)
	@mkdir -p $(MESH_BUILD)
	$(MESH_VERILATOR) --top-module tb_memtile -F rtl/common/common.f -F rtl/mesh/mesh.f \
		-F rtl/memtile/memtile.f $(NI_RTL) $(ROUTER_SVA) $(MEMTILE_TB) --Mdir $(MESH_BUILD)/memtile -o tb \
		> $(MESH_BUILD)/memtile.build.log
	$(MAKE) --no-print-directory -C $(MESH_BUILD)/memtile -f Vtb_memtile.mk $(VERILATOR_MAKEFLAGS) \
		>> $(MESH_BUILD)/memtile.build.log 2>&1 || (tail -n 30 $(MESH_BUILD)/memtile.build.log; exit 1)

test-memtile: $(MESH_BUILD)/memtile/tb
	$(call mesh_run,memtile,memtile)

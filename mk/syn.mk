# Synthesis, timing and layout on ASAP7 with OpenROAD-flow-scripts

SYN_BUILD := $(BUILD)/syn
SYN_TOP ?= fm_top
PNR_TOP ?=
# Units laid out whole, and parts of the units too large for one layout on a
# 24 GiB machine (the vector unit and the shared memory, by submodule)
PNR_UNITS := fm_router fm_dma fm_core fm_memtile fm_icache fm_ebp fm_ni fm_apb_regs
PNR_PARTS := fm_vlane fm_nlu fm_vseq fm_vlsu fm_tcdm_bank fm_vfpu
SYN_F ?=
SYN_UTILIZATION ?=
SYN_DENSITY ?=
SYN_CORES ?= 2

# Per-unit file lists, parameters and limits, used unless given on the command line
syn_files_fm_rr_arbiter := rtl/common/common.f
syn_files_fm_fifo := rtl/common/common.f
syn_files_fm_router := rtl/common/common.f rtl/mesh/mesh.f

# Floorplans of units that are mostly macro area: die and core as x0 y0 x1
# y1 in microns, which replace SYN_UTILIZATION, and a script that places the
# macros
syn_die_area_fm_memtile := 0 0 425.736 743.58
syn_core_area_fm_memtile := 2.16 2.16 423.576 741.42
syn_floorplan_fm_memtile := syn/memtile_floorplan.tcl

# Placement and clock tree settings that replace the flow's defaults for one
# unit. Each of the router's 80 gated buffer entries gets a clock tree across
# the core, which from BUFx24 came to 959 um2 of buffers stacked on the same
# branch points, so it uses BUFx8 and places sparser with a site of padding.
# The memory tile groups its macro clock pins by facing pair.
syn_density_fm_router := 0.53
syn_cell_pad_fm_router := 1
syn_cts_args_fm_router := -sink_clustering_enable -repair_clock_nets -buf_list BUFx8_ASAP7_75t_R
syn_cts_args_fm_memtile := -sink_clustering_enable -repair_clock_nets -macro_clustering_size 2 \
	-macro_clustering_max_diameter 40

# Hold margin of the repair steps in ps. Routed parasitics can take a few ps
# off a hold path into a macro data pin after the last repair, which runs on
# global-route estimates, so units with such paths repair to a wider margin.
SYN_HOLD_MARGIN ?=
syn_hold_margin_fm_tcdm_bank := 20
syn_hold_margin_fm_memtile := 20
syn_hold_margin_fm_icache := 20

# Keep unit hierarchy in Yosys so that each distinct unit is mapped once and
# the full-size top stays within the memory of one machine
syn_hierarchical_fm_top := 1
syn_hierarchical_fm_cluster := 1

# Units of a hierarchical run whose cells and worst slack are listed, as name
# and name pattern pairs, nested units first
syn_unit = $(1) (^|[/.])u_$(1)[/.]
syn_units_fm_top := $(foreach unit,memtile router debug apb_regs,$(call syn_unit,$(unit))) \
	cluster (^|[/.])u_cluster(?![_a-z0-9])
syn_units_fm_cluster := $(foreach unit,dma core vector tcdm icache ni ebp periph,$(call syn_unit,$(unit)))
syn_units_fm_vector := lane_nlu u_lane[/.]u_nlu[/.] lane_mul u_lane[/.]u_mul[/.] lane u_lane[/.] \
	scoreboard u_scoreboard[/.] seq ^u_seq[/.] alu ^u_alu[/.] mul ^u_mul[/.] nlu ^u_nlu[/.] \
	lsu ^u_lsu[/.] bank_arbiter ^u_bank_arbiter[/.]

# Blocks that a top reads as the timing model and abstract of their own run.
# One cluster of the large build is about 10 GB in the timing tool, so the
# whole design times each cluster from its model, with the rest flat. Per
# build of the top, a block instance must carry the listed parameters, and
# the model comes from the block's run with the listed SYN_PARAMS (the
# cluster's defaults are the large build).
syn_blocks_fm_top := fm_cluster
syn_block_params_fm_cluster_base := CLUSTERS 4 CORES 4 LANES 4 BANKS 32 BANK_WORDS 1024 \
	L2_BYTES 524288 MESH_X 2
syn_block_run_fm_cluster_base :=
syn_block_params_fm_cluster_SMALL_1 := CLUSTERS 2 CORES 2 LANES 2 BANKS 16 BANK_WORDS 512 \
	L2_BYTES 131072 MESH_X 2
syn_block_run_fm_cluster_SMALL_1 := $(syn_block_params_fm_cluster_SMALL_1)

# Top parameters as name and value pairs, for example "SMALL 1"
SYN_PARAMS ?=
PNR_PARAMS ?= $(pnr_params_$(PNR_TOP))

space := $(subst ,, )
syn_files = $(or $(SYN_F),$(syn_files_$(1)),rtl/fm.f)
syn_memory_bits = $(or $(SYN_MEMORY_MAX_BITS),$(syn_memory_bits_$(1)),4096)
syn_hierarchical = $(or $(SYN_HIERARCHICAL),$(syn_hierarchical_$(1)),0)
syn_utilization = $(or $(SYN_UTILIZATION),$(syn_utilization_$(1)),40)
syn_density = $(or $(SYN_DENSITY),$(syn_density_$(1)),0.60)
syn_hold_margin = $(or $(SYN_HOLD_MARGIN),$(syn_hold_margin_$(1)),5)
syn_floorplan = $(if $(syn_floorplan_$(1)),$(CURDIR)/$(syn_floorplan_$(1)))
syn_variant = $(if $(strip $(1)),$(subst $(space),_,$(strip $(1))),base)$(if $(2),_rtl)
syn_blocks = $(if $(2),,$(syn_blocks_$(1)))
syn_models := $(sort $(foreach top,$(filter syn_blocks_%,$(.VARIABLES)),$($(top))))
syn_block_run = $(syn_block_run_$(1)_$(call syn_variant,$(2)))
syn_block_dir = $(call syn_results,$(1),$(call syn_block_run,$(1),$(2)))

# Expands a .f list whose paths and -F includes are relative to the list itself
syn_expand = $(foreach word,$(filter-out -F -f,$(shell grep -v '^ *//' $(1))),$(if $(filter %.f,$(word)),$(call syn_expand,$(dir $(1))$(word)),$(abspath $(dir $(1))$(word))))

# Runs an ORFS target on top $(1) with parameters $(2). MAKEFLAGS is dropped
# so that our own command-line variables never reach the flow. A nonempty $(3)
# synthesizes the blocks of the top from their RTL rather than reading their
# models, in a run folder of its own.
syn_orfs = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=xterm \
	FM_SYN_TOP=$(1) FM_SYN_NAME=$(1) FM_SYN_PARAMS="$(2)" FM_SYN_DIR=$(CURDIR)/syn \
	FM_SYN_FILES="$(foreach list,$(call syn_files,$(1)),$(call syn_expand,$(list)))" \
	FM_SYN_UTILIZATION=$(call syn_utilization,$(1)) FM_SYN_DENSITY=$(call syn_density,$(1)) \
	FM_SYN_CELL_PAD="$(syn_cell_pad_$(1))" FM_SYN_CTS_ARGS="$(syn_cts_args_$(1))" \
	FM_SYN_DIE_AREA="$(syn_die_area_$(1))" FM_SYN_CORE_AREA="$(syn_core_area_$(1))" \
	FM_SYN_FLOORPLAN="$(call syn_floorplan,$(1))" \
	FM_SYN_HOLD_MARGIN=$(call syn_hold_margin,$(1)) \
	FM_SYN_UNITS="$(syn_units_$(1))" \
	FM_SYN_MEMORY_MAX_BITS=$(call syn_memory_bits,$(1)) FM_SYN_HIERARCHICAL=$(call syn_hierarchical,$(1)) \
	FM_SYN_BLOCKS="$(call syn_blocks,$(1),$(3))" \
	FM_SYN_BLOCK_LEFS="$(foreach block,$(call syn_blocks,$(1),$(3)),$(call syn_block_dir,$(block),$(2))/$(block).lef)" \
	FM_SYN_BLOCK_LIBS_WC="$(foreach block,$(call syn_blocks,$(1),$(3)),$(call syn_block_dir,$(block),$(2))/$(block)_WC.lib)" \
	FM_SYN_BLOCK_LIBS_BC="$(foreach block,$(call syn_blocks,$(1),$(3)),$(call syn_block_dir,$(block),$(2))/$(block)_BC.lib)" \
	$(foreach block,$(call syn_blocks,$(1),$(3)),FM_SYN_BLOCK_PARAMS_$(block)="$(syn_block_params_$(block)_$(call syn_variant,$(2)))") \
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(SYN_BUILD)/orfs) FLOW_VARIANT=$(call syn_variant,$(2),$(3)) NUM_CORES=$(SYN_CORES)

syn_results = $(abspath $(SYN_BUILD)/orfs)/results/asap7/$(1)/$(call syn_variant,$(2),$(3))
syn_reports = $(abspath $(SYN_BUILD)/orfs)/reports/asap7/$(1)/$(call syn_variant,$(2),$(3))

# Source digest of a run, written before its front end reads the files, with
# paths from the top of the repository
syn_digest = $(call syn_results,$(1),$(2))/fm_sources.sha256

.PHONY: synth synth-model pnr pnr-clean floorplan place grt syn-check syn-blocks

syn-check:
	@test -n "$(FLOW_HOME)" && test -f $(FLOW_HOME)/Makefile \
		|| (echo "syn: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1)

# Yosys synthesis, then setup and hold at both corners on the unplaced netlist,
# and the worst data path once the reset paths are set aside
synth: syn-check syn-blocks
	@mkdir -p $(SYN_BUILD) $(call syn_results,$(SYN_TOP),$(SYN_PARAMS))
	rm -f $(addprefix $(call syn_results,$(SYN_TOP),$(SYN_PARAMS))/$(SYN_TOP),.lef _WC.lib _BC.lib)
	sha256sum $(patsubst $(CURDIR)/%,%,$(foreach list,$(call syn_files,$(SYN_TOP)),$(call syn_expand,$(list)))) \
		> $(call syn_digest,$(SYN_TOP),$(SYN_PARAMS))
	$(call syn_orfs,$(SYN_TOP),$(SYN_PARAMS)) synth
	$(call syn_orfs,$(SYN_TOP),$(SYN_PARAMS)) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
		RUN_LOG_NAME_STEM=fm_synth_timing
	$(call syn_orfs,$(SYN_TOP),$(SYN_PARAMS)) run RUN_SCRIPT=$(CURDIR)/syn/data_paths.tcl \
		RUN_LOG_NAME_STEM=fm_synth_data_paths
	$(if $(filter $(SYN_TOP),$(syn_models)),$(MAKE) --no-print-directory synth-model)
	@sed -n '/^summary/,$$p' $(call syn_reports,$(SYN_TOP),$(SYN_PARAMS))/fm_synth_timing.rpt
	@sed -n '1,6p' $(call syn_reports,$(SYN_TOP),$(SYN_PARAMS))/fm_synth_data_paths.rpt
	@grep -q '^verdict: PASS' $(call syn_reports,$(SYN_TOP),$(SYN_PARAMS))/fm_synth_timing.rpt

# Timing models and abstract of a synthesized block, for the tops that read it
synth-model: syn-check
	$(call syn_orfs,$(SYN_TOP),$(SYN_PARAMS)) run RUN_SCRIPT=$(CURDIR)/syn/model.tcl \
		RUN_LOG_NAME_STEM=fm_synth_model

# Every block model of the top must exist and come from the sources as they
# are now, or the top would be timed against another design
syn-blocks:
	@$(foreach block,$(call syn_blocks,$(SYN_TOP)),$(call syn_block_check,$(block)))true

syn_block_check = for file in $(1).lef $(1)_WC.lib $(1)_BC.lib fm_sources.sha256; do \
		test -f $(call syn_block_dir,$(1),$(SYN_PARAMS))/$$file || { echo "syn: no $$file of $(1), \
		run make synth SYN_TOP=$(1) SYN_PARAMS=\"$(call syn_block_run,$(1),$(SYN_PARAMS))\" first"; \
		exit 1; }; done; \
	sha256sum --quiet -c $(call syn_block_dir,$(1),$(SYN_PARAMS))/fm_sources.sha256 \
		|| { echo "syn: the model of $(1) is older than its sources"; exit 1; };

# Full layout to a routed block with timing and DRC at both corners. Without
# PNR_TOP every unit and part is laid out in turn, one at a time.
ifeq ($(PNR_TOP),)
pnr: syn-check
	@failed=""; for unit in $(PNR_UNITS) $(PNR_PARTS); do \
	  $(MAKE) --no-print-directory pnr PNR_TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: $(words $(PNR_UNITS) $(PNR_PARTS)) units and parts passed"
else
pnr: syn-check
	@mkdir -p $(SYN_BUILD)
	$(call syn_orfs,$(PNR_TOP),$(PNR_PARAMS)) finish
	$(call syn_orfs,$(PNR_TOP),$(PNR_PARAMS)) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
		RUN_LOG_NAME_STEM=fm_signoff
	@sed -n '/^summary/,$$p' $(call syn_reports,$(PNR_TOP),$(PNR_PARAMS))/fm_signoff.rpt
	@grep -q '^verdict: PASS' $(call syn_reports,$(PNR_TOP),$(PNR_PARAMS))/fm_signoff.rpt
endif

pnr-%:
	$(MAKE) pnr PNR_TOP=fm_$*

# One unit up to its power grid, on to detailed placement, or on to global
# routing, to try a floorplan or read congestion without the rest of the layout
floorplan place grt: syn-check
	@test -n "$(PNR_TOP)" || (echo "syn: $@ needs PNR_TOP"; exit 1)
	@mkdir -p $(SYN_BUILD)
	$(call syn_orfs,$(PNR_TOP),$(PNR_PARAMS)) $@

pnr-clean: syn-check
	$(call syn_orfs,$(PNR_TOP),$(PNR_PARAMS)) clean_all

# Netlist checks, on the small build of the whole block unless told otherwise.
# They take the netlist of the flow's synthesis step alone, without timing,
# with every block synthesized from its RTL, unless GLS_NETLIST names another
# one, such as a unit's routed 6_final.v.
GLS_TOP ?= fm_top
GLS_PARAMS ?= $(if $(filter fm_top,$(GLS_TOP)),SMALL 1)

# Icarus cannot hold the whole small build, so make gls-reduced runs the
# reset check on a smaller whole block: one cluster of two cores on a
# one-router mesh, with four shared-memory banks and the small build's other
# sizes. Its netlist and results have folders of their own.
GLS_REDUCED_PARAMS := SMALL 1 CLUSTERS 1 MESH_X 1 MESH_Y 1 BANKS 4
GLS_BUILD := $(SYN_BUILD)/gls/$(GLS_TOP)_$(call syn_variant,$(GLS_PARAMS))
gls_synth_netlist := $(call syn_results,$(GLS_TOP),$(GLS_PARAMS),rtl)/1_2_yosys.v
GLS_NETLIST ?= $(gls_synth_netlist)
gls_stage := $(basename $(notdir $(GLS_NETLIST)))
GLS_BENCH ?= syn/gls/tb_$(patsubst fm_%,%,$(GLS_TOP))_reset.sv
GLS_PACKAGES := rtl/pkg/fm_pkg.sv rtl/cluster/fm_dma_pkg.sv rtl/core/fm_core_pkg.sv \
	rtl/vector/fm_vector_pkg.sv rtl/top/fm_debug_pkg.sv

# The routed netlist is written without the flow's physical-only cells, and
# empty.v covers any that a netlist still names
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(addprefix $(GLS_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
	OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v) $(GLS_CELL_DIR)/empty.v
IVERILOG ?= iverilog
GLS_TIMEOUT ?= 3600

# make gls-units checks the routed netlist of every unit in GLS_UNITS under
# GLS_LAYOUT_DIR (results/asap7 of a layout run, this tree's by default).
# A unit without a routed netlist there is reported as not run and fails it.
GLS_UNITS ?= $(PNR_UNITS) $(PNR_PARTS)
GLS_LAYOUT_DIR ?= $(abspath $(SYN_BUILD)/orfs)/results/asap7
gls_routed_netlist = $(GLS_LAYOUT_DIR)/$(1)/$(call syn_variant,$(pnr_params_$(1)))/6_final.v

# Top parameters as name and value pairs, turned into overrides of bench $(2)
gls_overrides = $(if $(1),-P$(2).$(word 1,$(1))=$(word 2,$(1)) $(call gls_overrides,$(wordlist 3,$(words $(1)),$(1)),$(2)))

.PHONY: gls gls-netlist gls-reset gls-reduced gls-top gls-units

gls: gls-reset gls-top

gls-netlist: $(gls_synth_netlist)

# The flow decides whether the netlist is out of date
$(gls_synth_netlist): syn-check FORCE
	@mkdir -p $(SYN_BUILD)
	$(call syn_orfs,$(GLS_TOP),$(GLS_PARAMS),rtl) $@

# Icarus cannot honour ifnone on edge paths in the cell models, and only the
# zero-delay function is used here, so those notices are dropped. A port width
# mismatch means the netlist predates the current package, and fails the run.
gls-reset: $(filter $(gls_synth_netlist),$(GLS_NETLIST))
	@test -f $(GLS_NETLIST) || { echo "gls $(GLS_TOP) reset: FAIL, no netlist $(GLS_NETLIST)"; exit 1; }
	@mkdir -p $(GLS_BUILD)
	$(IVERILOG) -g2012 -I syn/gls -o $(GLS_BUILD)/reset_$(gls_stage).vvp \
		-s $(basename $(notdir $(GLS_BENCH))) \
		$(call gls_overrides,$(GLS_PARAMS),$(basename $(notdir $(GLS_BENCH)))) \
		$(GLS_PACKAGES) $(GLS_BENCH) syn/gls/fm_macro_models.sv $(GLS_NETLIST) $(GLS_CELLS) \
		> $(GLS_BUILD)/reset_$(gls_stage).build.log 2>&1 \
		|| (grep -v 'sorry: ifnone' $(GLS_BUILD)/reset_$(gls_stage).build.log | head -20; exit 1)
	@! grep -E 'expects [0-9]+ bit|Unknown module' $(GLS_BUILD)/reset_$(gls_stage).build.log
	timeout $(GLS_TIMEOUT) vvp -n $(GLS_BUILD)/reset_$(gls_stage).vvp | tee $(GLS_BUILD)/reset_$(gls_stage).log
	@grep -q ': PASS$$' $(GLS_BUILD)/reset_$(gls_stage).log

gls-reduced:
	$(MAKE) --no-print-directory gls-reset GLS_TOP=fm_top GLS_PARAMS="$(GLS_REDUCED_PARAMS)"

gls-units:
	@failed=""; missing=""; \
	$(foreach unit,$(GLS_UNITS),\
	if [ -f $(call gls_routed_netlist,$(unit)) ]; then \
	  start=$$SECONDS; \
	  $(MAKE) --no-print-directory gls-reset GLS_TOP=$(unit) GLS_PARAMS="$(pnr_params_$(unit))" \
	    GLS_NETLIST=$(call gls_routed_netlist,$(unit)) || failed="$$failed $(unit)"; \
	  echo "gls $(unit): $$((SECONDS - start)) s"; \
	else \
	  echo "gls $(unit) reset: not run, no routed netlist $(call gls_routed_netlist,$(unit))"; \
	  missing="$$missing $(unit)"; \
	fi; ) \
	if [ -n "$$failed$$missing" ]; then echo "gls-units: failed:$${failed:- none}, not run:$${missing:- none}"; exit 1; fi; \
	echo "gls-units: $(words $(GLS_UNITS)) units passed"

# One top-level test of the harness on the netlist in Verilator, comparing end
# states because the commit monitors need the RTL hierarchy. Yosys replaces
# each cell by the logic of its Liberty function and keeps every design
# module. We keep the hierarchy because Verilator needs more than 15.8 GB to
# convert the whole small build as one design. The modules listed in
# syn/gls/fm_hier.vlt become hierarchical blocks instead, each converted and
# compiled once for all its instances. The macros stay instances of their
# models.
GLS_TEST ?= tiles
GLS_SIZE = $(if $(findstring SMALL 1,$(GLS_PARAMS)),small,large)
GLS_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
GLS_LIBS := $(addprefix $(GLS_LIB_DIR)/asap7sc7p5t_,AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz \
	OA_RVT_TT_nldm_211120.lib.gz SEQ_RVT_TT_nldm_220123.lib SIMPLE_RVT_TT_nldm_211120.lib.gz)
GLS_MACRO_LIBS := $(addprefix $(GLS_LIB_DIR)/,$(addsuffix .lib,fakeram7_256x32 fakeram7_2048x39 fakeram_256x128 \
	fakeregfile_128x64))
GLS_HIER_BLOCKS := syn/gls/fm_hier.vlt
GLS_COMPILE_JOBS ?= 2

# Plain module names, so that the block list can name them
$(GLS_BUILD)/named.v: $(GLS_NETLIST) syn/gls/module_names.py
	@mkdir -p $(@D)
	$(PYTHON) syn/gls/module_names.py $(GLS_NETLIST) -o $@ --list $(GLS_BUILD)/module_names.txt

$(GLS_BUILD)/cells.v: $(GLS_BUILD)/named.v syn/gls/fm_icg_model.sv
	TMPDIR=/tmp yosys -q -l $(GLS_BUILD)/cells.log -p "read_liberty -ignore_miss_func $(GLS_LIBS); \
		read_verilog -sv syn/gls/fm_icg_model.sv; read_liberty -lib $(GLS_MACRO_LIBS); read_verilog $<; \
		hierarchy -check -top $(GLS_TOP); proc; flatten -noscopeinfo; opt_clean -purge; write_verilog -noattr $@"

# The first Verilator run only plans the blocks, but it would hold the parsed
# netlist (about 5 GB) while it converts them. We give it a make that does
# nothing and convert the blocks after it exits, one at a time, each in about
# 3 GB. The netlist model is built without coverage. The harness sources and
# programs are defined in mk/top.mk, which is read later.
.SECONDEXPANSION:
$(GLS_BUILD)/Vfm_dut: $(GLS_BUILD)/cells.v syn/gls/fm_macro_models.sv $(GLS_HIER_BLOCKS) \
		$$(TOP_HARNESS_SOURCES) $$(TOP_HEADERS) $$(TOP_MODEL_LIB)
	MAKE=true $(VERILATOR) $(filter-out $(VERILATOR_COVERAGE),$(TOP_VERILATOR_FLAGS)) --hierarchical \
		--Mdir $(@D)/obj $(GLS_HIER_BLOCKS) $(GLS_BUILD)/cells.v syn/gls/fm_macro_models.sv \
		--top-module $(GLS_TOP) -CFLAGS "$(call top_cflags,$(GLS_SIZE))" \
		$(abspath $(TOP_HARNESS_SOURCES) $(TOP_MODEL_LIB)) > $(@D)/verilator.log 2>&1 \
		|| (tail -n 30 $(@D)/verilator.log; exit 1)
	$(MAKE) --no-print-directory -j1 -C $(@D)/obj -f Vfm_dut_hier.mk hier_verilation \
		>> $(@D)/verilator.log 2>&1 || (tail -n 30 $(@D)/verilator.log; exit 1)
	$(MAKE) --no-print-directory -j$(GLS_COMPILE_JOBS) -C $(@D)/obj -f Vfm_dut.mk $(VERILATOR_MAKEFLAGS) \
		OPT_SLOW=-O0 >> $(@D)/verilator.log 2>&1 || (tail -n 30 $(@D)/verilator.log; exit 1)
	cp $(@D)/obj/Vfm_dut $@

gls-top: $(GLS_BUILD)/Vfm_dut $$(TOP_PROGRAMS)
	$(GLS_BUILD)/Vfm_dut +test=$(GLS_TEST) +seed=$(TOP_SEED) +sw=$(SW_BUILD) +random=$(TOP_BUILD)/random \
		+verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 > $(GLS_BUILD)/$(GLS_TEST).log 2>&1; \
		status=$$?; tail -n 3 $(GLS_BUILD)/$(GLS_TEST).log; test $$status -eq 0
	@grep -qE "^top $(GLS_SIZE) $(GLS_TEST) seed=[0-9]+: PASS" $(GLS_BUILD)/$(GLS_TEST).log

# Synthesis, timing and layout on ASAP7 with OpenROAD-flow-scripts

SYN_BUILD := $(BUILD)/syn
SYN_TOP ?= fm_top
PNR_TOP ?= fm_router
SYN_F ?=
SYN_UTILIZATION ?= 40
SYN_DENSITY ?= 0.60
SYN_CORES ?= 2

# Per-unit file lists, parameters and limits, used unless given on the command line
syn_files_fm_rr_arbiter := rtl/common/common.f
syn_files_fm_fifo := rtl/common/common.f
syn_files_fm_router := rtl/common/common.f rtl/mesh/mesh.f

# Keep unit hierarchy in Yosys so that each distinct unit is mapped once and
# the full-size top stays within the memory of one machine
syn_hierarchical_fm_top := 1
syn_hierarchical_fm_cluster := 1

# Units of a hierarchical run whose cells and worst slack are listed, as name
# and name pattern pairs, nested units first
syn_unit = $(1) (^|[/.])u_$(1)[/.]
syn_units_fm_top := $(foreach unit,memtile router debug apb_regs,$(call syn_unit,$(unit))) \
	cluster (^|[/.])u_cluster\M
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
syn_variant = $(if $(strip $(1)),$(subst $(space),_,$(strip $(1))),base)
syn_blocks = $(syn_blocks_$(1))
syn_models := $(sort $(foreach top,$(filter syn_blocks_%,$(.VARIABLES)),$($(top))))
syn_block_run = $(syn_block_run_$(1)_$(call syn_variant,$(2)))
syn_block_dir = $(call syn_results,$(1),$(call syn_block_run,$(1),$(2)))

# Expands a .f list whose paths and -F includes are relative to the list itself
syn_expand = $(foreach word,$(filter-out -F -f,$(shell grep -v '^ *//' $(1))),$(if $(filter %.f,$(word)),$(call syn_expand,$(dir $(1))$(word)),$(abspath $(dir $(1))$(word))))

# Runs an ORFS target on top $(1) with parameters $(2). MAKEFLAGS is dropped
# so that our own command-line variables never reach the flow.
syn_orfs = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=xterm \
	FM_SYN_TOP=$(1) FM_SYN_NAME=$(1) FM_SYN_PARAMS="$(2)" FM_SYN_DIR=$(CURDIR)/syn \
	FM_SYN_FILES="$(foreach list,$(call syn_files,$(1)),$(call syn_expand,$(list)))" \
	FM_SYN_UTILIZATION=$(SYN_UTILIZATION) FM_SYN_DENSITY=$(SYN_DENSITY) \
	FM_SYN_UNITS="$(syn_units_$(1))" \
	FM_SYN_MEMORY_MAX_BITS=$(call syn_memory_bits,$(1)) FM_SYN_HIERARCHICAL=$(call syn_hierarchical,$(1)) \
	FM_SYN_BLOCKS="$(call syn_blocks,$(1))" \
	FM_SYN_BLOCK_LEFS="$(foreach block,$(call syn_blocks,$(1)),$(call syn_block_dir,$(block),$(2))/$(block).lef)" \
	FM_SYN_BLOCK_LIBS_WC="$(foreach block,$(call syn_blocks,$(1)),$(call syn_block_dir,$(block),$(2))/$(block)_WC.lib)" \
	FM_SYN_BLOCK_LIBS_BC="$(foreach block,$(call syn_blocks,$(1)),$(call syn_block_dir,$(block),$(2))/$(block)_BC.lib)" \
	$(foreach block,$(call syn_blocks,$(1)),FM_SYN_BLOCK_PARAMS_$(block)="$(syn_block_params_$(block)_$(call syn_variant,$(2)))") \
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(abspath $(SYN_BUILD)/orfs) FLOW_VARIANT=$(call syn_variant,$(2)) NUM_CORES=$(SYN_CORES)

syn_results = $(abspath $(SYN_BUILD)/orfs)/results/asap7/$(1)/$(call syn_variant,$(2))
syn_reports = $(abspath $(SYN_BUILD)/orfs)/reports/asap7/$(1)/$(call syn_variant,$(2))

# Source digest of a run, written before its front end reads the files, with
# paths from the top of the repository
syn_digest = $(call syn_results,$(1),$(2))/fm_sources.sha256

.PHONY: synth synth-model pnr pnr-clean syn-check syn-blocks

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

# Full layout to a routed block with timing and DRC at both corners
pnr: syn-check
	@mkdir -p $(SYN_BUILD)
	$(call syn_orfs,$(PNR_TOP),$(PNR_PARAMS)) finish
	$(call syn_orfs,$(PNR_TOP),$(PNR_PARAMS)) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl \
		RUN_LOG_NAME_STEM=fm_signoff
	@sed -n '/^summary/,$$p' $(call syn_reports,$(PNR_TOP),$(PNR_PARAMS))/fm_signoff.rpt
	@grep -q '^verdict: PASS' $(call syn_reports,$(PNR_TOP),$(PNR_PARAMS))/fm_signoff.rpt

pnr-%:
	$(MAKE) pnr PNR_TOP=fm_$*

pnr-clean: syn-check
	$(call syn_orfs,$(PNR_TOP),$(PNR_PARAMS)) clean_all

# Netlist leaves reset from an all-X start in Icarus, one bench per top
GLS_TOP ?= $(SYN_TOP)
GLS_NETLIST ?= $(call syn_results,$(GLS_TOP),$(SYN_PARAMS))/1_2_yosys.v
GLS_BENCH ?= syn/gls/tb_$(patsubst fm_%,%,$(GLS_TOP))_reset.sv
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(addprefix $(GLS_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
	OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
IVERILOG ?= iverilog

.PHONY: gls-reset

# Icarus cannot honour ifnone on edge paths in the cell models, and only the
# zero-delay function is used here, so those notices are dropped. A port width
# mismatch means the netlist predates the current package, and fails the run.
gls-reset: syn-check
	@mkdir -p $(SYN_BUILD)/gls
	@test -f $(GLS_NETLIST) || (echo "gls: no netlist $(GLS_NETLIST), run make synth first"; exit 1)
	$(IVERILOG) -g2012 -o $(SYN_BUILD)/gls/$(GLS_TOP).vvp -s $(basename $(notdir $(GLS_BENCH))) \
		rtl/pkg/fm_pkg.sv $(GLS_BENCH) syn/gls/fm_macro_models.sv $(GLS_NETLIST) $(GLS_CELLS) \
		> $(SYN_BUILD)/gls/$(GLS_TOP).build.log 2>&1 \
		|| (grep -v 'sorry: ifnone' $(SYN_BUILD)/gls/$(GLS_TOP).build.log | head -20; exit 1)
	@! grep -E 'expects [0-9]+ bit|Unknown module' $(SYN_BUILD)/gls/$(GLS_TOP).build.log
	vvp -n $(SYN_BUILD)/gls/$(GLS_TOP).vvp | tee $(SYN_BUILD)/gls/$(GLS_TOP).log
	@grep -q ': PASS$$' $(SYN_BUILD)/gls/$(GLS_TOP).log

# Liberty timing models and an abstract of a synthesized block, for a parent
# run that reads the block in its place

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# One model per corner. The port delays of our SDC are set aside by the
# model writer, so the arcs hold only the block's own share of each path.
set name $::env(DESIGN_NAME)
foreach corner {WC BC} {
  write_timing_model -scene $corner -library_name ${name}_$corner -cell_name $name \
    $::env(RESULTS_DIR)/${name}_$corner.lib
}

# The parent's netlist database needs a LEF macro of the block. Its pins sit
# where the pin placer puts them on a floorplan at our utilization, which
# matters to nothing before placement.
initialize_floorplan -utilization $::env(CORE_UTILIZATION) -aspect_ratio $::env(CORE_ASPECT_RATIO) \
  -core_space $::env(CORE_MARGIN) -site $::env(PLACE_SITE)
source $::env(MAKE_TRACKS)
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V)
write_abstract_lef $::env(RESULTS_DIR)/$name.lef

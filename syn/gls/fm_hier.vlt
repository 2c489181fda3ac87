// Hierarchical blocks of the netlist model
`verilator_config

hier_block -module "fm_cluster"
hier_block -module "fm_core"
hier_block -module "fm_vlane"
hier_block -module "fm_vlsu"
hier_block -module "fm_vseq"
hier_block -module "fm_valu_ctrl"
hier_block -module "fm_router"

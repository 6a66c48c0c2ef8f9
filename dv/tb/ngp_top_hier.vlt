`verilator_config
hier_block -module "ngp_top"

`verilator_config

// Each lane netlist is verilated once and shared by its 16 instances
hier_block -module "vy_cnp_lane"
hier_block -module "vy_vnp_lane"

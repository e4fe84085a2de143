`verilator_config

// Verilate the router netlist once as its own library, shared by the four routers
hier_block -module "wp_router"

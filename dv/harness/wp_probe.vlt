`verilator_config

// Router state read by the throughput probe of the harness
public_flat_rd -module "wp_router" -var "alloc_setup_cand"
public_flat_rd -module "wp_router" -var "setup_qualified"
public_flat_rd -module "wp_router" -var "bypass_alloc_local_win_setup"
public_flat_rd -module "wp_router" -var "input_alloc_front_setup"
public_flat_rd -module "wp_router" -var "setup_alloc_eligible_setup"
public_flat_rd -module "wp_router" -var "setup_alloc_vc_ok"
public_flat_rd -module "wp_router" -var "setup_alloc_aged_q"
public_flat_rd -module "wp_router" -var "credit_alloc_avail_setup"
public_flat_rd -module "wp_router" -var "credit_alloc_token_setup"
public_flat_rd -module "wp_router" -var "alloc_output_held_q"
public_flat_rd -module "wp_router" -var "bypass_credit_spend_setup"
public_flat_rd -module "wp_router" -var "bypass_token_spend_setup"
public_flat_rd -module "wp_router" -var "bypass_alloc_hint_q"
public_flat_rd -module "wp_router" -var "setup_bypass_aged_wait_setup"
public_flat_rd -module "wp_router" -var "rtr_link_flit"
public_flat_rd -module "wp_router" -var "link_rtr_flit"

// Bypass decisions in the setup cycle
public_flat_rd -module "wp_router_bypass" -var "expect_cut"
public_flat_rd -module "wp_router_bypass" -var "expect_pass"
public_flat_rd -module "wp_router_bypass" -var "expect_request"

// Node injection and ejection
public_flat_rd -module "wp_node_inject" -var "stream_valid"
public_flat_rd -module "wp_node_inject" -var "credit_available"
public_flat_rd -module "wp_node_inject" -var "inject_grant"
public_flat_rd -module "wp_node_eject" -var "eject_pop_valid"
public_flat_rd -module "wp_node_eject" -var "eject_pop_ready"

// Tile reset and handshakes as the interfaces of a node see them
public_flat_rd -module "wp_ni_init" -var "tile_rst_sync_n"
public_flat_rd -module "wp_ni_init" -var "tile_ni_axi_req"
public_flat_rd -module "wp_ni_targ" -var "tile_rst_sync_n"
public_flat_rd -module "wp_ni_targ" -var "tile_ni_axi_rsp"
public_flat_rd -module "wp_axi_dwc" -var "rst_ini_n"
public_flat_rd -module "wp_axi_dwc" -var "rst_tgt_n"

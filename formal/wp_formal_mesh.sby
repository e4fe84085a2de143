# Router rule proofs

[tasks]
buffer_row1x4_hop1 buffer
buffer_row1x4_hop4 buffer
buffer_mesh2x2_hop1 buffer
buffer_mesh2x2_hop4 buffer
delivery_row1x4_hop1 delivery
delivery_row1x4_hop4 delivery
delivery_mesh2x2_hop1 delivery
delivery_mesh2x2_hop4 delivery
hol_row1x4_hop1 hol
hol_row1x4_hop4 hol
hol_mesh2x2_hop1 hol
hol_mesh2x2_hop4 hol

[options]
buffer: mode bmc
buffer: depth 8
delivery: mode bmc
delivery: depth 6
hol: mode bmc
hol: depth 26

[engines]
buffer: abc bmc3
delivery: abc bmc3
hol: abc bmc3

[script]
buffer_row1x4_hop1: read_slang -D FORMAL -D WP_CHECK_BUFFER -G MESH_X=4 -G MESH_Y=1 -G HOP_LIMIT=1 --top wp_formal_mesh -f sources.f
buffer_row1x4_hop4: read_slang -D FORMAL -D WP_CHECK_BUFFER -G MESH_X=4 -G MESH_Y=1 -G HOP_LIMIT=4 --top wp_formal_mesh -f sources.f
buffer_mesh2x2_hop1: read_slang -D FORMAL -D WP_CHECK_BUFFER -G MESH_X=2 -G MESH_Y=2 -G HOP_LIMIT=1 --top wp_formal_mesh -f sources.f
buffer_mesh2x2_hop4: read_slang -D FORMAL -D WP_CHECK_BUFFER -G MESH_X=2 -G MESH_Y=2 -G HOP_LIMIT=4 --top wp_formal_mesh -f sources.f
delivery_row1x4_hop1: read_slang -D FORMAL -D WP_CHECK_DELIVERY -G MESH_X=4 -G MESH_Y=1 -G HOP_LIMIT=1 --top wp_formal_mesh -f sources.f
delivery_row1x4_hop4: read_slang -D FORMAL -D WP_CHECK_DELIVERY -G MESH_X=4 -G MESH_Y=1 -G HOP_LIMIT=4 --top wp_formal_mesh -f sources.f
delivery_mesh2x2_hop1: read_slang -D FORMAL -D WP_CHECK_DELIVERY -G MESH_X=2 -G MESH_Y=2 -G HOP_LIMIT=1 --top wp_formal_mesh -f sources.f
delivery_mesh2x2_hop4: read_slang -D FORMAL -D WP_CHECK_DELIVERY -G MESH_X=2 -G MESH_Y=2 -G HOP_LIMIT=4 --top wp_formal_mesh -f sources.f
hol_row1x4_hop1: read_slang -D FORMAL -D WP_CHECK_HOL -G MESH_X=4 -G MESH_Y=1 -G HOP_LIMIT=1 --top wp_formal_mesh -f sources.f
hol_row1x4_hop4: read_slang -D FORMAL -D WP_CHECK_HOL -G MESH_X=4 -G MESH_Y=1 -G HOP_LIMIT=4 --top wp_formal_mesh -f sources.f
hol_mesh2x2_hop1: read_slang -D FORMAL -D WP_CHECK_HOL -G MESH_X=2 -G MESH_Y=2 -G HOP_LIMIT=1 --top wp_formal_mesh -f sources.f
hol_mesh2x2_hop4: read_slang -D FORMAL -D WP_CHECK_HOL -G MESH_X=2 -G MESH_Y=2 -G HOP_LIMIT=4 --top wp_formal_mesh -f sources.f

# Flatten and split wide cells so unobserved payload bits lose their loads
prep -flatten -top wp_formal_mesh
memory_map
opt -fast
splitcells
opt_clean
opt -fast
splitcells
opt_clean
opt -fast

[file sources.f]
wp_pkg.sv
wp_fifo.sv
wp_rr_arbiter.sv
wp_router_prio_arb.sv
wp_router_input.sv
wp_router_alloc.sv
wp_router_credit.sv
wp_router_xbar.sv
wp_router.sv
wp_mesh.sv
wp_formal_pkg.sv
wp_formal_router_checker.sv
wp_formal_bind.sv
wp_formal_mesh.sv

[files]
../rtl/wp_pkg.sv
../rtl/common/wp_fifo.sv
../rtl/common/wp_rr_arbiter.sv
../rtl/router/wp_router_prio_arb.sv
../rtl/router/wp_router_input.sv
../rtl/router/wp_router_alloc.sv
../rtl/router/wp_router_credit.sv
../rtl/router/wp_router_xbar.sv
../rtl/router/wp_router.sv
../rtl/router/wp_mesh.sv
../formal/wp_formal_pkg.sv
../formal/wp_formal_router_checker.sv
../formal/wp_formal_bind.sv
../formal/wp_formal_mesh.sv

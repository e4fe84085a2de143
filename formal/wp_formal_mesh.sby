# Router rule proofs

[tasks]
buffer_row1x4_hop1 buffer row1x4 hop1 prove yices
buffer_mesh2x2_hop1 buffer mesh2x2 hop1 prove bitwuzla
buffer_row1x4_hop3 buffer row1x4 hop3 prove yices
buffer_mesh2x2_hop3 buffer mesh2x2 hop3 prove yices
delivery_row1x4_hop1 delivery row1x4 hop1 prove
delivery_mesh2x2_hop1 delivery mesh2x2 hop1 prove
delivery_row1x4_hop3 delivery row1x4 hop3 prove
delivery_mesh2x2_hop3 delivery mesh2x2 hop3 prove
order_row1x4_hop1 order row1x4 hop1 prove
order_mesh2x2_hop1 order mesh2x2 hop1 prove
order_row1x4_hop3 order row1x4 hop3 prove
order_mesh2x2_hop3 order mesh2x2 hop3 prove
bypass_row1x4_hop3 bypass row1x4 hop3 prove yices
bypass_mesh2x2_hop3 bypass mesh2x2 hop3 prove yices
hol_row1x4_hop1 hol row1x4 hop1 prove bitwuzla
hol_mesh2x2_hop1 hol mesh2x2 hop1 prove yices
hol_row1x4_hop3 hol row1x4 hop3 prove yices proved
hol_mesh2x2_hop3 hol mesh2x2 hop3 prove yices proved
holbmc_row1x4_hop3 hol row1x4 hop3 long holbmc abcbmc bound
holbmc_mesh2x2_hop3 hol mesh2x2 hop3 long holbmc abcbmc bound
claim_row1x4_hop1 claim row1x4 hop1 long abcbmc bound
claim_mesh2x2_hop1 claim mesh2x2 hop1 long abcbmc bound
claim_row1x4_hop3 claim row1x4 hop3 long abcbmc bound
claim_mesh2x2_hop3 claim mesh2x2 hop3 long abcbmc bound

[options]
timeout 900
buffer_mesh2x2_hop1: timeout 1800
buffer_row1x4_hop3: timeout 1800
buffer_mesh2x2_hop3: timeout 1800
bypass_row1x4_hop3: timeout 3600
bypass_mesh2x2_hop3: timeout 3600
delivery_row1x4_hop1: timeout 1800
delivery_mesh2x2_hop1: timeout 1800
delivery_row1x4_hop3: timeout 5400
delivery_mesh2x2_hop3: timeout 5400
order_row1x4_hop1: timeout 3600
order_mesh2x2_hop1: timeout 3600
order_row1x4_hop3: timeout 5400
order_mesh2x2_hop3: timeout 5400
hol: timeout 3600
claim: timeout 3600
prove: mode prove
prove: depth 1
long: mode bmc
claim: depth 49
holbmc: depth 50

[engines]
yices: smtbmc yices
bitwuzla: smtbmc bitwuzla
abcbmc: abc bmc3
delivery: smtbmc bitwuzla
order: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top wp_formal_mesh -f options.f -f sources.f

# Flatten and split wide cells so unobserved payload bits lose their loads
prep -flatten -top wp_formal_mesh
memory_map
delete -output wp_formal_mesh
opt -fast
splitcells
opt_clean
opt -fast
splitcells
opt_clean
opt -fast

[file options.f]
row1x4: -G MESH_X=4 -G MESH_Y=1
mesh2x2: -G MESH_X=2 -G MESH_Y=2
hop1: -G HOP_LIMIT=1
hop3: -G HOP_LIMIT=3
buffer: -D WP_CHECK_BUFFER
delivery: -D WP_CHECK_DELIVERY
order: -D WP_CHECK_ORDER
order: -D WP_CHECK_DELIVERY
bypass: -D WP_CHECK_BYPASS
hol: -D WP_CHECK_HOL
claim: -D WP_CHECK_CLAIM
bound: -D WP_BOUND_ONLY
proved: -D WP_ASSUME_DELIVERY

[file sources.f]
rtl/wp_pkg.sv
rtl/common/wp_fifo.sv
rtl/common/wp_rr_arbiter.sv
-f rtl/router/router.f
formal/wp_formal_pkg.sv
formal/wp_formal_router_checker.sv
formal/wp_formal_order_inv.sv
formal/wp_formal_bind.sv
formal/wp_formal_progress_inv.sv
formal/wp_formal_mesh.sv

[files]
rtl ../rtl
formal ../formal

# Mesh tests

TEST_TARGETS += test-mesh

MESH_BUILD := $(BUILD_DIR)/mesh
MESH_HOP_PARAMS := $(addprefix -G,$(filter HOP_LIMIT=%,$(TOP_PARAMS)))
# Limited unrolling, no inlining and an unoptimized C++ compile keep the 6x6 build within the
# test budget. The cases run fast enough without optimization. The classes are compiled in two
# groups rather than one file each, because every compile loads the 90 MB precompiled header.
MESH_VFLAGS := --unroll-count 4 --unroll-stmts 100 -fno-inline -CFLAGS -O0 --output-groups 2
MESH_SOURCES := rtl/wp_pkg.sv rtl/common/wp_fifo.sv rtl/common/wp_rr_arbiter.sv \
  -f rtl/router/router.f $(wildcard dv/sva/wp_router_checker.sv dv/sva/wp_router_bind.sv) \
  dv/mesh/tb_mesh.sv $(COV_POINTS)
MESH_RUN_JOBS := 2
MESH_TIMEOUT ?= $(CASE_TIMEOUT)

# Mesh variants: parameters, a suffix for the case names and the cases run on each. The bypass
# cases need a hop limit above one, so the minimum build runs only the traffic cases and the class
# order case. No straight path of the 1x4 row or the 2x2 mesh is longer than three links, so a hop
# limit of three is run on a 1x6 row, where it cuts paths short, and the lost-upstream
# counterexample runs there too at the hop limit of the bypass model. A body flit that follows its
# head's turn needs a router past the turn, which the 4x2 mesh is the smallest to have. The 6x6
# mesh is built at the build's own hop limit only, because one 6x6 build takes most of the test
# budget. The starvation cases at hop limit 1, where no flit passes a router, run on the 1x4 row
# of the minimum build, which is the same mesh at the same parameters.
# The cases of setup from flops run on both bypass rows, at hop limits 4 and 3.
MESH_PARAMS_row1x4 := -GMESH_X=4 -GMESH_Y=1 -GROUTERS_ONLY=1 $(MESH_HOP_PARAMS)
MESH_PARAMS_row1x6_h3 := -GMESH_X=6 -GMESH_Y=1 -GROUTERS_ONLY=1 -GHOP_LIMIT=3
MESH_PARAMS_mesh2x2 := -GMESH_X=2 -GMESH_Y=2 $(MESH_HOP_PARAMS)
MESH_PARAMS_mesh4x2 := -GMESH_X=4 -GMESH_Y=2 -GROUTERS_ONLY=1 $(MESH_HOP_PARAMS)
MESH_PARAMS_mesh6x6 := -GMESH_X=6 -GMESH_Y=6 $(MESH_HOP_PARAMS)
MESH_SUFFIX_row1x6_h3 := _1x6_h3
MESH_SETUP_CASES := pipe_credit_setup pipe_due_token_cut pipe_withheld_head_pass \
  pipe_return_setup_twice pipe_landed_skip pipe_aged_vs_passing_stream
MESH_STARVE_CASES := mesh_pass_stream_starve mesh_pass_single_starve mesh_pass_two_stream_starve \
  mesh_stream_random_bound

ifeq ($(BUILD),min)
  MESH_VARIANTS := row1x4 mesh2x2 mesh6x6
  MESH_CASES_row1x4 := row_random chain_stream $(MESH_STARVE_CASES) pipe_landed_skip
  MESH_CASES_mesh6x6 := mesh_6x6_random zero_load_6x6
else
  MESH_VARIANTS := row1x4 row1x6_h3 mesh2x2 mesh4x2 mesh6x6
  MESH_CASES_row1x4 := row_random chain_stream corner_farther_aged corner_cut_last_slot \
    ce_naive_promotion r2_body_cut pipe_credit_taken pipe_vc_taken pipe_tail_outranked \
    pipe_landing_missing pipe_forecast_lock $(MESH_STARVE_CASES) pipe_aged_due_token \
    pipe_handback_stream $(MESH_SETUP_CASES)
  MESH_CASES_mesh4x2 := pipe_body_turn corner_unused_grant_cut
  MESH_CASES_mesh6x6 := mesh_6x6_random zero_load_6x6 corner_unused_grant_turn \
    s1_top_stopped_local ce_lost_upstream ce_aged_local_stop ce_token_twice
endif
MESH_CASES_row1x6_h3 := row_random ce_lost_upstream $(MESH_STARVE_CASES) $(MESH_SETUP_CASES)
MESH_CASES_mesh2x2 := mesh_2x2_random mesh_2x2_reset pipe_class_pending

MESH_SPECS := $(foreach variant,$(MESH_VARIANTS),$(foreach name,$(MESH_CASES_$(variant)), \
  $(variant):$(name):$(name)$(MESH_SUFFIX_$(variant))))

.PHONY: test-mesh
test-mesh:
	@mkdir -p $(addprefix $(MESH_BUILD)/,$(MESH_VARIANTS))
	@$(foreach variant,$(MESH_VARIANTS), \
	  echo "test-mesh: building $(variant) ($(BUILD) build)"; \
	  $(VERILATOR) $(if $(filter mesh6x6,$(variant)),$(call cov_off_6x6,$(VERILATOR_TB_FLAGS) $(MESH_SOURCES)), \
	    $(VERILATOR_TB_FLAGS) $(MESH_SOURCES)) $(MESH_VFLAGS) --binary --Mdir $(MESH_BUILD)/$(variant) \
	    -o tb_mesh --top-module tb_mesh $(MESH_PARAMS_$(variant)) \
	    >$(MESH_BUILD)/$(variant)/build.log 2>&1 \
	    || { rm -f $(MESH_BUILD)/$(variant)/tb_mesh; tail -n 20 $(MESH_BUILD)/$(variant)/build.log; \
	         echo "test-mesh: $(variant) did not build"; };)
	@dv/mesh/run_cases.sh $(MESH_BUILD) $(MESH_RUN_JOBS) $(MESH_TIMEOUT) "$(SEED_ARGS)" $(MESH_SPECS)

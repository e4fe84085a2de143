# Mesh tests

TEST_TARGETS += test-mesh

MESH_BUILD := $(BUILD_DIR)/mesh
MESH_HOP_PARAMS := $(addprefix -G,$(filter HOP_LIMIT=%,$(TOP_PARAMS)))
# Every router instance gets its own generated code, so limited unrolling and no inlining keep
# the 6x6 build to a size that compiles within the test budget
MESH_VFLAGS := --unroll-count 4 --unroll-stmts 100 -fno-inline
MESH_SOURCES := rtl/wp_pkg.sv rtl/common/wp_fifo.sv rtl/common/wp_rr_arbiter.sv \
  -f rtl/router/router.f $(wildcard dv/sva/wp_router_checker.sv dv/sva/wp_router_bind.sv) \
  dv/mesh/tb_mesh.sv

# Mesh variants: folder, parameters and the cases run on it
MESH_VARIANTS := row1x4 mesh2x2 mesh6x6
MESH_PARAMS_row1x4 := -GMESH_X=4 -GMESH_Y=1 -GROUTERS_ONLY=1
MESH_PARAMS_mesh2x2 := -GMESH_X=2 -GMESH_Y=2
MESH_PARAMS_mesh6x6 := -GMESH_X=6 -GMESH_Y=6
MESH_CASES_row1x4 := chain_stream
MESH_CASES_mesh2x2 := mesh_2x2_random mesh_2x2_reset
MESH_CASES_mesh6x6 := mesh_6x6_random zero_load_6x6

.PHONY: test-mesh
test-mesh:
	@mkdir -p $(addprefix $(MESH_BUILD)/,$(MESH_VARIANTS))
	@echo "test-mesh: building $(MESH_VARIANTS) ($(BUILD) build)"
	@pids=""; \
	$(foreach variant,$(MESH_VARIANTS), \
	  $(VERILATOR) $(VERILATOR_TB_FLAGS) $(MESH_VFLAGS) --binary --Mdir $(MESH_BUILD)/$(variant) -o tb_mesh \
	    --top-module tb_mesh $(MESH_PARAMS_$(variant)) $(MESH_HOP_PARAMS) $(MESH_SOURCES) \
	    >$(MESH_BUILD)/$(variant)/build.log 2>&1 & pids="$$pids $$!";) \
	built=0; for pid in $$pids; do wait $$pid || built=1; done; \
	failed=0; \
	for spec in $(foreach variant,$(MESH_VARIANTS),$(addprefix $(variant):,$(MESH_CASES_$(variant)))); do \
	  variant=$${spec%%:*}; name=$${spec#*:}; \
	  if [ ! -x $(MESH_BUILD)/$$variant/tb_mesh ]; then \
	    tail -n 20 $(MESH_BUILD)/$$variant/build.log; \
	    echo "test-mesh: $$variant did not build"; echo "FAIL $$name"; failed=1; continue; \
	  fi; \
	  echo "test-mesh: running $$name"; \
	  timeout 300 $(MESH_BUILD)/$$variant/tb_mesh +case=$$name $(SIM_ARGS) \
	    >$(MESH_BUILD)/$$variant/$$name.log 2>&1; \
	  status=$$?; \
	  grep -vE '^(PASS|FAIL) ' $(MESH_BUILD)/$$variant/$$name.log | grep -v '^- ' | tail -n 40; \
	  if [ $$status -eq 0 ] && grep -qx "PASS $$name" $(MESH_BUILD)/$$variant/$$name.log; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name"; failed=1; \
	  fi; \
	done; \
	[ $$built -eq 0 ] || echo "test-mesh: a mesh variant failed to build"; \
	exit $$failed

# Router testbench

TEST_TARGETS += test-router

ROUTER_BUILD := $(BUILD_DIR)/router
ROUTER_CASES := router_random router_last_credit router_reset router_urgency router_landing \
  router_head_bound router_stream router_aged_clear router_claim_stream \
  router_single_flit_pass router_aged_saturate router_time_wrap \
  router_owner_same_cycle router_land_urgency router_order_changed router_aged_pass_returns
ROUTER_PARAMS := $(addprefix -G,$(filter HOP_LIMIT=%,$(TOP_PARAMS)))
ROUTER_VFLAGS := --unroll-count 4 --unroll-stmts 100 -fno-inline
ROUTER_SOURCES := rtl/wp_pkg.sv rtl/common/wp_fifo.sv rtl/common/wp_rr_arbiter.sv \
  -f rtl/router/router.f $(wildcard dv/sva/wp_router_checker.sv dv/sva/wp_router_bind.sv) \
  dv/router/tb_router.sv $(COV_POINTS)

.PHONY: test-router
test-router:
	@mkdir -p $(ROUTER_BUILD)
	@echo "test-router: building the router testbench ($(BUILD) build)"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) $(ROUTER_VFLAGS) --binary --Mdir $(ROUTER_BUILD) -o tb_router \
	  --top-module tb_router $(ROUTER_PARAMS) $(ROUTER_SOURCES) >$(ROUTER_BUILD)/build.log 2>&1 \
	  || { tail -n 30 $(ROUTER_BUILD)/build.log; echo "test-router: build failed"; exit 1; }
	@$(call run_cases,test-router,$(ROUTER_BUILD)/tb_router,$(ROUTER_BUILD),,$(ROUTER_CASES))

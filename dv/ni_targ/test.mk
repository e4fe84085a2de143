# Target network interface unit test

TEST_TARGETS += test-ni_targ
BUILD_INDEPENDENT_TARGETS += test-ni_targ

NI_TARG_DIR := $(BUILD_DIR)/ni_targ
NI_TARG_CASES := random exclusive fence tile_reset first_cycle stream isolation fence_stall \
  fence_age fence_age_limit fence_clear fence_wstall fence_clear_wstall \
  urgency fence_late tile_reset_last fence_limit_zero fence_dwc_rate tile_reset_same_id \
  tile_reset_read_answer fence_read_answer
NI_TARG_SRCS := rtl/wp_pkg.sv rtl/wp_axi_pkg.sv rtl/common/wp_fifo.sv rtl/common/wp_rr_arbiter.sv \
  rtl/common/wp_reg_array.sv rtl/common/wp_ram_1r1w.sv \
  -f rtl/ni/ni_targ.f dv/sva/wp_ni_targ_checker.sv dv/sva/wp_ni_targ_bind.sv \
  dv/ni_targ/tb_ni_targ.sv $(COV_POINTS)

.PHONY: test-ni_targ
test-ni_targ:
	@mkdir -p $(NI_TARG_DIR)
	@echo "ni_targ: building testbench"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) --binary -Mdir $(NI_TARG_DIR) --top-module tb_ni_targ \
	  -o tb_ni_targ $(NI_TARG_SRCS) >$(NI_TARG_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(NI_TARG_DIR)/build.log; echo "FAIL ni_targ_build"; exit 1; }
	@$(call run_cases,ni_targ,$(NI_TARG_DIR)/tb_ni_targ,$(NI_TARG_DIR),ni_targ_,$(NI_TARG_CASES))

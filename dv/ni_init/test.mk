# Initiator network interface and reorder buffer unit test

TEST_TARGETS += test-ni_init
BUILD_INDEPENDENT_TARGETS += test-ni_init

NI_INIT_DIR := $(BUILD_DIR)/ni_init
NI_INIT_CASES := random same_id_reverse tables_full throughput write_table_full bursts decode_err fw_write \
  fw_read_held tile_reset tile_reset_orphan reg_limit reg_soft reg_rate_zero reg_large reg_settings reg_tile_reset \
  reg_escalate
NI_INIT_SRCS := rtl/wp_pkg.sv rtl/wp_axi_pkg.sv rtl/ni/wp_ni_init_pkg.sv rtl/common/wp_fifo.sv \
  rtl/common/wp_fifo_head.sv rtl/common/wp_rr_arbiter.sv -f rtl/ni/ni_init.f dv/sva/wp_ni_init_checker.sv \
  dv/sva/wp_ni_init_bind.sv dv/sva/wp_qos_reg_checker.sv dv/sva/wp_qos_reg_bind.sv \
  dv/sva/wp_fifo_head_checker.sv dv/sva/wp_fifo_head_bind.sv \
  dv/ni_init/tb_ni_init.sv $(COV_POINTS_NI_INIT) $(COV_POINTS)

.PHONY: test-ni_init
test-ni_init:
	@mkdir -p $(NI_INIT_DIR)
	@echo "ni_init: building testbench"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) --binary -Mdir $(NI_INIT_DIR) --top-module tb_ni_init \
	  -o tb_ni_init $(NI_INIT_SRCS) >$(NI_INIT_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(NI_INIT_DIR)/build.log; echo "FAIL ni_init_build"; exit 1; }
	@$(call run_cases,ni_init,$(NI_INIT_DIR)/tb_ni_init,$(NI_INIT_DIR),ni_init_,$(NI_INIT_CASES))

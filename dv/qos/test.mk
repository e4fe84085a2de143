# Regulator unit test

TEST_TARGETS += test-qos
BUILD_INDEPENDENT_TARGETS += test-qos

QOS_DIR := $(BUILD_DIR)/qos
QOS_CASES := rate_zero rate_max depth_zero depth_max big_packet rewrite enable escalate \
  classes reset first_cycle random
QOS_SRCS := rtl/wp_pkg.sv rtl/ni/wp_qos_reg.sv dv/sva/wp_qos_reg_checker.sv \
  dv/sva/wp_qos_reg_bind.sv dv/qos/tb_qos_reg.sv $(COV_POINTS)

.PHONY: test-qos
test-qos:
	@mkdir -p $(QOS_DIR)
	@echo "qos: building testbench"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) --binary -Mdir $(QOS_DIR) --top-module tb_qos_reg \
	  -o tb_qos_reg $(QOS_SRCS) >$(QOS_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(QOS_DIR)/build.log; echo "FAIL qos_build"; exit 1; }
	@$(call run_cases,qos,$(QOS_DIR)/tb_qos_reg,$(QOS_DIR),qos_,$(QOS_CASES),+verilator+error+limit+1000)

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
	@status=0; \
	for name in $(QOS_CASES); do \
	  echo "qos: running $$name"; \
	  timeout $(CASE_TIMEOUT) $(QOS_DIR)/tb_qos_reg +case=$$name $(SIM_ARGS) +verilator+error+limit+1000 \
	    >$(QOS_DIR)/$$name.log 2>&1; \
	  code=$$?; \
	  grep -E '^(ERROR|FIGURE)|%Error|%Warning' $(QOS_DIR)/$$name.log | head -n 20; \
	  if [ $$code -eq 0 ] && grep -qx "PASS qos_$$name" $(QOS_DIR)/$$name.log && \
	    ! grep -q '%Error' $(QOS_DIR)/$$name.log; then \
	    echo "PASS qos_$$name"; \
	  else \
	    echo "FAIL qos_$$name"; status=1; \
	  fi; \
	done; \
	exit $$status

# Width converter unit test

TEST_TARGETS += test-dwc
BUILD_INDEPENDENT_TARGETS += test-dwc

DWC_DIR := $(BUILD_DIR)/dwc
DWC_CASES := dwc_up_write dwc_up_read dwc_down_write dwc_down_read dwc_reset_midtraffic
DWC_SRCS := rtl/wp_pkg.sv rtl/wp_axi_pkg.sv rtl/common/wp_fifo.sv rtl/common/wp_fifo_head.sv \
  -f rtl/dwc/dwc.f dv/sva/wp_fifo_head_checker.sv dv/sva/wp_fifo_head_bind.sv \
  dv/dwc/tb_dwc.sv

.PHONY: test-dwc
test-dwc:
	@mkdir -p $(DWC_DIR)
	@echo "dwc: building testbench"
	@$(VERILATOR) $(VERILATOR_TB_FLAGS) --binary -Mdir $(DWC_DIR) --top-module tb_dwc \
	  -o tb_dwc $(DWC_SRCS) >$(DWC_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(DWC_DIR)/build.log; echo "FAIL dwc_build"; exit 1; }
	@echo "dwc: running random bursts at seed $(SEED)"
	@timeout $(CASE_TIMEOUT) $(DWC_DIR)/tb_dwc $(SIM_ARGS) >$(DWC_DIR)/run.log 2>&1; \
	code=$$?; \
	grep -E '^(tb_dwc|ERROR|%Error|%Warning)' $(DWC_DIR)/run.log | head -n 40; \
	status=0; \
	for name in $(DWC_CASES); do \
	  if [ $$code -eq 0 ] && grep -qx "PASS $$name" $(DWC_DIR)/run.log; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name"; status=1; \
	  fi; \
	done; \
	exit $$status

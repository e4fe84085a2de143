# Clock-crossing tests

TEST_TARGETS += test-cdc
BUILD_INDEPENDENT_TARGETS += test-cdc

CDC_BUILD := $(BUILD_DIR)/cdc
CDC_SOURCES := rtl/wp_pkg.sv rtl/wp_axi_pkg.sv rtl/common/wp_sync.sv rtl/common/wp_rst_sync.sv \
  $(shell cat rtl/cdc/cdc.f) dv/sva/wp_async_fifo_checker.sv dv/sva/wp_async_fifo_bind.sv

.PHONY: test-cdc
test-cdc:
	@mkdir -p $(CDC_BUILD)
	@echo "test-cdc: building the async FIFO testbench"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) --binary --Mdir $(CDC_BUILD)/fifo -o tb_async_fifo \
	  --top-module tb_async_fifo $(CDC_SOURCES) dv/cdc/tb_async_fifo.sv >$(CDC_BUILD)/fifo_build.log 2>&1
	$(CDC_BUILD)/fifo/tb_async_fifo $(SIM_ARGS)
	@echo "test-cdc: building the AXI port crossing testbench"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) --binary --Mdir $(CDC_BUILD)/axi -o tb_axi_cdc \
	  --top-module tb_axi_cdc $(CDC_SOURCES) dv/cdc/tb_axi_cdc.sv >$(CDC_BUILD)/axi_build.log 2>&1
	$(CDC_BUILD)/axi/tb_axi_cdc $(SIM_ARGS)

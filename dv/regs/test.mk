# Register block tests

TEST_TARGETS += test-regs

REGS_BUILD := $(BUILD_DIR)/regs
REGS_SOURCES := rtl/wp_pkg.sv rtl/wp_axi_pkg.sv rtl/common/wp_rst_stage.sv $(shell cat rtl/regs/regs.f) \
  dv/sva/wp_regs_checker.sv dv/sva/wp_regs_bind.sv $(COV_POINTS)

.PHONY: test-regs
test-regs:
	@mkdir -p $(REGS_BUILD)
	@echo "test-regs: building the register block testbench ($(BUILD) build)"
	$(VERILATOR) $(VERILATOR_TB_FLAGS) --unroll-count 4 --binary --Mdir $(REGS_BUILD)/obj -o tb_regs \
	  --top-module tb_regs $(addprefix -G,$(TOP_PARAMS)) $(REGS_SOURCES) dv/regs/tb_regs.sv \
	  >$(REGS_BUILD)/build.log 2>&1 || (tail -n 30 $(REGS_BUILD)/build.log; exit 1)
	$(REGS_BUILD)/obj/tb_regs $(SIM_ARGS)

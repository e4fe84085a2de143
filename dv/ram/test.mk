# RAM wrapper test

TEST_TARGETS += test-ram
BUILD_INDEPENDENT_TARGETS += test-ram

RAM_DIR := $(BUILD_DIR)/ram
RAM_TB_SRCS := dv/ram/tb_ram_1r1w_case.sv dv/ram/tb_ram_1p_case.sv dv/ram/tb_ram.sv

# Run the testbench on the behavioural models and on the ASAP7 wrappers over models of the macros
.PHONY: test-ram
test-ram:
	@mkdir -p $(RAM_DIR)
	@status=0; \
	for model in behavioural asap7; do \
	  if [ $$model = asap7 ]; then \
	    srcs="syn/asap7/wp_ram_1r1w.sv syn/asap7/wp_ram_1p.sv dv/ram/asap7_macro_models.sv"; \
	  else \
	    srcs="rtl/common/wp_ram_1r1w.sv rtl/common/wp_ram_1p.sv"; \
	  fi; \
	  echo "ram: building the $$model testbench"; \
	  if ! $(VERILATOR) $(VERILATOR_TB_FLAGS) --binary -Mdir $(RAM_DIR)/$$model --top-module tb_ram \
	    -o tb_ram $$srcs $(RAM_TB_SRCS) >$(RAM_DIR)/$$model-build.log 2>&1; then \
	    tail -n 30 $(RAM_DIR)/$$model-build.log; echo "FAIL ram_$$model"; status=1; continue; \
	  fi; \
	  echo "ram: running the $$model testbench"; \
	  timeout $(CASE_TIMEOUT) $(RAM_DIR)/$$model/tb_ram $(SIM_ARGS) >$(RAM_DIR)/$$model.log 2>&1; \
	  code=$$?; \
	  grep -E '^(ram:|ERROR|%Error|%Warning)' $(RAM_DIR)/$$model.log | head -n 20; \
	  if [ $$code -eq 0 ] && grep -qx "PASS ram" $(RAM_DIR)/$$model.log; then \
	    echo "PASS ram_$$model"; \
	  else \
	    echo "FAIL ram_$$model"; status=1; \
	  fi; \
	done; \
	exit $$status

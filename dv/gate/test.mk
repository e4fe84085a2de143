# Gate-level reset check of the routed blocks (outside CI)

# Leave out the two blocks without reset state. The crossbar has no flops and no clock, and
# the only output of the RAM wrapper is read data, which the macros leave unknown until written.
GATE_BLOCKS ?= $(filter-out router_xbar rob_ram,$(PNR_BLOCKS))
GATE_BUILD := build/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
IVERILOG ?= iverilog
VVP ?= vvp

# The credit unit keeps its own bench. Every other block gets one written from its netlist,
# which checks every output except the payloads named here, whose valid or read enable is
# checked in their place.
GATE_BENCH_router_credit := dv/gate/tb_gate_credit.sv
GATE_DATA_PORTS := *info *flit *data *desc *owner *chunk *codes code job ni_tile_ar ni_tile_aw \
  ni_tile_w \
  rsp_id rsp_last *_slot *_entry *_index rd_buf cmd_req slot_req wgen_strb req err_event \
  pick_id pick_class pick_time b b_class b_time state_local_resp

.PHONY: gate

# Check every routed block, finish the list after a failure and fail at the end
gate:
	@status=0; \
	for block in $(GATE_BLOCKS); do \
	  $(MAKE) --no-print-directory gate-$$block || { echo "gate: FAIL $$block"; status=1; }; \
	done; \
	exit $$status

gate-%:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@test -f build/pnr/results/asap7/$*/base/6_final.v || \
	  { echo "gate-$*: no routed netlist, run make pnr-$* first"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	@echo "gate-$*: building the routed netlist with the ASAP7 cell models"
	$(if $(GATE_BENCH_$*),cp $(GATE_BENCH_$*) $(GATE_BUILD)/$*/tb_gate.sv,\
	  python3 syn/pnr/gate_bench.py build/pnr/results/asap7/$*/base/6_final.v \
	  $(shell sed -n 's/^PNR_TOP_$*[ ]*=[ ]*//p' syn/pnr/config.mk) $(GATE_BUILD)/$*/tb_gate.sv \
	  '$(subst $() ,' ',$(strip $(GATE_DATA_PORTS)))')
	$(IVERILOG) -g2012 -s $(basename $(notdir $(or $(GATE_BENCH_$*),tb_gate))) -o $(GATE_BUILD)/$*/tb_gate \
	  $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v \
	  dv/ram/asap7_macro_models.sv build/pnr/results/asap7/$*/base/6_final.v $(GATE_BUILD)/$*/tb_gate.sv \
	  > $(GATE_BUILD)/$*/build.log 2>&1 || { tail -n 20 $(GATE_BUILD)/$*/build.log; exit 1; }
	@echo "gate-$*: running from unknown flop values"
	$(VVP) -n $(GATE_BUILD)/$*/tb_gate | tee $(GATE_BUILD)/$*/run.log
	@grep -q "^gate: PASS" $(GATE_BUILD)/$*/run.log

# Sequential cell models of the netlist harness build, in a flop chain and against the PDK cells
GATE_CELLS_BUILD := build/gate/cells
GATE_CELLS_PDK = $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v

.PHONY: gate-cells
gate-cells:
	@test -n "$(FLOW_HOME)" || { echo "gate-cells: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(GATE_CELLS_BUILD)
	@echo "gate-cells: flop chain on the models in Verilator"
	$(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  --top-module tb_gate_cells_chain dv/gate/asap7_seq_cells.sv dv/gate/tb_gate_cells_chain.sv \
	  --Mdir $(GATE_CELLS_BUILD)/chain > $(GATE_CELLS_BUILD)/chain_build.log 2>&1 || \
	  { tail -n 20 $(GATE_CELLS_BUILD)/chain_build.log; exit 1; }
	$(GATE_CELLS_BUILD)/chain/Vtb_gate_cells_chain | tee $(GATE_CELLS_BUILD)/chain.log
	@grep -q "^gate-cells: PASS" $(GATE_CELLS_BUILD)/chain.log
	@echo "gate-cells: the same chain on the PDK cells in Icarus"
	$(IVERILOG) -g2012 -s tb_gate_cells_chain -o $(GATE_CELLS_BUILD)/chain_pdk \
	  $(GATE_CELLS_PDK) dv/gate/tb_gate_cells_chain.sv > $(GATE_CELLS_BUILD)/chain_pdk_build.log 2>&1
	$(VVP) -n $(GATE_CELLS_BUILD)/chain_pdk | tee $(GATE_CELLS_BUILD)/chain_pdk.log
	@grep -q "^gate-cells: PASS" $(GATE_CELLS_BUILD)/chain_pdk.log
	@echo "gate-cells: models against the PDK cells in Icarus"
	sed 's/\(_ASAP7_75t_R\)\b/\1_model/' dv/gate/asap7_seq_cells.sv > $(GATE_CELLS_BUILD)/cells_model.sv
	$(IVERILOG) -g2012 -s tb_gate_cells_pdk -o $(GATE_CELLS_BUILD)/compare $(GATE_CELLS_PDK) \
	  $(GATE_CELLS_BUILD)/cells_model.sv dv/gate/tb_gate_cells_pdk.sv > $(GATE_CELLS_BUILD)/compare_build.log 2>&1
	$(VVP) -n $(GATE_CELLS_BUILD)/compare | tee $(GATE_CELLS_BUILD)/compare.log
	@grep -q "^gate-cells: PASS" $(GATE_CELLS_BUILD)/compare.log

# One harness case of the 2x2 minimum build with every router replaced by its synthesized netlist
GATE_TOP_WORK := $(CURDIR)/build/gate/syn
GATE_TOP_RESULTS := asap7/wp_router_2x2_min/base
GATE_TOP_NETLIST := $(GATE_TOP_WORK)/results/$(GATE_TOP_RESULTS)/1_2_yosys.v
GATE_TOP_BUILD := build/gate/top
GATE_TOP_CASE ?= random_traffic
GATE_TOP_CYCLES ?= 8000
GATE_TOP_MEMORY ?= 8000000000
GATE_TOP_PARAMS := MESH_X=2 MESH_Y=2 HOP_LIMIT=1 HAS_REGULATORS=0 HAS_CDC=0
# The RTL of the top without the router, which the netlist replaces, and the bound checkers
# without the router checker, which names signals that synthesis removes
GATE_TOP_RTL := $(filter-out rtl/router/wp_router.sv,$(foreach file,$(filter-out -f,$(shell cat $(RTL_F))),\
  $(if $(filter %.f,$(file)),$(shell cat $(file)),$(file))))
GATE_TOP_SVA := $(filter-out dv/sva/wp_router_%,$(sort $(wildcard dv/sva/*.sv)))
# The combinational cells of the PDK, and flop and clock gate models that clock on their own pin
GATE_TOP_CELLS = $(filter-out %_SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELL_DIR)/*RVT*.v)) \
  dv/gate/asap7_seq_cells.sv
GATE_TOP_VFLAGS := $(filter-out --coverage-line --coverage-user,$(VERILATOR_TB_FLAGS)) \
  -Wno-SPECIFYIGN -Wno-PINNOTFOUND -Wno-TIMESCALEMOD --output-groups $(JOBS) \
  -MAKEFLAGS OPT_FAST=-O1 --hierarchical dv/gate/gate_top.vlt
GATE_TOP_LOG := $(GATE_TOP_BUILD)/$(GATE_TOP_CASE).log

.PHONY: gate-top gate-top-synth gate-top-build
gate-top: gate-top-build
	@echo "gate-top: running $(GATE_TOP_CASE) for up to $(GATE_TOP_CYCLES) cycles, seed $(SEED)"
	@prlimit --as=$(GATE_TOP_MEMORY) /usr/bin/time -v $(GATE_TOP_BUILD)/wp_harness --test $(GATE_TOP_CASE) \
	  --cycles $(GATE_TOP_CYCLES) --seed $(SEED) $(SEED_ARGS) > $(GATE_TOP_LOG) 2>&1; \
	  echo $$? > $(GATE_TOP_BUILD)/$(GATE_TOP_CASE).result
	@grep -E '^(random_traffic|MISMATCH|PASS|FAIL|%Error)|Maximum resident|Elapsed' $(GATE_TOP_LOG) | head -n 40
	@if [ "$$(cat $(GATE_TOP_BUILD)/$(GATE_TOP_CASE).result)" = 0 ] && grep -q "^PASS $(GATE_TOP_CASE)" $(GATE_TOP_LOG); then \
	  echo "PASS gate_top_$(GATE_TOP_CASE)"; else echo "FAIL gate_top_$(GATE_TOP_CASE)"; exit 1; fi

# Synthesize the router flat with the platform settings of make synth
gate-top-synth:
	@test -n "$(FLOW_HOME)" || { echo "gate-top: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(GATE_TOP_WORK)/logs
	@echo "gate-top: synthesis of the 2x2 minimum build router on ASAP7"
	TMPDIR=/tmp prlimit --as=$(GATE_TOP_MEMORY) /usr/bin/time -v $(MAKE) -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/gate/config.mk WORK_HOME=$(GATE_TOP_WORK) NUM_CORES=1 synth \
	  > $(GATE_TOP_WORK)/logs/synth.log 2>&1 || { tail -n 20 $(GATE_TOP_WORK)/logs/synth.log; exit 1; }
	@grep -E "Chip area for module|cells$$" $(GATE_TOP_WORK)/reports/$(GATE_TOP_RESULTS)/synth_stat.txt | tail -n 2

# Verilate the top with the router netlist over the ASAP7 cell models
gate-top-build: gate-top-synth
	@mkdir -p $(GATE_TOP_BUILD)
	@echo "gate-top: building the harness with the router netlist and the ASAP7 cell models"
	prlimit --as=$(GATE_TOP_MEMORY) /usr/bin/time -v $(VERILATOR) $(GATE_TOP_VFLAGS) --cc --exe --build \
	  --top-module wp_noc $(addprefix -G,$(GATE_TOP_PARAMS)) $(GATE_TOP_RTL) $(GATE_TOP_SVA) \
	  $(GATE_TOP_CELLS) $(GATE_TOP_NETLIST) \
	  $(foreach param,$(GATE_TOP_PARAMS),-CFLAGS -DWP_$(param)) -CFLAGS -I$(CURDIR)/dv/harness \
	  $(addprefix +define+WP_,$(filter HAS_CDC=%,$(GATE_TOP_PARAMS))) \
	  --Mdir $(GATE_TOP_BUILD) -o wp_harness $(abspath $(sort $(wildcard dv/harness/*.cpp))) \
	  > $(GATE_TOP_BUILD)/build.log 2>&1 || { tail -n 30 $(GATE_TOP_BUILD)/build.log; exit 1; }

# Gate-level reset check of a routed block (outside CI)

GATE_BLOCK := router_credit
GATE_NETLIST := build/pnr/results/asap7/$(GATE_BLOCK)/base/6_final.v
GATE_BUILD := build/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gate
gate:
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "gate: no routed netlist, run make pnr-$(GATE_BLOCK) first"; exit 1; }
	@mkdir -p $(GATE_BUILD)
	@echo "gate: building the routed $(GATE_BLOCK) netlist with the ASAP7 cell models"
	$(IVERILOG) -g2012 -s tb_gate_credit -o $(GATE_BUILD)/tb_gate_credit \
	  $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v $(GATE_NETLIST) \
	  dv/gate/tb_gate_credit.sv > $(GATE_BUILD)/build.log 2>&1 || \
	  { tail -n 20 $(GATE_BUILD)/build.log; exit 1; }
	@echo "gate: running from unknown flop values"
	$(VVP) -n $(GATE_BUILD)/tb_gate_credit | tee $(GATE_BUILD)/run.log
	@grep -q "^gate: PASS" $(GATE_BUILD)/run.log

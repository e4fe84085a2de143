# Layout of the 3x3 mesh blocks on ASAP7 (outside CI)

PNR_WORK := $(CURDIR)/build/pnr
PNR_CORES ?= 3
PNR_BLOCKS := router_input router_alloc router_setup router_bypass router_credit router_xbar \
  ini_rd_table ini_rd_chunk ini_slots ini_wr_table ini_wbuf ini_inject ini_qos ini_rsp ini_rpath \
  ini_stat rob_ram tgt_intake tgt_issue tgt_wgen tgt_rd_table tgt_wr_table tgt_rdata tgt_inject \
  node_inject node_eject cdc dwc port_fence regs

pnr_flow = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
  WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) PNR_BLOCK=$(1)

.PHONY: pnr $(addprefix pnr-,$(PNR_BLOCKS))

# Lay out one block at a time, finish the list after a failure and fail at the end
pnr:
	@echo "pnr: $(words $(PNR_BLOCKS)) blocks on ASAP7, one at a time"
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-$$block || status=1; \
	done; \
	echo "pnr: summary"; \
	python3 syn/pnr/report.py $(PNR_WORK) $(PNR_BLOCKS) || status=1; \
	exit $$status

# Start every block from an empty folder, because the flow does not see a change of the SDC
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr-$*: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@rm -rf $(foreach stage,results logs reports objects,$(PNR_WORK)/$(stage)/asap7/$*)
	@mkdir -p $(PNR_WORK)
	@echo "pnr-$*: synthesis, floorplan, placement, clock tree, routing of $*"
	TMPDIR=/tmp $(call pnr_flow,$*) finish > $(PNR_WORK)/$*_flow.log 2>&1 || \
	  { tail -n 20 $(PNR_WORK)/$*_flow.log; exit 1; }
	@echo "pnr-$*: routed timing per corner and clock"
	$(call pnr_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr/timing.tcl RUN_LOG_NAME_STEM=pnr_timing run \
	  > $(PNR_WORK)/$*_timing.log 2>&1 || { tail -n 20 $(PNR_WORK)/$*_timing.log; exit 1; }
	python3 syn/pnr/report.py $(PNR_WORK) $*

# Budgets of the ports between units, measured on the hierarchical netlists of make synth
STA ?= sta
BUDGET_DESIGNS ?= router node_compute node_host node_periph node_hbm
BUDGET_WORK := $(PNR_WORK)/budget
BUDGET_DIR := $(CURDIR)/syn/pnr/budget
BUDGET_TOP_router := wp_router
BUDGET_SDC_router := $(CURDIR)/syn/router/constraint.sdc
$(foreach design,$(filter node_%,$(BUDGET_DESIGNS)),\
  $(eval BUDGET_TOP_$(design) := wp_node)\
  $(eval BUDGET_SDC_$(design) := $(CURDIR)/syn/node/constraint.sdc))

budget_libs = $(shell $(MAKE) -s --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/router/config.mk print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')

.PHONY: pnr-budgets
pnr-budgets:
	@test -n "$(FLOW_HOME)" || { echo "pnr-budgets: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(BUDGET_WORK)
	@libs="$(budget_libs)"; \
	test -n "$$libs" || { echo "pnr-budgets: no slow corner libraries from the flow"; exit 1; }; \
	for design in $(BUDGET_DESIGNS); do \
	  netlist=$(SYN_WORK)/results/asap7/wp_$$design/base/1_2_yosys.v; \
	  test -f $$netlist || { echo "pnr-budgets: no netlist $$netlist (make synth-$$design)"; exit 1; }; \
	done; \
	$(foreach design,$(BUDGET_DESIGNS),\
	  echo "pnr-budgets: measuring the unit pins of $(design)"; \
	  BUDGET_LIBS="$$libs" BUDGET_DESIGN=wp_$(design) BUDGET_TOP=$(BUDGET_TOP_$(design)) \
	  BUDGET_SDC=$(BUDGET_SDC_$(design)) \
	  BUDGET_NETLIST=$(SYN_WORK)/results/asap7/wp_$(design)/base/1_2_yosys.v \
	  BUDGET_TABLE=$(BUDGET_WORK)/$(design).tsv \
	  $(STA) -no_splash -exit syn/pnr/budget.tcl > $(BUDGET_WORK)/$(design).log 2>&1 || \
	  { tail -n 20 $(BUDGET_WORK)/$(design).log; exit 1; }; \
	  grep "^budget: .*\(slack\|error\)" $(BUDGET_WORK)/$(design).log;)
	@echo "pnr-budgets: writing one fragment per block to syn/pnr/budget"
	BUDGET_TABLES="$(foreach design,$(BUDGET_DESIGNS),$(BUDGET_WORK)/$(design).tsv)" \
	  BUDGET_DIR=$(BUDGET_DIR) $(STA) -no_splash -exit syn/pnr/budget.tcl

# Block synthesis and timing on ASAP7 (outside CI)

SYN_WORK := $(CURDIR)/build/syn
SYN_BLOCKS := router node_compute node_hbm node_host node_periph regs

# Blocks timed on their own and left out of the mesh total
SYN_OTHER_BLOCKS := router_min
SYN_JOBS ?= 2

# Instances of each block in the 6x6 default build
SYN_COUNT_router := 36
SYN_COUNT_node_compute := 24
SYN_COUNT_node_hbm := 8
SYN_COUNT_node_host := 1
SYN_COUNT_node_periph := 3
SYN_COUNT_regs := 1

syn_flow = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/$(1)/config.mk \
  WORK_HOME=$(SYN_WORK) NUM_CORES=1

.PHONY: synth $(addprefix synth-,$(SYN_BLOCKS) $(SYN_OTHER_BLOCKS)) \
  $(addprefix size-,$(SYN_BLOCKS) $(SYN_OTHER_BLOCKS))

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@echo "synth: $(SYN_BLOCKS) on ASAP7 at the slow corner, $(SYN_JOBS) at a time"
	$(MAKE) -j $(SYN_JOBS) $(addprefix synth-,$(SYN_BLOCKS))
	@sh syn/assemble.sh $(SYN_WORK) $(foreach block,$(SYN_BLOCKS),$(block):$(SYN_COUNT_$(block)))
	$(MAKE) synth-bypass

$(addprefix synth-,$(SYN_BLOCKS) $(SYN_OTHER_BLOCKS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth-$*: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(SYN_WORK)/logs
	@echo "synth-$*: synthesis of $* on ASAP7"
	TMPDIR=/tmp $(call syn_flow,$*) synth > $(SYN_WORK)/logs/$*_synth.log 2>&1 || \
	  { tail -n 20 $(SYN_WORK)/logs/$*_synth.log; exit 1; }
	@echo "synth-$*: timing of $* at the slow corner"
	$(call syn_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=synth_timing run \
	  > $(SYN_WORK)/logs/$*_timing.log 2>&1 || { tail -n 20 $(SYN_WORK)/logs/$*_timing.log; exit 1; }
	@grep -E "Chip area|cells$$" $(SYN_WORK)/reports/asap7/wp_$*/base/synth_stat.txt | tail -n 2
	@grep -A 1 "worst setup slack" $(SYN_WORK)/logs/$*_timing.log
	@$(MAKE) --no-print-directory size-$*

# Time again after the stock repair_design and repair_timing, without placement
$(addprefix size-,$(SYN_BLOCKS) $(SYN_OTHER_BLOCKS)): size-%:
	@test -n "$(FLOW_HOME)" || { echo "size-$*: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@echo "size-$*: gate sizing and timing of $* without placement"
	$(call syn_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/size.tcl RUN_LOG_NAME_STEM=synth_sized run \
	  > $(SYN_WORK)/logs/$*_sized.log 2>&1 || { tail -n 20 $(SYN_WORK)/logs/$*_sized.log; exit 1; }
	@grep -A 1 "worst setup slack" $(SYN_WORK)/logs/$*_sized.log

# Node pitch of the 3x3 layout mesh: a router and the largest node at the core utilization
SYN_NODE_BLOCKS := node_compute node_hbm node_host node_periph
SYN_UTILIZATION := 0.50
SYN_LINK_LAYER := M6

syn_area = $$(awk '/Chip area for (top )?module/ { value = $$NF } END { print value }' \
  $(SYN_WORK)/reports/asap7/wp_$(1)/base/synth_stat.txt)

.PHONY: synth-bypass
synth-bypass:
	@echo "synth-bypass: four-link traversal and setup paths of a row of routers"
	@router_area=$(call syn_area,router); \
	node_area=0; \
	for block in $(SYN_NODE_BLOCKS); do \
	  if [ ! -f $(SYN_WORK)/reports/asap7/wp_$$block/base/synth_stat.txt ]; then \
	    echo "synth-bypass: no result for $$block, pitch taken without it"; continue; \
	  fi; \
	  area=$(call syn_area,$$block); \
	  node_area=$$(echo "$$area $$node_area" | awk '{ print ($$1 > $$2) ? $$1 : $$2 }'); \
	done; \
	pitch=$$(echo "$$router_area $$node_area" | awk '{ printf "%.1f", sqrt(($$1 + $$2) / $(SYN_UTILIZATION)) }'); \
	echo "synth-bypass: router $$router_area um2, largest node $$node_area um2, pitch $$pitch um"; \
	NODE_PITCH=$$pitch LINK_LAYER=$(SYN_LINK_LAYER) $(call syn_flow,router) \
	  RUN_SCRIPT=$(CURDIR)/syn/bypass.tcl RUN_LOG_NAME_STEM=synth_bypass run \
	  > $(SYN_WORK)/logs/router_bypass.log 2>&1 || { tail -n 20 $(SYN_WORK)/logs/router_bypass.log; exit 1; }
	@grep "^bypass:" $(SYN_WORK)/logs/router_bypass.log

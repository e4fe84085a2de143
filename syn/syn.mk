# Router block synthesis and floorplan timing on ASAP7 (outside CI)

SYN_ROUTER_WORK := $(CURDIR)/build/syn/router

.PHONY: synth-router
synth-router:
	@test -n "$(FLOW_HOME)" || { echo "synth-router: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(SYN_ROUTER_WORK)
	@echo "synth-router: synthesis and floorplan of wp_router, ASAP7 slow corner, 2,222 ps"
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/router/config.mk \
	  WORK_HOME=$(SYN_ROUTER_WORK) floorplan
	@grep -E " cells$$" $(SYN_ROUTER_WORK)/reports/asap7/wp_router/base/synth_stat.txt | head -n 1
	@grep -A 2 -E "report_(tns|wns|worst_slack)" \
	  $(SYN_ROUTER_WORK)/reports/asap7/wp_router/base/2_floorplan_final.rpt

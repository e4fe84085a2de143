# Node equivalence proofs

EQY ?= eqy
NODE_KIND ?= KIND_NONE
EQY_DIR = $(BUILD_DIR)/eqy/$(NODE_KIND)
EQY_PARAMS = NODE_KIND=wp_pkg::$(NODE_KIND) $(filter HAS_%,$(TOP_PARAMS))
EQY_READ = read_slang -f $(RTL_F) --top wp_node $(addprefix -G ,$(EQY_PARAMS)); prep -top wp_node

.PHONY: equiv-node equiv-node-one

# Prove one node kind equivalent on every shipped build. MUTANT_GOLD names the unmutated
# repository, and scripts/mutants.sh sets it for the copy under test.
equiv-node:
	@if [ -z "$(MUTANT_GOLD)" ]; then echo "equiv-node: MUTANT_GOLD does not name the unmutated repository"; exit 1; fi
	@for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory equiv-node-one BUILD=$$build || exit 1; \
	done
	@echo "EQUIVALENT wp_node $(NODE_KIND) on builds $(BUILDS)"

equiv-node-one:
	@rm -rf $(EQY_DIR)
	@mkdir -p $(EQY_DIR)
	@echo "equiv-node: reading the unmutated wp_node ($(NODE_KIND), $(BUILD) build)"
	cd $(MUTANT_GOLD) && $(YOSYS) -q -l $(abspath $(EQY_DIR))/gold.log \
	  -p "$(EQY_READ); write_rtlil $(abspath $(EQY_DIR))/gold.il"
	@echo "equiv-node: reading this tree's wp_node ($(NODE_KIND), $(BUILD) build)"
	$(YOSYS) -q -l $(EQY_DIR)/gate.log -p "$(EQY_READ); write_rtlil $(EQY_DIR)/gate.il"
	@echo "equiv-node: running eqy ($(BUILD) build)"
	cd $(EQY_DIR) && $(EQY) -f -j 2 -d run $(CURDIR)/dv/eqy/wp_node.eqy > eqy.log 2>&1 \
	  || { tail -n 20 $(abspath $(EQY_DIR))/eqy.log; echo "equiv-node: wp_node $(NODE_KIND) differs on the $(BUILD) build"; exit 1; }
	@grep -q 'DONE (PASS' $(EQY_DIR)/eqy.log \
	  || { echo "equiv-node: eqy reported no pass on the $(BUILD) build"; exit 1; }
	@echo "equiv-node: $(BUILD) build equivalent"

# Router unit equivalence proofs. eqy cannot partition the whole router in useful time, so one
# unit is proved at a time, the allocator and its arbiters unless ROUTER_UNIT names another.
ROUTER_UNIT ?= wp_router_alloc
ROUTER_EQY_DIR = $(BUILD_DIR)/eqy/$(ROUTER_UNIT)
ROUTER_EQY_READ = read_slang -f $(RTL_F) --top $(ROUTER_UNIT) \
  $(addprefix -G ,$(filter HOP_LIMIT=%,$(TOP_PARAMS))); prep -top $(ROUTER_UNIT)

.PHONY: equiv-router equiv-router-one

equiv-router:
	@if [ -z "$(MUTANT_GOLD)" ]; then echo "equiv-router: MUTANT_GOLD does not name the unchanged repository"; exit 1; fi
	@for build in $(BUILDS); do \
	  $(MAKE) --no-print-directory equiv-router-one BUILD=$$build || exit 1; \
	done
	@echo "EQUIVALENT $(ROUTER_UNIT) on builds $(BUILDS)"

equiv-router-one:
	@rm -rf $(ROUTER_EQY_DIR)
	@mkdir -p $(ROUTER_EQY_DIR)
	@echo "equiv-router: reading the unchanged $(ROUTER_UNIT) ($(BUILD) build)"
	cd $(MUTANT_GOLD) && $(YOSYS) -q -l $(abspath $(ROUTER_EQY_DIR))/gold.log \
	  -p "$(ROUTER_EQY_READ); write_rtlil $(abspath $(ROUTER_EQY_DIR))/gold.il"
	@echo "equiv-router: reading this tree's $(ROUTER_UNIT) ($(BUILD) build)"
	$(YOSYS) -q -l $(ROUTER_EQY_DIR)/gate.log -p "$(ROUTER_EQY_READ); write_rtlil $(ROUTER_EQY_DIR)/gate.il"
	@echo "equiv-router: running eqy ($(BUILD) build)"
	cd $(ROUTER_EQY_DIR) && $(EQY) -f -j 2 -d run $(CURDIR)/dv/eqy/wp_router.eqy > eqy.log 2>&1 \
	  || { tail -n 20 $(abspath $(ROUTER_EQY_DIR))/eqy.log; echo "equiv-router: $(ROUTER_UNIT) differs on the $(BUILD) build"; exit 1; }
	@grep -q 'DONE (PASS' $(ROUTER_EQY_DIR)/eqy.log \
	  || { echo "equiv-router: eqy reported no pass on the $(BUILD) build"; exit 1; }
	@echo "equiv-router: $(BUILD) build equivalent"

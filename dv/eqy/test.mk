# Equivalence proofs of a mutant copy against the unchanged repository

EQY ?= eqy

# A node of one kind, or one router unit, because eqy cannot partition the whole router in
# useful time. The allocator and its arbiters are proved unless ROUTER_UNIT names another.
NODE_KIND ?= KIND_NONE
ROUTER_UNIT ?= wp_router_alloc
EQUIV_TOP_node = wp_node
EQUIV_TOP_router = $(ROUTER_UNIT)
EQUIV_NAME_node = wp_node $(NODE_KIND)
EQUIV_NAME_router = $(ROUTER_UNIT)
EQUIV_PARAMS_node = NODE_KIND=wp_pkg::$(NODE_KIND) $(filter HAS_%,$(TOP_PARAMS))
EQUIV_PARAMS_router = $(filter HOP_LIMIT=%,$(TOP_PARAMS))
equiv_dir = $(BUILD_DIR)/eqy/$(lastword $(EQUIV_NAME_$(1)))
equiv_read = read_slang -f $(RTL_F) --top $(EQUIV_TOP_$(1)) $(addprefix -G ,$(EQUIV_PARAMS_$(1))); \
  prep -top $(EQUIV_TOP_$(1))

.PHONY: equiv-node equiv-router equiv-one-node equiv-one-router

# Prove the unit equivalent on every shipped build. MUTANT_GOLD names the unchanged repository,
# and scripts/mutants.sh sets it for the copy under test.
equiv-node equiv-router: equiv-%:
	@if [ -z "$(MUTANT_GOLD)" ]; then echo "$@: MUTANT_GOLD does not name the unchanged repository"; exit 1; fi
	@for build in $(BUILDS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory equiv-one-$* BUILD=$$build || exit 1; \
	  echo "equiv-$*: $$build build took $$(( $$(date +%s) - start )) s"; \
	done
	@echo "EQUIVALENT $(EQUIV_NAME_$*) on builds $(BUILDS)"

# Read both designs into RTLIL
equiv-read-%:
	@rm -rf $(call equiv_dir,$*)
	@mkdir -p $(call equiv_dir,$*)
	@echo "equiv-$*: reading the unchanged $(EQUIV_NAME_$*) ($(BUILD) build)"
	cd $(MUTANT_GOLD) && $(YOSYS) -q -l $(abspath $(call equiv_dir,$*))/gold.log \
	  -p "$(call equiv_read,$*); write_rtlil $(abspath $(call equiv_dir,$*))/gold.il"
	@echo "equiv-$*: reading this tree's $(EQUIV_NAME_$*) ($(BUILD) build)"
	$(YOSYS) -q -l $(call equiv_dir,$*)/gate.log -p "$(call equiv_read,$*); write_rtlil $(call equiv_dir,$*)/gate.il"

# Prove a node with the equivalence passes of Yosys in one process, because eqy splits a node
# into thousands of partitions with a solver process each, and its partitioning alone outruns
# the time limit of a mutant row.
equiv-one-node: equiv-read-node
	@echo "equiv-node: proving $(EQUIV_NAME_node) with equiv_simple and equiv_induct ($(BUILD) build)"
	cd $(call equiv_dir,node) && $(YOSYS) -q -l equiv.log -s $(CURDIR)/dv/eqy/wp_node.ys > /dev/null 2>&1 \
	  || { grep -m 20 'Unproven' $(abspath $(call equiv_dir,node))/equiv.log; tail -n 5 $(abspath $(call equiv_dir,node))/equiv.log; \
	       echo "equiv-node: $(EQUIV_NAME_node) not proved equivalent on the $(BUILD) build"; exit 1; }
	@grep -q 'Equivalence successfully proven' $(call equiv_dir,node)/equiv.log \
	  || { echo "equiv-node: Yosys reported no proof on the $(BUILD) build"; exit 1; }
	@echo "equiv-node: $(BUILD) build equivalent"

equiv-one-router: equiv-read-router
	@echo "equiv-router: running eqy ($(BUILD) build)"
	cd $(call equiv_dir,router) && $(EQY) -f -j 2 -d run $(CURDIR)/dv/eqy/wp_router.eqy > eqy.log 2>&1 \
	  || { tail -n 20 $(abspath $(call equiv_dir,router))/eqy.log; echo "equiv-router: $(EQUIV_NAME_router) differs on the $(BUILD) build"; exit 1; }
	@grep -q 'DONE (PASS' $(call equiv_dir,router)/eqy.log \
	  || { echo "equiv-router: eqy reported no pass on the $(BUILD) build"; exit 1; }
	@echo "equiv-router: $(BUILD) build equivalent"

# Top-level harness: directed and random cases on the 2x2 build, target figures on the 6x6 build

HARNESS_SRCS := $(sort $(wildcard dv/harness/*.cpp)) $(COV_DUMP_CPP)
HARNESS_SVA := $(sort $(wildcard dv/sva/*.sv)) $(COV_DUMP_SV) $(COV_POINTS_NI_INIT) $(COV_POINTS)
# Router and node signals that the throughput probe reads
HARNESS_VLT := dv/harness/wp_probe.vlt
# The harness and the bound interface checkers learn the build from WP_ defines
HARNESS_DEFINES = $(foreach param,$(TOP_PARAMS),-CFLAGS -DWP_$(param)) \
  $(addprefix +define+WP_,$(filter HAS_CDC=%,$(TOP_PARAMS)))
# Limited unrolling and no inlining shrink the generated C++ to less than half, and the build time with it
# The long 6x6 figure runs need the evaluation code optimized, while the code that runs once
# (constructors, initial values) is compiled unoptimized. The files are grouped into four
# compiles, because every compile loads the 90 MB precompiled header of the 6x6 model. The count
# does not follow JOBS, so that a mutant build with one job reuses the cached groups of this tree.
HARNESS_VFLAGS := --unroll-count 4 --unroll-stmts 100 -fno-inline --output-groups 4
HARNESS_MAKE_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# The longest 2x2 case goes first, so it does not run alone at the end
HARNESS_CASES_2X2 := target_stall_no_fence target_stall_full_rate random_traffic decode_error_order \
  firewall_write_midburst firewall_write_wstall firewall_read_held exclusive_pairs \
  reset_noc_idle reset_noc_tiles_traffic reset_tile_initiator reset_tile_target reset_tile_edge target_fence \
  registers outstanding_limits regulator_modes regulator_reset regulator_same_id_order \
  drain_status fence_port_discard fence_periph_wide_traffic fence_limit_from_zero \
  fence_clear_race
HARNESS_CASES_6X6 := figure_hotspot figure_hotspot_no_escalation figure_hotspot_oversubscribed \
  figure_hotspot_near_port slow_target figure_uniform figure_aggressor figure_aggressor_regulated \
  same_id_reverse_hbm
# The minimum build has no regulators, so the cases that configure them do not apply. The
# stopped-target case runs 2^20 cycles on the fence counters of the target interface, which is
# the same logic in both builds, so it runs on the default build only.
ifeq ($(BUILD),min)
  HARNESS_CASES_6X6 := $(filter-out figure_hotspot% figure_aggressor_regulated,$(HARNESS_CASES_6X6))
  HARNESS_CASES_2X2 := $(filter-out target_stall_no_fence,$(HARNESS_CASES_2X2))
endif

# Wall-clock limit of one case. target_stall_no_fence needs about 540 s of processor time,
# and beside the 6x6 cases on two cores it ran past 900 s.
HARNESS_TIMEOUT ?= 3600

# Mesh sizes to build and run (HARNESS_SIZES=2x2 leaves out the 6x6 build and its cases). The
# figure targets apply to the default build, so the minimum build runs its 6x6 cases only
# through make test-top-6x6-min.
ifeq ($(BUILD),min)
  HARNESS_SIZES ?= 2x2
else
  HARNESS_SIZES ?= 2x2 6x6
endif
ifneq ($(filter-out 2x2 6x6,$(HARNESS_SIZES)),)
  $(error HARNESS_SIZES takes 2x2 and 6x6, not $(filter-out 2x2 6x6,$(HARNESS_SIZES)))
endif
ifeq ($(strip $(HARNESS_SIZES)),)
  $(error HARNESS_SIZES names no mesh size)
endif
HARNESS_RUN_2X2 := $(if $(filter 2x2,$(HARNESS_SIZES)),$(HARNESS_CASES_2X2))
HARNESS_RUN_6X6 := $(if $(filter 6x6,$(HARNESS_SIZES)),$(HARNESS_CASES_6X6))

TEST_TARGETS += test-top
.PHONY: test-top test-top-6x6-min harness FORCE_HARNESS

# Verilate one mesh size, then compile it: $(1) folder, $(2) MESH_X, $(3) MESH_Y, $(4) Verilator
# options and sources. The compile runs after Verilator has exited, because Verilator would hold
# its 2 to 3 GB of the 6x6 model through the whole compile.
define harness_rule
$(BUILD_DIR)/harness/$(1)/wp_harness: FORCE_HARNESS
	@mkdir -p $(BUILD_DIR)/harness/$(1)
	@echo "harness: building the $(1) mesh ($(BUILD) build)"
	$(VERILATOR) $(4) $(HARNESS_VFLAGS) --cc --exe --top-module wp_noc \
	  -GMESH_X=$(2) -GMESH_Y=$(3) $(addprefix -G,$(TOP_PARAMS)) \
	  -CFLAGS -DWP_MESH_X=$(2) -CFLAGS -DWP_MESH_Y=$(3) $(HARNESS_DEFINES) \
	  -CFLAGS -I$(CURDIR)/dv/harness --Mdir $(BUILD_DIR)/harness/$(1) -o wp_harness \
	  > $(BUILD_DIR)/harness/$(1)/build.log 2>&1 \
	  || { tail -n 30 $(BUILD_DIR)/harness/$(1)/build.log; exit 1; }
	@echo "harness: compiling the $(1) mesh ($(BUILD) build)"
	$(MAKE) --no-print-directory -C $(BUILD_DIR)/harness/$(1) -f Vwp_noc.mk -j$(JOBS) $(HARNESS_MAKE_OPT) \
	  >> $(BUILD_DIR)/harness/$(1)/build.log 2>&1 || { tail -n 30 $(BUILD_DIR)/harness/$(1)/build.log; exit 1; }
endef
HARNESS_INPUTS := $(VERILATOR_TB_FLAGS) $(HARNESS_VLT) -f $(RTL_F) $(HARNESS_SVA) $(abspath $(HARNESS_SRCS))
$(eval $(call harness_rule,2x2,2,2,$(HARNESS_INPUTS)))
$(eval $(call harness_rule,6x6,6,6,$(call cov_off_6x6,$(HARNESS_INPUTS))))

# The 6x6 cases of the minimum build
test-top-6x6-min:
	@$(MAKE) --no-print-directory test-top BUILD=min HARNESS_SIZES=6x6

# The binary the README runs is the default 6x6 build
harness:
	@$(MAKE) --no-print-directory BUILD=default build/default/harness/6x6/wp_harness
	@cp build/default/harness/6x6/wp_harness build/wp_harness
	@echo "harness: build/wp_harness ready"

# Run cases in parallel, the longest 2x2 case and the 6x6 ones first, then print the verdicts in order
test-top: $(foreach size,$(HARNESS_SIZES),$(BUILD_DIR)/harness/$(size)/wp_harness)
	@if [ "$(BUILD)" = default ] && [ -n "$(HARNESS_RUN_6X6)" ]; then \
	  cp $(BUILD_DIR)/harness/6x6/wp_harness build/wp_harness; fi
	@rm -f $(BUILD_DIR)/harness/*.result
	@echo "test-top: $(words $(HARNESS_RUN_2X2)) cases on 2x2, $(words $(HARNESS_RUN_6X6)) on 6x6, seed $(SEED)"
	@( for c in $(firstword $(HARNESS_RUN_2X2)); do echo "2x2 $$c"; done; \
	   for c in $(HARNESS_RUN_6X6); do echo "6x6 $$c"; done; \
	   for c in $(wordlist 2,$(words $(HARNESS_RUN_2X2)),$(HARNESS_RUN_2X2)); do echo "2x2 $$c"; done ) | \
	  xargs -P $(JOBS) -L 1 sh -c 'log=$(BUILD_DIR)/harness/$$1.log; \
	    echo "test-top: running $$1 on $$0"; \
	    timeout $(HARNESS_TIMEOUT) $(BUILD_DIR)/harness/$$0/wp_harness --test $$1 --seed $(SEED) $(SIM_ARGS) > $$log 2>&1; \
	    echo $$? > $(BUILD_DIR)/harness/$$1.result; echo "test-top: $$1 finished"'
	@status=0; \
	for c in $(HARNESS_RUN_2X2) $(HARNESS_RUN_6X6); do \
	  log=$(BUILD_DIR)/harness/$$c.log; \
	  grep '^FIGURE ' $$log || true; \
	  case " $(HARNESS_RUN_6X6) " in *" $$c "*) \
	    sed -n "s/.* \([0-9.]*\) s wall time$$/test-top: $$c took \1 s on 6x6/p" $$log;; esac; \
	  if [ "$$(cat $(BUILD_DIR)/harness/$$c.result 2>/dev/null)" = 0 ] && grep -q "^PASS $$c" $$log; then \
	    echo "PASS top_$$c"; \
	  else \
	    echo "FAIL top_$$c"; status=1; \
	    grep -m 5 -E '^(MISMATCH|%Error|%Warning)' $$log | sed 's/^/    /'; \
	  fi; \
	done; exit $$status

# Formal proofs of the router rules

SBY ?= sby
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
SEED ?= 1
SEED_ARGS ?= +verilator+rand+reset+2 +verilator+seed+$(SEED)
VERILATOR_TB_FLAGS ?= --assert --timing -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(JOBS) -O2 -CFLAGS -O1 -CFLAGS -std=c++17

# Keep the formal wrapper out of the coverage data, which make coverage reads from the tests only.
# Limited unrolling and no inlining halve the build of the wrapper, as they do for the mesh tests.
# Its evaluation code is compiled with -O1, unlike the unit testbenches, because the random run
# of the 1x4 row took 74 s of processor time unoptimized and 13 s at -O1, for 18 s more build.
FORMAL_TB_FLAGS = $(filter-out --coverage-line --coverage-user,$(VERILATOR_TB_FLAGS)) \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
FORMAL_SVA_VFLAGS := --unroll-count 4 --unroll-stmts 100 -fno-inline
# A random run takes about 90 s alone. The limit allows for two cores shared with the tests.
FORMAL_SVA_TIMEOUT ?= 900

FORMAL_BUILD ?= build/formal
FORMAL_SBY := formal/wp_formal_mesh.sby
# The sby file stops every task after 900 s to 5,400 s, this limit only catches a hung flow
FORMAL_TASK_TIMEOUT ?= 5520

# Sizes and hop limits: the simulation folder name and its parameters
FORMAL_CONFIGS := row1x4_hop1 row1x4_hop3 mesh2x2_hop1 mesh2x2_hop3
FORMAL_PARAMS_row1x4_hop1 := -GMESH_X=4 -GMESH_Y=1 -GHOP_LIMIT=1
FORMAL_PARAMS_row1x4_hop3 := -GMESH_X=4 -GMESH_Y=1 -GHOP_LIMIT=3
FORMAL_PARAMS_mesh2x2_hop1 := -GMESH_X=2 -GMESH_Y=2 -GHOP_LIMIT=1
FORMAL_PARAMS_mesh2x2_hop3 := -GMESH_X=2 -GMESH_Y=2 -GHOP_LIMIT=3

# Directed cases run on the build of one size and hop limit, as config:case
FORMAL_DIRECTED := row1x4_hop3:hol_pending_candidate

FORMAL_SOURCES := rtl/wp_pkg.sv rtl/common/wp_fifo.sv rtl/common/wp_rr_arbiter.sv \
  -f rtl/router/router.f formal/wp_formal_pkg.sv formal/wp_formal_router_checker.sv \
  formal/wp_formal_order_inv.sv formal/wp_formal_bind.sv formal/wp_formal_progress_inv.sv \
  formal/wp_formal_mesh.sv

# Proof tasks of the sby file, one per property group, size and hop limit
FORMAL_TASKS := $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/s/ .*//p}' $(FORMAL_SBY))

# Tasks of the per-landing run: the head-of-line bound on the 1x4 row (about 6 minutes of
# processor time) and no flit at a full buffer on the 2x2 mesh (about 4 minutes), both at hop
# limit 1 and both proved on the router as it stands. Both use bitwuzla, which solved their
# induction steps in about half the time of yices. The head-of-line proof on the 2x2 mesh runs in make
# formal only, because it has run past 25 minutes without a verdict.
FORMAL_CI_TASKS ?= hol_row1x4_hop1 buffer_mesh2x2_hop1
FORMAL_CI_JOBS ?= 2
FORMAL_CI_TIMEOUT ?= 2400

.PHONY: formal formal-sva formal-proofs formal-ci formal-ci-proofs formal-fifo
formal:
	@status=0; \
	$(MAKE) --no-print-directory -j$(words $(FORMAL_CONFIGS)) -f $(firstword $(MAKEFILE_LIST)) formal-sva || status=1; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-fifo || status=1; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-proofs || status=1; \
	exit $$status

# Concurrent forms in Verilator with random stimulus, then the directed cases of each build.
# Every size and hop limit is a make target of its own, so the builds take job slots like the
# tests, and the simulations run at the lower priority of the tests beside the proofs.
FORMAL_SVA_RUNS := $(addprefix formal-sva-,$(FORMAL_CONFIGS))
.PHONY: $(FORMAL_SVA_RUNS)

formal-sva: $(FORMAL_SVA_RUNS)
	@failed=0; \
	for config in $(FORMAL_CONFIGS); do \
	  name=formal_sva_$$config; folder=$(FORMAL_BUILD)/sva_$$config; \
	  if [ ! -x $$folder/tb_formal_mesh ]; then \
	    tail -n 20 $$folder/build.log; \
	    echo "formal-sva: $$config did not build"; echo "FAIL $$name"; failed=1; continue; \
	  fi; \
	  grep -vE '^(PASS|FAIL) ' $$folder/run.log | grep -v '^- ' | tail -n 20; \
	  if [ "$$(cat $$folder/run.status 2>/dev/null)" = 0 ] && grep -qx "PASS $$name" $$folder/run.log; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name"; failed=1; \
	  fi; \
	done; \
	for entry in $(filter $(addsuffix :%,$(FORMAL_CONFIGS)),$(FORMAL_DIRECTED)); do \
	  config=$${entry%%:*}; name=$${entry#*:}; folder=$(FORMAL_BUILD)/sva_$$config; \
	  if [ -f $$folder/$$name.log ]; then \
	    grep -vE '^(PASS|FAIL) ' $$folder/$$name.log | grep -v '^- ' | tail -n 20; \
	  else \
	    echo "formal-sva: $$name did not run on $$config"; \
	  fi; \
	  if [ "$$(cat $$folder/$$name.status 2>/dev/null)" = 0 ] && grep -qx "PASS $$name" $$folder/$$name.log; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name"; failed=1; \
	  fi; \
	done; \
	exit $$failed

# Build one size and hop limit, then run its random case and its directed cases. The verdicts
# are printed by formal-sva, so a failure here still lets the other builds finish.
$(FORMAL_SVA_RUNS): formal-sva-%:
	@mkdir -p $(FORMAL_BUILD)/sva_$*
	@rm -f $(FORMAL_BUILD)/sva_$*/tb_formal_mesh $(FORMAL_BUILD)/sva_$*/*.log $(FORMAL_BUILD)/sva_$*/*.status
	@echo "formal-sva: building $*"
	@nice -n 10 $(VERILATOR) $(FORMAL_TB_FLAGS) $(FORMAL_SVA_VFLAGS) --binary --Mdir $(FORMAL_BUILD)/sva_$* \
	  -o tb_formal_mesh --top-module tb_formal_mesh $(FORMAL_PARAMS_$*) $(FORMAL_SOURCES) \
	  formal/tb_formal_mesh.sv >$(FORMAL_BUILD)/sva_$*/build.log 2>&1 || true
	@echo "formal-sva: running $*"
	@folder=$(FORMAL_BUILD)/sva_$*; \
	[ -x $$folder/tb_formal_mesh ] || exit 0; \
	nice -n 10 timeout $(FORMAL_SVA_TIMEOUT) $$folder/tb_formal_mesh +case=formal_sva_$* $(SEED_ARGS) >$$folder/run.log 2>&1; \
	echo $$? >$$folder/run.status; \
	for name in $(patsubst $*:%,%,$(filter $*:%,$(FORMAL_DIRECTED))); do \
	  nice -n 10 timeout $(FORMAL_SVA_TIMEOUT) $$folder/tb_formal_mesh +case=$$name $(SEED_ARGS) >$$folder/$$name.log 2>&1; \
	  echo $$? >$$folder/$$name.status; \
	done
	@echo "formal-sva: $* finished"

# Run the SymbiYosys tasks of $(1), $(2) at a time with a limit of $(3) s, and print one
# verdict line each. The tasks come from $(4), or from the router proofs where it is empty.
# Every task gets its own work folder, because sby -f with a shared prefix deletes the
# status database that the tasks still running write to.
define formal_run_tasks
	@mkdir -p $(FORMAL_BUILD)
	@echo "$@: running $(words $(1)) tasks, $(2) at a time"
	@printf '%s\n' $(1) | xargs -P $(2) -I{} sh -c \
	  'rm -rf $(FORMAL_BUILD)/proof_{}; cd formal && timeout $(3) $(SBY) -f -d ../$(FORMAL_BUILD)/proof_{} \
	    $(notdir $(or $(4),$(FORMAL_SBY))) {} >../$(FORMAL_BUILD)/{}.log 2>&1; echo "$@: {} finished"'
	@failed=0; \
	for task in $(1); do \
	  status=$(FORMAL_BUILD)/proof_$$task/status; \
	  grep -E 'summary: (engine|Elapsed clock|successful)' $(FORMAL_BUILD)/$$task.log | sed 's/^.*summary: /    /'; \
	  grep -E 'Checking assertions in step' $(FORMAL_BUILD)/$$task.log | tail -n 1 | sed 's/^.*Checking/    last step started: checking/'; \
	  grep -E 'engine_[0-9]+: [0-9]+ \+ :' $(FORMAL_BUILD)/$$task.log | tail -n 1 | \
	    sed 's/^.*engine_[0-9]*: \([0-9]*\) + :.*/    last bmc3 frame passed: \1/'; \
	  if [ -f $$status ] && grep -q '^PASS' $$status; then \
	    echo "PASS formal_$$task"; \
	  else \
	    echo "FAIL formal_$$task"; failed=1; \
	  fi; \
	done; \
	exit $$failed
endef

# SymbiYosys tasks in parallel, one verdict line each
formal-proofs:
	$(call formal_run_tasks,$(FORMAL_TASKS),$(JOBS),$(FORMAL_TASK_TIMEOUT))

# Per-landing subset: the simulations and the proofs that finish within the CI budget, side
# by side when make runs parallel jobs
formal-ci: formal-sva formal-ci-proofs

formal-ci-proofs:
	$(call formal_run_tasks,$(FORMAL_CI_TASKS),$(FORMAL_CI_JOBS),$(FORMAL_CI_TIMEOUT))

# Registered-head FIFO proofs, in make formal only. The forms that wp_fifo_head replaced are
# taken from the last commit that holds all three, with their modules renamed, so that they
# elaborate beside the FIFOs of this tree. The per-landing run leaves them out, because a
# shallow clone has no such commit. All tasks together take under a minute.
FIFO_SBY := formal/wp_fifo_head_miter.sby
FIFO_TASKS := $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/s/ .*//p}' $(FIFO_SBY))
FIFO_GOLD := build/formal/fifo_gold
FIFO_GOLD_REV ?= d849d6b1c18663d8601546dcbbd8d41158756d6b
FIFO_JOBS ?= 2
FIFO_TIMEOUT ?= 600

formal-fifo:
	@rm -rf $(FIFO_GOLD)
	@mkdir -p $(FIFO_GOLD)
	@echo "formal-fifo: reading the replaced FIFO forms at $(FIFO_GOLD_REV)"
	@for name in wp_fifo wp_fifo_head wp_head_fifo; do \
	  git show $(FIFO_GOLD_REV):rtl/common/$$name.sv >$(FIFO_GOLD)/$$name.sv \
	    || { echo "formal-fifo: $$name is not in the history of this clone"; echo "FAIL formal_fifo_gold"; exit 1; }; \
	  sed -E 's/\<wp_(fifo|fifo_head|head_fifo)\>/gold_wp_\1/g' $(FIFO_GOLD)/$$name.sv >$(FIFO_GOLD)/gold_$$name.sv; \
	done
	$(call formal_run_tasks,$(FIFO_TASKS),$(FIFO_JOBS),$(FIFO_TIMEOUT),$(FIFO_SBY))

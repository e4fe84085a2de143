# Murphi models of the bypass protocol and the reorder buffer
#
# Needs the Debian package rumur (apt-get update && apt-get install rumur).
# Runs outside CI. Every run must finish inside five minutes.

RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16
MODEL_BUILD ?= build/model
MODEL_TIMEOUT := 300
MODEL_RUNS := model-bypass model-bypass-three-slots model-bypass-row-of-five model-bypass-reset \
  model-bypass-qualify-at-setup model-reorder \
  model-reorder-tile-reset model-reorder-two-entries

# Generate, compile and check one run: name, source, rumur options, sed edits
define model_check
mkdir -p $(MODEL_BUILD); \
command -v $(RUMUR) >/dev/null || { echo "FAIL model $(1) (rumur not found, apt-get install rumur)"; exit 1; }; \
echo "model: generating $(1) from model/$(2).m"; \
sed $(4) model/$(2).m >$(MODEL_BUILD)/$(1).m; \
$(RUMUR) $(3) --output $(MODEL_BUILD)/$(1).c $(MODEL_BUILD)/$(1).m >$(MODEL_BUILD)/$(1).gen.log 2>&1 \
  && $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread >>$(MODEL_BUILD)/$(1).gen.log 2>&1 \
  || { tail -n 20 $(MODEL_BUILD)/$(1).gen.log; echo "FAIL model $(1) (build)"; exit 1; }; \
echo "model: checking $(1)"; \
start=$$(date +%s); \
timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$(1) >$(MODEL_BUILD)/$(1).log 2>&1; \
status=$$?; \
grep -E 'cover "|^\s+[0-9]+ states,' $(MODEL_BUILD)/$(1).log; \
if [ $$status -eq 0 ] && grep -q 'No error found' $(MODEL_BUILD)/$(1).log; then \
  echo "PASS model $(1) ($$(( $$(date +%s) - start )) s)"; \
else \
  grep -E -A 2 'error trace for the error|violated' $(MODEL_BUILD)/$(1).log | head -n 6; \
  echo "FAIL model $(1) (status $$status, log in $(MODEL_BUILD)/$(1).log)"; exit 1; \
fi
endef

.PHONY: model $(MODEL_RUNS) model-bypass-previous
model:
	@$(MAKE) --no-print-directory -k $(MODEL_RUNS) && echo "PASS model" || { echo "FAIL model"; exit 1; }

# One thread, so that the five-minute limit holds on one core. Stuttering is
# allowed because a drained row repeats its own state, and liveness covers a
# row that stops moving
BYPASS_OPTIONS := --threads 1 --deadlock-detection stuck

model-bypass:
	@$(call model_check,bypass,bypass,$(BYPASS_OPTIONS),-e '')

# Three slots per VC, two of them credits
model-bypass-three-slots:
	@$(call model_check,bypass_three_slots,bypass,$(BYPASS_OPTIONS),-e 's/^  DEPTH: 2;/  DEPTH: 3;/' \
	  -e '/cover "cut short onto the last free slot"/d')

# Five routers and a hop limit of four, so a link can go unused after an early token return
model-bypass-row-of-five:
	@$(call model_check,bypass_row_of_five,bypass,$(BYPASS_OPTIONS),-e 's/^  ROUTERS: 4;/  ROUTERS: 5;/' \
	  -e 's/^  HOP_LIMIT: 3;/  HOP_LIMIT: 4;/' -e 's/^  PACKETS: 3;/  PACKETS: 2;/' \
	  -e 's/cover "[^"]*" [^;]*;//g')

# One reset of the whole network between any two cycles, with two packets of three flits in all,
# because the full size ran past five minutes
model-bypass-reset:
	@$(call model_check,bypass_reset,bypass,$(BYPASS_OPTIONS),-e 's/^  RESETS: 0;/  RESETS: 1;/' \
	  -e 's/^  PACKETS: 3;/  PACKETS: 2;/' -e 's/^  FLITS: 4;/  FLITS: 3;/' -e 's/cover "[^"]*" [^;]*;//g')

# The router as built, which qualifies its candidates in the setup cycle on counters that
# already hold the returns of that cycle
model-bypass-qualify-at-setup:
	@$(call model_check,bypass_qualify_at_setup,bypass_previous,$(BYPASS_OPTIONS), \
	  -e 's/^  SETUP_FROM_FLOPS: true;/  SETUP_FROM_FLOPS: false;/' -e '/cover "request withheld/d' \
	  -e '/cover "withheld request/d' -e '/cover "request sent on a due/d' \
	  -e '/cover "aged winner sent with one hop/d' -e '/cover "straight-back token absorbed/d')

# The previous plan, which qualified in allocation and withheld a request that failed at setup.
# Kept for comparison and not part of make model.
model-bypass-previous:
	@$(call model_check,bypass_previous,bypass_previous,$(BYPASS_OPTIONS),-e '')

# One thread, so that the runs fit a shared machine. Deadlock is left to
# liveness, because a drained table has no enabled rule
REORDER_OPTIONS := --threads 1 --deadlock-detection off
REORDER_NO_ORPHAN := -e '/cover "orphan response discarded after reset"/d'
REORDER_NO_REUSE := -e '/cover "entry reused after a read completed"/d'

model-reorder:
	@$(call model_check,reorder,reorder,$(REORDER_OPTIONS),$(REORDER_NO_ORPHAN) $(REORDER_NO_REUSE))

# A reset that has not happened yet can always drain the table, so this run
# checks liveness only after it, and the runs without a reset cover the rest
model-reorder-tile-reset:
	@$(call model_check,reorder_tile_reset,reorder,$(REORDER_OPTIONS),-e 's/^  RESETS: 0;/  RESETS: 1;/' \
	  $(REORDER_NO_REUSE))

# Two entries, so the table fills and entries are reused, but slots never run out
REORDER_TWO_ENTRIES_EDITS := -e 's/^  ENTRIES: 3;/  ENTRIES: 2;/' \
  -e '/cover "walk takes the last free slot/,/walked > 0;$$/d' $(REORDER_NO_ORPHAN)

model-reorder-two-entries:
	@$(call model_check,reorder_two_entries,reorder,$(REORDER_OPTIONS),$(REORDER_TWO_ENTRIES_EDITS))

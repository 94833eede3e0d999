# Protocol models

MODEL_DIR     := build/model
MODEL_SRC     := formal/murphi
MODEL_NAMES   := lpc_bi_protocol lpc_home_pipe
MODEL_LIMIT   := 300
MODEL_THREADS := 2
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_CFLAGS  := -O2 -mcx16
MODEL_RUMUR   := --threads $(MODEL_THREADS) --colour off --deadlock-detection stuck \
                 --pack-state off --set-capacity 536870912

# Plan rules that the models must still refute: model, switch, value, expected error
MODEL_FAULTS := bi_dirty_read_release bi_victim_heads bi_victim_not_busy \
                pipe_dirty_read_release pipe_eviction_hazard pipe_p2_events

# The earlier victim rule needs about 530 s to show its starvation, past the
# limit, so run it alone with
#   make model-faults MODEL_FAULTS=bi_victim_idle MODEL_LIMIT=900

FAULT_bi_dirty_read_release_MODEL    := lpc_bi_protocol
FAULT_bi_dirty_read_release_SWITCH   := FIX_DIRTY_READ_RELEASE
FAULT_bi_dirty_read_release_VALUE    := false
FAULT_bi_dirty_read_release_ERROR    := read returned data that is not the latest in serial order

FAULT_bi_victim_heads_MODEL          := lpc_bi_protocol
FAULT_bi_victim_heads_SWITCH         := VICTIM_RULE
FAULT_bi_victim_heads_VALUE          := 1
FAULT_bi_victim_heads_ERROR          := read returned data that is not the latest in serial order
FAULT_bi_victim_heads_MAX_ERRORS     := 200

FAULT_bi_victim_not_busy_MODEL       := lpc_bi_protocol
FAULT_bi_victim_not_busy_SWITCH      := VICTIM_RULE
FAULT_bi_victim_not_busy_VALUE       := 0
FAULT_bi_victim_not_busy_ERROR       := second BI to one host and line

FAULT_bi_victim_idle_MODEL           := lpc_bi_protocol
FAULT_bi_victim_idle_SWITCH          := VICTIM_RULE
FAULT_bi_victim_idle_VALUE           := 2
FAULT_bi_victim_idle_ERROR           := parked entry waited past its bound

FAULT_pipe_dirty_read_release_MODEL  := lpc_home_pipe
FAULT_pipe_dirty_read_release_SWITCH := FIX_DIRTY_READ_RELEASE
FAULT_pipe_dirty_read_release_VALUE  := false
FAULT_pipe_dirty_read_release_ERROR  := read returned data that is not the latest in serial order

FAULT_pipe_eviction_hazard_MODEL     := lpc_home_pipe
FAULT_pipe_eviction_hazard_SWITCH    := FIX_EVICTION_HAZARD
FAULT_pipe_eviction_hazard_VALUE     := false
FAULT_pipe_eviction_hazard_ERROR     := second BI to one host and line

FAULT_pipe_p2_events_MODEL           := lpc_home_pipe
FAULT_pipe_p2_events_SWITCH          := P2_SEES_EVENTS
FAULT_pipe_p2_events_VALUE           := false
FAULT_pipe_p2_events_ERROR           := P2 links behind a freed or reused entry

.PHONY: model model-check model-faults model-force
.PRECIOUS: $(MODEL_DIR)/%.c $(MODEL_DIR)/%.bin $(MODEL_DIR)/plan_%.m $(MODEL_DIR)/plan_%.c
model-force:
model: model-check model-faults

$(MODEL_DIR):
	@mkdir -p $@

# Check each model
model-check: $(addprefix $(MODEL_DIR)/,$(addsuffix .pass,$(MODEL_NAMES)))

$(MODEL_DIR)/%.c: $(MODEL_SRC)/%.m | $(MODEL_DIR)
	@echo "model: generating $*"
	$(RUMUR) $(MODEL_RUMUR) --scalarset-schedules off --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_DIR)/%.pass: $(MODEL_DIR)/%.bin model-force
	@rm -f $@
	@echo "model: checking $* (limit $(MODEL_LIMIT) s)"
	@start=$$(date +%s); status=0; \
	timeout $(MODEL_LIMIT) $< > $(MODEL_DIR)/$*.log 2>&1 || status=$$?; \
	took=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 124 ]; then \
	  echo "model: $* FAILED, time-out after $(MODEL_LIMIT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_DIR)/$*.log; then \
	  echo "model: $* FAILED (exit $$status), trace in $(MODEL_DIR)/$*.log"; \
	  grep -A2 "error trace for" $(MODEL_DIR)/$*.log; exit 1; fi; \
	summary=$$(grep -E "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired" $(MODEL_DIR)/$*.log); \
	if [ -z "$$summary" ]; then echo "model: $* FAILED, no state count in its log"; exit 1; fi; \
	echo "model: $* passed,$$summary wall $$took s" | tr -s ' \t' ' ' | tee $@

# Refute each plan rule
model-faults: $(addprefix $(MODEL_DIR)/plan_,$(addsuffix .found,$(MODEL_FAULTS)))

$(MODEL_DIR)/plan_%.m: $(addprefix $(MODEL_SRC)/,$(addsuffix .m,$(MODEL_NAMES))) | $(MODEL_DIR)
	@sed 's/^\(  $(FAULT_$*_SWITCH) *\): [^;]*;/\1: $(FAULT_$*_VALUE);/' \
	  $(MODEL_SRC)/$(FAULT_$*_MODEL).m > $@
	@grep -q "^  $(FAULT_$*_SWITCH) *: $(FAULT_$*_VALUE);" $@ || \
	  { echo "model: switch $(FAULT_$*_SWITCH) not found in $(FAULT_$*_MODEL)"; rm -f $@; exit 1; }

$(MODEL_DIR)/plan_%.c: $(MODEL_DIR)/plan_%.m
	@echo "model: generating $(FAULT_$*_MODEL) with $(FAULT_$*_SWITCH) = $(FAULT_$*_VALUE)"
	$(RUMUR) $(MODEL_RUMUR) --max-errors $(or $(FAULT_$*_MAX_ERRORS),1) --output $@ $<

$(MODEL_DIR)/plan_%.found: $(MODEL_DIR)/plan_%.bin model-force
	@rm -f $@
	@echo "model: expecting \"$(FAULT_$*_ERROR)\" with $(FAULT_$*_SWITCH) = $(FAULT_$*_VALUE)"
	@status=0; timeout $(MODEL_LIMIT) $< > $(MODEL_DIR)/plan_$*.log 2>&1 || status=$$?; \
	if [ $$status -eq 124 ]; then \
	  echo "model: plan_$* FAILED, time-out after $(MODEL_LIMIT) s"; exit 1; fi; \
	if ! grep -qF "$(FAULT_$*_ERROR)" $(MODEL_DIR)/plan_$*.log; then \
	  echo "model: plan_$* FAILED, the plan rule no longer shows its fault"; \
	  grep -A2 "error trace for" $(MODEL_DIR)/plan_$*.log; exit 1; fi; \
	echo "model: plan_$* reproduced, traces in $(MODEL_DIR)/plan_$*.log" | tee $@

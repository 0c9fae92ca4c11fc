MODEL_DIR ?= dv/protocol_model
MODEL_BUILD ?= build/model
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -std=c11 -O2 -mcx16
MODEL_LIMIT ?= 300
RUMUR ?= rumur

MODEL_NAMES := bdc_tag_messages bdc_tag_pipeline

# rule switched off, its value, and the error that the checker must report
MODEL_COUNTEREXAMPLES := \
  bdc_tag_messages:RX_QUEUES:0:deadlock \
  bdc_tag_messages:RX_QUEUES:1:deadlock \
  bdc_tag_messages:OLDER_OUTPUTS_IGNORED:0:older.cycle \
  bdc_tag_messages:STAGGERED_OPENING:0:no.break.during \
  bdc_tag_messages:DEADLINE_MARK:0:no.break.during \
  bdc_tag_messages:DEFERRED_ZERO:0:mixes.two.cycles \
  bdc_tag_messages:OPENING_AFTER_FORWARDING:0:no.break.during \
  bdc_tag_messages:DRAIN_BEFORE_COMPLETION:0:stale.copy.accepted \
  bdc_tag_pipeline:RETURN_INTERLOCK:0:no.longer.accepted \
  bdc_tag_pipeline:DEADLINE_INTERLOCK:0:no.longer.live

.PHONY: model model-counterexamples

# every run must end with no error inside the time limit
model:
	@mkdir -p $(MODEL_BUILD)
	@set -e; for name in $(MODEL_NAMES); do \
	  $(RUMUR) --quiet --deadlock-detection stuck \
	    --output $(MODEL_BUILD)/$$name.c $(MODEL_DIR)/$$name.m; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$$name $(MODEL_BUILD)/$$name.c -lpthread; \
	  start=$$(date +%s); status=0; \
	  timeout $(MODEL_LIMIT) $(MODEL_BUILD)/$$name > $(MODEL_BUILD)/$$name.log 2>&1 || status=$$?; \
	  end=$$(date +%s); \
	  grep -E 'states, .* rules fired' $(MODEL_BUILD)/$$name.log || true; \
	  echo "$$name: exit $$status after $$((end - start)) s"; \
	  if [ $$status -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$$name.log; then \
	    echo "$$name: FAIL, see $(MODEL_BUILD)/$$name.log"; exit 1; \
	  fi; \
	done

# each rule switched off on a copy of its model must bring back its counterexample
model-counterexamples:
	@mkdir -p $(MODEL_BUILD)/counterexamples
	@set -e; failed=0; for item in $(MODEL_COUNTEREXAMPLES); do \
	  name=$${item%%:*}; rest=$${item#*:}; rule=$${rest%%:*}; rest=$${rest#*:}; \
	  value=$${rest%%:*}; expect=$${rest#*:}; \
	  base=$(MODEL_BUILD)/counterexamples/$$name.$$rule.$$value; \
	  sed "s/^  $$rule: [0-9]*;/  $$rule: $$value;/" $(MODEL_DIR)/$$name.m > $$base.m; \
	  if cmp -s $$base.m $(MODEL_DIR)/$$name.m; then \
	    echo "$$name $$rule=$$value: FAIL, constant not found"; failed=1; continue; \
	  fi; \
	  $(RUMUR) --quiet --deadlock-detection stuck --output $$base.c $$base.m; \
	  $(MODEL_CC) $(MODEL_CFLAGS) -o $$base $$base.c -lpthread; \
	  status=0; timeout $(MODEL_LIMIT) $$base > $$base.log 2>&1 || status=$$?; \
	  if [ $$status -eq 1 ] && grep -A2 'error trace for the error' $$base.log | grep -Eq "$$expect"; then \
	    echo "$$name $$rule=$$value: counterexample found ($$expect)"; \
	  else \
	    echo "$$name $$rule=$$value: FAIL, exit $$status, see $$base.log"; failed=1; \
	  fi; \
	done; exit $$failed

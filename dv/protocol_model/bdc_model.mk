MODEL_DIR ?= dv/protocol_model
MODEL_BUILD ?= build/model
MODEL_JOBS ?= 4

export MODEL_DIR MODEL_BUILD

# model, constants changed on a copy of it, depth bound (0 for none)
# the full run leaves the arrival marks out, and the run with them is bounded
MODEL_RUNS := \
  bdc_tag_messages:MARKS=0:0 \
  bdc_tag_messages:-:40 \
  bdc_tag_pipeline:-:0 \
  bdc_tag_messages:SLOTS=2,COPIES=6:30

# model, constants changed on a copy of it, and the error the checker must report
MODEL_COUNTEREXAMPLES := \
  bdc_tag_messages:ARRIVAL_HOLD=0:no.break.during \
  bdc_tag_messages:RX_QUEUES=0,MARKS=0:deadlock \
  bdc_tag_messages:HEAL_ORDER=0,MARKS=0:deadlock \
  bdc_tag_messages:OLDER_OUTPUTS_IGNORED=0,MARKS=0:older.cycle \
  bdc_tag_messages:STAGGERED_OPENING=0,COPIES=8,MARKS=0:no.break.during \
  bdc_tag_messages:DEADLINE_MARK=0,MARKS=0:no.break.during \
  bdc_tag_messages:DEFERRED_ZERO=0,MARKS=0:mixes.two.cycles \
  bdc_tag_messages:OPENING_AFTER_FORWARDING=0,MARKS=0:no.break.during \
  bdc_tag_messages:DRAIN_BEFORE_COMPLETION=0,MARKS=0:stale.copy.accepted|deadlock \
  bdc_tag_messages:CYCLE_CHECK=0,SLOTS=2,COPIES=6,MARKS=0:stale.copy.accepted \
  bdc_tag_pipeline:RETURN_INTERLOCK=0:stale.record|no.longer.accepted|retired.twice \
  bdc_tag_pipeline:DEADLINE_INTERLOCK=0:no.longer|retired.twice

.PHONY: model model-counterexamples

# runs one after the other, so each has the whole machine and its time means something
model:
	@for item in $(MODEL_RUNS); do \
	  echo $$item | tr ':' ' ' | { read name changes bound; \
	    sh $(MODEL_DIR)/bdc_model_run.sh $$name $$changes $$bound pass; } || exit 1; \
	done

model-counterexamples:
	@echo '$(MODEL_COUNTEREXAMPLES)' | tr ' ' '\n' | tr ':' ' ' | \
	  xargs -P $(MODEL_JOBS) -L 1 sh -c 'sh $(MODEL_DIR)/bdc_model_run.sh $$0 $$1 0 $$2'

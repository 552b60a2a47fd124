MODEL_DIR ?= model
MODEL_BUILD ?= build/model
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_RUMUR_FLAGS ?= --deadlock-detection off --set-capacity 1000000000

# run name, source, edits to the source's constants
MODEL_RUNS := protocol-tracking protocol-victim protocol-frames protocol-frames-victim pipeline \
              pipeline-stuck pipeline-targets pipeline-replays pipeline-partial pipeline-ways \
              pipeline-evictions

protocol-tracking_SOURCE := protocol.m
protocol-tracking_EDIT := -e ''
protocol-victim_SOURCE := protocol.m
protocol-victim_EDIT := -e 's/^  VICTIM_FILLS : false;/  VICTIM_FILLS : true;/' \
                        -e 's/^  ATOMICS : true;/  ATOMICS : false;/' \
                        -e 's/^  REQUESTS : 4;/  REQUESTS : 3;/'
protocol-frames_SOURCE := protocol.m
protocol-frames_EDIT := -e 's/^  FRAMES : 1;/  FRAMES : 2;/' \
                        -e 's/^  REQUESTS : 4;/  REQUESTS : 3;/'
protocol-frames-victim_SOURCE := protocol.m
protocol-frames-victim_EDIT := -e 's/^  FRAMES : 1;/  FRAMES : 2;/' \
                               -e 's/^  VICTIM_FILLS : false;/  VICTIM_FILLS : true;/' \
                               -e 's/^  ATOMICS : true;/  ATOMICS : false;/' \
                               -e 's/^  REQUESTS : 4;/  REQUESTS : 3;/'

# covers that only the runs named after them reach
pipeline_CREDIT_COVERS := -e '/cover .*"store merged into a live job"/d'
pipeline_PARTIAL_COVERS := -e '/cover .*"store meets the miss of a resident line that another SM shares"/d' \
                           -e '/cover .*"store misses a resident line that another SM shares"/d' \
                           -e '/cover .*"store allocates on a resident line"/d'
pipeline_WAYS_COVERS := -e '/cover .*"store refused for the command in T4 alone"/d' \
                        -e '/cover .*"store admitted for an SM named by the command in T4"/d'
pipeline_EVICTION_COVERS := -e '/cover .*"store refused during an eviction.s turn"/d'

pipeline_SOURCE := pipeline.m
pipeline_EDIT := $(pipeline_CREDIT_COVERS) $(pipeline_PARTIAL_COVERS) $(pipeline_WAYS_COVERS) \
                 $(pipeline_EVICTION_COVERS)

# one SM's tokens stop being refilled, so only the progress of the other requests is checked
pipeline-stuck_SOURCE := pipeline.m
pipeline-stuck_EDIT := $(pipeline_EDIT) \
                       -e 's/^  STUCK : false;/  STUCK : true;/' \
                       -e '/^-- checked from every state/,/end));/d'

pipeline-targets_SOURCE := pipeline.m
pipeline-targets_EDIT := -e 's/^  ISSUE_CREDITS : 1;/  ISSUE_CREDITS : 2;/' \
                         -e 's/^  TARGETS : 2;/  TARGETS : 3;/' \
                         $(pipeline_PARTIAL_COVERS) $(pipeline_WAYS_COVERS) $(pipeline_EVICTION_COVERS)

# a third replay entry lets three requests be in flight at once
pipeline-replays_SOURCE := pipeline.m
pipeline-replays_EDIT := $(pipeline_EDIT) \
                         -e 's/^  REPLAYS : 2;/  REPLAYS : 3;/'

# the next three runs start with tracked lines and issue three requests in all
pipeline_THREE := -e 's/^  TOTAL_REQUESTS : SMS \* REQUESTS;/  TOTAL_REQUESTS : 3;/'

# line 0 lacks the store sector, so stores miss on a line that another SM tracks
pipeline-partial_SOURCE := pipeline.m
pipeline-partial_EDIT := $(pipeline_THREE) \
                         -e 's/^  START_LINES : 0;/  START_LINES : 1;/' \
                         -e 's/^  START_PARTIAL : false;/  START_PARTIAL : true;/' \
                         $(pipeline_CREDIT_COVERS) $(pipeline_WAYS_COVERS) $(pipeline_EVICTION_COVERS)

# two lines tracked in two ways with two tokens, so that two stores in a row can name one SM
pipeline-ways_SOURCE := pipeline.m
pipeline-ways_EDIT := $(pipeline_THREE) \
                      -e 's/^  WAYS : 1;/  WAYS : 2;/' \
                      -e 's/^  START_LINES : 0;/  START_LINES : 2;/' \
                      -e 's/^  START_SPENT : 0;/  START_SPENT : 1;/' \
                      -e 's/^  ISSUE_CREDITS : 1;/  ISSUE_CREDITS : 2;/' \
                      -e 's/^  BUDGET : 1;/  BUDGET : 2;/' \
                      -e 's/^  LINK_CREDITS : 1;/  LINK_CREDITS : 2;/' \
                      $(pipeline_PARTIAL_COVERS) $(pipeline_EVICTION_COVERS) \
                      -e '/cover .*"eviction invalidation sent under the lock"/d' \
                      -e '/cover .*"store meets a pending read of another SM and waits for the fill"/d' \
                      -e '/cover .*"store appended as a target"/d' \
                      -e '/cover .*"eviction merged into a live job"/d' \
                      -e '/cover .*"eviction job created"/d' \
                      -e '/cover .*"store performed after waiting for a fill"/d' \
                      -e '/cover .*"store performed as a target"/d' \
                      -e '/cover .*"request issued beside a waiting request of its SM"/d'

# line 0 tracked, and an eviction of another set for the same SM
pipeline-evictions_SOURCE := pipeline.m
pipeline-evictions_EDIT := $(pipeline_THREE) \
                           -e 's/^  START_LINES : 0;/  START_LINES : 1;/' \
                           -e 's/^  FOREIGN_EVICTIONS : 0;/  FOREIGN_EVICTIONS : 1;/' \
                           $(pipeline_CREDIT_COVERS) $(pipeline_PARTIAL_COVERS) $(pipeline_WAYS_COVERS)

# SM L1 pipeline: one line with every request kind, then two lines in one way
MODEL_RUNS += l1-pipeline l1-pipeline-evict

l1-pipeline_SOURCE := l1_pipeline.m
l1-pipeline_EDIT := -e '/cover .*"miss with its only way locked"/d'
l1-pipeline-evict_SOURCE := l1_pipeline.m
l1-pipeline-evict_EDIT := -e 's/^  LINES : 1;/  LINES : 2;/' \
                          -e 's/^  ATOMICS : true;/  ATOMICS : false;/' \
                          -e 's/^  SYSTEM_LOADS : true;/  SYSTEM_LOADS : false;/' \
                          -e 's/^  READ_ERRORS : true;/  READ_ERRORS : false;/'

define model_rules
$(MODEL_BUILD)/$(1).m: $(MODEL_DIR)/$($(1)_SOURCE) $(MODEL_DIR)/model.mk
	@mkdir -p $(MODEL_BUILD)
	sed $($(1)_EDIT) $$< > $$@

$(MODEL_BUILD)/$(1): $(MODEL_BUILD)/$(1).m
	$(RUMUR) $(MODEL_RUMUR_FLAGS) --output $$@.c $$<
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$@ $$@.c -lpthread

.PHONY: model-$(1)
model-$(1): $(MODEL_BUILD)/$(1)
	@status=0; timeout $(MODEL_TIMEOUT) $$< > $$<.log 2>&1 || status=$$$$?; \
	if [ $$$$status -eq 0 ] && grep -q 'No error found' $$<.log; then \
	  echo "model $(1): $$$$(grep -E 'states, .* rules fired' $$<.log | tr -s ' \t' ' ')"; \
	elif [ $$$$status -eq 124 ]; then \
	  echo "model $(1): did not finish within $(MODEL_TIMEOUT) s, see $$<.log"; exit 1; \
	else \
	  echo "model $(1): failed (exit $$$$status), see $$<.log"; exit 1; \
	fi
endef

$(foreach run,$(MODEL_RUNS),$(eval $(call model_rules,$(run))))

.PHONY: model
model: $(addprefix model-,$(MODEL_RUNS))

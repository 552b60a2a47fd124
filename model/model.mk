MODEL_DIR ?= model
MODEL_BUILD ?= build/model
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_RUMUR_FLAGS ?= --deadlock-detection off --set-capacity 1000000000

# run name, source, edits to the source's constants
MODEL_RUNS := protocol-tracking protocol-victim protocol-frames protocol-frames-victim pipeline \
              pipeline-stuck pipeline-targets pipeline-replays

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

# these covers need a second issue credit or a third target
pipeline_SOURCE := pipeline.m
pipeline_EDIT := -e '/cover .*"store merged into a live job"/d' \
                 -e '/cover .*"store job created beside a quarantined index"/d' \
                 -e '/cover .*"read target held"/d' \
                 -e '/cover .*"store target merged into a live job"/d'

# the blocked SM stays blocked, so only the progress of the other requests is checked
pipeline-stuck_SOURCE := pipeline.m
pipeline-stuck_EDIT := $(pipeline_EDIT) \
                       -e 's/^  STUCK : false;/  STUCK : true;/' \
                       -e '/^liveness "every request answered/,/end));/d'

# SMs are blocked only in the first two runs, to keep the larger ones within the time limit
pipeline_NO_BLOCKS := -e 's/^  BLOCKS : 1;/  BLOCKS : 0;/' \
                      -e '/cover .*"store waits for a blocked SM"/d' \
                      -e '/cover .*naming an SM blocked in this cycle/d' \
                      -e '/"store target creates a job naming a blocked SM"/d'

pipeline-targets_SOURCE := pipeline.m
pipeline-targets_EDIT := -e 's/^  ISSUE_CREDITS : 1;/  ISSUE_CREDITS : 2;/' \
                         -e 's/^  TARGETS : 2;/  TARGETS : 3;/' \
                         -e '/cover .*"store target waits for a credit"/d' \
                         $(pipeline_NO_BLOCKS)

# a third replay entry lets three requests be in flight at once
pipeline-replays_SOURCE := pipeline.m
pipeline-replays_EDIT := $(pipeline_EDIT) \
                         -e 's/^  REPLAYS : 2;/  REPLAYS : 3;/' \
                         $(pipeline_NO_BLOCKS)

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

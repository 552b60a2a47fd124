SBY ?= sby
YOSYS ?= yosys
FORMAL_JOBS ?= 4
FORMAL_ARGS ?=

.PHONY: formal

# FORMAL_ARGS may pick proofs, as in --only binv_send,ingress_replay
formal:
	python3 formal/run.py --out $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS) --sby $(SBY) --yosys $(YOSYS) $(FORMAL_ARGS)

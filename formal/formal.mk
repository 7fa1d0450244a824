# Formal proofs: make formal

TOP_DIR ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD_DIR ?= $(TOP_DIR)/build
FORMAL_DIR := $(TOP_DIR)/formal
FORMAL_BUILD := $(BUILD_DIR)/formal

# Proofs as unit-task pairs
FORMAL_PROOFS := mem_port-ids mem_port-responses mem_port-bound walk_sched-safety

# Invalidation and merged-miss proofs
FORMAL_PROOFS += l1_epoch-receipt l1_cam-clear l1_front-glue l1_front-merge
FORMAL_PROOFS += walk_cache-vs_nonleaf walk_cache-g_nonleaf walk_cache-g_leaf walk_inv-closed
FORMAL_PROOFS += tag_cache-clear tag_engine-clear l2_super-clear

# Shootdown controller, target acknowledgments and stale tag attributes
FORMAL_PROOFS += shootdown-channel shootdown-order shootdown-slice_ack shootdown-walk_ack shootdown-l1_ack tag_engine-stale

# Slice way array clear and receipt check
FORMAL_PROOFS += l2_way-receipt l2_way-after l2_way-clear

# Response and walk-bound proofs
FORMAL_PROOFS += resp-safety core_front-bound core_front-matched
FORMAL_PROOFS += slice-safety slice-merge slice-bound slice-dirty slice-link
FORMAL_PROOFS += walk_store-dirty

# Slice parked queue, and slice proofs with invalidations on
FORMAL_PROOFS += slice-park slice-merge_inv slice-link_inv slice-bound_inv
FORMAL_PROOFS += walk_sched-sv39 walk_sched-sv48 walk_sched-sv39x4 walk_sched-sv48x4

# Slice fill bound with stalled fill links and with the walk bound as walk time
FORMAL_PROOFS += slice-bound_stall slice-bound_walk2 slice-bound_walk15 slice-link_stall

# Slice parked queue with stalled fill links and long walks, and slice bounds with refused
# walk requests. Each slice-park task takes the retry wait from the slice-retry task of the
# same suffix.
FORMAL_PROOFS += slice-retry_walk2 slice-retry_walk15 slice-retry_refuse2 slice-retry_refuse15
FORMAL_PROOFS += slice-park_walk2 slice-park_walk15 slice-park_refuse2 slice-park_refuse15
FORMAL_PROOFS += slice-bound_refuse2 slice-bound_refuse15

# Walk progress by induction, both contexts walking
FORMAL_PROOFS += walk_bound-progress walk_bound-latency walk_bound-progress_inv walk_bound-latency_inv walk_bound-stall_inv
FORMAL_PROOFS += walk_bound-grant_inv

# Front-end bound with invalidations on and over the two-place fill link, and store walk
# results with invalidations on
FORMAL_PROOFS += core_front-bound_inv core_front-matched_inv core_front-link core_front-link_inv

# Front-end bound at the slice figures of stalled fill links and long walks
FORMAL_PROOFS += core_front-matched_walk2 core_front-matched_walk15 core_front-link_walk2
FORMAL_PROOFS += core_front-link_walk15
FORMAL_PROOFS += walk_store-dirty_inv

# Tag engine time to the result port, without and with invalidations, and pass-through
FORMAL_PROOFS += tag_engine-time tag_engine-time_mem15 tag_engine-time_inv tag_engine-time_inv15
FORMAL_PROOFS += tag_engine-time_hold12
FORMAL_PROOFS += tag_engine-passthrough

# Slice fill epoch rule that the front-end bound with invalidations on assumes
FORMAL_PROOFS += slice_epoch-fill slice_epoch-fill_stall

# Walk bounds and store walk results with stalled result and memory-request ports, also at the
# tag engine's refusal bound, and the refused walk request with two slices
FORMAL_PROOFS += walk_bound-progress_stall walk_bound-latency_stall walk_store-dirty_stall
FORMAL_PROOFS += walk_bound-progress_slices walk_bound-progress_stall_tag walk_bound-latency_stall_tag

# Walk bounds from acceptance with invalidations on, under the shootdown controller's hold
FORMAL_PROOFS += walk_bound-progress_hold walk_bound-latency_hold

# Walk bounds with stalled ports and invalidations on, counted from the last acknowledgment
FORMAL_PROOFS += walk_bound-progress_stall_inv walk_bound-latency_stall_inv
FORMAL_PROOFS += walk_bound-progress_stall_inv_tag walk_bound-latency_stall_inv_tag

# Open proofs, listed in doc/known_issues.rst. Each runs with the others and reports its
# result, but its failure does not fail the target, in the way of dv/known_failing.txt.
FORMAL_OPEN :=

# Start the longest proofs first, so that the last ones to finish are short. A name that is
# not in the list above is skipped.
FORMAL_LONGEST := walk_bound-latency_hold walk_bound-progress_hold slice-link_stall core_front-link_walk15 core_front-matched_walk15 \
  core_front-link_walk2 core_front-matched_walk2 slice-retry_refuse15 slice-retry_walk15 \
  slice-retry_refuse2 slice-retry_walk2 slice-link l2_way-clear slice-link_inv slice-bound_inv \
  slice-park slice-merge_inv walk_bound-stall_inv walk_bound-grant_inv walk_bound-progress_slices \
  walk_bound-progress_stall walk_bound-latency_stall walk_store-dirty_stall slice-dirty core_front-bound \
  core_front-matched slice-bound l1_front-merge slice-merge l2_super-clear walk_sched-safety \
  walk_bound-latency
FORMAL_ORDER := $(foreach proof,$(FORMAL_LONGEST),$(filter $(proof),$(FORMAL_PROOFS))) \
  $(filter-out $(FORMAL_LONGEST),$(FORMAL_PROOFS))

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-open-,$(FORMAL_OPEN))

formal: $(addprefix formal-open-,$(FORMAL_OPEN)) $(addprefix formal-,$(FORMAL_ORDER))
	@echo "formal: all $(words $(FORMAL_PROOFS)) proofs passed, $(words $(FORMAL_OPEN)) open"

# Run one proof into its log and print its summary. A short TMPDIR keeps the proof engine
# from stalling on its temporary files.
FORMAL_RUN = cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f -d $(FORMAL_BUILD)/$* \
  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) > $(FORMAL_BUILD)/$*.log 2>&1
FORMAL_SUMMARY = grep -E "summary: (Elapsed clock|engine_)|DONE" $(FORMAL_BUILD)/$*.log | \
  sed 's/^SBY [0-9:]* //'

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: $(subst -, task ,$*), log $(FORMAL_BUILD)/$*.log"
	@$(FORMAL_RUN) || { tail -n 20 $(FORMAL_BUILD)/$*.log; echo "FAIL formal $*"; exit 1; }
	@$(FORMAL_SUMMARY)
	@echo "PASS formal $*"

# Run an open proof and report it without failing
$(addprefix formal-open-,$(FORMAL_OPEN)): formal-open-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: open $(subst -, task ,$*), log $(FORMAL_BUILD)/$*.log"
	@if $(FORMAL_RUN); then \
	  echo "PASS formal $* (listed as open, take it off FORMAL_OPEN)"; \
	else \
	  $(FORMAL_SUMMARY); \
	  echo "OPEN formal $* (not proved, a known issue)"; \
	fi

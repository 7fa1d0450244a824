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

# Front-end bound at the slice figures of refused walk requests, of parked misses and of the
# walk side with the tag engine, at the stalled-link pop bound, and at the pop bound of every
# link with the slice's smallest fill bound for every miss
FORMAL_FRONT_FIGURES := core_front-matched_refuse2 core_front-matched_refuse15 \
  core_front-link_refuse2 core_front-link_refuse15 core_front-matched_park_refuse2 \
  core_front-matched_park_refuse15 core_front-link_park_refuse2 core_front-link_park_refuse15 \
  core_front-matched_inv_park_refuse15 core_front-link_inv_park_refuse15 \
  core_front-matched_tag2 core_front-matched_tag15 core_front-link_tag2 core_front-link_tag15 \
  core_front-matched_park_tag2 core_front-matched_park_tag15 core_front-link_park_tag2 \
  core_front-link_park_tag15 core_front-matched_any core_front-link_any
FORMAL_PROOFS += $(FORMAL_FRONT_FIGURES)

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

# Slice bounds at the walk time and refusals of the walk scheduler with the tag engine
FORMAL_PROOFS += slice-bound_tag2 slice-bound_tag15 slice-retry_tag2 slice-retry_tag15
FORMAL_PROOFS += slice-park_tag2 slice-park_tag15

# Slice pending pick at eight miss entries, and the memory port's refusal of a walk request
FORMAL_PROOFS += l2_miss-fair l2_miss-fair_pdr l2_miss-time l2_miss-time_refuse2
FORMAL_PROOFS += l2_miss-time_refuse15 mem_port-refusal mem_port-refusal_room mem_port-refusal_full
FORMAL_PROOFS += mem_port-refusal_ids

# Pop of every request link, parked or not, with fill links that never stall and with fill
# links that stall for up to six cycles under the walk scheduler's time
FORMAL_PROOFS += slice-link_any slice-link_any_walk2
# Held fills at one, two and four slices and at the default sixteen waiting entries, without and
# with invalidations
FORMAL_PROOFS += core_front-hold_s1 core_front-hold_s2 core_front-hold_s4 core_front-hold_s1_w16
FORMAL_PROOFS += core_front-hold_s4_w16
FORMAL_PROOFS += core_front-hold_inv_s1 core_front-hold_inv_s4 core_front-hold_inv_s4_w16

# Proofs run by name or with make formal-extra, outside make formal. Each repeats a proof of
# make formal at a smaller figure of the same environment (N = 2 rather than 15, or a walk side
# without the tag engine), which the larger figure covers with a looser bound, because a slice
# or walk side that meets the smaller figure also meets the larger one.
FORMAL_EXTRA := core_front-matched_refuse2 core_front-matched_refuse15 core_front-link_refuse2 \
  core_front-link_refuse15 core_front-matched_park_refuse2 core_front-matched_park_refuse15 \
  core_front-link_park_refuse2 core_front-link_park_refuse15 core_front-link_inv_park_refuse15 \
  core_front-matched_tag2 core_front-link_tag2 core_front-matched_park_tag2 \
  core_front-link_park_tag2 slice-bound_tag2 slice-retry_tag2 slice-park_tag2 slice-link_any_stall
FORMAL_PROOFS := $(filter-out $(FORMAL_EXTRA),$(FORMAL_PROOFS))

# Open proofs, listed in doc/known_issues.rst. Each runs with the others and reports its
# result, but its failure does not fail the target, in the way of dv/known_failing.txt.
FORMAL_OPEN :=

# Start the longest proofs first and the shortest last, so that the last ones to finish are
# short. Both lists are in the order of the CPU time that each proof took in the last full
# run. A proof in neither list, such as a new one, runs between them, and a name that is not
# in FORMAL_PROOFS is skipped.
FORMAL_LONGEST := slice-link_stall slice-retry_walk2 walk_bound-grant_inv slice-retry_walk15 \
  slice-retry_refuse15 slice-retry_refuse2 walk_bound-stall_inv core_front-matched_walk15 \
  core_front-link_walk15 core_front-matched_walk2 walk_bound-progress_stall_tag \
  walk_bound-latency_stall_tag core_front-link_walk2 walk_store-dirty_stall walk_bound-progress_slices \
  walk_bound-latency_stall walk_sched-safety walk_bound-progress_stall walk_store-dirty \
  walk_bound-progress core_front-matched_inv core_front-matched core_front-bound slice-park_refuse2 \
  core_front-bound_inv walk_bound-latency slice-park l2_way-clear slice-park_refuse15 slice-link_inv \
  core_front-link_inv slice-park_walk15 slice-bound_inv l1_front-merge slice-park_walk2 \
  slice-merge_inv slice_epoch-fill_stall slice_epoch-fill l1_cam-clear slice-dirty core_front-link \
  walk_bound-latency_inv walk_store-dirty_inv walk_sched-sv39x4 slice-bound_walk15 slice-bound \
  walk_bound-progress_inv slice-bound_walk2 slice-bound_stall walk_sched-sv48x4 walk_sched-sv48 \
  slice-bound_refuse15 walk_sched-sv39 slice-merge slice-bound_refuse2 slice-link slice-safety
FORMAL_LONGEST := walk_bound-latency_hold walk_bound-progress_hold slice-link_any_walk2 slice-retry_tag15 mem_port-refusal_ids \
  core_front-link_park_tag15 core_front-matched_park_tag15 core_front-link_tag15 core_front-matched_tag15 \
  slice-retry_tag2 mem_port-refusal_full $(FORMAL_LONGEST)
FORMAL_SHORTEST := l1_epoch-receipt l1_front-glue l2_way-after l2_way-receipt resp-safety \
  mem_port-bound tag_engine-stale shootdown-order shootdown-walk_ack mem_port-responses \
  walk_inv-closed mem_port-ids tag_engine-passthrough tag_engine-time_inv15 tag_engine-time_inv \
  l2_super-clear tag_engine-time_hold12 tag_engine-time tag_engine-time_mem15 walk_cache-g_leaf \
  tag_engine-clear walk_cache-vs_nonleaf walk_cache-g_nonleaf shootdown-channel tag_cache-clear \
  shootdown-slice_ack shootdown-l1_ack
FORMAL_ORDER := $(foreach proof,$(FORMAL_LONGEST),$(filter $(proof),$(FORMAL_PROOFS))) \
  $(filter-out $(FORMAL_LONGEST) $(FORMAL_SHORTEST),$(FORMAL_PROOFS)) \
  $(foreach proof,$(FORMAL_SHORTEST),$(filter $(proof),$(FORMAL_PROOFS)))

.PHONY: formal formal-extra $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_EXTRA))
.PHONY: $(addprefix formal-open-,$(FORMAL_OPEN))

formal: $(addprefix formal-open-,$(FORMAL_OPEN)) $(addprefix formal-,$(FORMAL_ORDER))
	@echo "formal: all $(words $(FORMAL_PROOFS)) proofs passed, $(words $(FORMAL_OPEN)) open"

formal-extra: $(addprefix formal-,$(FORMAL_EXTRA))
	@echo "formal: all $(words $(FORMAL_EXTRA)) proofs outside make formal passed"

# Run one proof into its log and print its summary. A short TMPDIR keeps the proof engine
# from stalling on its temporary files. FORMAL_NICE can lower the CPU priority of the proofs.
FORMAL_NICE ?=
FORMAL_RUN = cd $(FORMAL_DIR) && TMPDIR=/tmp $(FORMAL_NICE) sby -f -d $(FORMAL_BUILD)/$* \
  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) > $(FORMAL_BUILD)/$*.log 2>&1
FORMAL_SUMMARY = grep -E "summary: (Elapsed clock|engine_)|DONE" $(FORMAL_BUILD)/$*.log | \
  sed 's/^SBY [0-9:]* //'

$(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_EXTRA)): formal-%:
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

# TEST LIST
# Every test runs on the build given by BUILD. The tests in DV_RANDOM_START
# run a second time with the engine's flops starting from random values.
# A name ending in _early runs its test with memory answering in 1 to 30
# cycles.
DV_TESTS := \
  smoke read_write fetch_add random_mix tag_reuse eviction waiters \
  issue_distance one_line_eight_hosts one_host_spacing write_to_victim set_pressure hot_line \
  fill_error read_miss_error writeback_error \
  partial_write_poisoned writeback_error_write_queued read_errors_back_to_back persistent_write_errors \
  request_errors extent_revoke lock_table_full host_cap response_stall reset_traffic registers \
  read_after_return_slot flush_racing_fold flush_racing_eviction flush_writeback_retry_eviction \
  read_behind_eviction poison_rewrite_partial_write write_data_by_slot flush_write_data_by_slot \
  flush_retry_ahead_of_held_write read_errors_without_write_slot writes_failing_twice write_miss_error \
  eviction_issue_distance fp_fill_next_owner read_at_return_slot read_at_eviction_slot \
  unlocked_line_back_to_back hits_back_to_back \
  fetching_ops posted_ops issue_distance_fp flush ecc_single_bit ecc_double_bit \
  target_read_stream target_read_stream_spread \
  random_memory_errors random_memory_errors_early \
  random_mix_early tag_reuse_early waiters_early reset_traffic_early \
  fill_error_early read_miss_error_early writeback_error_early partial_write_poisoned_early \
  writeback_error_write_queued_early read_errors_back_to_back_early persistent_write_errors_early \
  write_miss_error_early writes_failing_twice_early poison_rewrite_partial_write_early write_data_by_slot_early \
  read_errors_without_write_slot_early \
  eviction_early write_to_victim_early set_pressure_early read_behind_eviction_early \
  eviction_issue_distance_early read_at_eviction_slot_early \
  flush_early flush_racing_fold_early flush_racing_eviction_early flush_writeback_retry_eviction_early \
  flush_write_data_by_slot_early \
  target_hit_latency target_hot_line target_stream target_accuracy posted_stream \
  plru_victims \
  plru_locked_handoff \
  flush_behind_lock_hold \
  crossed_lock_holds \
  poison_holds_fill_request_buffer \
  containment_meets_flush \
  extent_update_behind_held \
  response_stall_reserve_flush \
  progress_storm \
  poison_rewrite_keeps_line \
  poison_rewrite_keeps_line_early \
  containment_meets_flush_early \
  hot_fp_line \
  target_mixed_issue \
  target_d0_issue \
  reserved_write_slots \
  reserve_with_held_entries \
  line_states \
  flush_stray_b \
  fp_result_classes \
  fp_results_directed \
  fill_error_many_waiters \
  cas_during_fold \
  reduction_to_victim \
  fold_triggers \
  request_poison_bits \
  dirty_without_change \
  flush_decode_error \
  two_flushes_one_line \
  register_races \
  apb_during_clear \
  fp_minmax_stored_operand \
  flush_writeback_redirty \
  flush_writeback_victim \
  flush_writeback_redirty_other \
  flush_reissue_victim \
  flush_after_failed_eviction \
  eviction_counter \
  fflags_race \
  flush_walk_order \
  extent_write_waits \
  flush_behind_flush \
  err_log_reset \
  memory_error_log \
  apb_access_rules \
  trace_fields \
  fill_error_write_waiters \
  poison_rewrite_retry \
  error_bursts \
  flush_range_edges \
  flush_waits_posted_elsewhere \
  flush_rewrite_between_walks \
  payload_layouts \
  set_hold_counter \
  two_flushes_one_line_early \
  poison_rewrite_retry_early \
  fill_error_write_waiters_early \
  flush_writeback_redirty_early \
  flush_failure_before_wait \
  flush_failure_refilled_entry \
  flush_failure_other_host \
  flush_failure_reported_once \
  flush_failure_out_of_range \
  flush_failure_reset \
  flush_failure_before_wait_early \
  flush_failure_reported_once_early \
  strided_read_misses \
  host_queue_other_slice \
  bi_checker bi_random bi_random_early bi_random_errors \
  target_read_s_hit target_read_s_stream bi_write_eight_holders bi_hot_line_readers \
  bi_recalling_line bi_late_ack bi_unresponsive_host bi_reserve_behind_write bi_self bi_set_pinned \
  bi_host_late_never bi_stray_ack bi_extent_revoke bi_reset_recall bi_recall_write_wait bi_response_order \
  bi_evict_outstanding bi_corner_cases bi_holder_classes bi_recall_outcomes \
  bi_reset_rules bi_non_changing bi_extent_recall bi_timeout_cycles bi_mark_rules bi_counters \
  bi_ack_same_cycle bi_registers_off bi_evict_no_fold bi_marked_latency \
  bi_walk_adjacent_sets \
  bi_lock_reserve_after_refusal bi_lock_change_behind_evict bi_lock_recall_end bi_lock_unpin_backlog \
  bi_lock_mark_cleared \
  bi_mark_presented bi_mark_other_slice
DV_TESTS += pair_ops pair_port_checks pair_reset pair_checker pair_slice pair_data
DV_RANDOM_START := random_mix reset_traffic

# Two-line operations, on builds with LAM_PAIR. On a build without it each
# of these checks only that its pairs are refused.
DV_PAIR_TESTS := \
  pair_order pair_fairness pair_latency pair_throughput pair_dcas_one_block \
  pair_random pair_random_errors pair_reset_traffic \
  pair_way_wait pair_way_wait_two_blocks pair_extent_update pair_request_errors pair_write_slverr \
  pair_ecc_parked pair_set_hold_withdraw \
  pair_q1_crossed_ways pair_q2_extent_lag pair_q3_intake_error pair_q4_crossed_holds pair_q5_ecc_parked \
  pair_q6_read_race pair_q7_late_probe \
  target_hit_latency_pairs target_hot_line_pairs target_stream_pairs pair_flush_flags
DV_TESTS += $(DV_PAIR_TESTS)
DV_TESTS += pair_hazard_stress pair_error_order pair_way_wait_free_set
DV_TESTS += pair_single_mix
DV_TESTS += pair_single_mix_timeouts
DV_TESTS += bi_mark_meets_bi

# With BUILD=all the default build runs every test but the early-answer
# ones, and the random starts. The minimal build runs the tests that the
# options change, and each build with one option off runs the smoke test and
# the tests whose checks depend on that option. FULL=1 runs the whole suite
# on every build, as a release does, and BUILD=<build> on that build.
DV_OPTION_TESTS := smoke random_mix fetching_ops posted_ops request_errors issue_distance_fp reset_traffic \
  registers target_accuracy target_read_s_hit
DV_BUILD_TESTS_default := $(filter-out %_early,$(DV_TESTS))
DV_BUILD_STARTS_default := $(DV_RANDOM_START)
DV_BUILD_TESTS_min := $(DV_OPTION_TESTS) bi_registers_off
DV_BUILD_TESTS_no_combine := smoke random_mix posted_ops issue_distance_fp reset_traffic registers target_accuracy
DV_BUILD_TESTS_no_half := smoke random_mix posted_ops issue_distance_fp reset_traffic registers target_accuracy
DV_BUILD_TESTS_no_ecc := smoke ecc_single_bit ecc_double_bit registers pair_ecc_parked pair_q5_ecc_parked
DV_BUILD_TESTS_no_cas128 := smoke random_mix fetching_ops reset_traffic registers pair_ops pair_request_errors \
  pair_random
DV_BUILD_TESTS_no_bi := smoke random_mix request_errors reset_traffic registers target_read_s_hit bi_random \
  bi_registers_off pair_random
DV_BUILD_TESTS_no_pair := smoke random_mix request_errors reset_traffic registers pair_port_checks

DV_ALL_BUILDS := default min no_combine no_half no_ecc no_cas128 no_bi no_pair
DV_BUILDS = $(if $(filter all,$(BUILD)),$(DV_ALL_BUILDS),$(BUILD))
DV_OUT := build/dv
DV_KNOWN := dv/tests/known_issues.txt
DV_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
DV_TIMEOUT ?= 900
DV_SOURCES = -F rtl/build/$(1).f -F dv/tb.f dv/model/lam_model.c

# RUNS
# One result file per run, so make runs them side by side. The run passes
# only if the simulator exits 0 and the testbench printed its PASS line.
DV_FULL = $(or $(filter 1,$(FULL)),$(filter-out all,$(BUILD)))
DV_BUILD_TESTS = $(if $(call DV_FULL,$(1)),$(DV_TESTS),$(DV_BUILD_TESTS_$(1)))
DV_UNLISTED = $(strip $(foreach b,$(DV_BUILDS),$(if $(call DV_BUILD_TESTS,$(b)),,$(b))))
DV_BUILD_STARTS = $(addsuffix .random_start,$(if $(call DV_FULL,$(1)),$(DV_RANDOM_START),$(DV_BUILD_STARTS_$(1))))
DV_RUNS = $(DV_OUT)/$(firstword $(DV_BUILDS))/model_fp.result $(DV_UNIT_RESULTS) \
  $(foreach b,$(DV_BUILDS),$(patsubst %,$(DV_OUT)/$(b)/%.result,$(call DV_BUILD_TESTS,$(b)) $(call DV_BUILD_STARTS,$(b))))

# UNIT TESTBENCHES
# The snoop filter's, the BI tracker's and the data pipeline's own
# testbenches do not depend on a build option. They run once, with the
# default build's runs, whether alone or under BUILD=all, and each counts as
# one run.
include dv/sfilt/sfilt.mk
include dv/bitrk/bitrk.mk
include dv/hport/hport.mk
include dv/pipe/pipe.mk
DV_UNITS := sfilt_unit bitrk_unit hport_pair_unit pipe_unit
DV_UNIT_RESULTS = $(if $(filter default,$(DV_BUILDS)),$(patsubst %,$(DV_OUT)/default/%.result,$(DV_UNITS)))

.PHONY: dv-test dv-runs

dv-test: sim-check
	@$(if $(DV_UNLISTED),echo "test: dv/tests.mk lists no tests for $(DV_UNLISTED)" >&2; exit 1)
	@python3 dv/known_issues.py $(DV_KNOWN)
	@rm -f $(foreach b,$(DV_BUILDS),$(DV_OUT)/$(b)/*.result)
	@$(MAKE) --no-print-directory -k -j$(DV_JOBS) dv-runs BUILD=$(BUILD) SEED=$(SEED) FULL=$(FULL) || true
	@passed=0; failed=0; unlisted=0; \
	for result in $(DV_RUNS); do \
	  build=$$(basename $$(dirname $$result)); \
	  name=$$(basename $$result .result); \
	  status=$$(cut -d' ' -f1 $$result 2>/dev/null || echo MISSING); \
	  seconds=$$(cut -s -d' ' -f2 $$result 2>/dev/null); \
	  listed=$$(python3 dv/known_issues.py $(DV_KNOWN) $$name $$build $(SEED) $(DV_OUT)/$$build/$$name.log) || exit 1; \
	  if [ "$$status" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    note=""; [ $$listed != none ] && note=" (listed as a known issue, now passes)"; \
	    echo "PASS $$build $$name seed $(SEED)$${seconds:+ $${seconds}s}$$note"; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ $$listed = known ]; then \
	      echo "FAIL $$build $$name seed $(SEED)$${seconds:+ $${seconds}s} (known issue)"; \
	    else \
	      unlisted=$$((unlisted + 1)); \
	      echo "FAIL $$build $$name seed $(SEED)$${seconds:+ $${seconds}s}: $(DV_OUT)/$$build/$$name.log"; \
	    fi; \
	  fi; \
	  sed -n "s/^TARGET /target ($$build $$name) /p" $(DV_OUT)/$$build/$$name.log 2>/dev/null; \
	done; \
	echo "$$((failed - unlisted)) of the failures are known issues listed in $(DV_KNOWN)"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$unlisted -eq 0 ]

dv-runs: $(DV_RUNS)

$(DV_OUT)/%.result:
	@mkdir -p $(dir $@)
	@build=$(word 1,$(subst /, ,$*)); name=$(notdir $*); test=$${name%.random_start}; \
	start=""; \
	if [ "$$name" != "$$test" ]; then \
	  start='$(call SIM_RANDOM_START,$(SEED),lam_top)'; \
	  if [ -z "$$start" ]; then echo "no random start option for the simulator" > $(DV_OUT)/$*.log; echo FAIL > $@; exit 0; fi; \
	fi; \
	begin=$$(date +%s); \
	if timeout $(DV_TIMEOUT) $(SIM_RUN) $(call DV_SOURCES,$$build) $(SIM_TOP_FLAG) tb $(SIM_SEED_FLAG) $(SEED) $$start \
	     +test=$$test +seed=$(SEED) > $(DV_OUT)/$*.log 2>&1 \
	   && grep -q "^PASS $$test\$$" $(DV_OUT)/$*.log; then \
	  echo "PASS $$(($$(date +%s) - begin))" > $@; \
	else \
	  echo "FAIL $$(($$(date +%s) - begin))" > $@; \
	fi

# The filter testbench at the seed of the run, with 512 and with 64 sets.
$(DV_OUT)/%/sfilt_unit.result:
	@mkdir -p $(dir $@)
	@begin=$$(date +%s); \
	if timeout $(DV_TIMEOUT) $(MAKE) --no-print-directory sfilt-test SEED=$(SEED) SFILT_OUT=$(dir $@)sfilt \
	     > $(dir $@)sfilt_unit.log 2>&1; then \
	  echo "PASS $$(($$(date +%s) - begin))" > $@; else echo "FAIL $$(($$(date +%s) - begin))" > $@; fi

# The data pipeline testbench, directed and without a seed.
$(DV_OUT)/%/pipe_unit.result:
	@mkdir -p $(dir $@)
	@begin=$$(date +%s); \
	if timeout $(DV_TIMEOUT) $(MAKE) --no-print-directory pipe-test PIPE_OUT=$(dir $@)pipe \
	     > $(dir $@)pipe_unit.log 2>&1; then \
	  echo "PASS $$(($$(date +%s) - begin))" > $@; else echo "FAIL $$(($$(date +%s) - begin))" > $@; fi

# The tracker testbench at the seed of the run and the two after it.
$(DV_OUT)/%/bitrk_unit.result:
	@mkdir -p $(dir $@)
	@begin=$$(date +%s); \
	if timeout $(DV_TIMEOUT) $(MAKE) --no-print-directory bitrk-test BITRK_OUT=$(dir $@)bitrk \
	     BITRK_SEEDS="$(SEED) $$(($(SEED) + 1)) $$(($(SEED) + 2))" > $(dir $@)bitrk_unit.log 2>&1; then \
	  echo "PASS $$(($$(date +%s) - begin))" > $@; else echo "FAIL $$(($$(date +%s) - begin))" > $@; fi

# The model's arithmetic against the operand tables.
$(DV_OUT)/%/model_fp.result:
	@mkdir -p $(dir $@)
	@if $(MAKE) --no-print-directory -C dv/model check > $(dir $@)model_fp.log 2>&1; then \
	  echo PASS > $@; else echo FAIL > $@; fi

# The host-port pair testbench at the seed of the run.
$(DV_OUT)/%/hport_pair_unit.result:
	@mkdir -p $(dir $@)
	@begin=$$(date +%s); \
	if timeout $(DV_TIMEOUT) $(MAKE) --no-print-directory hport-pair-test SEED=$(SEED) HPORT_OUT=$(dir $@)hport \
	     > $(dir $@)hport_pair_unit.log 2>&1; then \
	  echo "PASS $$(($$(date +%s) - begin))" > $@; else echo "FAIL $$(($$(date +%s) - begin))" > $@; fi

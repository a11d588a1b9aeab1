package lam_test_pkg;
  import lam_pkg::*;
  import lam_tb_pkg::*;

  `include "lam_test_base.svh"
  `include "lam_tests_main.svh"
  `include "lam_tests_review.svh"
  `include "lam_tests_errors.svh"
  `include "lam_tests_system.svh"
  `include "lam_tests_ops.svh"
  `include "lam_tests_model.svh"
  `include "lam_tests_targets.svh"
  `include "lam_tests_mutants.svh"
  `include "lam_tests_accuracy.svh"
  `include "lam_tests_ecc.svh"
  `include "lam_tests_replacement.svh"
  `include "lam_tests_coverage.svh"
  `include "lam_tests_latency.svh"
  `include "lam_tests_progress.svh"
  `include "lam_tests_spec.svh"
  `include "lam_tests_flush_errors.svh"
  `include "lam_tests_strides.svh"
  `include "lam_tests_bi_random.svh"
  `include "lam_tests_bi_targets.svh"
  `include "lam_tests_bi.svh"
  `include "lam_tests_bi_cover.svh"
  `include "lam_tests_bi_rules.svh"
  `include "lam_tests_bi_walk.svh"
  `include "lam_tests_bi_lock.svh"
  `include "lam_tests_bi_mark.svh"
  `include "lam_tests_pair_base.svh"
  `include "lam_tests_pair_data.svh"
  `include "lam_tests_pair_flow.svh"
  `include "lam_tests_pair_review.svh"
  `include "lam_tests_pair_targets.svh"
  `include "lam_tests_pair_slice.svh"
  `include "lam_tests_pair_flags.svh"
  `include "lam_tests_pair_hazards.svh"
  `include "lam_tests_pair_mix.svh"

  function automatic lam_test create_test(string name);
    case (name)
      "smoke": begin smoke_test t = new(); return t; end
      "read_write": begin read_write_test t = new(); return t; end
      "fetch_add": begin fetch_add_test t = new(); return t; end
      "random_mix": begin random_mix_test t = new(); return t; end
      "tag_reuse": begin tag_reuse_test t = new(); return t; end
      "eviction": begin eviction_test t = new(); return t; end
      "waiters": begin waiters_test t = new(); return t; end
      "issue_distance": begin issue_distance_test t = new(); return t; end
      "one_line_eight_hosts": begin one_line_eight_hosts_test t = new(); return t; end
      "one_host_spacing": begin one_host_spacing_test t = new(); return t; end
      "write_to_victim": begin write_to_victim_test t = new(); return t; end
      "set_pressure": begin set_pressure_test t = new(); return t; end
      "hot_line": begin hot_line_test t = new(); return t; end
      "fill_error": begin fill_error_test t = new(); return t; end
      "read_miss_error": begin read_miss_error_test t = new(); return t; end
      "writeback_error": begin writeback_error_test t = new(); return t; end
      "partial_write_poisoned": begin partial_write_poisoned_test t = new(); return t; end
      "writeback_error_write_queued": begin writeback_error_write_queued_test t = new(); return t; end
      "read_errors_back_to_back": begin read_errors_back_to_back_test t = new(); return t; end
      "persistent_write_errors": begin persistent_write_errors_test t = new(); return t; end
      "request_errors": begin request_errors_test t = new(); return t; end
      "extent_revoke": begin extent_revoke_test t = new(); return t; end
      "lock_table_full": begin lock_table_full_test t = new(); return t; end
      "host_cap": begin host_cap_test t = new(); return t; end
      "response_stall": begin response_stall_test t = new(); return t; end
      "reset_traffic": begin reset_traffic_test t = new(); return t; end
      "registers": begin registers_test t = new(); return t; end
      "fetching_ops": begin fetching_ops_test t = new(); return t; end
      "posted_ops": begin posted_ops_test t = new(); return t; end
      "issue_distance_fp": begin issue_distance_fp_test t = new(); return t; end
      "flush": begin flush_test t = new(); return t; end
      "target_hit_latency": begin target_hit_latency_test t = new(); return t; end
      "target_hot_line": begin target_hot_line_test t = new(); return t; end
      "target_stream": begin target_stream_test t = new(); return t; end
      "target_accuracy": begin target_accuracy_test t = new(); return t; end
      "posted_stream": begin posted_stream_test t = new(); return t; end
      "target_mixed_issue": begin target_mixed_issue_test t = new(); return t; end
      "target_d0_issue": begin target_d0_issue_test t = new(); return t; end
      "ecc_single_bit": begin ecc_single_bit_test t = new(); return t; end
      "ecc_double_bit": begin ecc_double_bit_test t = new(); return t; end
      "hits_back_to_back": begin hits_back_to_back_test t = new(); return t; end
      "plru_victims": begin plru_victims_test t = new(); return t; end
      "plru_locked_handoff": begin plru_locked_handoff_test t = new(); return t; end
      "hot_fp_line": begin hot_fp_line_test t = new(); return t; end
      "line_states": begin line_states_test t = new(); return t; end
      "fp_result_classes": begin fp_result_classes_test t = new(); return t; end
      "fp_results_directed": begin fp_results_directed_test t = new(); return t; end
      "fill_error_many_waiters": begin fill_error_many_waiters_test t = new(); return t; end
      "cas_during_fold": begin cas_during_fold_test t = new(); return t; end
      "reduction_to_victim": begin reduction_to_victim_test t = new(); return t; end
      default: return create_other_test(name);
    endcase
  endfunction

  // A name ending in _early runs that test with the memory answering early.
  function automatic lam_test create_other_test(string name);
    lam_test t = create_model_test(name);
    if (t == null) t = create_latency_test(name);
    if (t == null) t = create_progress_test(name);
    if (t == null) t = create_spec_test(name);
    if (t == null) t = create_flush_error_test(name);
    if (t == null) t = create_stride_test(name);
    if (t == null) t = create_bi_random_test(name);
    if (t == null) t = create_bi_target_test(name);
    if (t == null) t = create_bi_test(name);
    if (t == null) t = create_bi_cover_test(name);
    if (t == null) t = create_bi_rules_test(name);
    if (t == null) t = create_bi_walk_test(name);
    if (t == null) t = create_bi_lock_test(name);
    if (t == null) t = create_bi_mark_test(name);
    if (t == null) t = create_pair_data_test(name);
    if (t == null) t = create_pair_flow_test(name);
    if (t == null) t = create_pair_review_test(name);
    if (t == null) t = create_pair_target_test(name);
    if (t == null) t = create_pair_base_test(name);
    if (t == null) t = create_pair_slice_test(name);
    if (t == null) t = create_pair_flags_test(name);
    if (t == null) t = create_pair_hazard_test(name);
    if (t == null) t = create_pair_mix_test(name);
    if (t == null && name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == "_early") begin
      t = create_test(name.substr(0, name.len() - 7));
      if (t != null) t.early_memory = 1'b1;
    end
    return t;
  endfunction

endpackage

// One slice of the engine: intake, request buffer, lock table, atomic cache, ALU and memory manager.
module lam_slice
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter bit LAM_COMBINE = 1'b1,
    parameter bit LAM_HALF = 1'b1,
    parameter bit LAM_ECC = 1'b1,
    parameter bit LAM_CAS128 = 1'b1,
    parameter bit LAM_BI = 1'b1,
    parameter bit LAM_PAIR = 1'b1,
    parameter int unsigned LAM_CACHE_LINES = 256,
    parameter int unsigned LAM_SFILT_SETS = SFILT_SETS,
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // slice arbiter
    input  logic                              sarb_slice_valid,
    input  lam_slice_req_t                    sarb_slice_req,
    output logic                              slice_sarb_ready,
    output logic           [            31:0] slice_sarb_set_hold,
    output logic           [LOCK_ENTRIES-1:0] slice_sarb_lock_busy,

    // extent table
    output logic                       slice_xtbl_lookup_valid,
    output logic        [EXTENT_W-1:0] slice_xtbl_lookup_extent,
    input  lam_extent_t                xtbl_slice_entry,
    input  logic                       xtbl_slice_busy,
    input  logic                       xtbl_slice_snapshot,
    output logic                       slice_xtbl_drained,

    // responses
    output logic                           slice_hport_rsp_valid,
    output lam_slice_rsp_t                 slice_hport_rsp,
    input  logic           [NUM_HOSTS-1:0] hport_slice_rsp_credit,
    output logic                           slice_hport_free_valid,
    output logic           [   HOST_W-1:0] slice_hport_free_host,

    // back-invalidation, per host
    output logic       [NUM_HOSTS-1:0] slice_hport_bi_valid,
    output lam_bi_t    [NUM_HOSTS-1:0] slice_hport_bi,
    input  logic       [NUM_HOSTS-1:0] hport_slice_bi_ready,
    input  logic       [NUM_HOSTS-1:0] hport_slice_bi_ack_valid,
    input  lam_bi_id_t [NUM_HOSTS-1:0] hport_slice_bi_ack,

    // extent walk of the snoop filter
    input  logic                 xtbl_slice_walk_valid,
    input  logic [ EXTENT_W-1:0] xtbl_slice_walk_extent,
    input  logic [NUM_HOSTS-1:0] xtbl_slice_walk_hosts,
    output logic                 slice_xtbl_walk_done,

    // two-line operations
    output logic                  slice_pair_vote_valid,
    output lam_pair_vote_t        slice_pair_vote,
    input  logic                  pair_slice_dec_valid,
    input  lam_pair_dec_t         pair_slice_dec,
    output logic                  slice_pair_final_valid,
    output logic [PAIR_IDX_W-1:0] slice_pair_final_entry,

    // AXI4 manager
    output logic        axi_awvalid,
    input  logic        axi_awready,
    output lam_axi_ax_t axi_aw,
    output logic        axi_wvalid,
    input  logic        axi_wready,
    output lam_axi_w_t  axi_w,
    input  logic        axi_bvalid,
    output logic        axi_bready,
    input  lam_axi_b_t  axi_b,
    output logic        axi_arvalid,
    input  logic        axi_arready,
    output lam_axi_ax_t axi_ar,
    input  logic        axi_rvalid,
    output logic        axi_rready,
    input  lam_axi_r_t  axi_r,

    // registers and trace
    output logic                                slice_csr_trace_valid,
    output lam_trace_t                          slice_csr_trace,
    output lam_slice_evt_t                      slice_csr_evt,
    output logic           [NUM_ERR_PORTS-1:0] slice_csr_err_valid,
    output lam_err_rec_t   [NUM_ERR_PORTS-1:0] slice_csr_err,
    output logic                                slice_csr_fflags_valid,
    output lam_fflags_t                         slice_csr_fflags,
    output logic                                slice_csr_contained,
    input  logic           [ BI_TIMEOUT_W-1:0] csr_slice_bi_timeout,
    input  logic           [    NUM_HOSTS-1:0] csr_slice_unresp,
    output logic           [    NUM_HOSTS-1:0] slice_csr_bi_timeout
);

  // REQUEST BUFFER
  logic                                               rbuf_intake_avail;
  logic            [ RBUF_IDX_W-1:0]                  rbuf_intake_idx;
  logic                                               intake_rbuf_alloc;
  lam_payload_t                                       intake_rbuf_payload;
  logic                                               pipe_rbuf_rd_valid;
  logic            [ RBUF_IDX_W-1:0]                  pipe_rbuf_rd_idx;
  lam_payload_t                                       rbuf_pipe_rd_payload;
  logic                                               pipe_rbuf_wr_valid;
  logic            [ RBUF_IDX_W-1:0]                  pipe_rbuf_wr_idx;
  lam_payload_t                                       pipe_rbuf_wr_payload;
  logic            [ RBUF_IDX_W-1:0]                  issue_rbuf_host_idx;
  logic            [     HOST_W-1:0]                  rbuf_issue_host;
  logic            [ RBUF_IDX_W-1:0]                  miss_rbuf_host_idx;
  logic            [     HOST_W-1:0]                  rbuf_miss_host;
  logic                                               lock_rbuf_link_valid;
  logic            [ RBUF_IDX_W-1:0]                  lock_rbuf_link_idx;
  lam_link_t                                          lock_rbuf_link;
  logic            [            1:0][ RBUF_IDX_W-1:0] lock_rbuf_next_idx;
  lam_link_t       [            1:0]                  rbuf_lock_next;
  logic                                               issue_rbuf_hold_valid;
  logic            [ RBUF_IDX_W-1:0]                  issue_rbuf_hold_idx;
  logic                                               pipe_rbuf_release_valid;
  logic            [ RBUF_IDX_W-1:0]                  pipe_rbuf_release_idx;
  logic                                               resp_rbuf_free_valid;
  logic            [ RBUF_IDX_W-1:0]                  resp_rbuf_free_idx;
  logic                                               pipe_rbuf_done_valid;
  logic            [ RBUF_IDX_W-1:0]                  pipe_rbuf_done_idx;
  logic                                               intake_rbuf_pair_valid;
  logic            [ PAIR_IDX_W-1:0]                  intake_rbuf_pair_entry;
  logic                                               park_rbuf_decided_valid;
  logic            [ RBUF_IDX_W-1:0]                  park_rbuf_decided_idx;
  logic                                               park_rbuf_applied;
  lam_pair_out_e                                      park_rbuf_out;
  logic                                               rbuf_issue_pair;
  logic            [ PAIR_IDX_W-1:0]                  rbuf_issue_pair_entry;
  logic                                               rbuf_issue_decided;
  logic                                               rbuf_issue_applied;
  lam_pair_out_e                                      rbuf_issue_pair_out;
  logic            [ RBUF_IDX_W-1:0]                  issue_rbuf_err_idx;
  logic                                               rbuf_issue_err_pair;
  logic            [ PAIR_IDX_W-1:0]                  rbuf_issue_err_pair_entry;

  // INTAKE
  logic                                               intake_lock_valid;
  logic            [LINE_ADDR_W-1:0]                  intake_lock_line;
  lam_lock_rows_t                                     intake_lock_rows;
  logic            [ RBUF_IDX_W-1:0]                  intake_lock_rbuf;
  lam_kind_t                                          intake_lock_kind;
  logic                                               lock_intake_stall;
  logic                                               lock_intake_owner;
  logic            [ LOCK_IDX_W-1:0]                  lock_intake_lock;
  logic                                               intake_tag_valid;
  logic            [LINE_ADDR_W-1:0]                  intake_tag_line;
  logic                                               tag_intake_hit;
  logic            [CACHE_IDX_W-1:0]                  tag_intake_entry;
  lam_cstate_e                                        tag_intake_state;
  logic                                               intake_tag_pin_valid;
  logic            [CACHE_IDX_W-1:0]                  intake_tag_pin_entry;
  logic                                               intake_lock_hint_valid;
  logic            [ LOCK_IDX_W-1:0]                  intake_lock_hint_lock;
  logic            [CACHE_IDX_W-1:0]                  intake_lock_hint_entry;
  logic                                               intake_issue_ready_valid;
  lam_ready_t                                         intake_issue_ready;
  logic                                               intake_miss_valid;
  lam_owner_t                                         intake_miss_owner;
  logic                                               intake_issue_err_valid;
  lam_err_slot_t                                      intake_issue_err;
  logic                                               issue_intake_err_space;
  logic                                               pipe_intake_rewrite_next;
  logic                                               intake_evt_request;
  logic                                               intake_evt_decode_err;
  logic                                               intake_evt_access_err;
  logic                                               intake_evt_request_err;
  logic                                               intake_evt_lock_full;
  logic                                               intake_evt_pair_admitted;
  logic                                               intake_err_valid;
  lam_err_rec_t                                       intake_err;

  // LOCK TABLE
  logic            [ LOCK_IDX_W-1:0]                  issue_lock_line_lock;
  logic            [LINE_ADDR_W-1:0]                  lock_issue_line;
  logic            [ LOCK_IDX_W-1:0]                  miss_lock_line_lock;
  logic            [LINE_ADDR_W-1:0]                  lock_miss_line;
  logic                                               issue_lock_final_valid;
  logic            [ LOCK_IDX_W-1:0]                  issue_lock_final_lock;
  logic                                               issue_lock_final_fill;
  logic            [CACHE_IDX_W-1:0]                  issue_lock_final_entry;
  logic                                               lock_issue_route_valid;
  lam_owner_t                                         lock_issue_route;
  logic                                               pipe_lock_final_valid;
  logic            [ LOCK_IDX_W-1:0]                  pipe_lock_final_lock;
  logic                                               lock_release_route_valid;
  lam_owner_t                                         lock_release_route;
  logic                                               lock_tag_unpin_valid;
  logic            [CACHE_IDX_W-1:0]                  lock_tag_unpin_entry;
  logic                                               lock_release_route_blocked;
  logic            [ LOCK_IDX_W-1:0]                  issue_lock_grant_lock;
  logic            [     HOST_W-1:0]                  issue_lock_grant_host;
  logic                                               lock_issue_grantable;
  logic                                               issue_lock_holder_valid;
  logic                                               issue_lock_holder_add;
  logic            [ LOCK_IDX_W-1:0]                  issue_lock_holder_lock;
  logic            [     HOST_W-1:0]                  issue_lock_holder_host;
  logic                                               issue_lock_final_evict;

  // SNOOP FILTER AND BI TRACKER
  logic                                               intake_sfilt_lookup_valid;
  logic            [LINE_ADDR_W-1:0]                  intake_sfilt_lookup_line;
  logic                                               sfilt_intake_hit;
  logic            [SFILT_WAY_W-1:0]                  sfilt_intake_way;
  logic            [  NUM_HOSTS-1:0]                  sfilt_intake_holders;
  logic                                               sfilt_intake_recalling;
  logic            [RECALL_IDX_W-1:0]                 sfilt_intake_recall_slot;
  logic                                               lock_sfilt_pin_valid;
  logic            [SFILT_WAY_W-1:0]                  lock_sfilt_pin_way;
  logic                                               lock_intake_covered;
  logic                                               intake_sfilt_reserve_valid;
  logic            [ LOCK_IDX_W-1:0]                  intake_sfilt_reserve_lock;
  logic                                               sfilt_intake_reserve_done;
  logic                                               sfilt_intake_reserve_wait;
  logic            [SFILT_WAY_W-1:0]                  sfilt_intake_reserve_way;
  logic            [RECALL_IDX_W-1:0]                 sfilt_intake_reserve_slot;
  logic                                               intake_lock_reserve_valid;
  logic            [ LOCK_IDX_W-1:0]                  intake_lock_reserve_lock;
  logic                                               intake_lock_reserve_done;
  logic                                               intake_lock_reserve_wait;
  logic            [SFILT_WAY_W-1:0]                  intake_lock_reserve_way;
  logic                                               intake_lock_owner_valid;
  logic            [ LOCK_IDX_W-1:0]                  intake_lock_owner_lock;
  lam_link_t                                          intake_lock_owner_link;
  logic                                               intake_lock_owner_blocked;
  logic                                               lock_intake_owner_wait;
  logic                                               sfilt_intake_walk_hold;
  logic                                               lock_sfilt_release_valid;
  logic            [LINE_ADDR_W-1:0]                  lock_sfilt_release_line;
  logic            [SFILT_WAY_W-1:0]                  lock_sfilt_release_way;
  logic            [  NUM_HOSTS-1:0]                  lock_sfilt_release_holders;
  logic                                               sfilt_lock_recall_done_valid;
  logic            [RECALL_IDX_W-1:0]                 sfilt_lock_recall_done_slot;
  logic                                               sfilt_lock_reserve_done_valid;
  logic            [ LOCK_IDX_W-1:0]                  sfilt_lock_reserve_done_lock;
  logic            [SFILT_WAY_W-1:0]                  sfilt_lock_reserve_done_way;
  logic                                               lock_bi_req_valid;
  logic            [ LOCK_IDX_W-1:0]                  lock_bi_req_lock;
  logic            [LINE_ADDR_W-1:0]                  lock_bi_req_line;
  logic            [  NUM_HOSTS-1:0]                  lock_bi_req_hosts;
  logic                                               bi_lock_req_ready;
  logic                                               bi_lock_done_valid;
  logic            [ LOCK_IDX_W-1:0]                  bi_lock_done_lock;
  logic                                               bi_csr_err_valid;
  lam_err_rec_t                                       bi_csr_err;
  logic                                               bi_evt_sent;
  logic                                               bi_evt_timeout;
  logic                                               bi_evt_stray;
  logic                                               sfilt_evt_recall;

  // TAGS
  logic            [LINE_ADDR_W-1:0]                  miss_tag_line;
  logic                                               tag_miss_found;
  logic                                               tag_miss_victim_valid;
  logic            [CACHE_IDX_W-1:0]                  tag_miss_victim_entry;
  lam_cstate_e                                        tag_miss_victim_state;
  lam_acc_fmt_e                                       tag_miss_victim_fmt;
  logic            [LINE_ADDR_W-1:0]                  tag_miss_victim_line;
  lam_fflags_t                                        tag_miss_victim_flags;
  logic                                               miss_tag_grant_valid;
  logic                                               miss_tag_grant_evict;
  logic            [CACHE_IDX_W-1:0]                  issue_tag_entry;
  lam_tag_info_t                                      tag_issue_info;
  logic            [CACHE_IDX_W-1:0]                  issue_tag_evict_entry;
  logic                                               tag_issue_evict_poison;
  logic                                               issue_tag_update_valid;
  lam_tag_update_t                                    issue_tag_update;
  logic                                               issue_tag_hosts_valid;
  lam_tag_hosts_t                                     issue_tag_hosts;
  logic            [  NUM_HOSTS-1:0]                  tag_issue_evict_hosts;
  logic            [CACHE_IDX_W-1:0]                  issue_tag_walk_entry;
  logic            [  NUM_HOSTS-1:0]                  tag_issue_walk_hosts;
  logic                                               pipe_tag_flags_valid;
  lam_tag_flags_t                                     pipe_tag_flags;
  lam_fflags_t                                        tag_pipe_flags;
  logic                                               pipe_tag_poison_valid;
  logic            [CACHE_IDX_W-1:0]                  pipe_tag_poison_entry;

  // MISS STAGE
  logic                                               miss_issue_ready_valid;
  lam_ready_t                                         miss_issue_ready;
  logic                                               miss_issue_evict_valid;
  lam_evict_t                                         miss_issue_evict;
  logic                                               issue_miss_evict_pop;
  logic                                               issue_miss_fill_valid;
  lam_fill_ar_t                                       issue_miss_fill;
  logic                                               miss_issue_fill_space;
  logic                                               miss_evt_eviction;
  logic                                               miss_evt_set_hold;
  logic                                               miss_fflags_valid;
  lam_fflags_t                                        miss_fflags;

  // DATA PIPELINE
  logic                                               issue_pipe_valid;
  lam_slot_t                                          issue_pipe_slot;
  logic            [     DATA_W-1:0]                  issue_pipe_data;
  logic            [            2:0]                  pipe_issue_fp_valid;
  logic            [            2:0][CACHE_IDX_W-1:0] pipe_issue_fp_entry;
  logic                                               pipe_alu_valid_d3;
  lam_alu_ctl_t                                       pipe_alu_ctl_d3;
  lam_cline_t                                         pipe_alu_line_d3;
  logic            [     DATA_W-1:0]                  pipe_alu_data_d3;
  lam_cline_t                                         alu_pipe_line_d3;
  lam_cline_t                                         alu_pipe_line_d4;
  lam_cline_t                                         alu_pipe_line_d5;
  logic                                               alu_pipe_valid_d6;
  lam_cline_t                                         alu_pipe_line_d6;
  logic            [     DATA_W-1:0]                  alu_pipe_ret_d6;
  logic                                               alu_pipe_match_d6;
  lam_fflags_t                                        alu_pipe_flags_d6;
  logic                                               pipe_retire_valid_d7;
  lam_slot_t                                          pipe_retire_slot_d7;
  lam_req_info_t                                      pipe_retire_info_d7;
  logic            [     DATA_W-1:0]                  pipe_retire_data_d7;
  logic            [     DATA_W-1:0]                  pipe_retire_ret_d7;
  logic                                               pipe_retire_match_d7;
  lam_fflags_t                                        pipe_retire_flags_d7;
  logic                                               pipe_resp_valid;
  logic            [ RBUF_IDX_W-1:0]                  pipe_resp_idx;
  lam_slice_rsp_t                                     pipe_resp;
  logic                                               wdone_resp_valid;
  logic            [ RBUF_IDX_W-1:0]                  wdone_resp_idx;
  lam_slice_rsp_t                                     wdone_resp;
  logic                                               pipe_evt_hit;
  logic                                               pipe_evt_miss;
  logic                                               pipe_evt_writeback;
  logic                                               pipe_evt_fold;
  logic                                               pipe_evt_grant_refused;
  logic                                               pipe_fflags_valid;
  lam_fflags_t                                        pipe_fflags;
  logic                                               pipe_evt_ecc_corr;
  logic                                               pipe_evt_ecc_uncorr;
  logic                                               pipe_csr_err_valid;
  lam_err_rec_t                                       pipe_csr_err;

  // PAIR HALVES
  logic                                               issue_park_valid;
  logic            [ PAIR_IDX_W-1:0]                  issue_park_entry;
  lam_owner_t                                         issue_park_owner;
  logic                                               park_issue_ready_valid;
  lam_owner_t                                         park_issue_ready;
  logic                                               retire_park_valid;
  logic            [ PAIR_IDX_W-1:0]                  retire_park_entry;
  logic            [ RBUF_IDX_W-1:0]                  retire_park_rbuf;
  lam_pair_vote_t                                     retire_park_vote;
  lam_pair_out_e                                      retire_park_out;
  logic                                               retire_park_final;
  logic                                               retire_pair_final_valid;
  logic            [ PAIR_IDX_W-1:0]                  retire_pair_final_entry;
  logic                                               pipe_evt_pair_applied;
  logic                                               pipe_evt_pair_failed;
  logic                                               pipe_evt_pair_retry;

  // FLUSH
  logic            [CACHE_SET_W-1:0]                  flush_tag_scan_set;
  logic            [ CACHE_WAYS-1:0][LINE_ADDR_W-1:0] tag_flush_scan_line;
  logic            [CACHE_SET_W-1:0]                  flush_tag_walk_set;
  lam_tag_info_t   [ CACHE_WAYS-1:0]                  tag_flush_walk_info;
  logic                                               flush_tag_hold_valid;
  logic            [CACHE_IDX_W-1:0]                  flush_tag_hold_entry;
  logic                                               flush_tag_dirty_valid;
  logic            [CACHE_IDX_W-1:0]                  flush_tag_dirty_entry;
  logic                                               flush_tag_wrote_valid;
  logic            [CACHE_IDX_W-1:0]                  flush_tag_wrote_entry;
  logic                                               flush_issue_valid;
  lam_flush_slot_t                                    flush_issue;
  logic                                               flush_issue_urgent;
  logic                                               issue_flush_take;

  // MEMORY MANAGER
  logic                                               lcache_mreq_rd_valid;
  lam_mrd_req_t                                       lcache_mreq_rd_req;
  logic                                               mreq_lcache_rd_ready;
  logic                                               mreq_lcache_ret_valid;
  lam_mrd_ret_t                                       mreq_lcache_ret;
  logic                                               mreq_lcache_wr_can_req;
  logic                                               mreq_lcache_wr_can_wb;
  logic            [  WR_SLOT_W-1:0]                  mreq_lcache_wr_slot;
  logic                                               lcache_mreq_wr_alloc_valid;
  lam_mwr_alloc_t                                     lcache_mreq_wr_alloc;
  logic                                               lcache_mreq_wr_data_valid;
  lam_mwr_data_t                                      lcache_mreq_wr_data;
  logic                                               mreq_lcache_wr_done_valid;
  lam_mwr_done_t                                      mreq_lcache_wr_done;
  logic                                               mreq_flush_wr_fail_valid;
  logic            [  WR_SLOT_W-1:0]                  mreq_flush_wr_fail_slot;
  logic            [  NUM_HOSTS-1:0]                  mreq_flush_wr_fail_hosts;
  logic                                               mreq_csr_rd_err_valid;
  lam_err_rec_t                                       mreq_csr_rd_err;
  logic                                               mreq_csr_wr_err_valid;
  lam_err_rec_t                                       mreq_csr_wr_err;
  logic                                               mreq_evt_rd_err;
  logic                                               mreq_evt_wr_err;
  logic                                               mreq_evt_writeback_err;
  logic                                               mreq_evt_contained;
  logic                                               mreq_contained;

  // INTAKE
  lam_intake #(
      .LAM_COMBINE(LAM_COMBINE),
      .LAM_HALF   (LAM_HALF),
      .LAM_CAS128 (LAM_CAS128),
      .LAM_BI     (LAM_BI),
      .LAM_PAIR   (LAM_PAIR)
  ) u_intake (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sarb_slice_valid        (sarb_slice_valid),
      .sarb_slice_req          (sarb_slice_req),
      .slice_sarb_ready        (slice_sarb_ready),
      .slice_xtbl_lookup_valid (slice_xtbl_lookup_valid),
      .slice_xtbl_lookup_extent(slice_xtbl_lookup_extent),
      .xtbl_slice_entry        (xtbl_slice_entry),
      .xtbl_slice_busy         (xtbl_slice_busy),
      .rbuf_intake_avail       (rbuf_intake_avail),
      .rbuf_intake_idx         (rbuf_intake_idx),
      .intake_rbuf_alloc       (intake_rbuf_alloc),
      .intake_rbuf_payload     (intake_rbuf_payload),
      .intake_rbuf_pair_valid  (intake_rbuf_pair_valid),
      .intake_rbuf_pair_entry  (intake_rbuf_pair_entry),
      .intake_lock_valid       (intake_lock_valid),
      .intake_lock_line        (intake_lock_line),
      .intake_lock_rows        (intake_lock_rows),
      .intake_lock_rbuf        (intake_lock_rbuf),
      .intake_lock_kind        (intake_lock_kind),
      .lock_intake_stall       (lock_intake_stall),
      .lock_intake_owner       (lock_intake_owner),
      .lock_intake_lock        (lock_intake_lock),
      .intake_sfilt_lookup_valid (intake_sfilt_lookup_valid),
      .intake_sfilt_lookup_line  (intake_sfilt_lookup_line),
      .sfilt_intake_walk_hold    (sfilt_intake_walk_hold),
      .lock_intake_covered       (lock_intake_covered),
      .csr_intake_unresp         (csr_slice_unresp),
      .intake_sfilt_reserve_valid(intake_sfilt_reserve_valid),
      .intake_sfilt_reserve_lock (intake_sfilt_reserve_lock),
      .sfilt_intake_reserve_done (sfilt_intake_reserve_done),
      .sfilt_intake_reserve_wait (sfilt_intake_reserve_wait),
      .sfilt_intake_reserve_way  (sfilt_intake_reserve_way),
      .intake_lock_reserve_valid (intake_lock_reserve_valid),
      .intake_lock_reserve_lock  (intake_lock_reserve_lock),
      .intake_lock_reserve_done  (intake_lock_reserve_done),
      .intake_lock_reserve_wait  (intake_lock_reserve_wait),
      .intake_lock_reserve_way   (intake_lock_reserve_way),
      .intake_lock_owner_valid   (intake_lock_owner_valid),
      .intake_lock_owner_lock    (intake_lock_owner_lock),
      .intake_lock_owner_link    (intake_lock_owner_link),
      .intake_lock_owner_blocked (intake_lock_owner_blocked),
      .lock_intake_owner_wait    (lock_intake_owner_wait),
      .intake_tag_valid        (intake_tag_valid),
      .intake_tag_line         (intake_tag_line),
      .tag_intake_hit          (tag_intake_hit),
      .tag_intake_entry        (tag_intake_entry),
      .tag_intake_state        (tag_intake_state),
      .intake_tag_pin_valid    (intake_tag_pin_valid),
      .intake_tag_pin_entry    (intake_tag_pin_entry),
      .intake_lock_hint_valid  (intake_lock_hint_valid),
      .intake_lock_hint_lock   (intake_lock_hint_lock),
      .intake_lock_hint_entry  (intake_lock_hint_entry),
      .intake_issue_ready_valid(intake_issue_ready_valid),
      .intake_issue_ready      (intake_issue_ready),
      .intake_miss_valid       (intake_miss_valid),
      .intake_miss_owner       (intake_miss_owner),
      .intake_issue_err_valid  (intake_issue_err_valid),
      .intake_issue_err        (intake_issue_err),
      .issue_intake_err_space  (issue_intake_err_space),
      .pipe_intake_rewrite_next(pipe_intake_rewrite_next),
      .intake_evt_request      (intake_evt_request),
      .intake_evt_decode_err   (intake_evt_decode_err),
      .intake_evt_access_err   (intake_evt_access_err),
      .intake_evt_request_err  (intake_evt_request_err),
      .intake_evt_lock_full    (intake_evt_lock_full),
      .intake_evt_pair_admitted(intake_evt_pair_admitted),
      .intake_err_valid        (intake_err_valid),
      .intake_err              (intake_err)
  );

  // REQUEST BUFFER
  lam_rbuf #(
      .LAM_PAIR(LAM_PAIR)
  ) u_rbuf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rbuf_intake_avail      (rbuf_intake_avail),
      .rbuf_intake_idx        (rbuf_intake_idx),
      .intake_rbuf_alloc      (intake_rbuf_alloc),
      .intake_rbuf_payload    (intake_rbuf_payload),
      .pipe_rbuf_rd_valid     (pipe_rbuf_rd_valid),
      .pipe_rbuf_rd_idx       (pipe_rbuf_rd_idx),
      .rbuf_pipe_rd_payload   (rbuf_pipe_rd_payload),
      .pipe_rbuf_wr_valid     (pipe_rbuf_wr_valid),
      .pipe_rbuf_wr_idx       (pipe_rbuf_wr_idx),
      .pipe_rbuf_wr_payload   (pipe_rbuf_wr_payload),
      .issue_rbuf_host_idx    (issue_rbuf_host_idx),
      .rbuf_issue_host        (rbuf_issue_host),
      .miss_rbuf_host_idx     (miss_rbuf_host_idx),
      .rbuf_miss_host         (rbuf_miss_host),
      .intake_rbuf_pair_valid (intake_rbuf_pair_valid),
      .intake_rbuf_pair_entry (intake_rbuf_pair_entry),
      .park_rbuf_decided_valid(park_rbuf_decided_valid),
      .park_rbuf_decided_idx  (park_rbuf_decided_idx),
      .park_rbuf_applied      (park_rbuf_applied),
      .park_rbuf_out          (park_rbuf_out),
      .rbuf_issue_pair        (rbuf_issue_pair),
      .rbuf_issue_pair_entry  (rbuf_issue_pair_entry),
      .rbuf_issue_decided     (rbuf_issue_decided),
      .rbuf_issue_applied     (rbuf_issue_applied),
      .rbuf_issue_pair_out    (rbuf_issue_pair_out),
      .issue_rbuf_err_idx     (issue_rbuf_err_idx),
      .rbuf_issue_err_pair    (rbuf_issue_err_pair),
      .rbuf_issue_err_pair_entry(rbuf_issue_err_pair_entry),
      .lock_rbuf_link_valid   (lock_rbuf_link_valid),
      .lock_rbuf_link_idx     (lock_rbuf_link_idx),
      .lock_rbuf_link         (lock_rbuf_link),
      .lock_rbuf_next_idx     (lock_rbuf_next_idx),
      .rbuf_lock_next         (rbuf_lock_next),
      .issue_rbuf_hold_valid  (issue_rbuf_hold_valid),
      .issue_rbuf_hold_idx    (issue_rbuf_hold_idx),
      .pipe_rbuf_release_valid(pipe_rbuf_release_valid),
      .pipe_rbuf_release_idx  (pipe_rbuf_release_idx),
      .resp_rbuf_free_valid   (resp_rbuf_free_valid),
      .resp_rbuf_free_idx     (resp_rbuf_free_idx),
      .resp_rbuf_free_host    (slice_hport_rsp.host),
      .slice_hport_free_valid (slice_hport_free_valid),
      .slice_hport_free_host  (slice_hport_free_host),
      .pipe_rbuf_done_valid   (pipe_rbuf_done_valid),
      .pipe_rbuf_done_idx     (pipe_rbuf_done_idx),
      .xtbl_slice_snapshot    (xtbl_slice_snapshot),
      .slice_xtbl_drained     (slice_xtbl_drained)
  );

  // LOCK TABLE
  lam_lock #(
      .LAM_BI(LAM_BI)
  ) u_lock (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .intake_lock_valid       (intake_lock_valid),
      .intake_lock_line        (intake_lock_line),
      .intake_lock_rows        (intake_lock_rows),
      .intake_lock_rbuf        (intake_lock_rbuf),
      .intake_lock_kind        (intake_lock_kind),
      .lock_intake_stall       (lock_intake_stall),
      .lock_intake_owner       (lock_intake_owner),
      .lock_intake_lock        (lock_intake_lock),
      .lock_sarb_busy          (slice_sarb_lock_busy),
      .intake_lock_hint_valid  (intake_lock_hint_valid),
      .intake_lock_hint_lock   (intake_lock_hint_lock),
      .intake_lock_hint_entry  (intake_lock_hint_entry),
      .issue_lock_line_lock    (issue_lock_line_lock),
      .lock_issue_line         (lock_issue_line),
      .miss_lock_line_lock     (miss_lock_line_lock),
      .lock_miss_line          (lock_miss_line),
      .issue_lock_final_valid  (issue_lock_final_valid),
      .issue_lock_final_lock   (issue_lock_final_lock),
      .issue_lock_final_fill   (issue_lock_final_fill),
      .issue_lock_final_entry  (issue_lock_final_entry),
      .lock_issue_route_valid  (lock_issue_route_valid),
      .lock_issue_route        (lock_issue_route),
      .pipe_lock_final_valid   (pipe_lock_final_valid),
      .pipe_lock_final_lock    (pipe_lock_final_lock),
      .lock_release_route_valid(lock_release_route_valid),
      .lock_release_route      (lock_release_route),
      .lock_release_route_blocked(lock_release_route_blocked),
      .csr_lock_unresp         (csr_slice_unresp),
      .sfilt_lock_hit          (sfilt_intake_hit),
      .sfilt_lock_way          (sfilt_intake_way),
      .sfilt_lock_holders      (sfilt_intake_holders),
      .sfilt_lock_recalling    (sfilt_intake_recalling),
      .sfilt_lock_recall_slot  (sfilt_intake_recall_slot),
      .lock_sfilt_pin_valid    (lock_sfilt_pin_valid),
      .lock_sfilt_pin_way      (lock_sfilt_pin_way),
      .lock_intake_covered     (lock_intake_covered),
      .intake_lock_owner_valid (intake_lock_owner_valid),
      .intake_lock_owner_lock  (intake_lock_owner_lock),
      .intake_lock_owner_link  (intake_lock_owner_link),
      .intake_lock_owner_blocked(intake_lock_owner_blocked),
      .lock_intake_owner_wait  (lock_intake_owner_wait),
      .intake_lock_reserve_valid(intake_lock_reserve_valid),
      .intake_lock_reserve_lock(intake_lock_reserve_lock),
      .intake_lock_reserve_done(intake_lock_reserve_done),
      .intake_lock_reserve_wait(intake_lock_reserve_wait),
      .intake_lock_reserve_way (intake_lock_reserve_way),
      .sfilt_lock_reserve_done_valid(sfilt_lock_reserve_done_valid),
      .sfilt_lock_reserve_done_lock(sfilt_lock_reserve_done_lock),
      .sfilt_lock_reserve_done_way(sfilt_lock_reserve_done_way),
      .sfilt_lock_recall_done_valid(sfilt_lock_recall_done_valid),
      .sfilt_lock_recall_done_slot(sfilt_lock_recall_done_slot),
      .lock_sfilt_release_valid(lock_sfilt_release_valid),
      .lock_sfilt_release_line (lock_sfilt_release_line),
      .lock_sfilt_release_way  (lock_sfilt_release_way),
      .lock_sfilt_release_holders(lock_sfilt_release_holders),
      .lock_bi_req_valid       (lock_bi_req_valid),
      .lock_bi_req_lock        (lock_bi_req_lock),
      .lock_bi_req_line        (lock_bi_req_line),
      .lock_bi_req_hosts       (lock_bi_req_hosts),
      .bi_lock_req_ready       (bi_lock_req_ready),
      .bi_lock_done_valid      (bi_lock_done_valid),
      .bi_lock_done_lock       (bi_lock_done_lock),
      .issue_lock_grant_lock   (issue_lock_grant_lock),
      .issue_lock_grant_host   (issue_lock_grant_host),
      .lock_issue_grantable    (lock_issue_grantable),
      .issue_lock_holder_valid (issue_lock_holder_valid),
      .issue_lock_holder_add   (issue_lock_holder_add),
      .issue_lock_holder_lock  (issue_lock_holder_lock),
      .issue_lock_holder_host  (issue_lock_holder_host),
      .issue_lock_final_evict  (issue_lock_final_evict),
      .lock_tag_unpin_valid    (lock_tag_unpin_valid),
      .lock_tag_unpin_entry    (lock_tag_unpin_entry),
      .lock_rbuf_link_valid    (lock_rbuf_link_valid),
      .lock_rbuf_link_idx      (lock_rbuf_link_idx),
      .lock_rbuf_link          (lock_rbuf_link),
      .lock_rbuf_next_idx      (lock_rbuf_next_idx),
      .rbuf_lock_next          (rbuf_lock_next)
  );

  // CACHE TAGS
  lam_lcache_tag #(
      .LAM_CACHE_LINES(LAM_CACHE_LINES),
      .SLICE_ID       (SLICE_ID)
  ) u_tag (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .intake_tag_line       (intake_tag_line),
      .tag_intake_hit        (tag_intake_hit),
      .tag_intake_entry      (tag_intake_entry),
      .tag_intake_state      (tag_intake_state),
      .intake_tag_pin_valid  (intake_tag_pin_valid),
      .intake_tag_pin_entry  (intake_tag_pin_entry),
      .miss_tag_line         (miss_tag_line),
      .tag_miss_found        (tag_miss_found),
      .tag_miss_victim_valid (tag_miss_victim_valid),
      .tag_miss_victim_entry (tag_miss_victim_entry),
      .tag_miss_victim_state (tag_miss_victim_state),
      .tag_miss_victim_fmt   (tag_miss_victim_fmt),
      .tag_miss_victim_line  (tag_miss_victim_line),
      .tag_miss_victim_flags (tag_miss_victim_flags),
      .miss_tag_grant_valid  (miss_tag_grant_valid),
      .miss_tag_grant_evict  (miss_tag_grant_evict),
      .issue_tag_entry       (issue_tag_entry),
      .tag_issue_info        (tag_issue_info),
      .issue_tag_evict_entry (issue_tag_evict_entry),
      .tag_issue_evict_poison(tag_issue_evict_poison),
      .issue_tag_update_valid(issue_tag_update_valid),
      .issue_tag_update      (issue_tag_update),
      .issue_tag_hosts_valid (issue_tag_hosts_valid),
      .issue_tag_hosts       (issue_tag_hosts),
      .tag_issue_evict_hosts (tag_issue_evict_hosts),
      .issue_tag_walk_entry  (issue_tag_walk_entry),
      .tag_issue_walk_hosts  (tag_issue_walk_hosts),
      .pipe_tag_flags_valid  (pipe_tag_flags_valid),
      .pipe_tag_flags        (pipe_tag_flags),
      .tag_pipe_flags        (tag_pipe_flags),
      .pipe_tag_poison_valid (pipe_tag_poison_valid),
      .pipe_tag_poison_entry (pipe_tag_poison_entry),
      .lock_tag_unpin_valid  (lock_tag_unpin_valid),
      .lock_tag_unpin_entry  (lock_tag_unpin_entry),
      .flush_tag_scan_set    (flush_tag_scan_set),
      .tag_flush_scan_line   (tag_flush_scan_line),
      .flush_tag_walk_set    (flush_tag_walk_set),
      .tag_flush_walk_info   (tag_flush_walk_info),
      .flush_tag_hold_valid  (flush_tag_hold_valid),
      .flush_tag_hold_entry  (flush_tag_hold_entry),
      .flush_tag_dirty_valid (flush_tag_dirty_valid),
      .flush_tag_dirty_entry (flush_tag_dirty_entry),
      .flush_tag_wrote_valid (flush_tag_wrote_valid),
      .flush_tag_wrote_entry (flush_tag_wrote_entry)
  );

  // MISS STAGE
  lam_lcache_miss #(
      .LAM_CACHE_LINES(LAM_CACHE_LINES)
  ) u_miss (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .intake_miss_valid       (intake_miss_valid),
      .intake_miss_owner       (intake_miss_owner),
      .lock_issue_route_valid  (lock_issue_route_valid),
      .lock_issue_route        (lock_issue_route),
      .lock_release_route_valid(lock_release_route_valid),
      .lock_release_route      (lock_release_route),
      .lock_release_route_blocked(lock_release_route_blocked),
      .miss_lock_line_lock     (miss_lock_line_lock),
      .lock_miss_line          (lock_miss_line),
      .miss_rbuf_host_idx      (miss_rbuf_host_idx),
      .rbuf_miss_host          (rbuf_miss_host),
      .intake_tag_valid        (intake_tag_valid),
      .intake_tag_line         (intake_tag_line),
      .miss_tag_line           (miss_tag_line),
      .tag_miss_found          (tag_miss_found),
      .tag_miss_victim_valid   (tag_miss_victim_valid),
      .tag_miss_victim_entry   (tag_miss_victim_entry),
      .tag_miss_victim_state   (tag_miss_victim_state),
      .tag_miss_victim_fmt     (tag_miss_victim_fmt),
      .tag_miss_victim_line    (tag_miss_victim_line),
      .tag_miss_victim_flags   (tag_miss_victim_flags),
      .miss_tag_grant_valid    (miss_tag_grant_valid),
      .miss_tag_grant_evict    (miss_tag_grant_evict),
      .miss_issue_ready_valid  (miss_issue_ready_valid),
      .miss_issue_ready        (miss_issue_ready),
      .miss_issue_evict_valid  (miss_issue_evict_valid),
      .miss_issue_evict        (miss_issue_evict),
      .issue_miss_evict_pop    (issue_miss_evict_pop),
      .issue_miss_fill_valid   (issue_miss_fill_valid),
      .issue_miss_fill         (issue_miss_fill),
      .miss_issue_fill_space   (miss_issue_fill_space),
      .lcache_mreq_rd_valid    (lcache_mreq_rd_valid),
      .lcache_mreq_rd_req      (lcache_mreq_rd_req),
      .mreq_lcache_rd_ready    (mreq_lcache_rd_ready),
      .slice_sarb_set_hold     (slice_sarb_set_hold),
      .miss_evt_eviction       (miss_evt_eviction),
      .miss_evt_set_hold       (miss_evt_set_hold),
      .miss_fflags_valid       (miss_fflags_valid),
      .miss_fflags             (miss_fflags)
  );

  // ISSUE
  lam_lcache_issue #(
      .LAM_PAIR(LAM_PAIR)
  ) u_issue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .intake_issue_ready_valid  (intake_issue_ready_valid),
      .intake_issue_ready        (intake_issue_ready),
      .lock_issue_route_valid    (lock_issue_route_valid),
      .lock_issue_route          (lock_issue_route),
      .lock_release_route_valid  (lock_release_route_valid),
      .lock_release_route        (lock_release_route),
      .lock_release_route_blocked(lock_release_route_blocked),
      .miss_issue_ready_valid    (miss_issue_ready_valid),
      .miss_issue_ready          (miss_issue_ready),
      .park_issue_ready_valid    (park_issue_ready_valid),
      .park_issue_ready          (park_issue_ready),
      .intake_issue_err_valid    (intake_issue_err_valid),
      .intake_issue_err          (intake_issue_err),
      .issue_intake_err_space    (issue_intake_err_space),
      .mreq_lcache_ret_valid     (mreq_lcache_ret_valid),
      .mreq_lcache_ret           (mreq_lcache_ret),
      .miss_issue_evict_valid    (miss_issue_evict_valid),
      .miss_issue_evict          (miss_issue_evict),
      .issue_miss_evict_pop      (issue_miss_evict_pop),
      .issue_miss_fill_valid     (issue_miss_fill_valid),
      .issue_miss_fill           (issue_miss_fill),
      .miss_issue_fill_space     (miss_issue_fill_space),
      .mreq_lcache_wr_can_req    (mreq_lcache_wr_can_req),
      .mreq_lcache_wr_can_wb     (mreq_lcache_wr_can_wb),
      .mreq_lcache_wr_slot       (mreq_lcache_wr_slot),
      .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid),
      .lcache_mreq_wr_alloc      (lcache_mreq_wr_alloc),
      .issue_tag_entry           (issue_tag_entry),
      .tag_issue_info            (tag_issue_info),
      .issue_tag_evict_entry     (issue_tag_evict_entry),
      .tag_issue_evict_poison    (tag_issue_evict_poison),
      .issue_tag_update_valid    (issue_tag_update_valid),
      .issue_tag_update          (issue_tag_update),
      .issue_tag_hosts_valid     (issue_tag_hosts_valid),
      .issue_tag_hosts           (issue_tag_hosts),
      .tag_issue_evict_hosts     (tag_issue_evict_hosts),
      .issue_tag_walk_entry      (issue_tag_walk_entry),
      .tag_issue_walk_hosts      (tag_issue_walk_hosts),
      .issue_lock_line_lock      (issue_lock_line_lock),
      .lock_issue_line           (lock_issue_line),
      .issue_lock_final_valid    (issue_lock_final_valid),
      .issue_lock_final_lock     (issue_lock_final_lock),
      .issue_lock_final_fill     (issue_lock_final_fill),
      .issue_lock_final_entry    (issue_lock_final_entry),
      .issue_lock_final_evict    (issue_lock_final_evict),
      .issue_lock_grant_lock     (issue_lock_grant_lock),
      .issue_lock_grant_host     (issue_lock_grant_host),
      .lock_issue_grantable      (lock_issue_grantable),
      .issue_lock_holder_valid   (issue_lock_holder_valid),
      .issue_lock_holder_add     (issue_lock_holder_add),
      .issue_lock_holder_lock    (issue_lock_holder_lock),
      .issue_lock_holder_host    (issue_lock_holder_host),
      .issue_rbuf_host_idx       (issue_rbuf_host_idx),
      .rbuf_issue_host           (rbuf_issue_host),
      .issue_rbuf_hold_valid     (issue_rbuf_hold_valid),
      .issue_rbuf_hold_idx       (issue_rbuf_hold_idx),
      .rbuf_issue_pair           (rbuf_issue_pair),
      .rbuf_issue_pair_entry     (rbuf_issue_pair_entry),
      .rbuf_issue_decided        (rbuf_issue_decided),
      .rbuf_issue_applied        (rbuf_issue_applied),
      .rbuf_issue_pair_out       (rbuf_issue_pair_out),
      .issue_rbuf_err_idx        (issue_rbuf_err_idx),
      .rbuf_issue_err_pair       (rbuf_issue_err_pair),
      .rbuf_issue_err_pair_entry (rbuf_issue_err_pair_entry),
      .issue_park_valid          (issue_park_valid),
      .issue_park_entry          (issue_park_entry),
      .issue_park_owner          (issue_park_owner),
      .pipe_issue_fp_valid       (pipe_issue_fp_valid),
      .pipe_issue_fp_entry       (pipe_issue_fp_entry),
      .flush_issue_valid         (flush_issue_valid),
      .flush_issue               (flush_issue),
      .flush_issue_urgent        (flush_issue_urgent),
      .issue_flush_take          (issue_flush_take),
      .issue_pipe_valid          (issue_pipe_valid),
      .issue_pipe_slot           (issue_pipe_slot),
      .issue_pipe_data           (issue_pipe_data)
  );

  // FLUSH
  // A FLUSH that failed the port's pair checks is a request error, and the
  // walk does not start.
  lam_op_e intake_flush_op;

  assign intake_flush_op = (sarb_slice_req.pair_err && (sarb_slice_req.req.op == OP_FLUSH))
      ? OP_READ : sarb_slice_req.req.op;

  lam_flush #(
      .LAM_CACHE_LINES(LAM_CACHE_LINES)
  ) u_flush (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .intake_flush_valid        (intake_rbuf_alloc),
      .intake_flush_rbuf         (rbuf_intake_idx),
      .intake_flush_host         (sarb_slice_req.host),
      .intake_flush_op           (intake_flush_op),
      .intake_flush_addr         (sarb_slice_req.req.addr),
      .intake_flush_length       (sarb_slice_req.req.data[LANE_W-1:0]),
      .pipe_resp_valid           (pipe_resp_valid),
      .pipe_resp_idx             (pipe_resp_idx),
      .pipe_resp_host            (pipe_resp.host),
      .flush_tag_scan_set        (flush_tag_scan_set),
      .tag_flush_scan_line       (tag_flush_scan_line),
      .flush_tag_walk_set        (flush_tag_walk_set),
      .tag_flush_walk_info       (tag_flush_walk_info),
      .flush_tag_hold_valid      (flush_tag_hold_valid),
      .flush_tag_hold_entry      (flush_tag_hold_entry),
      .flush_tag_dirty_valid     (flush_tag_dirty_valid),
      .flush_tag_dirty_entry     (flush_tag_dirty_entry),
      .flush_tag_wrote_valid     (flush_tag_wrote_valid),
      .flush_tag_wrote_entry     (flush_tag_wrote_entry),
      .miss_tag_grant_valid      (miss_tag_grant_valid),
      .miss_tag_grant_evict      (miss_tag_grant_evict),
      .tag_miss_victim_entry     (tag_miss_victim_entry),
      .issue_tag_update_valid    (issue_tag_update_valid),
      .issue_tag_update          (issue_tag_update),
      .flush_issue_valid         (flush_issue_valid),
      .flush_issue               (flush_issue),
      .flush_issue_urgent        (flush_issue_urgent),
      .issue_flush_take          (issue_flush_take),
      .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid),
      .lcache_mreq_wr_alloc_wb   (lcache_mreq_wr_alloc.writeback),
      .mreq_lcache_wr_slot       (mreq_lcache_wr_slot),
      .mreq_lcache_wr_done_valid (mreq_lcache_wr_done_valid),
      .mreq_lcache_wr_done       (mreq_lcache_wr_done),
      .mreq_flush_wr_fail_valid  (mreq_flush_wr_fail_valid),
      .mreq_flush_wr_fail_slot   (mreq_flush_wr_fail_slot),
      .mreq_flush_wr_fail_hosts  (mreq_flush_wr_fail_hosts),
      .slice_csr_trace_valid     (slice_csr_trace_valid),
      .slice_csr_trace           (slice_csr_trace)
  );

  // DATA PIPELINE
  lam_lcache_pipe #(
      .LAM_ECC        (LAM_ECC),
      .LAM_CACHE_LINES(LAM_CACHE_LINES)
  ) u_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .issue_pipe_valid        (issue_pipe_valid),
      .issue_pipe_slot         (issue_pipe_slot),
      .issue_pipe_data         (issue_pipe_data),
      .pipe_issue_fp_valid     (pipe_issue_fp_valid),
      .pipe_issue_fp_entry     (pipe_issue_fp_entry),
      .pipe_rbuf_rd_valid      (pipe_rbuf_rd_valid),
      .pipe_rbuf_rd_idx        (pipe_rbuf_rd_idx),
      .rbuf_pipe_rd_payload    (rbuf_pipe_rd_payload),
      .pipe_intake_rewrite_next(pipe_intake_rewrite_next),
      .pipe_alu_valid_d3       (pipe_alu_valid_d3),
      .pipe_alu_ctl_d3         (pipe_alu_ctl_d3),
      .pipe_alu_line_d3        (pipe_alu_line_d3),
      .pipe_alu_data_d3        (pipe_alu_data_d3),
      .alu_pipe_line_d3        (alu_pipe_line_d3),
      .alu_pipe_line_d4        (alu_pipe_line_d4),
      .alu_pipe_line_d5        (alu_pipe_line_d5),
      .alu_pipe_line_d6        (alu_pipe_line_d6),
      .alu_pipe_ret_d6         (alu_pipe_ret_d6),
      .alu_pipe_match_d6       (alu_pipe_match_d6),
      .alu_pipe_flags_d6       (alu_pipe_flags_d6),
      .pipe_tag_poison_valid   (pipe_tag_poison_valid),
      .pipe_tag_poison_entry   (pipe_tag_poison_entry),
      .pipe_retire_valid_d7    (pipe_retire_valid_d7),
      .pipe_retire_slot_d7     (pipe_retire_slot_d7),
      .pipe_retire_info_d7     (pipe_retire_info_d7),
      .pipe_retire_data_d7     (pipe_retire_data_d7),
      .pipe_retire_ret_d7      (pipe_retire_ret_d7),
      .pipe_retire_match_d7    (pipe_retire_match_d7),
      .pipe_retire_flags_d7    (pipe_retire_flags_d7),
      .pipe_evt_ecc_corr       (pipe_evt_ecc_corr),
      .pipe_evt_ecc_uncorr     (pipe_evt_ecc_uncorr),
      .pipe_csr_err_valid      (pipe_csr_err_valid),
      .pipe_csr_err            (pipe_csr_err)
  );

  // RETIREMENT AT D7
  lam_lcache_retire u_retire (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pipe_retire_valid_d7     (pipe_retire_valid_d7),
      .pipe_retire_slot_d7      (pipe_retire_slot_d7),
      .pipe_retire_info_d7      (pipe_retire_info_d7),
      .pipe_retire_data_d7      (pipe_retire_data_d7),
      .pipe_retire_ret_d7       (pipe_retire_ret_d7),
      .pipe_retire_match_d7     (pipe_retire_match_d7),
      .pipe_retire_flags_d7     (pipe_retire_flags_d7),
      .pipe_tag_flags_valid     (pipe_tag_flags_valid),
      .pipe_tag_flags           (pipe_tag_flags),
      .tag_pipe_flags           (tag_pipe_flags),
      .pipe_rbuf_wr_valid       (pipe_rbuf_wr_valid),
      .pipe_rbuf_wr_idx         (pipe_rbuf_wr_idx),
      .pipe_rbuf_wr_payload     (pipe_rbuf_wr_payload),
      .pipe_rbuf_release_valid  (pipe_rbuf_release_valid),
      .pipe_rbuf_release_idx    (pipe_rbuf_release_idx),
      .pipe_rbuf_done_valid     (pipe_rbuf_done_valid),
      .pipe_rbuf_done_idx       (pipe_rbuf_done_idx),
      .lcache_mreq_wr_data_valid(lcache_mreq_wr_data_valid),
      .lcache_mreq_wr_data      (lcache_mreq_wr_data),
      .mreq_lcache_wr_done_valid(mreq_lcache_wr_done_valid),
      .mreq_lcache_wr_done      (mreq_lcache_wr_done),
      .pipe_lock_final_valid    (pipe_lock_final_valid),
      .pipe_lock_final_lock     (pipe_lock_final_lock),
      .pipe_resp_valid          (pipe_resp_valid),
      .pipe_resp_idx            (pipe_resp_idx),
      .pipe_resp                (pipe_resp),
      .wdone_resp_valid         (wdone_resp_valid),
      .wdone_resp_idx           (wdone_resp_idx),
      .wdone_resp               (wdone_resp),
      .slice_csr_trace_valid    (slice_csr_trace_valid),
      .slice_csr_trace          (slice_csr_trace),
      .pipe_evt_hit             (pipe_evt_hit),
      .pipe_evt_miss            (pipe_evt_miss),
      .pipe_evt_writeback       (pipe_evt_writeback),
      .pipe_evt_fold            (pipe_evt_fold),
      .pipe_evt_grant_refused   (pipe_evt_grant_refused),
      .retire_park_valid        (retire_park_valid),
      .retire_park_entry        (retire_park_entry),
      .retire_park_rbuf         (retire_park_rbuf),
      .retire_park_vote         (retire_park_vote),
      .retire_park_out          (retire_park_out),
      .retire_park_final        (retire_park_final),
      .retire_pair_final_valid  (retire_pair_final_valid),
      .retire_pair_final_entry  (retire_pair_final_entry),
      .pipe_evt_pair_applied    (pipe_evt_pair_applied),
      .pipe_evt_pair_failed     (pipe_evt_pair_failed),
      .pipe_evt_pair_retry      (pipe_evt_pair_retry),
      .pipe_fflags_valid        (pipe_fflags_valid),
      .pipe_fflags              (pipe_fflags)
  );

  // TWO-LINE OPERATIONS
  if (LAM_PAIR) begin : gen_pair
    lam_pair_park #(
        .LAM_CACHE_LINES(LAM_CACHE_LINES)
    ) u_park (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .issue_park_valid       (issue_park_valid),
        .issue_park_entry       (issue_park_entry),
        .issue_park_owner       (issue_park_owner),
        .retire_park_valid      (retire_park_valid),
        .retire_park_entry      (retire_park_entry),
        .retire_park_rbuf       (retire_park_rbuf),
        .retire_park_vote       (retire_park_vote),
        .retire_park_out        (retire_park_out),
        .retire_park_final      (retire_park_final),
        .retire_pair_final_valid(retire_pair_final_valid),
        .retire_pair_final_entry(retire_pair_final_entry),
        .miss_park_set_hold     (slice_sarb_set_hold),
        .slice_pair_vote_valid  (slice_pair_vote_valid),
        .slice_pair_vote        (slice_pair_vote),
        .pair_slice_dec_valid   (pair_slice_dec_valid),
        .pair_slice_dec         (pair_slice_dec),
        .slice_pair_final_valid (slice_pair_final_valid),
        .slice_pair_final_entry (slice_pair_final_entry),
        .park_issue_ready_valid (park_issue_ready_valid),
        .park_issue_ready       (park_issue_ready),
        .park_rbuf_decided_valid(park_rbuf_decided_valid),
        .park_rbuf_decided_idx  (park_rbuf_decided_idx),
        .park_rbuf_applied      (park_rbuf_applied),
        .park_rbuf_out          (park_rbuf_out)
    );
  end else begin : gen_no_pair
    logic unused_pair_inputs;

    assign unused_pair_inputs = ^{pair_slice_dec_valid, pair_slice_dec, retire_park_valid,
        retire_park_entry, retire_park_rbuf, retire_park_vote, retire_park_out, retire_park_final,
        retire_pair_final_valid, retire_pair_final_entry, issue_park_valid, issue_park_entry,
        issue_park_owner};

    assign slice_pair_vote_valid = 1'b0;
    assign slice_pair_vote = '0;
    assign slice_pair_final_valid = 1'b0;
    assign slice_pair_final_entry = '0;
    assign park_issue_ready_valid = 1'b0;
    assign park_issue_ready = '0;
    assign park_rbuf_decided_valid = 1'b0;
    assign park_rbuf_decided_idx = '0;
    assign park_rbuf_applied = 1'b0;
    assign park_rbuf_out = PO_RETRY;
  end

  // ALU
  lam_alu #(
      .LAM_COMBINE(LAM_COMBINE),
      .LAM_HALF   (LAM_HALF),
      .LAM_CAS128 (LAM_CAS128)
  ) u_alu (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_alu_valid_d3(pipe_alu_valid_d3),
      .pipe_alu_ctl_d3  (pipe_alu_ctl_d3),
      .pipe_alu_line_d3 (pipe_alu_line_d3),
      .pipe_alu_data_d3 (pipe_alu_data_d3),
      .alu_pipe_line_d3 (alu_pipe_line_d3),
      .alu_pipe_line_d4 (alu_pipe_line_d4),
      .alu_pipe_line_d5 (alu_pipe_line_d5),
      .alu_pipe_valid_d6(alu_pipe_valid_d6),
      .alu_pipe_line_d6 (alu_pipe_line_d6),
      .alu_pipe_ret_d6  (alu_pipe_ret_d6),
      .alu_pipe_match_d6(alu_pipe_match_d6),
      .alu_pipe_flags_d6(alu_pipe_flags_d6)
  );

  // MEMORY MANAGER
  lam_mreq #(
      .SLICE_ID(SLICE_ID)
  ) u_mreq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lcache_mreq_rd_valid      (lcache_mreq_rd_valid),
      .lcache_mreq_rd_req        (lcache_mreq_rd_req),
      .mreq_lcache_rd_ready      (mreq_lcache_rd_ready),
      .mreq_lcache_ret_valid     (mreq_lcache_ret_valid),
      .mreq_lcache_ret           (mreq_lcache_ret),
      .mreq_lcache_wr_can_req    (mreq_lcache_wr_can_req),
      .mreq_lcache_wr_can_wb     (mreq_lcache_wr_can_wb),
      .mreq_lcache_wr_slot       (mreq_lcache_wr_slot),
      .lcache_mreq_wr_alloc_valid(lcache_mreq_wr_alloc_valid),
      .lcache_mreq_wr_alloc      (lcache_mreq_wr_alloc),
      .lcache_mreq_wr_data_valid (lcache_mreq_wr_data_valid),
      .lcache_mreq_wr_data       (lcache_mreq_wr_data),
      .mreq_lcache_wr_done_valid (mreq_lcache_wr_done_valid),
      .mreq_lcache_wr_done       (mreq_lcache_wr_done),
      .mreq_flush_wr_fail_valid  (mreq_flush_wr_fail_valid),
      .mreq_flush_wr_fail_slot   (mreq_flush_wr_fail_slot),
      .mreq_flush_wr_fail_hosts  (mreq_flush_wr_fail_hosts),
      .axi_awvalid               (axi_awvalid),
      .axi_awready               (axi_awready),
      .axi_aw                    (axi_aw),
      .axi_wvalid                (axi_wvalid),
      .axi_wready                (axi_wready),
      .axi_w                     (axi_w),
      .axi_bvalid                (axi_bvalid),
      .axi_bready                (axi_bready),
      .axi_b                     (axi_b),
      .axi_arvalid               (axi_arvalid),
      .axi_arready               (axi_arready),
      .axi_ar                    (axi_ar),
      .axi_rvalid                (axi_rvalid),
      .axi_rready                (axi_rready),
      .axi_r                     (axi_r),
      .mreq_csr_rd_err_valid     (mreq_csr_rd_err_valid),
      .mreq_csr_rd_err           (mreq_csr_rd_err),
      .mreq_csr_wr_err_valid     (mreq_csr_wr_err_valid),
      .mreq_csr_wr_err           (mreq_csr_wr_err),
      .mreq_evt_rd_err           (mreq_evt_rd_err),
      .mreq_evt_wr_err           (mreq_evt_wr_err),
      .mreq_evt_writeback_err    (mreq_evt_writeback_err),
      .mreq_evt_contained        (mreq_evt_contained),
      .mreq_contained            (mreq_contained)
  );

  // RESPONSES
  lam_resp u_resp (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pipe_resp_valid       (pipe_resp_valid),
      .pipe_resp_idx         (pipe_resp_idx),
      .pipe_resp             (pipe_resp),
      .wdone_resp_valid      (wdone_resp_valid),
      .wdone_resp_idx        (wdone_resp_idx),
      .wdone_resp            (wdone_resp),
      .pipe_resp_release     (pipe_rbuf_release_valid),
      .resp_rbuf_free_valid  (resp_rbuf_free_valid),
      .resp_rbuf_free_idx    (resp_rbuf_free_idx),
      .slice_hport_rsp_valid (slice_hport_rsp_valid),
      .slice_hport_rsp       (slice_hport_rsp),
      .hport_slice_rsp_credit(hport_slice_rsp_credit)
  );

  // SNOOP FILTER AND BI TRACKER
  if (LAM_BI) begin : gen_bi
    // recall slots of the filter, seen by the tracker only
    logic                    sfilt_bi_recall_valid;
    logic [RECALL_IDX_W-1:0] sfilt_bi_recall_slot;
    logic [ LINE_ADDR_W-1:0] sfilt_bi_recall_line;
    logic [   NUM_HOSTS-1:0] sfilt_bi_recall_hosts;
    logic                    bi_sfilt_recall_ready;
    logic                    bi_sfilt_recall_done_valid;
    logic [RECALL_IDX_W-1:0] bi_sfilt_recall_done_slot;

    // The end of a reservation is reported by lock entry, so its recall
    // slot is not needed here.
    logic [RECALL_IDX_W-1:0] unused_reserve_slot;

    assign unused_reserve_slot = sfilt_intake_reserve_slot;

    lam_sfilt #(
        .SETS    (LAM_SFILT_SETS),
        .SLICE_ID(SLICE_ID)
    ) u_sfilt (
        .clk                          (clk),
        .rst_n                        (rst_n),
        .intake_sfilt_lookup_valid    (intake_sfilt_lookup_valid),
        .intake_sfilt_lookup_line     (intake_sfilt_lookup_line),
        .sfilt_intake_hit             (sfilt_intake_hit),
        .sfilt_intake_way             (sfilt_intake_way),
        .sfilt_intake_holders         (sfilt_intake_holders),
        .sfilt_intake_recalling       (sfilt_intake_recalling),
        .sfilt_intake_recall_slot     (sfilt_intake_recall_slot),
        .intake_sfilt_pin_valid       (lock_sfilt_pin_valid),
        .intake_sfilt_pin_way         (lock_sfilt_pin_way),
        .intake_sfilt_reserve_valid   (intake_sfilt_reserve_valid),
        .intake_sfilt_reserve_lock    (intake_sfilt_reserve_lock),
        .sfilt_intake_reserve_done    (sfilt_intake_reserve_done),
        .sfilt_intake_reserve_wait    (sfilt_intake_reserve_wait),
        .sfilt_intake_reserve_way     (sfilt_intake_reserve_way),
        .sfilt_intake_reserve_slot    (sfilt_intake_reserve_slot),
        .lock_sfilt_release_valid     (lock_sfilt_release_valid),
        .lock_sfilt_release_line      (lock_sfilt_release_line),
        .lock_sfilt_release_way       (lock_sfilt_release_way),
        .lock_sfilt_release_holders   (lock_sfilt_release_holders),
        .sfilt_bi_recall_valid        (sfilt_bi_recall_valid),
        .sfilt_bi_recall_slot         (sfilt_bi_recall_slot),
        .sfilt_bi_recall_line         (sfilt_bi_recall_line),
        .sfilt_bi_recall_hosts        (sfilt_bi_recall_hosts),
        .bi_sfilt_recall_ready        (bi_sfilt_recall_ready),
        .bi_sfilt_recall_done_valid   (bi_sfilt_recall_done_valid),
        .bi_sfilt_recall_done_slot    (bi_sfilt_recall_done_slot),
        .sfilt_lock_recall_done_valid (sfilt_lock_recall_done_valid),
        .sfilt_lock_recall_done_slot  (sfilt_lock_recall_done_slot),
        .sfilt_lock_reserve_done_valid(sfilt_lock_reserve_done_valid),
        .sfilt_lock_reserve_done_lock (sfilt_lock_reserve_done_lock),
        .sfilt_lock_reserve_done_way  (sfilt_lock_reserve_done_way),
        .csr_sfilt_unresp             (csr_slice_unresp),
        .xtbl_sfilt_walk_valid        (xtbl_slice_walk_valid),
        .xtbl_sfilt_walk_extent       (xtbl_slice_walk_extent),
        .xtbl_sfilt_walk_hosts        (xtbl_slice_walk_hosts),
        .sfilt_intake_walk_hold       (sfilt_intake_walk_hold),
        .sfilt_xtbl_walk_done         (slice_xtbl_walk_done),
        .sfilt_evt_recall             (sfilt_evt_recall)
    );

    lam_bi_trk #(
        .SLICE_ID(SLICE_ID)
    ) u_bi_trk (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .lock_bi_req_valid         (lock_bi_req_valid),
        .lock_bi_req_lock          (lock_bi_req_lock),
        .lock_bi_req_line          (lock_bi_req_line),
        .lock_bi_req_hosts         (lock_bi_req_hosts),
        .bi_lock_req_ready         (bi_lock_req_ready),
        .bi_lock_done_valid        (bi_lock_done_valid),
        .bi_lock_done_lock         (bi_lock_done_lock),
        .sfilt_bi_recall_valid     (sfilt_bi_recall_valid),
        .sfilt_bi_recall_slot      (sfilt_bi_recall_slot),
        .sfilt_bi_recall_line      (sfilt_bi_recall_line),
        .sfilt_bi_recall_hosts     (sfilt_bi_recall_hosts),
        .bi_sfilt_recall_ready     (bi_sfilt_recall_ready),
        .bi_sfilt_recall_done_valid(bi_sfilt_recall_done_valid),
        .bi_sfilt_recall_done_slot (bi_sfilt_recall_done_slot),
        .slice_hport_bi_valid      (slice_hport_bi_valid),
        .slice_hport_bi            (slice_hport_bi),
        .hport_slice_bi_ready      (hport_slice_bi_ready),
        .hport_slice_bi_ack_valid  (hport_slice_bi_ack_valid),
        .hport_slice_bi_ack        (hport_slice_bi_ack),
        .csr_bi_timeout            (csr_slice_bi_timeout),
        .csr_unresp                (csr_slice_unresp),
        .bi_csr_timeout            (slice_csr_bi_timeout),
        .bi_csr_err_valid          (bi_csr_err_valid),
        .bi_csr_err                (bi_csr_err),
        .bi_evt_sent               (bi_evt_sent),
        .bi_evt_timeout            (bi_evt_timeout),
        .bi_evt_stray              (bi_evt_stray)
    );

  end else begin : gen_no_bi
    logic unused_bi_inputs;

    assign unused_bi_inputs = ^{hport_slice_bi_ready, hport_slice_bi_ack_valid, hport_slice_bi_ack,
        xtbl_slice_walk_valid, xtbl_slice_walk_extent, xtbl_slice_walk_hosts, csr_slice_bi_timeout,
        intake_sfilt_lookup_valid, intake_sfilt_lookup_line, lock_sfilt_pin_valid,
        lock_sfilt_pin_way, intake_sfilt_reserve_valid, intake_sfilt_reserve_lock,
        lock_sfilt_release_valid, lock_sfilt_release_line, lock_sfilt_release_way,
        lock_sfilt_release_holders, lock_bi_req_valid, lock_bi_req_lock, lock_bi_req_line,
        lock_bi_req_hosts, sfilt_intake_reserve_slot};

    assign sfilt_intake_hit = 1'b0;
    assign sfilt_intake_way = '0;
    assign sfilt_intake_holders = '0;
    assign sfilt_intake_recalling = 1'b0;
    assign sfilt_intake_recall_slot = '0;
    assign sfilt_intake_reserve_done = 1'b0;
    assign sfilt_intake_reserve_wait = 1'b0;
    assign sfilt_intake_reserve_way = '0;
    assign sfilt_intake_reserve_slot = '0;
    assign sfilt_intake_walk_hold = 1'b0;
    assign sfilt_lock_recall_done_valid = 1'b0;
    assign sfilt_lock_recall_done_slot = '0;
    assign sfilt_lock_reserve_done_valid = 1'b0;
    assign sfilt_lock_reserve_done_lock = '0;
    assign sfilt_lock_reserve_done_way = '0;
    assign sfilt_evt_recall = 1'b0;
    assign slice_xtbl_walk_done = 1'b1;
    assign bi_lock_req_ready = 1'b0;
    assign bi_lock_done_valid = 1'b0;
    assign bi_lock_done_lock = '0;
    assign slice_hport_bi_valid = '0;
    assign slice_hport_bi = '0;
    assign slice_csr_bi_timeout = '0;
    assign bi_csr_err_valid = 1'b0;
    assign bi_csr_err = '0;
    assign bi_evt_sent = 1'b0;
    assign bi_evt_timeout = 1'b0;
    assign bi_evt_stray = 1'b0;
  end

  // EVENTS AND ERRORS
  // Registered here, so the counters see each event two cycles late at most.
  lam_slice_evt_t evt;

  always_comb begin
    evt = '0;
    evt.request = intake_evt_request;
    evt.decode_err = intake_evt_decode_err;
    evt.access_err = intake_evt_access_err;
    evt.request_err = intake_evt_request_err;
    evt.hit = pipe_evt_hit;
    evt.miss = pipe_evt_miss;
    evt.eviction = miss_evt_eviction;
    evt.writeback = pipe_evt_writeback;
    evt.fold = pipe_evt_fold;
    evt.lock_full = intake_evt_lock_full;
    evt.set_hold = miss_evt_set_hold;
    evt.ecc_corr = pipe_evt_ecc_corr;
    evt.ecc_uncorr = pipe_evt_ecc_uncorr;
    evt.mem_read_err = mreq_evt_rd_err;
    evt.mem_write_err = mreq_evt_wr_err;
    evt.writeback_err = mreq_evt_writeback_err;
    evt.contained = mreq_evt_contained;
    evt.bi_sent = bi_evt_sent;
    evt.bi_timeout = bi_evt_timeout;
    evt.bi_stray = bi_evt_stray;
    evt.recall = sfilt_evt_recall;
    evt.grant_refused = pipe_evt_grant_refused;
    evt.pair_admitted = intake_evt_pair_admitted;
    evt.pair_applied = pipe_evt_pair_applied;
    evt.pair_failed = pipe_evt_pair_failed;
    evt.pair_retry = pipe_evt_pair_retry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_csr_evt <= '0;
      slice_csr_err_valid <= '0;
      slice_csr_fflags_valid <= 1'b0;
    end else begin
      slice_csr_evt <= evt;
      slice_csr_err_valid <= {
        bi_csr_err_valid, mreq_csr_wr_err_valid, mreq_csr_rd_err_valid, pipe_csr_err_valid,
        intake_err_valid
      };
      slice_csr_fflags_valid <= pipe_fflags_valid || miss_fflags_valid;
    end
  end

  always_ff @(posedge clk) begin
    slice_csr_err <= {bi_csr_err, mreq_csr_wr_err, mreq_csr_rd_err, pipe_csr_err, intake_err};
    slice_csr_fflags <= (pipe_fflags_valid ? pipe_fflags : '0) | (miss_fflags_valid ? miss_fflags : '0);
  end

  assign slice_csr_contained = mreq_contained;

  // The pipeline keeps its own stage valids, so the ALU's D6 valid is not needed.
  logic unused_alu_valid;

  assign unused_alu_valid = alu_pipe_valid_d6;

endmodule

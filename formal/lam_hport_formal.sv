// Formal harness of the host ports and the slice arbiter at reduced caps, with a model of each slice.
module lam_hport_formal
  import lam_pkg::*;
  import lam_lcache_pkg::*;
#(
    parameter int unsigned HOSTS = 2,
    parameter int unsigned CAP = 4,
    parameter int unsigned RESERVE = 2,
    parameter int unsigned ENTRIES = 6,  // request-buffer entries per slice
    parameter int unsigned TAGS = 8,  // tags the hosts use
    parameter bit TAG_MODEL = 1'b1,  // slices answer by tag, and no FLUSH is sent
    parameter int unsigned QUEUE_DEPTH = 8,  // port queue per slice

    localparam int unsigned SHARED = ENTRIES - HOSTS * RESERVE,
    localparam int unsigned USE_W = $clog2(CAP + 1),
    localparam int unsigned POOL_W = $clog2(SHARED + 1),
    localparam int unsigned CREDIT_W = $clog2(RSP_CREDITS + 1),
    localparam int unsigned NUM_TAGS = 2 ** TAG_W,
    localparam int unsigned POINTER_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1,  // port queue
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned SLOTS = 2 ** POINTER_W
) (
    input logic clk,

    input logic                                             xtbl_ready,
    input logic          [     HOSTS-1:0]                   host_req_valid,
    input lam_host_req_t [     HOSTS-1:0]                   host_req,
    input logic          [     HOSTS-1:0]                   host_rsp_ready,
    input logic                                             pending_valid,
    input logic          [  EXTENT_W-1:0]                   pending_extent,
    input logic          [NUM_SLICES-1:0][            31:0] set_hold,
    input logic          [NUM_SLICES-1:0][LOCK_ENTRIES-1:0] lock_busy,
    input logic          [NUM_SLICES-1:0]                   slice_ready,

    // slice responses and request-buffer frees
    input logic          [HOSTS-1:0][NUM_SLICES-1:0] rsp_valid,
    input lam_host_rsp_t [HOSTS-1:0][NUM_SLICES-1:0] rsp,
    input logic          [HOSTS-1:0][NUM_SLICES-1:0] free,

    // BI channel of host 0, the one port built with LAM_BI
    input logic                         bi_ready,
    input logic        [NUM_SLICES-1:0] slice_bi_valid,
    input lam_bi_t     [NUM_SLICES-1:0] slice_bi,
    input logic                         bi_ack_valid,
    input lam_bi_ack_t                  bi_ack,
    input logic                         unresp
);

  // RESET
  // Reset is held in the first cycle only.
  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started_q <= 1'b1;

  assign rst_n = started_q;

  // HOST PORTS AND ARBITER
  logic           [     HOSTS-1:0]                                          host_req_ready;
  logic           [     HOSTS-1:0]                                          host_rsp_valid;
  lam_host_rsp_t  [     HOSTS-1:0]                                          host_rsp;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                          sarb_valid;
  lam_host_req_t  [     HOSTS-1:0][NUM_SLICES-1:0]                          sarb_req;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][EXTENT_W-1:0]            sarb_extent;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][         4:0]            sarb_set;
  lam_lock_rows_t [     HOSTS-1:0][NUM_SLICES-1:0]                          sarb_lock_rows;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                          sarb_shared;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                          sarb_release;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                          sarb_pair;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                          sarb_pair_err;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                          grant;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                          credit;
  logic           [NUM_SLICES-1:0]                                          unused_slice_valid;
  lam_slice_req_t [NUM_SLICES-1:0]                                          unused_slice_req;
  logic                                                                     unused_pair_take;

  // Internal state read by the properties
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][     USE_W-1:0]            use_count;
  logic           [     HOSTS-1:0][  NUM_TAGS-1:0]                            tag_busy;
  logic           [     HOSTS-1:0]                                            ingress_valid;
  lam_host_req_t  [     HOSTS-1:0]                                            ingress;
  logic           [     HOSTS-1:0]                                            ingress_leave;
  logic           [     HOSTS-1:0]                                            flush_active;
  logic           [     HOSTS-1:0]                                            out_valid;
  logic           [     HOSTS-1:0][     TAG_W-1:0]                            out_tag;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                            credit_pending;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][   COUNT_W-1:0]            queue_count;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][ POINTER_W-1:0]            queue_read;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][ POINTER_W-1:0]            queue_write;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][     SLOTS-1:0][TAG_W-1:0] queue_tag;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][     SLOTS-1:0]            queue_flush;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][   COUNT_W-1:0]            route_count;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][           1:0]            rsp_count;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                            rsp_read;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0]                            rsp_write;
  logic           [     HOSTS-1:0][NUM_SLICES-1:0][           1:0][TAG_W-1:0] rsp_tag;
  logic           [NUM_SLICES-1:0][    POOL_W-1:0]                            pool;

  logic                     bi_valid;
  lam_bi_t                  bi;
  logic    [NUM_SLICES-1:0] slice_bi_ready;
  logic                     bi_open;
  logic                     bi_held;

  for (genvar host = 0; host < HOSTS; host++) begin : gen_host
    logic                     host_bi_valid;
    lam_bi_t                  host_bi;
    logic    [NUM_SLICES-1:0] host_slice_bi_ready;

    lam_hport #(
        .LAM_BI     (host == 0),
        .LAM_PAIR   (1'b0),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .CAP        (CAP),
        .RESERVE    (RESERVE)
    ) hport (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .xtbl_hport_ready        (xtbl_ready),
        .host_req_valid          (host_req_valid[host]),
        .host_req_ready          (host_req_ready[host]),
        .host_req                (host_req[host]),
        .host_rsp_valid          (host_rsp_valid[host]),
        .host_rsp_ready          (host_rsp_ready[host]),
        .host_rsp                (host_rsp[host]),
        .hport_sarb_valid        (sarb_valid[host]),
        .hport_sarb_req          (sarb_req[host]),
        .hport_sarb_extent       (sarb_extent[host]),
        .hport_sarb_set          (sarb_set[host]),
        .hport_sarb_lock_rows    (sarb_lock_rows[host]),
        .hport_sarb_shared       (sarb_shared[host]),
        .hport_sarb_release      (sarb_release[host]),
        .hport_sarb_pair         (sarb_pair[host]),
        .hport_sarb_pair_err     (sarb_pair_err[host]),
        .sarb_hport_grant        (grant[host]),
        .slice_hport_rsp_valid   (rsp_valid[host]),
        .slice_hport_rsp         (rsp[host]),
        .hport_slice_rsp_credit  (credit[host]),
        .slice_hport_free        (free[host]),
        .bi_valid                (host_bi_valid),
        .bi_ready                (host == 0 ? bi_ready : 1'b0),
        .bi                      (host_bi),
        .bi_ack_valid            (host == 0 ? bi_ack_valid : 1'b0),
        .bi_ack_ready            (),
        .bi_ack                  (host == 0 ? bi_ack : '0),
        .slice_hport_bi_valid    (host == 0 ? slice_bi_valid : '0),
        .slice_hport_bi          (host == 0 ? slice_bi : '0),
        .hport_slice_bi_ready    (host_slice_bi_ready),
        .hport_slice_bi_ack_valid(),
        .hport_slice_bi_ack      (),
        .csr_hport_unresp        (host == 0 ? unresp : 1'b0)
    );

    if (host == 0) begin : gen_bi
      assign bi_valid = host_bi_valid;
      assign bi = host_bi;
      assign slice_bi_ready = host_slice_bi_ready;
      assign bi_open = hport.gen_bi.bi_open_q;
      assign bi_held = hport.bi_valid_q;
    end

    assign use_count[host] = hport.use_q;
    assign tag_busy[host] = hport.tag_busy_q;
    assign ingress_valid[host] = hport.ingress_valid_q;
    assign ingress[host] = hport.ingress_q;
    assign ingress_leave[host] = hport.ingress_leave;
    assign flush_active[host] = hport.flush_active_q;
    assign out_valid[host] = hport.out_valid_q;
    assign out_tag[host] = hport.out_q.tag;
    assign credit_pending[host] = hport.credit_q;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_slice
      for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_queue_slot
        lam_host_req_t queued;

        assign queued = hport.gen_queue[slice].queue.storage_q[slot];
        assign queue_tag[host][slice][slot] = queued.tag;
        assign queue_flush[host][slice][slot] = (queued.op == OP_FLUSH);
      end

      for (genvar slot = 0; slot < 2; slot++) begin : gen_rsp_slot
        lam_host_rsp_t buffered;

        assign buffered = hport.gen_rsp_buffer[slice].rsp_buffer.storage_q[slot];
        assign rsp_tag[host][slice][slot] = buffered.tag;
      end

      assign queue_count[host][slice] = hport.gen_queue[slice].queue.count_q;
      assign queue_read[host][slice] = hport.gen_queue[slice].queue.read_pointer_q;
      assign queue_write[host][slice] = hport.gen_queue[slice].queue.write_pointer_q;
      assign route_count[host][slice] = hport.gen_queue[slice].route_queue.count_q;
      assign rsp_count[host][slice] = hport.gen_rsp_buffer[slice].rsp_buffer.count_q;
      assign rsp_read[host][slice] = hport.gen_rsp_buffer[slice].rsp_buffer.read_pointer_q;
      assign rsp_write[host][slice] = hport.gen_rsp_buffer[slice].rsp_buffer.write_pointer_q;
    end
  end

  lam_sarb #(
      .LAM_PAIR(1'b0),
      .HOSTS   (HOSTS),
      .ENTRIES (ENTRIES),
      .RESERVE (RESERVE)
  ) sarb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .hport_sarb_valid        (sarb_valid),
      .hport_sarb_req          (sarb_req),
      .hport_sarb_extent       (sarb_extent),
      .hport_sarb_set          (sarb_set),
      .hport_sarb_lock_rows    (sarb_lock_rows),
      .hport_sarb_shared       (sarb_shared),
      .hport_sarb_release      (sarb_release),
      .hport_sarb_pair         (sarb_pair),
      .hport_sarb_pair_err     (sarb_pair_err),
      .sarb_hport_grant        (grant),
      .xtbl_sarb_pending_valid (pending_valid),
      .xtbl_sarb_pending_extent(pending_extent),
      .slice_sarb_set_hold     (set_hold),
      .slice_sarb_lock_busy    (lock_busy),
      .sarb_slice_valid        (unused_slice_valid),
      .sarb_slice_req          (unused_slice_req),
      .slice_sarb_ready        (slice_ready),
      .pair_sarb_free          (1'b0),
      .pair_sarb_entry         ('0),
      .sarb_pair_take          (unused_pair_take)
  );

  assign pool = sarb.pool_q;
  assign flush_joined = gen_host[0].hport.flush_release;

  // SLICE MODEL
  // Per host and slice: the requests granted and not yet answered, by tag
  // in the tag model and as a count in both, the entries granted and not
  // yet freed, and the response credits. A response without a free keeps
  // its entry until a later free without a response.
  logic [HOSTS-1:0][NUM_SLICES-1:0][NUM_TAGS-1:0] slice_tags_q;
  logic [HOSTS-1:0][NUM_SLICES-1:0][USE_W:0] slice_count_q;
  logic [HOSTS-1:0][NUM_SLICES-1:0][USE_W:0] entry_count_q;
  logic [HOSTS-1:0][NUM_SLICES-1:0][CREDIT_W-1:0] credits_q;
  logic [HOSTS-1:0][NUM_TAGS-1:0] host_tags_q;  // left the ingress, response not taken
  logic [HOSTS-1:0] deliver;

  for (genvar host = 0; host < HOSTS; host++) begin : gen_deliver
    assign deliver[host] = host_rsp_valid[host] && host_rsp_ready[host];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_tags_q  <= '0;
      slice_count_q <= '0;
      entry_count_q <= '0;
      host_tags_q   <= '0;
      for (int host = 0; host < HOSTS; host++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          credits_q[host][slice] <= CREDIT_W'(RSP_CREDITS);
        end
      end
    end else begin
      for (int host = 0; host < HOSTS; host++) begin
        if (deliver[host]) begin
          host_tags_q[host][host_rsp[host].tag] <= 1'b0;
        end
        if (ingress_leave[host]) begin
          host_tags_q[host][ingress[host].tag] <= 1'b1;
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (rsp_valid[host][slice]) begin
            slice_tags_q[host][slice][rsp[host][slice].tag] <= 1'b0;
          end
          if (grant[host][slice]) begin
            slice_tags_q[host][slice][sarb_req[host][slice].tag] <= 1'b1;
          end
          slice_count_q[host][slice] <= slice_count_q[host][slice]
              + (USE_W + 1)'(grant[host][slice]) - (USE_W + 1)'(rsp_valid[host][slice]);
          entry_count_q[host][slice] <= entry_count_q[host][slice]
              + (USE_W + 1)'(grant[host][slice]) - (USE_W + 1)'(free[host][slice]);
          credits_q[host][slice] <= credits_q[host][slice]
              + CREDIT_W'(credit[host][slice]) - CREDIT_W'(rsp_valid[host][slice]);
        end
      end
    end
  end

  // ENVIRONMENT
  // Hosts use tags below TAGS. A slice answers only a request it holds,
  // only with a credit, and one host per cycle. It frees an entry of one
  // host per cycle, with the response or for an entry kept past its
  // response. In the tag model it answers with the tag of one of the
  // requests it holds, and no FLUSH is sent.
  int unsigned answered;
  int unsigned freed;

  always_comb begin
    answered = 0;
    freed = 0;
    if (!rst_n) begin
      assume (host_req_valid == '0);
      assume (rsp_valid == '0);
      assume (free == '0);
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        answered = 0;
        freed = 0;
        for (int host = 0; host < HOSTS; host++) begin
          answered += int'(rsp_valid[host][slice]);
          freed += int'(free[host][slice]);
        end
        assume (answered <= 1);
        assume (freed <= 1);
      end
      for (int host = 0; host < HOSTS; host++) begin
        if (host_req_valid[host]) begin
          assume (int'(host_req[host].tag) < TAGS);
          if (TAG_MODEL) begin
            assume (host_req[host].op != OP_FLUSH);
          end
        end
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (rsp_valid[host][slice]) begin
            assume (slice_count_q[host][slice] != '0);
            assume (credits_q[host][slice] != '0);
            if (TAG_MODEL) begin
              assume (slice_tags_q[host][slice][rsp[host][slice].tag]);
            end
          end
          if (free[host][slice] && !rsp_valid[host][slice]) begin
            assume (entry_count_q[host][slice] > slice_count_q[host][slice]);
          end
        end
      end
    end
  end

  // PROPERTIES
  int unsigned held[HOSTS][NUM_SLICES];
  int unsigned slice_total;
  int unsigned above_reserve;
  int unsigned holders;
  logic [HOSTS-1:0][NUM_SLICES-1:0][QUEUE_DEPTH-1:0][POINTER_W-1:0] queue_slot;

  // Storage slot of each queue place, counted from the head. The queue
  // wraps at its depth, which need not be a power of two.
  for (genvar host = 0; host < HOSTS; host++) begin : gen_place_host
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : gen_place_slice
      for (genvar place = 0; place < QUEUE_DEPTH; place++) begin : gen_place
        assign queue_slot[host][slice][place] = POINTER_W'(
            (int'(queue_read[host][slice]) + place) % QUEUE_DEPTH);
      end
    end
  end

  always_comb begin
    slice_total = 0;
    above_reserve = 0;
    holders = 0;
    for (int host = 0; host < HOSTS; host++) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        held[host][slice] = int'(entry_count_q[host][slice]);
      end
    end

    if (rst_n) begin
      // cap: a host never holds more than CAP entries of a slice, and its
      // count covers every entry that the slice holds for it
      for (int host = 0; host < HOSTS; host++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          assert (held[host][slice] <= CAP);
          assert (use_count[host][slice] == USE_W'(held[host][slice]));
          assert (slice_count_q[host][slice] <= entry_count_q[host][slice]);
        end
      end

      // reserve: the request buffer of a slice never holds more than
      // ENTRIES, and a host below its reserve still finds the rest of its
      // reserve free and is never held for a shared entry
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        slice_total   = 0;
        above_reserve = 0;
        for (int host = 0; host < HOSTS; host++) begin
          slice_total += held[host][slice];
          if (held[host][slice] > RESERVE) begin
            above_reserve += held[host][slice] - RESERVE;
          end
        end
        assert (slice_total <= ENTRIES);
        assert (int'(pool[slice]) + above_reserve == SHARED);
        for (int host = 0; host < HOSTS; host++) begin
          if (held[host][slice] < RESERVE) begin
            assert (slice_total + RESERVE - held[host][slice] <= ENTRIES);
            assert (!sarb_shared[host][slice]);
          end
        end
      end

      // credits, for the induction step
      for (int host = 0; host < HOSTS; host++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          assert (int'(credits_q[host][slice]) + int'(rsp_count[host][slice])
                  + int'(credit_pending[host][slice]) == RSP_CREDITS);
          assert (queue_count[host][slice] == route_count[host][slice]);
          assert (int'(queue_count[host][slice]) <= QUEUE_DEPTH);
          assert (int'(queue_read[host][slice]) < QUEUE_DEPTH);
          assert (int'(queue_write[host][slice])
                  == (int'(queue_read[host][slice]) + int'(queue_count[host][slice])) % QUEUE_DEPTH);
          assert (rsp_write[host][slice] == 1'(rsp_read[host][slice] + rsp_count[host][slice]));
        end
      end

      // room: a request other than a FLUSH leaves the ingress register once
      // its tag is free and its own slice's queue has room, whatever the
      // other slice's queue holds
      for (int host = 0; host < HOSTS; host++) begin
        if (ingress_valid[host] && ingress[host].op != OP_FLUSH
            && !tag_busy[host][ingress[host].tag]
            && int'(queue_count[host][ingress[host].addr[SLICE_BIT]]) < QUEUE_DEPTH) begin
          assert (ingress_leave[host]);
        end
      end

      // tags: a tag leaves the port only while no request of the host with
      // that tag is outstanding, a slice never holds two requests of a host
      // with one tag, and the host only receives responses for outstanding tags
      if (TAG_MODEL) begin
        for (int host = 0; host < HOSTS; host++) begin
          if (ingress_leave[host]) begin
            assert (!host_tags_q[host][ingress[host].tag]);
          end
          if (deliver[host]) begin
            assert (host_tags_q[host][host_rsp[host].tag]);
          end
          for (int slice = 0; slice < NUM_SLICES; slice++) begin
            if (grant[host][slice]) begin
              assert (!slice_tags_q[host][slice][sarb_req[host][slice].tag]);
            end
          end
        end

        // every outstanding tag is held in exactly one place, for the
        // induction step
        for (int host = 0; host < HOSTS; host++) begin
          assert (!flush_active[host]);
          assert (tag_busy[host] == host_tags_q[host]);
          if (ingress_valid[host]) begin
            assert (int'(ingress[host].tag) < TAGS && ingress[host].op != OP_FLUSH);
          end
          for (int slice = 0; slice < NUM_SLICES; slice++) begin
            assert (int'(slice_count_q[host][slice]) == $countones(slice_tags_q[host][slice]));
          end
          assert ((host_tags_q[host] >> TAGS) == '0);
          if (out_valid[host]) begin
            assert (int'(out_tag[host]) < TAGS);
          end
          for (int slice = 0; slice < NUM_SLICES; slice++) begin
            assert ((slice_tags_q[host][slice] >> TAGS) == '0);
            for (int place = 0; place < QUEUE_DEPTH; place++) begin
              if (place < int'(queue_count[host][slice])) begin
                assert (int'(queue_tag[host][slice][queue_slot[host][slice][place]]) < TAGS);
              end
            end
            for (int place = 0; place < 2; place++) begin
              if (place < int'(rsp_count[host][slice])) begin
                assert (int'(rsp_tag[host][slice][1'(rsp_read[host][slice]+1'(place))]) < TAGS);
              end
            end
          end
          for (int tag = 0; tag < TAGS; tag++) begin
            holders = int'(out_valid[host] && (out_tag[host] == TAG_W'(tag)));
            for (int slice = 0; slice < NUM_SLICES; slice++) begin
              holders += int'(slice_tags_q[host][slice][tag]);
              for (int place = 0; place < QUEUE_DEPTH; place++) begin
                if (place < int'(queue_count[host][slice])
                    && (queue_tag[host][slice][queue_slot[host][slice][place]] == TAG_W'(tag))) begin
                  holders++;
                end
              end
              for (int place = 0; place < 2; place++) begin
                if (place < int'(rsp_count[host][slice])
                    && (rsp_tag[host][slice][1'(rsp_read[host][slice] + 1'(place))]
                        == TAG_W'(tag))) begin
                  holders++;
                end
              end
            end
            assert (holders == int'(host_tags_q[host][tag]));
          end
          for (int slice = 0; slice < NUM_SLICES; slice++) begin
            for (int place = 0; place < QUEUE_DEPTH; place++) begin
              if (place < int'(queue_count[host][slice])) begin
                assert (!queue_flush[host][slice][queue_slot[host][slice][place]]);
              end
            end
          end
        end
      end
    end
  end

  // BI OUTPUT
  // A BI is held until it is taken or the host is marked, is presented
  // again after neither, and none is presented or loaded while the host is
  // marked. The mark acts on the output like a reset of it.
  logic    bi_wait_q;
  lam_bi_t bi_last_q;
  logic    bi_loaded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bi_wait_q   <= 1'b0;
      bi_loaded_q <= 1'b0;
    end else begin
      bi_wait_q   <= bi_valid && !bi_ready;
      bi_loaded_q <= (slice_bi_ready != '0);
    end
    bi_last_q <= bi;
  end

  always_comb begin
    if (rst_n) begin
      if (bi_wait_q) begin
        assert ((bi_valid && (bi == bi_last_q)) || unresp);
      end
      if (bi_valid) begin
        assert (bi_wait_q || bi_loaded_q);
      end
      if (unresp) begin
        assert (!bi_valid && (slice_bi_ready == '0));
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_bi_ready[slice]) begin
          assert (slice_bi_valid[slice]);
        end
      end

      // for the induction step
      if (!bi_open) begin
        assert (!bi_held);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (bi_wait_q && unresp && !bi_valid);
      cover (bi_wait_q && bi_valid && bi_ready);
      cover (held[0][0] == CAP);
      cover (held[0][0] == CAP && held[1][0] == RESERVE - 1);
      cover (pool[0] == '0 && held[1][0] < RESERVE && grant[1][0]);
      cover (deliver[0] && ingress_leave[0]);
      cover (grant[0][0] && free[0][0] && sarb_release[0][0]);
      cover (free[0][0] && !rsp_valid[0][0] && grant[1][0]);
      cover (rsp_count[0][1] == 2'd2);
      cover (int'(queue_count[0][0]) > 2 && grant[0][1]);
    end
  end

  if (!TAG_MODEL) begin : gen_flush_cover
    always_comb begin
      if (rst_n) begin
        cover (flush_joined);
        cover (int'(queue_count[0][0]) == QUEUE_DEPTH);
      end
    end
  end

endmodule

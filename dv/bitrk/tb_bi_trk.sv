// Unit testbench of lam_bi_trk: random requests and host behaviour against a pair-level reference.
module tb_bi_trk;
  import lam_pkg::*;

  localparam int unsigned SLICE_ID = 1;
  localparam logic SLICE_BIT_VALUE = 1'b1;
  localparam int unsigned SOURCE_W = $clog2(BI_SOURCES);
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DONE_LATENCY = LOCK_ENTRIES + 4;
  localparam int unsigned TIMEOUT_STAGES = 2;
  localparam int unsigned DRAIN_CYCLES = 600;

  typedef logic [NUM_HOSTS-1:0] host_mask_t;

  typedef struct {
    longint     due;
    lam_bi_id_t id;
  } ack_item_t;

  // PHASE SETTINGS
  typedef struct {
    string       name;
    int unsigned items;
    int unsigned request_percent;
    int unsigned timeout_low;
    int unsigned timeout_high;
    int unsigned ready_percent;
    int unsigned ack_delay_high;
    int unsigned slow_hosts;            // answer after up to four timeouts
    int unsigned stuck_hosts;           // never take a BI
    int unsigned stray_percent;
    int unsigned host_reset_percent;
    int unsigned other_mark_per_mille;  // the other slice marks a host
    bit          timeouts_allowed;
  } phase_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic                            lock_bi_req_valid;
  logic         [  LOCK_IDX_W-1:0] lock_bi_req_lock;
  logic         [ LINE_ADDR_W-1:0] lock_bi_req_line;
  host_mask_t                      lock_bi_req_hosts;
  logic                            bi_lock_req_ready;
  logic                            bi_lock_done_valid;
  logic         [  LOCK_IDX_W-1:0] bi_lock_done_lock;
  logic                            sfilt_bi_recall_valid;
  logic         [RECALL_IDX_W-1:0] sfilt_bi_recall_slot;
  logic         [ LINE_ADDR_W-1:0] sfilt_bi_recall_line;
  host_mask_t                      sfilt_bi_recall_hosts;
  logic                            bi_sfilt_recall_ready;
  logic                            bi_sfilt_recall_done_valid;
  logic         [RECALL_IDX_W-1:0] bi_sfilt_recall_done_slot;
  host_mask_t                      slice_hport_bi_valid;
  lam_bi_t      [   NUM_HOSTS-1:0] slice_hport_bi;
  host_mask_t                      hport_slice_bi_ready;
  host_mask_t                      hport_slice_bi_ack_valid;
  lam_bi_id_t   [   NUM_HOSTS-1:0] hport_slice_bi_ack;
  logic         [BI_TIMEOUT_W-1:0] csr_bi_timeout;
  host_mask_t                      csr_unresp;
  host_mask_t                      bi_csr_timeout;
  logic                            bi_csr_err_valid;
  lam_err_rec_t                    bi_csr_err;
  logic                            bi_evt_sent;
  logic                            bi_evt_timeout;
  logic                            bi_evt_stray;

  lam_bi_trk #(
      .SLICE_ID(SLICE_ID)
  ) dut (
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
      .csr_bi_timeout            (csr_bi_timeout),
      .csr_unresp                (csr_unresp),
      .bi_csr_timeout            (bi_csr_timeout),
      .bi_csr_err_valid          (bi_csr_err_valid),
      .bi_csr_err                (bi_csr_err),
      .bi_evt_sent               (bi_evt_sent),
      .bi_evt_timeout            (bi_evt_timeout),
      .bi_evt_stray              (bi_evt_stray)
  );

  // REFERENCE STATE
  // A source is outstanding from its request to its done report. A pair is
  // open until its BI_ACK, its timeout or its host's mark ends it, and sent
  // once a port has taken its BI.
  bit                            outstanding       [BI_SOURCES];
  bit                            ended             [BI_SOURCES];
  longint                        ended_cycle       [BI_SOURCES];
  bit                            gen               [BI_SOURCES];
  logic        [LINE_ADDR_W-1:0] line              [BI_SOURCES];
  longint                        asked_cycle       [BI_SOURCES];
  int unsigned                   timeout_of        [BI_SOURCES];
  host_mask_t                    open              [BI_SOURCES];
  host_mask_t                    sent              [BI_SOURCES];
  host_mask_t                    own_mark;
  host_mask_t                    stray_last;
  host_mask_t                    unresp_last;

  // timeout stage: uses busy in the tracker, uses due for their timeout, the
  // last source taken, the source taken in the cycle before and the hosts
  // whose timeout shows at the next edge
  bit                            use_busy          [BI_SOURCES];
  bit                            due               [BI_SOURCES];
  bit                            requested         [BI_SOURCES];
  int unsigned                   last_taken;
  bit                            stage_valid;
  int unsigned                   stage_source;
  host_mask_t                    timeout_expected;
  int unsigned                   timeout_source;
  bit                            line_busy         [logic        [LINE_ADDR_W-1:0]];

  // counts
  longint                        cycle = 0;
  int unsigned                   errors = 0;
  longint                        expected_sent;
  longint                        expected_timeouts;
  longint                        expected_strays;
  longint                        seen_sent;
  longint                        seen_timeouts;
  longint                        seen_strays;
  longint                        requests_made;
  longint                        dones_seen;
  longint                        acks_matched;
  longint                        empty_requests;

  // HOST MODELS
  ack_item_t                     ack_queue         [ NUM_HOSTS]                     [$];
  ack_item_t                     answered          [ NUM_HOSTS]                     [$];
  host_mask_t                    slow;
  host_mask_t                    stuck;
  host_mask_t                    unresp_q;
  host_mask_t                    unresp_clear;
  host_mask_t                    other_mark;
  phase_t                        phase;
  bit                            stimulus_on;
  bit                            in_phase;
  bit                            reference_on;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("bitrk: ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int unsigned source_of(lam_bi_id_t id);
    return {id.recall, id.index};
  endfunction

  function automatic bit id_known(lam_bi_id_t id);
    return (id.slice == SLICE_BIT_VALUE) && (!id.recall || int'(id.index) < RECALL_SLOTS);
  endfunction

  function automatic int unsigned lowest(host_mask_t hosts);
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (hosts[host]) return host;
    end
    return 0;
  endfunction

  task automatic reference_clear();
    for (int source = 0; source < BI_SOURCES; source++) begin
      outstanding[source] = 1'b0;
      ended[source] = 1'b0;
      gen[source] = 1'b0;
      open[source] = '0;
      sent[source] = '0;
      use_busy[source] = 1'b0;
      due[source] = 1'b0;
      requested[source] = 1'b0;
    end
    last_taken = 0;
    stage_valid = 1'b0;
    stage_source = 0;
    timeout_expected = '0;
    timeout_source = 0;
    line_busy.delete();
    own_mark = '0;
    stray_last = '0;
    unresp_last = '0;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      ack_queue[host].delete();
      answered[host].delete();
    end
    expected_sent = 0;
    expected_timeouts = 0;
    expected_strays = 0;
    seen_sent = 0;
    seen_timeouts = 0;
    seen_strays = 0;
    acks_matched = 0;
    empty_requests = 0;
  endtask

  // REFERENCE STEP
  // Runs at every edge on the values of the cycle that ends there. Outputs
  // first, which report the tracker's decisions of the cycle before, then
  // the inputs and port handshakes of this cycle. The timeout stage is
  // modelled source by source, so every timeout is expected in exactly one
  // cycle with exactly its hosts.
  always @(posedge clk) begin
    host_mask_t  marked;
    host_mask_t  strays;
    bit          use_end     [BI_SOURCES];
    bit          deadline_now[BI_SOURCES];
    bit          take_valid;
    int unsigned take_source;
    cycle++;
    if (rst_n && reference_on) begin
      seen_sent += longint'(bi_evt_sent);
      seen_timeouts += longint'(bi_evt_timeout);
      seen_strays += longint'(bi_evt_stray);

      // timeout of the cycle before
      if (bi_csr_timeout != timeout_expected) begin
        fail($sformatf("timeout of hosts %b, hosts %b of source %0d expected", bi_csr_timeout,
                       timeout_expected, timeout_source));
      end
      if (bi_csr_timeout != '0) begin
        if (!phase.timeouts_allowed) fail("timeout in a phase where every host answers in time");
        if (!bi_csr_err_valid || bi_csr_err.cls != ERR_BI_TIMEOUT) begin
          fail("timeout without its error record");
        end else begin
          if ({line[timeout_source], 6'b0} != bi_csr_err.addr[LINE_ADDR_W+5:0]) begin
            fail($sformatf("timeout record names line %h, source %0d has line %h", bi_csr_err.addr,
                           timeout_source, line[timeout_source]));
          end
          if (cycle - 1 < asked_cycle[timeout_source]
              + longint'(timeout_of[timeout_source] + TIMEOUT_STAGES)) begin
            fail($sformatf(
                 "source %0d timed out early: asked %0d, timeout %0d",
                 timeout_source,
                 asked_cycle[timeout_source],
                 timeout_of[timeout_source]
                 ));
          end
          if (bi_csr_err.host != HOST_W'(lowest(bi_csr_timeout))) begin
            fail("timeout record names another host than the lowest");
          end
        end
        expected_timeouts += longint'($countones(bi_csr_timeout));
        open[timeout_source] = '0;
        for (int source = 0; source < BI_SOURCES; source++) begin
          open[source] &= ~bi_csr_timeout;
        end
      end else if (stray_last != '0) begin
        if (!bi_csr_err_valid || bi_csr_err.cls != ERR_BI_STRAY
            || bi_csr_err.host != HOST_W'(lowest(
                stray_last
            )) || bi_csr_err.addr != '0) begin
          fail($sformatf("stray BI_ACKs of hosts %b without their record", stray_last));
        end
      end else if (bi_csr_err_valid) begin
        fail($sformatf("error record class %0d without a cause", bi_csr_err.cls));
      end
      own_mark = (own_mark | bi_csr_timeout) & ~unresp_last;

      // Uses that end, reach their deadline or are taken by the timeout
      // stage in this cycle. A use is due from the cycle after its deadline
      // until it is taken or ends, and the stage takes the first due use
      // after the last one taken, in source order.
      take_valid  = 1'b0;
      take_source = 0;
      for (int source = 0; source < BI_SOURCES; source++) begin
        use_end[source] = use_busy[source] && (open[source] == '0);
        deadline_now[source] = use_busy[source]
            && (cycle == asked_cycle[source] + longint'(timeout_of[source]));
        requested[source] = 1'b0;
      end
      for (int source = BI_SOURCES - 1; source >= 0; source--) begin
        if (due[source] && source > int'(last_taken)) begin
          take_valid  = 1'b1;
          take_source = source;
        end
      end
      if (!take_valid) begin
        for (int source = BI_SOURCES - 1; source >= 0; source--) begin
          if (due[source]) begin
            take_valid  = 1'b1;
            take_source = source;
          end
        end
      end

      // done reports
      if (bi_lock_done_valid) check_done(int'(bi_lock_done_lock));
      if (bi_sfilt_recall_done_valid) check_done(LOCK_ENTRIES + int'(bi_sfilt_recall_done_slot));

      // BI_ACKs, then marks. A mark ends its host's pairs at the end of its
      // first cycle, so a BI_ACK in that cycle still answers.
      marked = csr_unresp | own_mark;
      strays = '0;
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (hport_slice_bi_ack_valid[host]) begin
          automatic lam_bi_id_t  id = hport_slice_bi_ack[host];
          automatic int unsigned source = source_of(id);
          if (id_known(id) && open[source][host] && sent[source][host] && id.gen == gen[source]) begin
            open[source][host] = 1'b0;
            acks_matched++;
          end else begin
            strays[host] = 1'b1;
            expected_strays++;
          end
        end
      end
      stray_last = strays;
      for (int source = 0; source < BI_SOURCES; source++) begin
        open[source] &= ~marked;
      end

      // the timeout taken by the stage in the cycle before, shown at the
      // next edge
      timeout_expected = '0;
      timeout_source = stage_source;
      if (stage_valid && use_busy[stage_source]) begin
        timeout_expected = open[stage_source];
      end

      // BIs taken by the ports
      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (slice_hport_bi_valid[host] && marked[host]) begin
          fail($sformatf("BI offered to marked host %0d", host));
        end
        if (slice_hport_bi_valid[host] && hport_slice_bi_ready[host]) begin
          automatic lam_bi_t bi = slice_hport_bi[host];
          automatic int unsigned source = source_of(bi.id);
          expected_sent++;
          if (!id_known(bi.id)) begin
            fail($sformatf("BI to host %0d with a bad identifier %p", host, bi.id));
          end else if (!open[source][host] || sent[source][host]) begin
            fail($sformatf(
                 "BI to host %0d from source %0d, open %0b sent %0b",
                 host,
                 source,
                 open[source][host],
                 sent[source][host]
                 ));
          end else if (bi.id.gen != gen[source] || bi.line != line[source]) begin
            fail($sformatf(
                 "BI to host %0d from source %0d with gen %0d line %h",
                 host,
                 source,
                 bi.id.gen,
                 bi.line
                 ));
          end else begin
            sent[source][host] = 1'b1;
            take_bi(host, bi.id);
          end
        end
      end

      // requests
      if (lock_bi_req_valid) begin
        ask(int'(lock_bi_req_lock), lock_bi_req_line, lock_bi_req_hosts, marked);
      end
      if (sfilt_bi_recall_valid) begin
        ask(LOCK_ENTRIES + int'(sfilt_bi_recall_slot), sfilt_bi_recall_line, sfilt_bi_recall_hosts,
            marked);
      end

      // timeout stage state for the next cycle
      for (int source = 0; source < BI_SOURCES; source++) begin
        due[source] = (due[source] || deadline_now[source]) && !(take_valid && take_source == source)
            && use_busy[source] && !use_end[source];
        use_busy[source] = requested[source] || (use_busy[source] && !use_end[source]);
      end
      stage_valid = take_valid;
      if (take_valid) begin
        stage_source = take_source;
        last_taken   = take_source;
      end

      // ends
      for (int source = 0; source < BI_SOURCES; source++) begin
        if (outstanding[source] && !ended[source] && open[source] == '0) begin
          ended[source] = 1'b1;
          ended_cycle[source] = cycle;
        end
        if (outstanding[source] && ended[source]
            && cycle > ended_cycle[source] + DONE_LATENCY) begin
          fail($sformatf("source %0d ended at %0d and is not reported", source, ended_cycle[source]
               ));
          ended_cycle[source] = cycle;
        end
      end
    end
    unresp_last = csr_unresp;
  end

  task automatic check_done(int unsigned source);
    if (!outstanding[source]) begin
      fail($sformatf("done for source %0d that has not asked", source));
    end else if (!ended[source]) begin
      fail($sformatf("done for source %0d with open pairs %b", source, open[source]));
    end else begin
      outstanding[source] = 1'b0;
      line_busy.delete(line[source]);
      dones_seen++;
    end
  endtask

  task automatic ask(int unsigned source, logic [LINE_ADDR_W-1:0] request_line, host_mask_t hosts,
                     host_mask_t marked);
    if (outstanding[source]) fail($sformatf("source %0d asked twice", source));
    outstanding[source] = 1'b1;
    ended[source] = 1'b0;
    gen[source] = !gen[source];
    line[source] = request_line;
    asked_cycle[source] = cycle;
    timeout_of[source] = (csr_bi_timeout == '0) ? 1 : int'(csr_bi_timeout);
    open[source] = hosts & ~marked;
    sent[source] = '0;
    requested[source] = 1'b1;
    requests_made++;
    if (open[source] == '0) empty_requests++;
  endtask

  // A host answers every BI it takes, a slow one possibly after its timeout.
  task automatic take_bi(int unsigned host, lam_bi_id_t id);
    ack_item_t   item;
    int unsigned delay_high = slow[host] ? 4 * phase.timeout_high + 8 : phase.ack_delay_high;
    item.due = cycle + longint'($urandom_range(delay_high, 1));
    item.id  = id;
    ack_queue[host].push_back(item);
  endtask

  // CSR
  // The unresponsive register as the registers keep it: set by a timeout of
  // either slice, cleared by software. Timeouts are registered on entry
  // first, so a host is marked two cycles after its timeout shows.
  host_mask_t timeout_in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeout_in_q <= '0;
      unresp_q <= '0;
    end else begin
      timeout_in_q <= bi_csr_timeout | other_mark;
      unresp_q <= (unresp_q & ~unresp_clear) | timeout_in_q;
    end
  end

  assign csr_unresp = unresp_q;

  // STIMULUS
  // Driven on the falling edge from the reference state of the last edge.
  always @(negedge clk) begin
    lock_bi_req_valid = 1'b0;
    sfilt_bi_recall_valid = 1'b0;
    hport_slice_bi_ack_valid = '0;
    unresp_clear = '0;
    other_mark = '0;
    if (rst_n && stimulus_on) begin
      drive_requests();
    end
    if (rst_n && in_phase) begin
      drive_hosts();
    end
  end

  function automatic logic [LINE_ADDR_W-1:0] new_line();
    logic [LINE_ADDR_W-1:0] value;
    do begin
      value = {$urandom(), $urandom()};
    end while (line_busy.exists(
        value
    ));
    line_busy[value] = 1'b1;
    return value;
  endfunction

  function automatic host_mask_t new_hosts();
    host_mask_t  hosts;
    int unsigned shape = $urandom_range(99);
    if (shape < 8) return '0;
    if (shape < 40) return host_mask_t'(1) << $urandom_range(NUM_HOSTS - 1);
    hosts = host_mask_t'($urandom());
    // The lock table leaves marked hosts out. Half the requests keep them,
    // to show that the tracker drops them too.
    if ($urandom_range(1) == 0) hosts &= ~csr_unresp;
    return hosts;
  endfunction

  task automatic drive_requests();
    if (phase.items > 0 && $urandom_range(99) < phase.request_percent) begin
      int unsigned source = $urandom_range(LOCK_ENTRIES - 1);
      if (!outstanding[source]) begin
        lock_bi_req_valid = 1'b1;
        lock_bi_req_lock  = LOCK_IDX_W'(source);
        lock_bi_req_line  = new_line();
        lock_bi_req_hosts = new_hosts();
        phase.items--;
      end
    end
    if (phase.items > 0 && $urandom_range(99) < phase.request_percent / 4) begin
      int unsigned slot = $urandom_range(RECALL_SLOTS - 1);
      if (!outstanding[LOCK_ENTRIES+slot]) begin
        sfilt_bi_recall_valid = 1'b1;
        sfilt_bi_recall_slot  = RECALL_IDX_W'(slot);
        sfilt_bi_recall_line  = new_line();
        sfilt_bi_recall_hosts = new_hosts();
        phase.items--;
      end
    end
    if ($urandom_range(999) == 0) begin
      csr_bi_timeout = BI_TIMEOUT_W'($urandom_range(phase.timeout_high, phase.timeout_low));
    end
  endtask

  task automatic drive_hosts();
    if ($urandom_range(999) < phase.other_mark_per_mille) begin
      other_mark[$urandom_range(NUM_HOSTS-1)] = 1'b1;
    end
    for (int host = 0; host < NUM_HOSTS; host++) begin
      hport_slice_bi_ready[host] = !stuck[host] && ($urandom_range(99) < phase.ready_percent);

      // software resets a marked host, then clears its mark
      if (unresp_q[host] && $urandom_range(999) < phase.host_reset_percent * 10) begin
        ack_queue[host].delete();
        unresp_clear[host] = 1'b1;
        continue;
      end

      if ($urandom_range(99) < phase.stray_percent) begin
        hport_slice_bi_ack_valid[host] = 1'b1;
        hport_slice_bi_ack[host] = stray_id(host);
      end else if (ack_queue[host].size() > 0 && ack_queue[host][0].due <= cycle) begin
        ack_item_t item = ack_queue[host].pop_front();
        hport_slice_bi_ack_valid[host] = 1'b1;
        hport_slice_bi_ack[host] = item.id;
        answered[host].push_back(item);
        if (answered[host].size() > 16) void'(answered[host].pop_front());
      end
    end
  endtask

  // STRAY BI_ACKS
  // Old generations, repeats, answers ahead of the BI, other slices and
  // recall numbers past the last slot.
  function automatic lam_bi_id_t stray_id(int unsigned host);
    lam_bi_id_t  id;
    int unsigned source = $urandom_range(BI_SOURCES - 1);
    id.slice = SLICE_BIT_VALUE;
    id.recall = source >= LOCK_ENTRIES;
    id.index = LOCK_IDX_W'(source);
    id.gen = gen[source];
    case ($urandom_range(
        4
    ))
      0: id.gen = !gen[source];
      1:
      if (answered[host].size() > 0)
        id = answered[host][$urandom_range(answered[host].size()-1)].id;
      2: begin
        for (int other = 0; other < BI_SOURCES; other++) begin
          if (open[other][host] && !sent[other][host]) begin
            id.recall = other >= LOCK_ENTRIES;
            id.index = LOCK_IDX_W'(other);
            id.gen = gen[other];
          end
        end
      end
      3: id.slice = !SLICE_BIT_VALUE;
      default: begin
        id.recall = 1'b1;
        id.index  = LOCK_IDX_W'($urandom_range(127, RECALL_SLOTS));
      end
    endcase
    return id;
  endfunction

  // PHASES
  task automatic run_phase(phase_t settings);
    int unsigned idle;
    phase = settings;
    slow  = '0;
    stuck = '0;
    for (int count = 0; count < int'(settings.slow_hosts); count++)
      slow[$urandom_range(NUM_HOSTS-1)] = 1'b1;
    for (int count = 0; count < int'(settings.stuck_hosts); count++)
      stuck[$urandom_range(NUM_HOSTS-1)] = 1'b1;
    csr_bi_timeout = BI_TIMEOUT_W'($urandom_range(settings.timeout_high, settings.timeout_low));
    begin
      longint requests_before = requests_made;
      longint dones_before = dones_seen;
      longint requests_in_phase;
      longint dones_in_phase;
      in_phase = 1'b1;
      stimulus_on = 1'b1;
      while (phase.items > 0) @(posedge clk);
      stimulus_on = 1'b0;

      // drain: every source reported and every backlog pulsed
      idle = 0;
      while (idle < DRAIN_CYCLES) begin
        bit busy = 1'b0;
        @(posedge clk);
        for (int source = 0; source < BI_SOURCES; source++) busy |= outstanding[source];
        for (int host = 0; host < NUM_HOSTS; host++) busy |= (ack_queue[host].size() > 0);
        idle = busy ? 0 : idle + 1;
        if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end of phase %s", phase.name);
      end
      in_phase = 1'b0;
      repeat (DRAIN_CYCLES) @(posedge clk);

      if (seen_sent != expected_sent)
        fail($sformatf("%0d BIs taken, %0d sent pulses", expected_sent, seen_sent));
      if (seen_timeouts != expected_timeouts) begin
        fail($sformatf("%0d pairs timed out, %0d timeout pulses", expected_timeouts, seen_timeouts
             ));
      end
      // Strays faster than one a cycle saturate the tracker's count, so only
      // an upper bound holds for them.
      if (phase.stray_percent * NUM_HOSTS < 100 ? seen_strays != expected_strays
          : seen_strays > expected_strays) begin
        fail($sformatf("%0d stray BI_ACKs, %0d stray pulses", expected_strays, seen_strays));
      end
      requests_in_phase = requests_made - requests_before;
      dones_in_phase = dones_seen - dones_before;
      if (dones_in_phase != requests_in_phase) begin
        fail($sformatf("%0d requests, %0d done reports", requests_in_phase, dones_in_phase));
      end
      $display(
          "bitrk: phase %s, %0d requests (%0d empty), %0d BIs, %0d answers, %0d timeouts, %0d strays",
          phase.name, requests_made - requests_before, empty_requests, expected_sent, acks_matched,
          expected_timeouts, expected_strays);
      $display("bitrk: pulses of %s: %0d sent, %0d timeout, %0d stray", phase.name, seen_sent,
               seen_timeouts, seen_strays);
    end
  endtask

  task automatic engine_reset();
    rst_n = 1'b0;
    reference_on = 1'b0;
    repeat (3) @(posedge clk);
    reference_clear();
    @(negedge clk);
    rst_n = 1'b1;
    reference_on = 1'b1;
  endtask

  initial begin
    int unsigned items;
    other_mark = '0;
    if (!$value$plusargs("items=%d", items)) items = 3000;
    hport_slice_bi_ready = '0;
    hport_slice_bi_ack_valid = '0;
    hport_slice_bi_ack = '0;
    lock_bi_req_valid = 1'b0;
    sfilt_bi_recall_valid = 1'b0;
    csr_bi_timeout = BI_TIMEOUT_RESET;
    unresp_clear = '0;
    stimulus_on = 1'b0;
    in_phase = 1'b0;
    reference_on = 1'b0;
    reference_clear();
    engine_reset();

    // name, items, request %, timeout range, ready %, answer delay, slow, stuck,
    // stray %, host reset per mille / 10, other slice's marks per mille, timeouts allowed
    run_phase('{"answered", items, 60, 4000, 8000, 70, 40, 0, 0, 0, 0, 0, 1'b0});
    engine_reset();
    run_phase('{"backpressure", items, 90, 4000, 8000, 15, 120, 0, 0, 0, 0, 0, 1'b0});
    engine_reset();
    run_phase('{"timeouts", items, 40, 30, 300, 60, 40, 2, 1, 3, 2, 3, 1'b1});
    engine_reset();
    run_phase('{"strays", items, 40, 200, 600, 60, 60, 1, 0, 10, 5, 2, 1'b1});
    engine_reset();
    run_phase('{"stray_flood", items / 4, 40, 200, 600, 60, 60, 0, 0, 60, 5, 0, 1'b1});
    engine_reset();
    run_phase('{"short_timeouts", items / 4, 30, 0, 2, 80, 4, 0, 0, 2, 20, 2, 1'b1});

    if (errors != 0) $fatal(1, "bitrk: %0d errors", errors);
    $display("bitrk: passed");
    $finish;
  end

  initial begin
    #(longint'(WATCHDOG_CYCLES) * 10ns);
    $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule

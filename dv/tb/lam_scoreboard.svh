// A half's vote, as the replay finds it
typedef enum {
  VOTE_YES,
  VOTE_POISON,
  VOTE_COMPARE,
  VOTE_MEM_ERR,
  VOTE_RETRY,
  VOTE_INTAKE
} lam_vote_e;

typedef class lam_event;

class lam_txn;
  int unsigned host;
  lam_host_req_t req;
  longint unsigned index;  // accept count of its host
  longint unsigned accept_cycle;
  int unsigned records;  // a FLUSH gets one from each slice
  bit traced;
  longint unsigned record_cycle;
  bit miss;
  bit free_mem_err;  // a FLUSH half free to count a failure reported ST_MEM_ERR
  lam_fflags_t walk_flags[NUM_SLICES];  // of a FLUSH's walk writebacks, per slice
  bit walk_failed[NUM_SLICES];  // a walk writeback of the FLUSH failed in the slice
  bit expected_valid;
  lam_host_rsp_t expected;
  bit responded;
  lam_host_rsp_t actual;
  longint unsigned present_cycle;
  longint unsigned response_cycle;
  bit may_refuse;  // READ_S: a condition that allows grant 0 held at some cycle
  bit refuse_if_marked;  // READ_S: its host may have been marked while it was open
  // two-line operations
  bit port_err;  // failed the pair checks of its port
  lam_txn partner;  // the other half of an admitted pair
  bit probed;
  lam_vote_e vote;  // of a WRITE or fetching half, at its probe
  bit entry_seen;
  logic [PAIR_IDX_W-1:0] entry;
  lam_event op_event;  // its TR_OP, once routed to the replay
  int unsigned halves_played;  // records of a FLUSH that failed the pair checks
  bit torn_done;
  logic [63:0] torn_version;
endclass

class lam_write_job;
  lam_trace_kind_e kind;
  int slice;
  line_t line;
  longint unsigned record_cycle;
  int unsigned attempts;
  logic [AXI_ID_W-1:0] first_id;
  logic [1:0] first_resp;
  logic [1:0] final_resp;
  longint unsigned first_cycle;  // of each write response
  longint unsigned final_cycle;
  bit first_user;
  logic [DATA_W-1:0] image_data;  // memory line after the last attempt
  bit image_poison;
  bit done;
  bit walk;  // a FLUSH walk writeback
endclass

typedef struct {
  int slice;
  logic [1:0] resp;
  logic [DATA_W-1:0] data;
  bit poison;
  bit contained;  // returned after its slice entered containment
  longint unsigned cycle;
} lam_read_result_t;

typedef struct {
  int slice;
  logic [AXI_ID_W-1:0] id;
  logic [1:0] resp;
  lam_axi_w_t w;
  logic [DATA_W-1:0] image_data;
  bit image_poison;
  longint unsigned cycle;
} lam_write_result_t;

// A failed writeback attempt with the hosts whose posted ops it carried,
// waiting for each of those hosts' next FLUSH half in the slice.
typedef struct {
  logic [NUM_HOSTS-1:0] hosts;
  longint unsigned cycle;
} lam_flag_failure_t;

typedef enum {
  EV_RECORD,
  EV_EXTENT,
  EV_MARK,
  EV_UNMARK
} lam_event_kind_e;

class lam_event;
  lam_event_kind_e kind;
  int slice;
  longint unsigned cycle;
  lam_trace_t rec;
  lam_txn txn;
  lam_write_job job;
  bit has_read;
  lam_read_result_t read;
  int unsigned extent;
  lam_extent_t value;
  bit pair_step;  // the TR_OP that completes a pair, played with its partner's
  bit pair_alone;  // a pair half's TR_OP played on its own, see route()
endclass

// The BI channels and the APB requester as seen at one edge.
typedef struct packed {
  logic [NUM_HOSTS-1:0] valid;
  logic [NUM_HOSTS-1:0] ready;
  lam_bi_t [NUM_HOSTS-1:0] bis;
  logic [NUM_HOSTS-1:0] ack_valid;
  logic [NUM_HOSTS-1:0] ack_ready;
  lam_bi_ack_t [NUM_HOSTS-1:0] acks;
  logic psel;
  logic penable;
  logic pwrite;
  logic pready;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W-1:0] prdata;
} lam_bi_port_t;

// A BI from the cycle in which it is first valid at its port until it ends.
class lam_bi_seen;
  int unsigned host;
  lam_bi_t bi;
  longint unsigned first_cycle;
  longint unsigned earliest_request;  // no request of its BIs before this cycle
  bit taken;
  longint unsigned taken_cycle;
  bit answered;
  longint unsigned ack_cycle;
  bit timed_out;  // ended without its BI_ACK, by a timeout or a mark
  bit checked;
  bit holder_at_end;  // its host was a recorded holder when it ended
  bit host_marked;  // its host was surely marked when it was first valid
  longint unsigned first_timeout;  // earliest cycle its timeout can be taken
  longint unsigned latest_mark;  // latest cycle of the mark if never answered, timeouts waiting aside
endclass

// A check that fails unless its host was marked in the cycle given. It waits
// for a BI_UNRESP read to tell.
typedef struct {
  int unsigned host;
  longint unsigned at;
  string message;
  bit possible;  // met by a mark that may come by its cycle
} lam_mark_check_t;

class lam_scoreboard;

  // BUILD
  bit combine;
  bit half;
  bit ecc;
  bit cas128;
  bit bi = lam_cfg_pkg::LAM_BI;
  bit pair = lam_cfg_pkg::LAM_PAIR;

  int unsigned errors;
  int unsigned error_limit = 20;
  bit errors_expected;  // a checker test: failures are counted and printed as notes
  bit sample_ports = 1'b1;
  int model_errors;
  bit verbose;
  longint unsigned cycle;

  // ACCEPTED REQUESTS, IN ACCEPT ORDER PER HOST
  lam_txn outstanding[NUM_HOSTS][$];
  longint unsigned accept_count[NUM_HOSTS];
  // A host holds at most HOST_CAP entries of a slice from grant to response.
  // The port adds nine requests ahead of the grant and three responses
  // behind the slice, which the ports see as accepted and unanswered.
  localparam int unsigned PortHeld = 12;
  localparam int unsigned HostOpenLimit = HOST_CAP + PortHeld;
  int unsigned in_use[NUM_HOSTS][NUM_SLICES];  // accepted, not yet answered
  int unsigned max_in_use[NUM_HOSTS][NUM_SLICES];

  // ORDER AND OWNERSHIP STATE
  longint unsigned last_index[logic [HOST_W+LINE_ADDR_W-1:0]];
  longint unsigned last_response[logic [HOST_W+LINE_ADDR_W-1:0]];
  logic [SEQ_W-1:0] last_seq[line_t];
  int unsigned owner_writes[line_t];  // WRITE miss or poison rewrite not yet answered

  // MEMORY TRAFFIC NOT YET MATCHED TO RECORDS
  lam_read_result_t reads[line_t][$];
  lam_write_job write_jobs[line_t][$];
  lam_write_result_t write_results[line_t][$];
  bit contained[NUM_SLICES];
  longint unsigned failed_writebacks[NUM_SLICES][$];  // cycles of failed writeback attempts
  lam_flag_failure_t flag_failures[NUM_SLICES][$];
  lam_write_job walk_written[line_t];  // last walk writeback, while nothing may have changed the line since
  longint unsigned walk_failed_at[line_t];  // write response of the line's last failed walk attempt
  longint unsigned walk_answered_at[line_t];  // last write response of the line's walk writebacks
  // A failure answered less than WalkFailLead cycles before a walk
  // writeback record may take effect after that slot issued, so the record
  // is then no proof that the line is Clean. Nor is a walk writeback with
  // WUSER 1 in a build with ECC, whose slot may have found a double-bit
  // error that leaves the line Dirty.
  localparam int unsigned WalkFailLead = 20;

  // REPLAY THROUGH THE REFERENCE MODEL, IN TRACE ORDER
  lam_event replay[$];

  // MEASUREMENTS
  longint unsigned op_records[NUM_SLICES];
  longint unsigned all_records[NUM_SLICES];
  longint unsigned kind_records[NUM_SLICES][8];
  longint unsigned status_records[NUM_SLICES][8];
  longint unsigned hit_records[NUM_SLICES];
  longint unsigned fetch_add_records[NUM_SLICES];
  longint unsigned miss_records[NUM_SLICES];
  longint unsigned read_errors[NUM_SLICES];
  longint unsigned write_miss_errors[NUM_SLICES];
  longint unsigned writeback_errors[NUM_SLICES];
  longint unsigned responses;
  longint unsigned checked;
  longint unsigned last_latency[NUM_HOSTS];
  bit last_miss[NUM_HOSTS];
  longint unsigned max_hit_latency;
  longint unsigned hit_responses;
  longint unsigned line_latency[line_t];  // longest, accept to response valid

  function new(bit combine, bit half, bit ecc, bit cas128);
    this.combine = combine;
    this.half = half;
    this.ecc = ecc;
    this.cas128 = cas128;
    torn = new(this);
  endfunction

  function void fail(string message);
    errors++;
    if (errors_expected) begin
      $display("[%0d] expected failure: %s", cycle, message);
      return;
    end
    $error("[%0d] %s", cycle, message);
    if (errors >= error_limit) $fatal(1, "too many errors");
  endfunction

  function bit status_is_error(lam_status_e status);
    return status inside {ST_DECODE_ERR, ST_ACCESS_ERR, ST_REQUEST_ERR};
  endfunction

  function logic [HOST_W+LINE_ADDR_W-1:0] host_line(int unsigned host, line_t line);
    return {HOST_W'(host), line};
  endfunction

  // HOST PORTS
  function void accept(int unsigned host, lam_host_req_t req, longint unsigned cycle);
    lam_txn txn = new();
    txn.host = host;
    txn.req = req;
    txn.index = accept_count[host]++;
    txn.accept_cycle = cycle;
    outstanding[host].push_back(txn);
    pair_accept(txn);
    bi_accept(txn);
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (req.op != OP_FLUSH && s != slice_of(line_of(req.addr))) continue;
      in_use[host][s]++;
      if (in_use[host][s] > max_in_use[host][s]) max_in_use[host][s] = in_use[host][s];
      if (in_use[host][s] == HostOpenLimit + 1)
        fail($sformatf("host %0d has %0d requests unanswered in slice %0d, above its cap of %0d and %0d in the port",
                       host, in_use[host][s], s, HOST_CAP, PortHeld));
    end
    if (verbose)
      $display("[%0d] accept host %0d tag %0d %s.%s addr 0x%0h poison %b mask 0x%h data 0x%h", cycle, host, req.tag,
               req.op.name(), req.etype.name(), req.addr, req.poison, req.mask, req.data);
  endfunction

  function void response(int unsigned host, lam_host_rsp_t rsp, longint unsigned present_cycle,
                         longint unsigned cycle);
    lam_txn txn = find_response(host, rsp);
    if (txn == null) begin
      fail($sformatf("host %0d: response with tag %0d and no request outstanding", host, rsp.tag));
      return;
    end
    if (verbose)
      $display("[%0d] response host %0d tag %0d %s", cycle, host, rsp.tag, rsp.status.name());

    txn.responded = 1'b1;
    txn.actual = rsp;
    txn.present_cycle = present_cycle;
    txn.response_cycle = cycle;
    responses++;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (txn.req.op != OP_FLUSH && s != slice_of(line_of(txn.req.addr))) continue;
      in_use[host][s]--;
    end

    if (!txn.traced) fail($sformatf("host %0d tag %0d: response before the request's trace record", host, rsp.tag));
    else if (txn.record_cycle > present_cycle)
      fail($sformatf("host %0d tag %0d: response valid at %0d, its trace record only at %0d", host, rsp.tag,
                     present_cycle, txn.record_cycle));

    // one host, one line: responses in accept order
    if (txn.req.op != OP_FLUSH && !status_is_error(rsp.status)) begin
      logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(host, line_of(txn.req.addr));
      if (last_response.exists(key) && txn.index < last_response[key])
        fail($sformatf("host %0d tag %0d: response overtook a later request to line 0x%0h", host, rsp.tag,
                       line_of(txn.req.addr)));
      else last_response[key] = txn.index;
    end

    last_latency[host] = present_cycle - txn.accept_cycle;
    last_miss[host] = txn.miss;
    if (txn.req.op != OP_FLUSH) begin
      line_t line = line_of(txn.req.addr);
      if (!line_latency.exists(line) || line_latency[line] < last_latency[host]) line_latency[line] = last_latency[host];
    end
    if (txn.traced && !txn.miss && txn.req.op != OP_FLUSH && !status_is_error(rsp.status)) begin
      hit_responses++;
      if (last_latency[host] > max_hit_latency) max_hit_latency = last_latency[host];
    end
    bi_response(txn);
    torn.response(txn);
    if (txn.expected_valid) compare(txn);
  endfunction

  // The request of a response is the first one unanswered with its tag,
  // and with its pair and half where those tell the halves of a pair apart.
  // The two halves of an admitted pair may answer in either order, but any
  // other request with the tag answers only after every earlier one.
  function lam_txn find_response(int unsigned host, lam_host_rsp_t rsp);
    lam_txn first;
    lam_txn txn;
    for (int i = 0; i < outstanding[host].size(); i++) begin
      lam_txn candidate = outstanding[host][i];
      if (candidate.responded || candidate.req.tag != rsp.tag) continue;
      if (first == null) first = candidate;
      if (rsp.pair == candidate.req.pair && (!rsp.pair || rsp.half == candidate.req.addr[SLICE_BIT])) begin
        txn = candidate;
        break;
      end
    end
    if (txn == null) return first;
    if (first != txn && first != txn.partner)
      fail($sformatf("host %0d: response for tag %0d %s (pair %b half %b) ahead of the earlier %s with that tag",
                     host, rsp.tag, txn.req.op.name(), rsp.pair, rsp.half, first.req.op.name()));
    return txn;
  endfunction

  // A poisoned line has no defined data, so the data of a poisoned response
  // is not compared.
  function void compare(lam_txn txn);
    lam_host_rsp_t exp = txn.expected;
    lam_host_rsp_t act = txn.actual;
    string diff = "";

    checked++;
    if (act.tag !== exp.tag) diff = {diff, $sformatf(" tag %0d, expected %0d", act.tag, exp.tag)};
    if (act.status !== exp.status)
      diff = {diff, $sformatf(" status %s, expected %s", act.status.name(), exp.status.name())};
    if (act.poison !== exp.poison) diff = {diff, $sformatf(" poison %b, expected %b", act.poison, exp.poison)};
    if (act.match !== exp.match) diff = {diff, $sformatf(" match %b, expected %b", act.match, exp.match)};
    if (act.grant !== exp.grant) diff = {diff, $sformatf(" grant %b, expected %b", act.grant, exp.grant)};
    if (act.flags !== exp.flags) diff = {diff, $sformatf(" flags %b, expected %b", act.flags, exp.flags)};
    if (act.pair !== exp.pair) diff = {diff, $sformatf(" pair %b, expected %b", act.pair, exp.pair)};
    if (act.half !== exp.half) diff = {diff, $sformatf(" half %b, expected %b", act.half, exp.half)};
    if (act.applied !== exp.applied) diff = {diff, $sformatf(" applied %b, expected %b", act.applied, exp.applied)};
    if (!exp.poison) begin
      for (int i = 0; i < DATA_W / 64; i++) begin
        if (act.data[64*i+:64] !== exp.data[64*i+:64]) begin
          diff = {diff, $sformatf(" data[%0d] 0x%h, expected 0x%h", i, act.data[64*i+:64], exp.data[64*i+:64])};
          break;
        end
      end
    end
    if (diff != "")
      fail($sformatf("host %0d tag %0d %s.%s addr 0x%0h accepted at %0d:%s", txn.host, txn.req.tag,
                     txn.req.op.name(), txn.req.etype.name(), txn.req.addr, txn.accept_cycle, diff));
    retire(txn);
  endfunction

  function void retire(lam_txn txn);
    for (int i = 0; i < outstanding[txn.host].size(); i++) begin
      if (outstanding[txn.host][i] == txn) begin
        outstanding[txn.host].delete(i);
        return;
      end
    end
  endfunction

  // TRACE PORT
  // The halves of a pair share their tag, so a record is matched by its
  // line first.
  function lam_txn find_traced(int unsigned host, logic [TAG_W-1:0] tag, bit flush, line_t line = '0);
    lam_txn first;
    for (int i = 0; i < outstanding[host].size(); i++) begin
      lam_txn txn = outstanding[host][i];
      if (txn.req.tag != tag || txn.traced) continue;
      if (flush != (txn.req.op == OP_FLUSH)) continue;
      if (flush || line_of(txn.req.addr) == line) return txn;
      if (first == null) first = txn;
    end
    return first;
  endfunction

  function lam_txn find_flush(int unsigned host, logic [TAG_W-1:0] tag);
    for (int i = 0; i < outstanding[host].size(); i++) begin
      lam_txn txn = outstanding[host][i];
      if (txn.req.op == OP_FLUSH && txn.req.tag == tag && !txn.traced) return txn;
    end
    return null;
  endfunction

  function lam_write_job add_write_job(int slice, lam_trace_kind_e kind, line_t line, bit walk = 1'b0);
    lam_write_job job = new();
    job.kind = kind;
    job.slice = slice;
    job.line = line;
    job.walk = walk;
    job.record_cycle = cycle;
    write_jobs[line].push_back(job);
    match_writes(line);
    return job;
  endfunction

  // Records come before the step of their edge, whose cycle they set for
  // the holder checks.
  function void trace(int slice, lam_trace_t rec, longint unsigned cycle);
    lam_event ev = new();
    this.cycle = cycle;
    ev.kind = EV_RECORD;
    ev.slice = slice;
    ev.cycle = cycle;
    ev.rec = rec;
    all_records[slice]++;
    kind_records[slice][rec.kind]++;

    if (verbose)
      $display("[%0d] trace %0d %s host %0d tag %0d %s line 0x%0h seq %0d %s miss %b poison %b grant %b", cycle, slice,
               rec.kind.name(), rec.host, rec.tag, rec.op.name(), rec.line, rec.seq, rec.status.name(), rec.miss,
               rec.poison, rec.grant);

    if (rec.kind != TR_FLUSH && rec.line[0] != 1'(slice))
      fail($sformatf("trace %0d: line 0x%0h belongs to the other slice", slice, rec.line));
    if (rec.grant && !(rec.kind == TR_OP && rec.op == OP_READ_S))
      fail($sformatf("trace %0d: %s %s record of line 0x%0h with grant 1", slice, rec.kind.name(), rec.op.name(),
                     rec.line));
    pair_fields(slice, rec);
    if (may_dirty(rec)) walk_written.delete(rec.line);

    case (rec.kind)
      TR_OP: begin
        lam_txn txn = find_traced(rec.host, rec.tag, 1'b0, rec.line);
        op_records[slice]++;
        status_records[slice][rec.status]++;
        if (rec.miss) miss_records[slice]++;
        else if (!status_is_error(rec.status)) hit_records[slice]++;
        if (rec.op == OP_FETCH_ADD && !status_is_error(rec.status)) fetch_add_records[slice]++;
        if (txn == null) begin
          fail($sformatf("trace %0d: TR_OP for host %0d tag %0d with no request outstanding", slice, rec.host,
                         rec.tag));
          return;
        end
        txn.traced = 1'b1;
        txn.records++;
        txn.record_cycle = cycle;
        txn.miss = rec.miss;
        ev.txn = txn;
        check_fields(slice, rec, txn);
        if (!status_is_error(rec.status)) check_order(rec, txn);
        bi_record(slice, rec, txn);
        pair_record(slice, rec, txn);
        // A WRITE or fetching half reads its line at its probe, and never
        // writes memory itself.
        if (txn.partner != null && txn.req.op != OP_READ) begin
          if (rec.miss)
            fail($sformatf("trace %0d: TR_OP of the %s half of host %0d tag %0d with miss 1", slice, rec.op.name(),
                           rec.host, rec.tag));
        end else if (rec.miss && rec.op == OP_WRITE) begin
          // The write response may already be in, and is matched at once.
          owner_writes[rec.line]++;
          ev.job = add_write_job(slice, TR_OP, rec.line);
        end else if (rec.miss) begin
          take_read(slice, rec.line, ev);
          if (rec.op inside {OP_READ, OP_READ_S} && ev.has_read && ev.read.resp[1]) begin
            owner_writes[rec.line]++;
            if (!set_rewrites.exists(filter_set(rec.line)) || !set_rewrites[filter_set(rec.line)].exists(rec.line))
              set_rewrites[filter_set(rec.line)][rec.line] = 0;
            set_rewrites[filter_set(rec.line)][rec.line]++;
          end
        end
      end
      TR_FLUSH: begin
        lam_txn txn = find_flush(rec.host, rec.tag);
        if (txn == null) begin
          fail($sformatf("trace %0d: TR_FLUSH for host %0d tag %0d with no FLUSH outstanding", slice, rec.host,
                         rec.tag));
          return;
        end
        txn.records++;
        if (txn.records == NUM_SLICES) begin
          txn.traced = 1'b1;
          txn.record_cycle = cycle;
        end
        ev.txn = txn;
      end
      TR_WRITEBACK: begin
        if (!rec.miss) fail($sformatf("trace %0d: TR_WRITEBACK of line 0x%0h with miss 0", slice, rec.line));
        walk_rules(slice, rec);
        ev.job = add_write_job(slice, TR_WRITEBACK, rec.line, rec.op == OP_FLUSH);
        walk_written.delete(rec.line);
        if (ev.job.walk && !(ecc && rec.poison)
            && !(walk_failed_at.exists(rec.line) && walk_failed_at[rec.line] + WalkFailLead > cycle))
          walk_written[rec.line] = ev.job;
        // A walk writeback can be replayed ahead of an earlier TR_FLUSH of
        // its host that waits behind a held pair line, so its flags and a
        // failure are kept with its own FLUSH, found here by host and tag.
        if (rec.op == OP_FLUSH) begin
          ev.txn = find_flush(rec.host, rec.tag);
          if (ev.txn == null)
            fail($sformatf("trace %0d: walk writeback of line 0x%0h for host %0d tag %0d with no FLUSH outstanding",
                           slice, rec.line, rec.host, rec.tag));
        end
      end
      TR_POISON_WB: begin
        if (!rec.miss || !rec.poison)
          fail($sformatf("trace %0d: TR_POISON_WB of line 0x%0h with miss %b poison %b", slice, rec.line, rec.miss,
                         rec.poison));
        ev.job = add_write_job(slice, TR_POISON_WB, rec.line);
      end
      TR_FOLD: begin
        if (!combine) fail($sformatf("trace %0d: TR_FOLD in a build without accumulation", slice));
      end
      TR_PROBE: begin
        if (!probe_record(slice, rec, ev)) return;
      end
      default: begin
        fail($sformatf("trace %0d: record kind %0d is not defined", slice, rec.kind));
        return;
      end
    endcase
    route(ev);
  endfunction

  // WALK WRITEBACKS
  // A way whose line has a walk writeback in flight, on its first attempt
  // or its reissue, is no victim. Its eviction slot can therefore issue no
  // earlier than the cycle of that writeback's last write response, and
  // the slot's record comes RECORD_LEAD cycles later. A walk writes back only
  // a line that may have become Dirty since its last walk writeback, and a
  // failed attempt of any walk writeback of the line makes it Dirty again.
  function void walk_rules(int slice, lam_trace_t rec);
    if (rec.op != OP_FLUSH) begin
      if (walk_answered_at.exists(rec.line) && cycle < walk_answered_at[rec.line] + RECORD_LEAD)
        fail($sformatf("trace %0d: eviction of line 0x%0h recorded %0d cycles after its walk writeback's response",
                       slice, rec.line, cycle - walk_answered_at[rec.line]));
      if (!write_jobs.exists(rec.line)) return;
      foreach (write_jobs[rec.line][i]) begin
        if (write_jobs[rec.line][i].walk)
          fail($sformatf("trace %0d: eviction of line 0x%0h while its walk writeback recorded at %0d is in flight",
                         slice, rec.line, write_jobs[rec.line][i].record_cycle));
      end
      return;
    end
    if (walk_written.exists(rec.line))
      fail($sformatf("trace %0d: walk writeback of line 0x%0h, which nothing changed since its walk writeback at %0d",
                     slice, rec.line, walk_written[rec.line].record_cycle));
  endfunction

  // A record after which the line may be Dirty or gone: a changing op, a
  // fill, a fold or probe, an EVICT, and a record with poison, which a
  // double-bit ECC error found by the slot gives.
  function bit may_dirty(lam_trace_t rec);
    case (rec.kind)
      TR_OP: return !status_is_error(rec.status) && (rec.miss || rec.poison || !(rec.op inside {OP_READ, OP_READ_S}));
      TR_FOLD, TR_PROBE, TR_POISON_WB: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function void check_fields(int slice, lam_trace_t rec, lam_txn txn);
    if (rec.op != txn.req.op || rec.etype != txn.req.etype || rec.line != line_of(txn.req.addr))
      fail($sformatf("trace %0d: host %0d tag %0d carries %s.%s line 0x%0h, the request was %s.%s line 0x%0h",
                     slice, rec.host, rec.tag, rec.op.name(), rec.etype.name(), rec.line, txn.req.op.name(),
                     txn.req.etype.name(), line_of(txn.req.addr)));
    if (slice != slice_of(line_of(txn.req.addr)))
      fail($sformatf("trace %0d: host %0d tag %0d served by the wrong slice", slice, rec.host, rec.tag));
  endfunction

  // Issue order per host per line, FIFO waiters by sequence number, and one
  // owner at a time: no record while an earlier owner's write is unanswered.
  function void check_order(lam_trace_t rec, lam_txn txn);
    logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(txn.host, rec.line);
    logic signed [SEQ_W-1:0] step;

    if (last_index.exists(key) && txn.index < last_index[key])
      fail($sformatf("line 0x%0h: host %0d request %0d (tag %0d) took effect after its request %0d", rec.line,
                     txn.host, txn.index, txn.req.tag, last_index[key]));
    else last_index[key] = txn.index;

    if (last_seq.exists(rec.line)) begin
      step = rec.seq - last_seq[rec.line];
      if (step <= 0)
        fail($sformatf("line 0x%0h: sequence %0d served after %0d, waiters out of order", rec.line, rec.seq,
                       last_seq[rec.line]));
    end
    last_seq[rec.line] = rec.seq;

    if (owner_writes.exists(rec.line) && owner_writes[rec.line] > 0)
      fail($sformatf("line 0x%0h: host %0d tag %0d took the line while an earlier owner's write was in flight",
                     rec.line, txn.host, txn.req.tag));
  endfunction

  function void take_read(int slice, line_t line, lam_event ev);
    if (!reads.exists(line) || reads[line].size() == 0) begin
      fail($sformatf("trace %0d: miss record for line 0x%0h with no memory read returned", slice, line));
      return;
    end
    ev.has_read = 1'b1;
    ev.read = reads[line].pop_front();
  endfunction

  // EXTENT TABLE
  function void extent_write(int unsigned extent, lam_extent_t value, longint unsigned cycle);
    lam_event ev = new();
    ev.kind = EV_EXTENT;
    ev.cycle = cycle;
    ev.extent = extent;
    ev.value = value;
    replay.push_back(ev);
  endfunction

  // MEMORY TRAFFIC
  function void memory_read(int slice, line_t line, logic [1:0] resp, logic [DATA_W-1:0] data, bit poison,
                            longint unsigned cycle);
    lam_read_result_t read;
    read.slice = slice;
    read.resp = resp;
    read.data = data;
    read.poison = poison;
    read.contained = contained[slice];
    read.cycle = cycle;
    if (resp[1]) read_errors[slice]++;
    reads[line].push_back(read);
  endfunction

  function void memory_write(int slice, line_t line, logic [AXI_ID_W-1:0] id, logic [1:0] resp, lam_axi_w_t w,
                             logic [DATA_W-1:0] image_data, bit image_poison, longint unsigned cycle);
    lam_write_result_t write;
    write.slice = slice;
    write.id = id;
    write.resp = resp;
    write.w = w;
    write.image_data = image_data;
    write.image_poison = image_poison;
    write.cycle = cycle;
    write_results[line].push_back(write);
    match_writes(line);
  endfunction

  // A writeback or poison rewrite that fails is sent once more from the same
  // slot, so it takes two write responses. A WRITE miss takes one. A second
  // failure puts the slice in containment from the next cycle on.
  function void match_writes(line_t line);
    while (write_jobs.exists(line) && write_jobs[line].size() > 0 && write_results.exists(line)
           && write_results[line].size() > 0) begin
      lam_write_job job = write_jobs[line][0];
      lam_write_result_t write = write_results[line].pop_front();
      check_write(job, write);
      job.attempts++;
      if (job.attempts == 1) begin
        job.first_id = write.id;
        job.first_resp = write.resp;
        job.first_user = write.w.user;
        job.first_cycle = write.cycle;
      end
      job.final_resp = write.resp;
      job.final_cycle = write.cycle;
      job.image_data = write.image_data;
      job.image_poison = write.image_poison;
      if (job.kind != TR_OP && write.resp[1]) begin
        writeback_errors[job.slice]++;
        failed_writebacks[job.slice].push_back(write.cycle);
      end
      if (job.kind == TR_OP && write.resp[1]) write_miss_errors[job.slice]++;
      if (job.walk && write.resp[1]) begin
        walk_failed_at[line] = write.cycle;
        walk_written.delete(line);
      end
      if (job.kind != TR_OP && job.attempts == 1 && write.resp[1]) continue;
      if (job.kind != TR_OP && job.attempts == 2 && write.resp[1]) contained[job.slice] = 1'b1;
      job.done = 1'b1;
      if (job.walk) walk_answered_at[line] = write.cycle;
      void'(write_jobs[line].pop_front());
      if (job.kind inside {TR_OP, TR_POISON_WB} && owner_writes[line] > 0) owner_writes[line]--;
      if (job.kind == TR_POISON_WB && set_rewrites.exists(filter_set(line)) && set_rewrites[filter_set(line)].exists(line)) begin
        if (--set_rewrites[filter_set(line)][line] == 0) set_rewrites[filter_set(line)].delete(line);
        if (set_rewrites[filter_set(line)].size() == 0) set_rewrites.delete(filter_set(line));
      end
    end
  endfunction

  function void check_write(lam_write_job job, lam_write_result_t write);
    if (write.slice != job.slice) fail($sformatf("line 0x%0h written by manager %0d", job.line, write.slice));
    if (job.kind != TR_OP && !(&write.w.strb))
      fail($sformatf("line 0x%0h: %s with strobes 0x%h", job.line, job.kind.name(), write.w.strb));
    if (job.kind == TR_POISON_WB && !write.w.user)
      fail($sformatf("line 0x%0h: poison rewrite with WUSER 0", job.line));
    if (job.attempts == 1) begin
      if (write.id != job.first_id)
        fail($sformatf("line 0x%0h: writeback reissued with ID %0d, first sent with %0d", job.line, write.id,
                       job.first_id));
      if (!write.w.user) fail($sformatf("line 0x%0h: writeback reissued with WUSER 0", job.line));
    end
  endfunction

  // REPLAY
  function void step(longint unsigned cycle);
    this.cycle = cycle;
    if (sample_ports) sample_bi();
    bi_checks();
    while (replay.size() > 0) begin
      lam_event ev = replay[0];
      if (ev.job != null && !ev.job.done) break;
      void'(replay.pop_front());
      play(ev);
    end
    if (lam_model_error_count() != model_errors) begin
      model_errors = lam_model_error_count();
      fail("the reference model found the trace inconsistent (its message is above)");
    end
    if (cycle % 64 == 0) watchdog();
  endfunction

  function void play(lam_event ev);
    lam_host_rsp_t rsp;
    line_t line = ev.rec.line;
    int flags;

    if (ev.kind == EV_EXTENT) begin
      lam_model_set_extent(int'(ev.extent), int'(ev.value.host_mask), int'(ev.value.atomics_en));
      return;
    end

    case (ev.rec.kind)
      TR_OP: begin
        int mem_err = 0;
        if (ev.pair_step) begin
          play_pair(ev);
          return;
        end
        if (ev.pair_alone) begin
          play_alone(ev);
          return;
        end
        if (ev.txn.port_err) begin
          play_port_error(ev);
          return;
        end
        if (ev.has_read) begin
          check_read(ev);
          mem_err = ev.read.resp[1] ? 1 : ev.read.contained ? 2 : 0;
        end
        if (ev.job != null) mem_err = ev.job.final_resp[1];
        model_marks_at(ev.cycle);
        lam_model_op(int'(ev.txn.host), ev.txn.req, int'(ev.rec.miss), mem_err, int'(ev.rec.grant), rsp);
        // A WRITE miss record carries the poison it sent to memory, which is
        // the request's own, and any other record the response's poison.
        if (ev.job != null) begin
          if (ev.job.first_user != ev.txn.req.poison)
            fail($sformatf("line 0x%0h: WRITE miss of host %0d tag %0d sent WUSER %b, its poison is %b", line,
                           ev.txn.host, ev.txn.req.tag, ev.job.first_user, ev.txn.req.poison));
          check_record(ev, rsp.status == ST_MEM_ERR ? ST_OK : rsp.status, ev.job.first_user, rsp.flags);
        end else begin
          check_record(ev, rsp.status, rsp.poison, rsp.flags);
        end
        expect_response(ev.txn, rsp);
        if (ev.job != null) check_image(ev);
      end
      TR_FLUSH: play_flush(ev);
      TR_PROBE: play_probe(ev);
      TR_FOLD: begin
        flags = lam_model_fold(line);
        check_record(ev, ST_OK, ev.rec.poison, 5'(flags));
      end
      TR_WRITEBACK, TR_POISON_WB: begin
        if (ev.rec.kind == TR_WRITEBACK) flags = lam_model_writeback(line, int'(ev.rec.op == OP_FLUSH));
        else lam_model_poison_wb(line);
        if (ev.rec.kind == TR_WRITEBACK && ev.txn != null) ev.txn.walk_flags[ev.slice] |= 5'(flags);
        if (ev.rec.kind == TR_WRITEBACK) check_record(ev, ST_OK, ev.job.first_user, 5'(flags));
        if (ev.job.first_resp[1]) begin
          lam_model_wb_error(line, int'(ev.job.final_resp[1]));
          if (ev.rec.op == OP_FLUSH && ev.txn != null) ev.txn.walk_failed[ev.slice] = 1'b1;
          if (ev.rec.kind == TR_WRITEBACK) begin
            add_flag_failure(ev, ev.job.first_cycle);
            if (ev.job.attempts == 2 && ev.job.final_resp[1]) add_flag_failure(ev, ev.job.final_cycle);
          end
        end
        check_image(ev);
      end
      default: ;
    endcase
  endfunction

  function void check_record(lam_event ev, lam_status_e status, bit poison, lam_fflags_t flags);
    string diff = "";
    if (ev.rec.status != status) diff = {diff, $sformatf(" status %s, expected %s", ev.rec.status.name(), status.name())};
    if (ev.rec.poison != poison) diff = {diff, $sformatf(" poison %b, expected %b", ev.rec.poison, poison)};
    if (ev.rec.flags != flags) diff = {diff, $sformatf(" flags %b, expected %b", ev.rec.flags, flags)};
    if (diff != "")
      fail($sformatf("trace %0d: %s host %0d tag %0d line 0x%0h from %0d:%s", ev.slice, ev.rec.kind.name(),
                     ev.rec.host, ev.rec.tag, ev.rec.line, ev.cycle, diff));
  endfunction

  // A FLUSH half waits for its walk's writebacks, and also for every writeback
  // in flight when its walk ended, which the ports do not show. A failure of
  // the second kind leaves the status of the FLUSH free.
  function void flush_write_failed(lam_event ev, output bit waited, output bit free);
    waited = ev.txn.walk_failed[ev.slice];
    free = 1'b0;
    for (int i = 0; i < failed_writebacks[ev.slice].size(); i++) begin
      if (failed_writebacks[ev.slice][i] > ev.txn.accept_cycle && failed_writebacks[ev.slice][i] <= ev.cycle)
        free = !waited;
    end
  endfunction

  // FAILURE FLAG
  // A failed writeback attempt sets the flag bits of the hosts whose posted
  // ops its line held, and each host's next FLUSH half in the slice reports
  // and clears its bit. A half takes the failures whose B came FlagLead or
  // more cycles before its record, and a later one stays for the next FLUSH.
  localparam int unsigned FlagLead = 11;

  function void add_flag_failure(lam_event ev, longint unsigned cycle);
    lam_flag_failure_t failure;
    failure.hosts = NUM_HOSTS'(lam_model_wb_hosts(ev.rec.line));
    failure.cycle = cycle;
    if (failure.hosts != '0) flag_failures[ev.slice].push_back(failure);
  endfunction

  // A failed write that the FLUSH may or may not have waited for leaves its
  // status free. The record's status is then taken for the half.
  function void play_flush(lam_event ev);
    lam_host_rsp_t rsp;
    int slice = ev.slice;
    int unsigned host = ev.rec.host;
    logic [NUM_HOSTS-1:0] host_bit = NUM_HOSTS'(1) << host;
    bit decode = ev.txn.req.addr[ADDR_W-1:POOL_ADDR_W] != '0;
    bit waited;
    bit free;
    bit flagged;
    lam_status_e half;
    int done;

    if (ev.txn.port_err) begin
      play_port_error(ev);
      return;
    end
    flush_write_failed(ev, waited, free);
    if (!decode) begin
      for (int i = flag_failures[slice].size() - 1; i >= 0; i--) begin
        lam_flag_failure_t failure = flag_failures[slice][i];
        if (!(failure.hosts & host_bit)) continue;
        // A failure too late for this half stays for the host's next one,
        // with its own B cycle. A half can be replayed after a failure
        // whose B came after its record, while it waited behind a line
        // held at a pair half.
        if (failure.cycle + FlagLead > ev.cycle) continue;
        lam_model_flag_set(slice, int'(host_bit));
        failure.hosts &= ~host_bit;
        if (failure.hosts == '0) flag_failures[slice].delete(i);
        else flag_failures[slice][i] = failure;
      end
      flagged = (lam_model_flag(slice) & int'(host_bit)) != 0;
    end

    done = lam_model_flush(int'(host), slice, ev.txn.req, int'(waited), int'(ev.txn.walk_flags[slice]), rsp);
    half = decode ? ST_DECODE_ERR : (waited || flagged) ? ST_MEM_ERR : ST_OK;

    // The model keeps the joined flags only, so the second half's flags are
    // left to the response.
    if (free && half == ST_OK && ev.rec.status == ST_MEM_ERR) begin
      half = ST_MEM_ERR;
      ev.txn.free_mem_err = 1'b1;
    end
    check_record(ev, half, 1'b0, done ? ev.rec.flags : rsp.flags);

    if (done) begin
      if (rsp.status == ST_OK && ev.txn.free_mem_err) rsp.status = ST_MEM_ERR;
      expect_response(ev.txn, rsp);
    end
  endfunction

  function void check_read(lam_event ev);
    logic [DATA_W-1:0] model_data;
    int model_poison;
    lam_model_mem_read(ev.rec.line, model_data, model_poison);
    if (model_poison == 2) return;
    if (model_poison != int'(ev.read.poison) || (!ev.read.poison && model_data !== ev.read.data))
      fail($sformatf("line 0x%0h: memory read returned a line that differs from the model's image in %s", ev.rec.line,
                     model_poison != int'(ev.read.poison) ? "poison" : "data"));
  endfunction

  function void expect_response(lam_txn txn, lam_host_rsp_t rsp);
    txn.expected = rsp;
    txn.expected_valid = 1'b1;
    if (txn.responded) compare(txn);
  endfunction

  function void check_image(lam_event ev);
    logic [DATA_W-1:0] model_data;
    int model_poison;
    lam_model_mem_read(ev.job.line, model_data, model_poison);
    if (model_poison == 2) return;
    if (model_poison != int'(ev.job.image_poison) || (!ev.job.image_poison && model_data !== ev.job.image_data))
      fail($sformatf("line 0x%0h: memory after the %s write (response %0d) differs from the model in %s", ev.job.line,
                     ev.rec.kind.name(), ev.job.final_resp,
                     model_poison != int'(ev.job.image_poison) ? "poison" : "data"));
  endfunction

  // TWO-LINE OPERATIONS
  // The port decides on a first half when the next message arrives, so
  // the scoreboard pairs the messages of a host as they are accepted. The
  // replay of a line stops at a half's TR_OP until its partner's TR_OP has
  // come. The records behind it wait in held, and a FLUSH half waits while
  // a line of its slice is held, so that it follows its walk writebacks.
  // FLUSH halves keep their order among themselves, since the model pairs
  // the halves of each host's FLUSH as they come.
  lam_txn first_open[NUM_HOSTS];  // a first half whose next message has not come
  lam_event held[line_t][$];
  longint unsigned held_since[line_t];
  lam_event held_flushes[$];
  lam_txn probe_open[line_t];  // a half between its TR_PROBE and TR_OP records
  lam_txn entry_user[PAIR_ENTRIES];  // a half of the pair that uses the entry
  int unsigned entry_ops[PAIR_ENTRIES];  // TR_OP records of that pair so far
  lam_txn block_pairs[line_t][NUM_SLICES][$];  // first halves by TR_OP, until both slices have shown them
  lam_torn_check torn;
  longint unsigned pair_steps;
  longint unsigned pairs_applied;
  longint unsigned withdrawals_taken;  // halves that voted yes and answer ST_RETRY
  longint unsigned intake_halves;  // halves of admitted pairs replayed alone
  longint unsigned probe_records;
  longint unsigned port_errors;
  longint unsigned pair_applied_records[NUM_SLICES];  // TR_OP records of halves, as counters 23 to 25 count them
  longint unsigned pair_failed_records[NUM_SLICES];
  longint unsigned pair_retry_records[NUM_SLICES];

  function bit own_request_error(lam_host_req_t req);
    int unsigned size = 1 << etype_log2_bytes(req.etype);
    return is_fetching(req.op) && (req.poison || int'(req.addr[LINE_OFFSET_W-1:0]) % size != 0);
  endfunction

  function bit pair_closes(lam_host_req_t first, lam_host_req_t second);
    return second.pair && second.addr[SLICE_BIT] && second.tag == first.tag && second.op == first.op
           && second.etype == first.etype && second.addr[ADDR_W-1:SLICE_BIT+1] == first.addr[ADDR_W-1:SLICE_BIT+1]
           && pair_form(first.op, first.etype, cas128) && !own_request_error(first) && !own_request_error(second);
  endfunction

  // The message after a first half closes it, whatever its fields.
  function void pair_accept(lam_txn txn);
    lam_txn first = first_open[txn.host];
    first_open[txn.host] = null;
    if (first != null) begin
      if (pair_closes(first.req, txn.req)) begin
        first.partner = txn;
        txn.partner = first;
      end else begin
        first.port_err = 1'b1;
        txn.port_err = 1'b1;
        port_errors += 2;
      end
      return;
    end
    if (!txn.req.pair) return;
    if (pair && !txn.req.addr[SLICE_BIT]) begin
      first_open[txn.host] = txn;
    end else begin
      txn.port_err = 1'b1;
      port_errors++;
    end
  endfunction

  function void pair_fields(int slice, lam_trace_t rec);
    if (!rec.pair && rec.pair_entry != '0)
      fail($sformatf("trace %0d: %s record of line 0x%0h with pair 0 and pair_entry %0d", slice, rec.kind.name(),
                     rec.line, rec.pair_entry));
    if (rec.applied && !(rec.kind == TR_OP && rec.pair))
      fail($sformatf("trace %0d: %s record of line 0x%0h with applied 1 and pair %b", slice, rec.kind.name(),
                     rec.line, rec.pair));
    if (rec.pair && !(rec.kind inside {TR_OP, TR_PROBE}))
      fail($sformatf("trace %0d: %s record of line 0x%0h with pair 1", slice, rec.kind.name(), rec.line));
    if (!pair && (rec.pair || rec.kind == TR_PROBE))
      fail($sformatf("trace %0d: %s record of line 0x%0h with pair %b in a build without LAM_PAIR", slice,
                     rec.kind.name(), rec.line, rec.pair));
  endfunction

  function void pair_entry_use(int slice, lam_trace_t rec, lam_txn txn);
    logic [PAIR_IDX_W-1:0] entry = rec.pair_entry;
    if (txn.entry_seen && txn.entry != entry)
      fail($sformatf("trace %0d: host %0d tag %0d has records in pair entries %0d and %0d", slice, rec.host, rec.tag,
                     txn.entry, entry));
    if (!txn.entry_seen && txn.partner.entry_seen && txn.partner.entry != entry)
      fail($sformatf("trace %0d: the halves of host %0d tag %0d are in pair entries %0d and %0d", slice, rec.host,
                     rec.tag, txn.partner.entry, entry));
    if (!txn.entry_seen && !txn.partner.entry_seen) begin
      if (entry_user[entry] != null)
        fail($sformatf("trace %0d: pair entry %0d used by host %0d tag %0d while host %0d tag %0d still has records",
                       slice, entry, rec.host, rec.tag, entry_user[entry].host, entry_user[entry].req.tag));
      entry_user[entry] = txn;
      entry_ops[entry] = 0;
    end
    txn.entry_seen = 1'b1;
    txn.entry = entry;
  endfunction

  // At a TR_OP record, as it comes
  function void pair_record(int slice, lam_trace_t rec, lam_txn txn);
    // An intake error takes no lock, so its record may come at any time.
    if (probe_open.exists(rec.line) && probe_open[rec.line] != txn && !status_is_error(rec.status))
      fail($sformatf("trace %0d: TR_OP of host %0d tag %0d on line 0x%0h between the TR_PROBE and TR_OP of host %0d tag %0d",
                     slice, rec.host, rec.tag, rec.line, probe_open[rec.line].host, probe_open[rec.line].req.tag));
    if (txn.partner == null) begin
      if (rec.pair)
        fail($sformatf("trace %0d: TR_OP of host %0d tag %0d %s with pair 1, which is no half of an admitted pair",
                       slice, rec.host, rec.tag, rec.op.name()));
      return;
    end
    if (!rec.pair)
      fail($sformatf("trace %0d: TR_OP of the half of host %0d tag %0d on line 0x%0h with pair 0", slice, rec.host,
                     rec.tag, rec.line));
    if (rec.applied) pair_applied_records[slice]++;
    else pair_failed_records[slice]++;
    if (rec.status == ST_RETRY) pair_retry_records[slice]++;
    pair_entry_use(slice, rec, txn);
    if (entry_user[txn.entry] == txn || entry_user[txn.entry] == txn.partner) begin
      if (++entry_ops[txn.entry] == NUM_SLICES) entry_user[txn.entry] = null;
    end
    if (probe_open.exists(rec.line) && probe_open[rec.line] == txn) probe_open.delete(rec.line);
    if (txn.req.op != OP_READ && !status_is_error(rec.status) && !txn.probed)
      fail($sformatf("trace %0d: TR_OP of the %s half of host %0d tag %0d without its TR_PROBE", slice,
                     rec.op.name(), rec.host, rec.tag));
    if (status_is_error(rec.status) && txn.probed)
      fail($sformatf("trace %0d: the half of host %0d tag %0d has a TR_PROBE and the intake error %s", slice,
                     rec.host, rec.tag, rec.status.name()));
    if (txn.req.op == OP_WRITE) torn.write_record(slice, rec, txn);
    block_order(slice, rec, txn);
  endfunction

  // Two pairs on one block have their TR_OP records in the same order in
  // both slices. Intake errors take no lock and are left out.
  function void block_order(int slice, lam_trace_t rec, lam_txn txn);
    line_t block = {rec.line[LINE_ADDR_W-1:1], 1'b0};
    if (status_is_error(rec.status)) return;
    block_pairs[block][slice].push_back(txn.req.addr[SLICE_BIT] ? txn.partner : txn);
    while (block_pairs[block][0].size() > 0 && block_pairs[block][1].size() > 0) begin
      lam_txn first = block_pairs[block][0].pop_front();
      lam_txn other = block_pairs[block][1].pop_front();
      if (first != other)
        fail($sformatf("block 0x%0h: the pairs of host %0d tag %0d and host %0d tag %0d have their TR_OP records in opposite orders in the two slices",
                       block, first.host, first.req.tag, other.host, other.req.tag));
    end
    if (block_pairs[block][0].size() == 0 && block_pairs[block][1].size() == 0) block_pairs.delete(block);
  endfunction

  // A TR_PROBE is matched to the half of its host, tag and line, and takes
  // that half's memory read. It returns 0 if it matched nothing.
  function bit probe_record(int slice, lam_trace_t rec, lam_event ev);
    lam_txn txn;
    probe_records++;
    foreach (outstanding[rec.host][i]) begin
      lam_txn candidate = outstanding[rec.host][i];
      if (candidate.req.tag != rec.tag || candidate.partner == null || candidate.probed || candidate.traced) continue;
      if (line_of(candidate.req.addr) != rec.line) continue;
      txn = candidate;
      break;
    end
    if (txn == null) begin
      fail($sformatf("trace %0d: TR_PROBE for host %0d tag %0d line 0x%0h with no half of a pair waiting for it",
                     slice, rec.host, rec.tag, rec.line));
      return 1'b0;
    end
    txn.probed = 1'b1;
    ev.txn = txn;
    if (txn.req.op == OP_READ)
      fail($sformatf("trace %0d: TR_PROBE of the READ half of host %0d tag %0d", slice, rec.host, rec.tag));
    if (rec.op != txn.req.op || rec.etype != txn.req.etype || !rec.pair)
      fail($sformatf("trace %0d: TR_PROBE of host %0d tag %0d carries %s.%s pair %b, the half is %s.%s", slice,
                     rec.host, rec.tag, rec.op.name(), rec.etype.name(), rec.pair, txn.req.op.name(),
                     txn.req.etype.name()));
    if (probe_open.exists(rec.line))
      fail($sformatf("trace %0d: TR_PROBE of host %0d tag %0d on line 0x%0h between the TR_PROBE and TR_OP of host %0d tag %0d",
                     slice, rec.host, rec.tag, rec.line, probe_open[rec.line].host, probe_open[rec.line].req.tag));
    probe_open[rec.line] = txn;
    pair_entry_use(slice, rec, txn);
    if (rec.flags != '0 || rec.applied)
      fail($sformatf("trace %0d: TR_PROBE of host %0d tag %0d with flags %b applied %b", slice, rec.host, rec.tag,
                     rec.flags, rec.applied));
    if (!(rec.status inside {ST_OK, ST_MEM_ERR, ST_RETRY}) || (rec.status == ST_RETRY && rec.miss)
        || (rec.status == ST_MEM_ERR && !rec.miss))
      fail($sformatf("trace %0d: TR_PROBE of host %0d tag %0d with status %s and miss %b", slice, rec.host, rec.tag,
                     rec.status.name(), rec.miss));
    if (rec.miss) take_read(slice, rec.line, ev);
    return 1'b1;
  endfunction

  // REPLAY ORDER OF PAIRS
  function bit held_in_slice(int slice);
    foreach (held[line]) begin
      if (slice_of(line) == slice) return 1'b1;
    end
    return 1'b0;
  endfunction

  function int unsigned held_events();
    int unsigned count = 0;
    foreach (held[line]) count += held[line].size();
    count += held_flushes.size();
    return count;
  endfunction

  function void route(lam_event ev);
    lam_event none[$];
    if (ev.kind != EV_RECORD) begin
      replay.push_back(ev);
      return;
    end
    if (ev.rec.kind == TR_FLUSH) begin
      if (held_flushes.size() > 0 || held_in_slice(ev.slice)) held_flushes.push_back(ev);
      else replay.push_back(ev);
      return;
    end
    if (held.exists(ev.rec.line)) begin
      held[ev.rec.line].push_back(ev);
      return;
    end
    if (ev.rec.kind == TR_OP && ev.txn != null && ev.txn.partner != null) begin
      lam_txn other = ev.txn.partner;
      ev.txn.op_event = ev;
      // A half with an intake error takes no lock, so its record can pass
      // the records of other pairs on its line. It is replayed alone, and so
      // is its partner, whose outcome it alone decides.
      if (status_is_error(ev.rec.status) || (other.op_event != null && other.op_event.pair_alone)) begin
        ev.pair_alone = 1'b1;
        replay.push_back(ev);
        if (other.op_event != null && !other.op_event.pair_alone) begin
          other.op_event.pair_alone = 1'b1;
          replay.push_back(other.op_event);
          release_line(other.op_event.rec.line);
        end
        return;
      end
      if (other.op_event == null) begin
        held[ev.rec.line] = none;
        held_since[ev.rec.line] = ev.cycle;
        return;
      end
      ev.pair_step = 1'b1;
      replay.push_back(ev);
      release_line(other.op_event.rec.line);
      return;
    end
    replay.push_back(ev);
  endfunction

  function void release_line(line_t line);
    lam_event waiting[$] = held[line];
    held.delete(line);
    held_since.delete(line);
    foreach (waiting[i]) route(waiting[i]);
    while (held_flushes.size() > 0 && !held_in_slice(held_flushes[0].slice)) replay.push_back(held_flushes.pop_front());
  endfunction

  // REPLAY OF PAIRS
  function lam_vote_e probe_vote(int code);
    case (code & 'hF)
      0: return VOTE_YES;
      1: return VOTE_POISON;
      2: return VOTE_COMPARE;
      default: return VOTE_MEM_ERR;
    endcase
  endfunction

  // A probe that gave up its way wait read nothing.
  function void play_probe(lam_event ev);
    lam_txn txn = ev.txn;
    int mem_err = 0;
    int code;
    if (ev.rec.status == ST_RETRY) begin
      txn.vote = VOTE_RETRY;
      return;
    end
    if (ev.has_read) begin
      check_read(ev);
      mem_err = ev.read.resp[1] ? 1 : ev.read.contained ? 2 : 0;
    end
    code = lam_model_probe(int'(txn.host), txn.req, int'(ev.rec.miss), mem_err);
    txn.vote = probe_vote(code);
    check_record(ev, mem_err == 1 ? ST_MEM_ERR : ST_OK, 1'((code >> 4) & 1), '0);
  endfunction

  // A half played alone has an intake error, or its partner has one.
  function void play_alone(lam_event ev);
    lam_txn txn = ev.txn;
    lam_status_e intake = lam_status_e'(lam_model_check(int'(txn.host), txn.req));
    lam_vote_e own;
    intake_halves++;
    if (intake != ST_OK) own = VOTE_INTAKE;
    else if (txn.req.op == OP_READ || !txn.probed) own = VOTE_YES;
    else own = txn.vote;
    if (own == VOTE_YES && txn.probed && ev.rec.status == ST_RETRY && !ev.rec.applied) begin
      own = VOTE_RETRY;
      withdrawals_taken++;
    end
    play_half(ev, 1'b0, own, VOTE_INTAKE, intake);
  endfunction

  function void play_pair(lam_event ev);
    lam_event events[NUM_SLICES];
    lam_vote_e votes[NUM_SLICES];
    lam_status_e intake[NUM_SLICES];
    bit applied;

    events[ev.txn.req.addr[SLICE_BIT]] = ev;
    events[ev.txn.partner.req.addr[SLICE_BIT]] = ev.txn.partner.op_event;
    pair_steps++;
    for (int h = 0; h < NUM_SLICES; h++) begin
      lam_txn txn = events[h].txn;
      intake[h] = lam_status_e'(lam_model_check(int'(txn.host), txn.req));
      if (intake[h] != ST_OK) votes[h] = VOTE_INTAKE;
      else if (txn.req.op == OP_READ || !txn.probed) votes[h] = VOTE_YES;
      else votes[h] = txn.vote;
    end
    // A half that voted yes may withdraw before the decision, which leaves
    // no record of its own. Its TR_OP then shows ST_RETRY, and the replay
    // takes the withdrawal from there.
    for (int h = 0; h < NUM_SLICES; h++) begin
      if (votes[h] == VOTE_YES && events[h].txn.probed && events[h].rec.status == ST_RETRY
          && !events[h].rec.applied) begin
        votes[h] = VOTE_RETRY;
        withdrawals_taken++;
      end
    end
    if (intake[0] != intake[1])
      fail($sformatf("pair of host %0d tag %0d: intake status %s in its first half and %s in its second",
                     ev.txn.host, ev.txn.req.tag, intake[0].name(), intake[1].name()));
    applied = votes[0] == VOTE_YES && votes[1] == VOTE_YES;
    pairs_applied += applied;
    if (verbose)
      $display("[%0d] pair host %0d tag %0d %s votes %s %s applied %b", cycle, ev.txn.host, ev.txn.req.tag,
               ev.txn.req.op.name(), votes[0].name(), votes[1].name(), applied);
    for (int h = 0; h < NUM_SLICES; h++) play_half(events[h], applied, votes[h], votes[1-h], intake[h]);
  endfunction

  // A half is answered by the Outcomes of two-line operations: as its
  // single-line operation if the pair is applied, else by its own no vote,
  // or by its partner's if it voted yes.
  function void play_half(lam_event ev, bit applied, lam_vote_e own, lam_vote_e other, lam_status_e intake);
    lam_txn txn = ev.txn;
    lam_host_rsp_t rsp = '0;
    logic [DATA_W-1:0] element;
    bit poisoned;

    if (applied && txn.req.op == OP_READ) begin
      int mem_err = 0;
      if (ev.has_read) begin
        check_read(ev);
        mem_err = ev.read.resp[1] ? 1 : ev.read.contained ? 2 : 0;
      end
      lam_model_op(int'(txn.host), txn.req, int'(ev.rec.miss), mem_err, 0, rsp);
    end else if (applied) begin
      lam_model_pair_apply(int'(txn.host), txn.req, rsp);
    end else begin
      poisoned = lam_model_element(txn.req, element) != 0;
      rsp.tag = txn.req.tag;
      case (own)
        VOTE_INTAKE: rsp.status = intake;
        VOTE_POISON: begin
          rsp.data = element;
          rsp.poison = 1'b1;
        end
        VOTE_MEM_ERR: begin
          rsp.status = ST_MEM_ERR;
          rsp.poison = 1'b1;
        end
        VOTE_COMPARE: rsp.data = element;
        VOTE_RETRY: rsp.status = ST_RETRY;
        default: begin
          if (other == VOTE_COMPARE) begin
            rsp.data = element;
            rsp.poison = poisoned;
          end else if (other == VOTE_RETRY) begin
            rsp.status = ST_RETRY;
          end else begin
            rsp.status = ST_NOT_APPLIED;
            if (txn.req.op != OP_WRITE) begin
              rsp.data = element;
              rsp.poison = poisoned;
            end
          end
        end
      endcase
    end
    rsp.pair = 1'b1;
    rsp.half = txn.req.addr[SLICE_BIT];
    rsp.applied = applied;
    check_record(ev, rsp.status, rsp.poison, rsp.flags);
    if (ev.rec.applied != applied)
      fail($sformatf("trace %0d: TR_OP of host %0d tag %0d line 0x%0h with applied %b, expected %b", ev.slice,
                     ev.rec.host, ev.rec.tag, ev.rec.line, ev.rec.applied, applied));
    expect_response(txn, rsp);
  endfunction

  // A message that failed the pair checks of its port is a request error of
  // its own slice, or of both for a FLUSH, and echoes its pair bit.
  function void play_port_error(lam_event ev);
    lam_host_rsp_t rsp = '0;
    check_record(ev, ST_REQUEST_ERR, 1'b0, '0);
    if (ev.rec.miss)
      fail($sformatf("trace %0d: %s of host %0d tag %0d, which failed its port's pair checks, with pair %b miss %b",
                     ev.slice, ev.rec.kind.name(), ev.rec.host, ev.rec.tag, ev.rec.pair, ev.rec.miss));
    if (ev.txn.req.op == OP_FLUSH && ++ev.txn.halves_played < NUM_SLICES) return;
    rsp.tag = ev.txn.req.tag;
    rsp.status = ST_REQUEST_ERR;
    rsp.pair = ev.txn.req.pair;
    rsp.half = ev.txn.req.pair && ev.txn.req.addr[SLICE_BIT];
    expect_response(ev.txn, rsp);
  endfunction

  function void pair_final_check();
    foreach (held[line])
      fail($sformatf("line 0x%0h: replay held at a pair half's TR_OP with %0d records behind it, its partner's TR_OP never came",
                     line, held[line].size()));
    if (held_flushes.size() > 0)
      fail($sformatf("%0d TR_FLUSH records never replayed behind held lines", held_flushes.size()));
    foreach (probe_open[line])
      fail($sformatf("line 0x%0h: host %0d tag %0d has its TR_PROBE and no TR_OP", line, probe_open[line].host,
                     probe_open[line].req.tag));
  endfunction

  function void pair_reset();
    foreach (first_open[h]) first_open[h] = null;
    held.delete();
    held_since.delete();
    block_pairs.delete();
    held_flushes.delete();
    probe_open.delete();
    foreach (entry_user[e]) begin
      entry_user[e] = null;
      entry_ops[e] = 0;
    end
    torn.reset();
  endfunction

  // BACK-INVALIDATION
  // The BI channels and the APB writes that bound the timeouts are sampled
  // at the engine's ports, at the edge at which the rest of the inputs are
  // passed in, after that edge's trace records. The BIs are checked against
  // the recorded holders that the model keeps from the records.
  localparam int unsigned BiRecordLead = 4;  // a BI before the grant record of its holder
  localparam int unsigned BiAckGap = 16;  // BI_ACK to the change's record
  localparam int unsigned BiLaterOwner = 5;  // a BI this close to a change's record is not its own
  localparam int unsigned BiHistory = 8;
  localparam int unsigned BiRequestDelay = 5;  // acceptance to the BI request
  localparam int unsigned BiValidDelay = 4;  // BI request to first valid
  localparam int unsigned TimeoutTaken = 2;  // timeout reached to timeout taken, one a cycle
  localparam int unsigned TimeoutQueue = 5;  // allowance for timeouts taken together
  localparam int unsigned TimeoutToMark = 3;  // timeout taken to BI_UNRESP set
  localparam int unsigned MarkRecords = 9;  // mark to the first record with grant 0
  localparam int unsigned UnmarkRecords = 10;  // clearing write to the first record that may grant
  localparam int unsigned ReadSLimit = 8;
  localparam int unsigned FilterSetBits = $clog2(lam_cfg_pkg::LAM_SFILT_SETS);

  typedef struct {
    longint unsigned due;
    lam_event_kind_e kind;
    logic [NUM_HOSTS-1:0] hosts;
  } lam_mark_event_t;

  lam_bi_seen bi_presented[NUM_HOSTS];
  lam_bi_seen bi_withdrawn[NUM_HOSTS][$];  // presented and withdrawn, until the host is marked
  lam_bi_seen bi_pending[NUM_HOSTS][$];  // taken, not ended
  lam_bi_seen bi_unchecked[$];
  lam_bi_seen bi_latest[logic [HOST_W+LINE_ADDR_W-1:0]];
  lam_bi_seen bi_history[logic [HOST_W+LINE_ADDR_W-1:0]][$];  // the last BIs of each host and line
  longint unsigned holder_since[logic [HOST_W+LINE_ADDR_W-1:0]];
  longint unsigned held_before_mark[logic [HOST_W+LINE_ADDR_W-1:0]];  // cycle its BIs stop being permitted
  lam_mark_event_t mark_events[$];
  bit extent_update;  // an extent write that removes hosts is in progress
  longint unsigned extent_update_cycle;
  lam_extent_t extent_values[int unsigned];  // as last written, from each write's setup cycle
  lam_txn open_read_s[$];
  int unsigned read_s_open[NUM_SLICES];
  int unsigned set_lines[int unsigned][line_t];  // accepted and unanswered requests per filter set and line
  int unsigned set_rewrites[int unsigned][line_t];  // poison rewrites waiting for their write response
  logic [LINE_ADDR_W:0] recall_use[NUM_SLICES][RECALL_SLOTS];  // {gen, line} of the slot's last recall
  bit recall_used[NUM_SLICES][RECALL_SLOTS];

  // MARKS
  // The mark's cycle m is not shown at the ports. A BI_UNRESP read whose
  // setup cycle is c gives m <= c or m > c, and the timeout bounds give m at
  // the latest from an unanswered BI. Between the earliest cycle in which a
  // BI could have timed out and the proof of either side, the host is maybe
  // marked, and a check that fails for it then waits for a BI_UNRESP read.
  bit marked[NUM_HOSTS];  // surely marked, from mark_by on
  longint unsigned mark_by[NUM_HOSTS];
  bit maybe_marked[NUM_HOSTS];  // marked or may be
  longint unsigned maybe_since[NUM_HOSTS];
  longint unsigned unmarked_to[NUM_HOSTS];  // surely not marked up to here
  longint unsigned late_answers[NUM_HOSTS][$];  // earliest mark of BIs answered after they could time out
  longint unsigned late_answer_cycles[NUM_HOSTS][$];
  // the mark before the last clear
  longint unsigned cleared_at[NUM_HOSTS];
  bit cleared_marked[NUM_HOSTS];
  longint unsigned cleared_mark_by[NUM_HOSTS];
  bit cleared_maybe[NUM_HOSTS];
  longint unsigned cleared_maybe_since[NUM_HOSTS];
  lam_mark_check_t mark_checks[$];
  longint unsigned maybe_rises;  // times a host became possibly marked
  longint unsigned mark_checks_waited;
  longint unsigned mark_checks_failed;
  longint unsigned mark_checks_excused;
  longint unsigned mark_checks_undecided;
  longint unsigned withdrawals;
  // BI_TIMEOUT as written, each value from the cycle after its write's setup
  longint unsigned timeout_cycles[$];
  int unsigned timeout_values[$];

  // BI COUNTS
  longint unsigned bis_seen;
  longint unsigned bis_taken;
  longint unsigned recall_bis;
  longint unsigned recalls;
  longint unsigned bi_acks;
  longint unsigned bi_strays;
  longint unsigned bi_timeouts;
  longint unsigned read_s_records;
  longint unsigned grants;
  longint unsigned grants_refused;
  longint unsigned evict_records;
  longint unsigned change_waits;  // change records whose line had a holder
  longint unsigned max_bi_answer;

  function logic [NUM_HOSTS-1:0] holders_of(line_t line);
    return NUM_HOSTS'(lam_model_holders(line));
  endfunction

  function int unsigned filter_set(line_t line);
    return int'(line[FilterSetBits:0]);
  endfunction

  function void bi_accept(lam_txn txn);
    line_t line = line_of(txn.req.addr);
    if (txn.req.op == OP_FLUSH) return;
    set_lines[filter_set(line)][line]++;
    if (bi && txn.req.op == OP_READ_S) begin
      open_read_s.push_back(txn);
      read_s_open[slice_of(line)]++;
    end
  endfunction

  // A READ_S answered with grant 0 must have met one of the conditions that
  // allow it at some cycle from its acceptance to its response.
  function void bi_response(lam_txn txn);
    line_t line = line_of(txn.req.addr);
    int unsigned key = filter_set(line);
    if (txn.req.op == OP_FLUSH) return;
    if (set_lines.exists(key) && set_lines[key].exists(line)) begin
      if (--set_lines[key][line] == 0) set_lines[key].delete(line);
      if (set_lines[key].size() == 0) set_lines.delete(key);
    end
    if (!bi || txn.req.op != OP_READ_S) return;
    refusal_conditions(txn);
    foreach (open_read_s[i]) begin
      if (open_read_s[i] == txn) begin
        open_read_s.delete(i);
        break;
      end
    end
    read_s_open[slice_of(line)]--;
    if (!status_is_error(txn.actual.status) && !txn.actual.grant && !txn.may_refuse) begin
      string message = $sformatf("host %0d tag %0d READ_S of line 0x%0h accepted at %0d: grant 0, though its host was not marked, no other line of its filter set was in use, fewer than %0d other READ_S were open and no extent write removed hosts",
                                 txn.host, txn.req.tag, line, txn.accept_cycle, ReadSLimit);
      if (txn.refuse_if_marked) fail_unless_marked(txn.host, message, txn.record_cycle);
      else fail(message);
    end
  endfunction

  function bit other_line_rewrites(int unsigned key, line_t line);
    if (!set_rewrites.exists(key)) return 1'b0;
    foreach (set_rewrites[key][other]) if (other != line && set_rewrites[key][other] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function void refusal_conditions(lam_txn txn);
    line_t line = line_of(txn.req.addr);
    int unsigned key = filter_set(line);
    if (txn.may_refuse) return;
    if (maybe_marked[txn.host]) txn.refuse_if_marked = 1'b1;
    if (extent_update || read_s_open[slice_of(line)] > ReadSLimit || other_line_rewrites(key, line))
      txn.may_refuse = 1'b1;
    else if (set_lines.exists(key) && (set_lines[key].size() > 1 || !set_lines[key].exists(line)))
      txn.may_refuse = 1'b1;
  endfunction

  // Every TR_OP record updates the recorded holders. A changing operation
  // must come after the BI_ACK, or the timeout, of every holder that is not
  // marked.
  function void bi_record(int slice, lam_trace_t rec, lam_txn txn);
    logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(txn.host, rec.line);
    bit intake_error = status_is_error(rec.status);
    if (!intake_error && rec.op == OP_READ_S) begin
      read_s_records++;
      if (rec.grant) grants++;
      else grants_refused++;
    end
    if (!intake_error && rec.op == OP_EVICT) begin
      evict_records++;
      end_held_before_mark(txn.host, rec.line);
    end
    if (!intake_error && changes_line(rec.op)) begin
      check_change(rec, txn);
      for (int h = 0; h < NUM_HOSTS; h++) if (!kept_in_lock_mask(h, rec.line, txn)) end_held_before_mark(h, rec.line);
    end
    lam_model_record(int'(txn.host), rec.line, int'(rec.op), int'(rec.status), int'(rec.grant));
    if (!intake_error && rec.op == OP_READ_S && rec.grant) begin
      holder_since[key] = cycle;
      // granted at its turn before the mark, so held before it
      if (marked[txn.host] || maybe_marked[txn.host]) held_before_mark[key] = '1;
    end
  endfunction

  // The BIs of a change are answered 16 cycles before its record, so they
  // were first valid by then. A BI first valid four or fewer cycles before
  // the record comes from a later owner, after a READ_S in between.
  function void check_change(lam_trace_t rec, lam_txn txn);
    logic [NUM_HOSTS-1:0] holders = NUM_HOSTS'(lam_model_holders(rec.line));
    if (holders != '0) change_waits++;
    foreach (holders[h]) begin
      logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(h, rec.line);
      lam_bi_seen in_time, late, pending;
      if (!holders[h] || mark_state(h, cycle) == 1) continue;
      if (bi_history.exists(key)) begin
        foreach (bi_history[key][i]) begin
          lam_bi_seen seen = bi_history[key][i];
          if (seen.first_cycle + BiRecordLead < holder_since[key] || seen.first_cycle + BiLaterOwner > cycle) continue;
          if (seen.answered && seen.ack_cycle + BiAckGap <= cycle) in_time = seen;
          else if (seen.answered) late = seen;
          else pending = seen;
        end
      end
      if (in_time != null) continue;
      // A holder that did not answer in time must be marked by the record.
      if (late != null) begin
        fail_unless_marked(h, $sformatf("line 0x%0h: %s of host %0d tag %0d recorded %0d cycles after host %0d's BI_ACK, at least %0d",
                                        rec.line, rec.op.name(), txn.host, txn.req.tag, cycle - late.ack_cycle, h,
                                        BiAckGap), cycle);
        continue;
      end
      // An unanswered BI that could have timed out shows the host marked.
      // The record may lead BI_UNRESP by up to two cycles, which the ports
      // cannot tell, and the host is taken as marked from the record.
      if (pending != null && cycle > pending.first_timeout) begin
        infer_mark(h, cycle);
        continue;
      end
      fail_unless_marked(h, $sformatf("line 0x%0h: %s of host %0d tag %0d recorded while host %0d, a holder since %0d, %s",
                                      rec.line, rec.op.name(), txn.host, txn.req.tag, h, holder_since[key],
                                      pending == null ? "had no BI" : $sformatf("had not answered its BI first valid at %0d",
                                                                                 pending.first_cycle)), cycle);
    end
  endfunction

  // The cycle from which the BI's request may have come: the acceptance of
  // the oldest open changing request to its line, or for a recall of the
  // oldest open READ_S of its filter set and of an extent update.
  function longint unsigned bi_earliest_request(lam_bi_t bi_msg);
    longint unsigned earliest = cycle;
    foreach (outstanding[h]) begin
      for (int i = 0; i < outstanding[h].size(); i++) begin
        lam_txn txn = outstanding[h][i];
        line_t line = line_of(txn.req.addr);
        if (txn.req.op == OP_FLUSH || txn.accept_cycle >= earliest) continue;
        if (bi_msg.id.recall ? (txn.req.op == OP_READ_S && filter_set(line) == filter_set(bi_msg.line))
                             : (changes_line(txn.req.op) && line == bi_msg.line))
          earliest = txn.accept_cycle;
      end
    end
    if (bi_msg.id.recall && extent_update && extent_update_cycle < earliest) earliest = extent_update_cycle;
    earliest += BiRequestDelay;
    return earliest + BiValidDelay > cycle ? cycle - BiValidDelay : earliest;
  endfunction

  function void bi_first_valid(int unsigned host, lam_bi_t bi_msg);
    logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(host, bi_msg.line);
    lam_bi_seen seen = new();
    seen.host = host;
    seen.bi = bi_msg;
    seen.first_cycle = cycle;
    seen.earliest_request = bi_earliest_request(bi_msg);
    seen.host_marked = marked[host];
    begin
      int unsigned low, high;
      timeout_range(seen.earliest_request, cycle - BiValidDelay, low, high);
      seen.first_timeout = seen.earliest_request + low + TimeoutTaken;
      seen.latest_mark = cycle - BiValidDelay + high + TimeoutTaken + TimeoutToMark;
    end
    bi_presented[host] = seen;
    bis_seen++;
    if (verbose)
      $display("[%0d] BI host %0d line 0x%0h slice %0d recall %0d index %0d gen %0d", cycle, host, bi_msg.line,
               bi_msg.id.slice, bi_msg.id.recall, bi_msg.id.index, bi_msg.id.gen);

    if (!bi) fail($sformatf("host %0d: BI of line 0x%0h in a build without back-invalidation", host, bi_msg.line));
    if (bi_msg.line[0] != bi_msg.id.slice)
      fail($sformatf("host %0d: BI of line 0x%0h from slice %0d", host, bi_msg.line, bi_msg.id.slice));
    if (bi_msg.id.recall) begin
      int unsigned slot = bi_msg.id.index[RECALL_IDX_W-1:0];
      logic [LINE_ADDR_W:0] use_key = {bi_msg.id.gen, bi_msg.line};
      recall_bis++;
      if (bi_msg.id.index[LOCK_IDX_W-1:RECALL_IDX_W] != '0)
        fail($sformatf("host %0d: recall BI of line 0x%0h with index %0d", host, bi_msg.line, bi_msg.id.index));
      if (!recall_used[bi_msg.id.slice][slot] || recall_use[bi_msg.id.slice][slot] != use_key) recalls++;
      recall_used[bi_msg.id.slice][slot] = 1'b1;
      recall_use[bi_msg.id.slice][slot] = use_key;
    end

    // one BI of a line pending per host
    if (bi_latest.exists(key) && !bi_latest[key].answered && !bi_latest[key].timed_out) begin
      // An earlier BI that timed out by now marks the host within three cycles.
      lam_bi_seen earlier = bi_latest[key];
      fail_unless_marked(host, $sformatf("host %0d: BI of line 0x%0h while the one first valid at %0d is pending",
                                         host, bi_msg.line, earlier.first_cycle),
                         cycle < earlier.first_timeout ? cycle : cycle + TimeoutToMark);
      earlier.timed_out = 1'b1;
    end
    bi_latest[key] = seen;
    bi_history[key].push_back(seen);
    if (bi_history[key].size() > BiHistory) void'(bi_history[key].pop_front());
    bi_unchecked.push_back(seen);
  endfunction

  function void bi_ack(int unsigned host, lam_bi_id_t id);
    lam_bi_seen seen;
    bi_acks++;
    if (verbose)
      $display("[%0d] BI_ACK host %0d slice %0d recall %0d index %0d gen %0d", cycle, host, id.slice, id.recall, id.index,
               id.gen);
    for (int i = 0; i < bi_pending[host].size(); i++) begin
      if (bi_pending[host][i].bi.id == id) begin
        seen = bi_pending[host][i];
        bi_pending[host].delete(i);
        break;
      end
    end
    if (seen == null) begin
      bi_strays++;
      return;
    end
    seen.answered = 1'b1;
    seen.ack_cycle = cycle;
    if (cycle >= seen.first_timeout) begin
      late_answers[host].push_back(seen.first_timeout + TimeoutToMark);
      late_answer_cycles[host].push_back(cycle);
    end
    if (cycle - seen.first_cycle > max_bi_answer) max_bi_answer = cycle - seen.first_cycle;
    bi_end(seen);
  endfunction

  // A recall BI that ends removes its host from the line's holders.
  function void bi_end(lam_bi_seen seen);
    seen.holder_at_end = lam_model_holders(seen.bi.line) >> seen.host & 1;
    if (!seen.bi.id.recall) return;
    lam_model_bi_end(int'(seen.host), seen.bi.line);
    end_held_before_mark(seen.host, seen.bi.line);
  endfunction

  // HOLDINGS OF MARKED HOSTS
  // A marked host stops being a recorded holder of every line, but the
  // filter may keep it, so that after the mark is cleared it can still get
  // BIs for those lines. They are permitted until the line's next change
  // record, the host's EVICT of it or a recall BI of it ends, each taken
  // only once the host is no longer marked, because a marked host's filter
  // bit may outlast them.
  function void drop_holdings(int unsigned host);
    foreach (holder_since[key]) begin
      line_t line = key[LINE_ADDR_W-1:0];
      if (key[HOST_W+LINE_ADDR_W-1:LINE_ADDR_W] != HOST_W'(host) || !(lam_model_holders(line) >> host & 1)) continue;
      lam_model_bi_end(int'(host), line);
      held_before_mark[key] = '1;
    end
  endfunction

  function void end_held_before_mark(int unsigned host, line_t line);
    logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(host, line);
    if (marked[host] || maybe_marked[host] || !held_before_mark.exists(key)) return;
    if (held_before_mark[key] > cycle) held_before_mark[key] = cycle;
  endfunction

  // A change granted while a holder is marked keeps the holder in its lock
  // entry's mask, and the filter takes the mask back when the entry frees,
  // even after the clear. The grant is not seen at the ports, so a change
  // accepted before the clear can take effect, that sent the host no BI of
  // the line after the clear, is taken to keep it.
  function bit kept_in_lock_mask(int unsigned host, line_t line, lam_txn txn);
    logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(host, line);
    if (!(cleared_marked[host] || cleared_maybe[host]) || !held_before_mark.exists(key)) return 1'b0;
    if (txn.accept_cycle >= cleared_at[host] + UnmarkRecords) return 1'b0;
    return !(bi_latest.exists(key) && bi_latest[key].first_cycle > cleared_at[host]);
  endfunction

  function bit permitted_after_mark(lam_bi_seen seen);
    logic [HOST_W+LINE_ADDR_W-1:0] key = host_line(seen.host, seen.bi.line);
    return !seen.host_marked && held_before_mark.exists(key) && held_before_mark[key] >= seen.first_cycle;
  endfunction

  // The host is surely marked from cycle by on. Grant 0 applies to the
  // READ_S records from by + 9.
  function void infer_mark(int unsigned host, longint unsigned by);
    lam_mark_event_t event_item;
    if (marked[host]) begin
      if (by < mark_by[host]) mark_by[host] = by;
      settle_mark_checks(host);
      return;
    end
    marked[host] = 1'b1;
    mark_by[host] = by;
    if (!maybe_marked[host]) maybe_since[host] = by;
    maybe_marked[host] = 1'b1;
    bi_timeouts++;
    take_mark(host);
    event_item.due = by + MarkRecords - 1 > cycle ? by + MarkRecords - 1 : cycle;
    event_item.kind = EV_MARK;
    event_item.hosts = NUM_HOSTS'(1) << host;
    mark_events.push_back(event_item);
    settle_mark_checks(host);
  endfunction

  // Every BI still pending for a marked host ends at once.
  function void take_mark(int unsigned host);
    for (int i = 0; i < bi_pending[host].size(); i++) begin
      bi_pending[host][i].timed_out = 1'b1;
      bi_end(bi_pending[host][i]);
    end
    bi_pending[host].delete();
    bi_withdrawn[host].delete();
    if (bi_presented[host] != null) bi_presented[host].timed_out = 1'b1;
    drop_holdings(host);
  endfunction

  // 1: surely marked in the cycle, 0: surely not, 2: maybe.
  function int mark_state(int unsigned host, longint unsigned at);
    if (at <= cleared_at[host]) begin
      if (cleared_marked[host] && at >= cleared_mark_by[host]) return 1;
      if (cleared_maybe[host] && at >= cleared_maybe_since[host]) return 2;
      return 0;
    end
    if (marked[host] && at >= mark_by[host]) return 1;
    if (at <= unmarked_to[host]) return 0;
    if (maybe_marked[host] && at >= maybe_since[host]) return 2;
    return 0;
  endfunction

  function void fail_unless_marked(int unsigned host, string message, longint unsigned at);
    lam_mark_check_t check;
    case (mark_state(host, at))
      1: mark_checks_excused++;
      0: fail(message);
      default: begin
        check.host = host;
        check.at = at;
        check.message = message;
        mark_checks.push_back(check);
        mark_checks_waited++;
      end
    endcase
  endfunction

  // The checks that waited are settled once the mark is known to come
  // before their cycle or after it.
  function void settle_mark_checks(int unsigned host);
    for (int i = 0; i < mark_checks.size(); i++) begin
      int state;
      if (mark_checks[i].host != host) continue;
      if (mark_checks[i].possible) state = mark_checks[i].at <= unmarked_to[host] ? 0 : marked[host] ? 1 : 2;
      else state = mark_state(host, mark_checks[i].at);
      if (state == 2) continue;
      if (state == 1) mark_checks_excused++;
      else begin
        mark_checks_failed++;
        fail({mark_checks[i].message, $sformatf(" (BI_UNRESP showed host %0d unmarked later)", host)});
      end
      mark_checks.delete(i);
      i--;
    end
  endfunction

  // A check whose host was marked at some cycle near its own, which no read
  // of BI_UNRESP placed, is not a pass.
  function void undecided_mark_checks(int unsigned host, bit all_hosts = 1'b0);
    for (int i = 0; i < mark_checks.size(); i++) begin
      if (!all_hosts && mark_checks[i].host != host) continue;
      mark_checks_undecided++;
      fail({mark_checks[i].message, $sformatf(" (host %0d may have been marked: no BI_UNRESP read placed the mark before or after cycle %0d)",
                                              mark_checks[i].host, mark_checks[i].at)});
      mark_checks.delete(i);
      i--;
    end
  endfunction

  // A read of BI_UNRESP returns the value in its setup cycle.
  function void unresp_read(logic [NUM_HOSTS-1:0] value, longint unsigned setup);
    foreach (value[h]) begin
      if (value[h]) begin
        infer_mark(h, setup);
        continue;
      end
      if (marked[h] && mark_by[h] <= setup && setup > cleared_at[h])
        fail($sformatf("BI_UNRESP bit %0d reads 0 in cycle %0d, though a BI of the host was unanswered past its timeout",
                       h, setup));
      if (setup > unmarked_to[h]) unmarked_to[h] = setup;
      for (int i = 0; i < late_answers[h].size(); i++) begin
        if (late_answer_cycles[h][i] + TimeoutToMark > setup) continue;
        late_answers[h].delete(i);
        late_answer_cycles[h].delete(i);
        i--;
      end
      settle_mark_checks(h);
    end
  endfunction

  // A clear whose setup cycle is w. A host that may have been marked is
  // taken as marked from here.
  function void unmark(logic [NUM_HOSTS-1:0] hosts);
    lam_mark_event_t event_item;
    foreach (hosts[h]) begin
      if (!hosts[h]) continue;
      undecided_mark_checks(h);
      cleared_at[h] = cycle;
      cleared_marked[h] = marked[h];
      cleared_mark_by[h] = mark_by[h];
      cleared_maybe[h] = maybe_marked[h];
      cleared_maybe_since[h] = maybe_since[h];
      if (maybe_marked[h] && !marked[h]) take_mark(h);
      marked[h] = 1'b0;
      maybe_marked[h] = 1'b0;
      bi_withdrawn[h].delete();
      unmarked_to[h] = cycle;
      for (int i = 0; i < late_answers[h].size(); i++) begin
        if (late_answer_cycles[h][i] + TimeoutToMark > cycle) continue;
        late_answers[h].delete(i);
        late_answer_cycles[h].delete(i);
        i--;
      end
    end
    foreach (mark_events[i]) mark_events[i].hosts &= ~hosts;
    event_item.due = cycle + UnmarkRecords - 1;
    event_item.kind = EV_UNMARK;
    event_item.hosts = hosts;
    mark_events.push_back(event_item);
  endfunction

  // The lowest and highest BI_TIMEOUT of a request in cycles from to to.
  function void timeout_range(longint unsigned from, longint unsigned to, output int unsigned low,
                              output int unsigned high);
    int unsigned value = BI_TIMEOUT_RESET;
    low = '1;
    high = 0;
    for (int i = 0; i <= timeout_cycles.size(); i++) begin
      longint unsigned start = i == 0 ? 0 : timeout_cycles[i-1];
      longint unsigned next = i == timeout_cycles.size() ? '1 : timeout_cycles[i];
      if (i > 0) value = timeout_values[i-1];
      if (next <= from || start > to) continue;
      if (value < low) low = value;
      if (value > high) high = value;
    end
    if (high == 0) begin
      low = value;
      high = value;
    end
  endfunction

  function void sample_bi();
    lam_bi_port_t port;
    if ($root.tb.dut.rst_n !== 1'b1) return;
    port.valid = $root.tb.dut.bi_valid;
    port.ready = $root.tb.dut.bi_ready;
    port.bis = $root.tb.dut.bi;
    port.ack_valid = $root.tb.dut.bi_ack_valid;
    port.ack_ready = $root.tb.dut.bi_ack_ready;
    port.acks = $root.tb.dut.bi_ack;
    port.psel = $root.tb.dut.apb_psel;
    port.penable = $root.tb.dut.apb_penable;
    port.pwrite = $root.tb.dut.apb_pwrite;
    port.pready = $root.tb.dut.apb_pready;
    port.paddr = $root.tb.dut.apb_paddr;
    port.pwdata = $root.tb.dut.apb_pwdata;
    port.prdata = $root.tb.dut.apb_prdata;
    bi_ports(port);
  endfunction

  // Register writes take effect at the end of the setup cycle, and reads
  // without wait states return the value of the setup cycle.
  function void bi_ports(lam_bi_port_t port);
    if (port.psel && !port.penable && port.pwrite) begin
      if (bi && port.paddr == REG_BI_TIMEOUT) begin
        timeout_cycles.push_back(cycle + 1);
        timeout_values.push_back(port.pwdata[BI_TIMEOUT_W-1:0] == 0 ? 1 : int'(port.pwdata[BI_TIMEOUT_W-1:0]));
      end
      if (bi && port.paddr == REG_BI_UNRESP && port.pwdata[NUM_HOSTS-1:0] != '0) unmark(port.pwdata[NUM_HOSTS-1:0]);
      if (port.paddr >= REG_EXTENT && !extent_update) begin
        int unsigned extent = (port.paddr - REG_EXTENT) >> 2;
        lam_extent_t value = port.pwdata[$bits(lam_extent_t)-1:0];
        lam_extent_t old = '0;
        if (extent_values.exists(extent)) old = extent_values[extent];
        extent_values[extent] = value;
        if ((old.host_mask & ~value.host_mask) != '0) begin
          extent_update = 1'b1;
          extent_update_cycle = cycle;
        end
      end
    end
    if (port.psel && port.penable && port.pready && port.paddr >= REG_EXTENT) extent_update = 1'b0;

    if (bi && port.psel && port.penable && port.pready && !port.pwrite && port.paddr == REG_BI_UNRESP)
      unresp_read(port.prdata[NUM_HOSTS-1:0], cycle - 1);

    foreach (port.valid[h]) begin
      if (port.valid[h] && bi_presented[h] == null) bi_first_valid(h, port.bis[h]);
      if (port.valid[h] && port.ready[h]) begin
        lam_bi_seen seen = bi_presented[h];
        seen.taken = 1'b1;
        seen.taken_cycle = cycle;
        bis_taken++;
        if (!seen.timed_out) bi_pending[h].push_back(seen);
        bi_presented[h] = null;
      end
      if (!port.valid[h] && bi_presented[h] != null) bi_withdraw(h);
      if (port.ack_valid[h] && port.ack_ready[h]) bi_ack(h, port.acks[h].id);
    end
  endfunction

  // Each BI is checked once the records of four more cycles are in. A host
  // may be marked from the earliest mark of a BI that is pending or was
  // answered after it could have timed out, and surely is once a BI is
  // unanswered past its latest mark, less the slack for timeouts taken
  // together.
  function void bi_checks(bit all = 1'b0);
    while (bi_unchecked.size() > 0 && (all || bi_unchecked[0].first_cycle + BiRecordLead <= cycle)) begin
      lam_bi_seen seen = bi_unchecked.pop_front();
      bit holder = (lam_model_holders(seen.bi.line) >> seen.host) & 1;
      if (!holder && !((seen.answered || seen.timed_out) && seen.holder_at_end) && !permitted_after_mark(seen))
        fail($sformatf("host %0d: BI of line 0x%0h (recall %0d) first valid at %0d, and the host is not a recorded holder",
                       seen.host, seen.bi.line, seen.bi.id.recall, seen.first_cycle));
    end

    foreach (bi_pending[h]) begin
      bit maybe = may_be_marked(h, cycle);
      if (maybe && !maybe_marked[h]) begin
        maybe_since[h] = cycle;
        maybe_rises++;
      end
      maybe_marked[h] = maybe;
    end

    foreach (open_read_s[i]) refusal_conditions(open_read_s[i]);

    for (int i = 0; i < mark_events.size(); i++) begin
      if (mark_events[i].due > cycle) continue;
      if (mark_events[i].hosts != '0) begin
        if (mark_events[i].kind == EV_MARK) marks_due |= mark_events[i].hosts;
        else marks_due &= ~mark_events[i].hosts;
        mark_change_cycles.push_back(cycle);
        mark_change_values.push_back(marks_due);
      end
      mark_events.delete(i);
      i--;
    end
  endfunction

  // A mark or clear that falls due in a cycle applies to the records of
  // later cycles. Records are replayed out of cycle order while a line is
  // held at a pair half, so each record gets the marks of its own cycle
  // rather than those of its turn in the replay.
  longint unsigned mark_change_cycles[$];
  logic [NUM_HOSTS-1:0] mark_change_values[$];
  logic [NUM_HOSTS-1:0] marks_due;

  function void model_marks_at(longint unsigned at);
    logic [NUM_HOSTS-1:0] value = '0;
    foreach (mark_change_cycles[i]) if (mark_change_cycles[i] < at) value = mark_change_values[i];
    lam_model_unmark(int'(NUM_HOSTS'('1)));
    foreach (value[h]) if (value[h]) lam_model_mark(h);
  endfunction

  // Unanswered BIs, those withdrawn included, bound the host's mark.
  function bit may_be_marked(int unsigned host, longint unsigned at);
    lam_bi_seen oldest[$] = bi_pending[host];
    bit maybe = 1'b0;
    if (bi_presented[host] != null && !bi_presented[host].timed_out) oldest.push_back(bi_presented[host]);
    foreach (bi_withdrawn[host][i]) oldest.push_back(bi_withdrawn[host][i]);
    foreach (oldest[i]) begin
      if (at >= oldest[i].first_timeout + TimeoutToMark) maybe = 1'b1;
      if (at >= oldest[i].latest_mark + TimeoutQueue) begin
        infer_mark(host, at);
        break;
      end
    end
    foreach (late_answers[host][i]) if (at >= late_answers[host][i]) maybe = 1'b1;
    if (at <= unmarked_to[host]) maybe = 1'b0;
    if (marked[host]) maybe = 1'b1;
    return maybe;
  endfunction

  // WITHDRAWN BIS
  // The mark acts on the port's BI output like a reset, so a BI presented
  // and not taken by m - 1 is withdrawn in cycle m and ends there, as if
  // timed out. It stays among the host's unanswered BIs until the mark is
  // known, so that its latest mark can prove it.
  function void bi_withdraw(int unsigned host);
    lam_bi_seen seen = bi_presented[host];
    bi_presented[host] = null;
    seen.timed_out = 1'b1;
    bi_end(seen);
    if (!marked[host]) bi_withdrawn[host].push_back(seen);
  endfunction

  // The host reports a BI withdrawn before it was taken, at its edge, before
  // the scoreboard's step of that edge. It passes if the
  // scoreboard's bounds let the host be marked in that cycle, and fails once
  // a BI_UNRESP read shows the host unmarked then, or if no proof of a mark
  // comes before the clear or the end of the test.
  function void bi_withdrawn_at(int unsigned host, line_t line, longint unsigned at);
    lam_mark_check_t check;
    string message = $sformatf("host %0d: BI of line 0x%0h withdrawn in cycle %0d before it was taken", host, line, at);
    withdrawals++;
    if (at <= unmarked_to[host] || !may_be_marked(host, at)) begin
      fail({message, ", while the host could not be marked"});
      return;
    end
    if (marked[host]) begin
      mark_checks_excused++;
      return;
    end
    check.host = host;
    check.at = at;
    check.message = message;
    check.possible = 1'b1;
    mark_checks.push_back(check);
    mark_checks_waited++;
  endfunction

  function void bi_report();
    int unsigned unsure = 0;
    foreach (maybe_marked[h]) unsure += maybe_marked[h] && !marked[h];
    $display("BI: %0d hosts surely marked and %0d more possibly marked at the end, a host became possibly marked %0d times",
             marked.sum() with (int'(item)), unsure, maybe_rises);
    $display("BI: %0d checks excused by a mark, %0d waited for BI_UNRESP, %0d failed once it showed the host unmarked, %0d undecided",
             mark_checks_excused, mark_checks_waited, mark_checks_failed, mark_checks_undecided);
    $display("BI: %0d BIs withdrawn before they were taken", withdrawals);
    $display("BI: %0d first valid, %0d taken, %0d BI_ACKs (%0d strays), %0d recall BIs in %0d recalls, %0d timeouts seen, longest answer %0d cycles",
             bis_seen, bis_taken, bi_acks, bi_strays, recall_bis, recalls, bi_timeouts, max_bi_answer);
    $display("BI: %0d READ_S records, %0d granted, %0d grants refused, %0d EVICT records, %0d changes waited for holders",
             read_s_records, grants, grants_refused, evict_records, change_waits);
  endfunction

  function void bi_reset();
    foreach (bi_presented[h]) begin
      bi_presented[h] = null;
      bi_pending[h].delete();
      bi_withdrawn[h].delete();
      marked[h] = 1'b0;
      maybe_marked[h] = 1'b0;
      unmarked_to[h] = cycle;
      late_answers[h].delete();
      late_answer_cycles[h].delete();
      cleared_at[h] = 0;
      cleared_marked[h] = 1'b0;
      cleared_maybe[h] = 1'b0;
    end
    undecided_mark_checks(0, 1'b1);
    bi_unchecked.delete();
    bi_latest.delete();
    bi_history.delete();
    holder_since.delete();
    held_before_mark.delete();
    mark_events.delete();
    mark_change_cycles.delete();
    mark_change_values.delete();
    marks_due = '0;
    timeout_cycles.delete();
    timeout_values.delete();
    extent_update = 1'b0;
    extent_values.delete();
    open_read_s.delete();
    foreach (read_s_open[s]) read_s_open[s] = 0;
    set_lines.delete();
    set_rewrites.delete();
    foreach (recall_used[s, i]) recall_used[s][i] = 1'b0;
  endfunction

  // PROGRESS
  function void watchdog();
    foreach (outstanding[h]) begin
      for (int i = 0; i < outstanding[h].size(); i++) begin
        lam_txn txn = outstanding[h][i];
        if (txn.responded) continue;
        if (cycle - txn.accept_cycle > WATCHDOG_CYCLES)
          $fatal(1, "[%0d] watchdog: host %0d tag %0d %s addr 0x%0h accepted at %0d has no response", cycle, h,
                 txn.req.tag, txn.req.op.name(), txn.req.addr, txn.accept_cycle);
        break;
      end
    end
    foreach (held_since[line]) begin
      if (cycle - held_since[line] > WATCHDOG_CYCLES)
        $fatal(1, "[%0d] watchdog: replay of line 0x%0h held since %0d at a pair half's TR_OP, its partner's TR_OP has not come",
               cycle, line, held_since[line]);
    end
    if (replay.size() > 0 && cycle - replay[0].cycle > WATCHDOG_CYCLES)
      $fatal(1, "[%0d] watchdog: %s record of line 0x%0h from %0d still waits for its write response", cycle,
             replay[0].rec.kind.name(), replay[0].rec.line, replay[0].cycle);
  endfunction

  // A poison rewrite may not have reached memory yet when its READ has
  // answered, so lines with an owner's write unanswered count as well.
  function int unsigned pending();
    int unsigned count = replay.size() + held_events();
    foreach (outstanding[h]) count += outstanding[h].size();
    foreach (owner_writes[line]) count += owner_writes[line];
    return count;
  endfunction

  function void clear_counts();
    foreach (op_records[s]) begin
      op_records[s] = 0;
      all_records[s] = 0;
      hit_records[s] = 0;
      fetch_add_records[s] = 0;
      miss_records[s] = 0;
      read_errors[s] = 0;
      write_miss_errors[s] = 0;
      writeback_errors[s] = 0;
      pair_applied_records[s] = 0;
      pair_failed_records[s] = 0;
      pair_retry_records[s] = 0;
      for (int i = 0; i < 8; i++) begin
        kind_records[s][i] = 0;
        status_records[s][i] = 0;
      end
    end
  endfunction

  // END OF TEST
  function void final_check();
    foreach (outstanding[h]) begin
      for (int i = 0; i < outstanding[h].size(); i++) begin
        lam_txn txn = outstanding[h][i];
        fail($sformatf("host %0d tag %0d %s addr 0x%0h accepted at %0d: %s", h, txn.req.tag, txn.req.op.name(),
                       txn.req.addr, txn.accept_cycle,
                       !txn.responded ? "no response" : !txn.traced ? "no trace record" : "not replayed"));
      end
    end
    foreach (replay[i])
      fail($sformatf("%s record of line 0x%0h from %0d never replayed", replay[i].rec.kind.name(), replay[i].rec.line,
                     replay[i].cycle));
    pair_final_check();
    foreach (reads[line]) begin
      if (reads[line].size() > 0)
        fail($sformatf("line 0x%0h: %0d memory reads with no miss record", line, reads[line].size()));
    end
    foreach (write_results[line]) begin
      if (write_results[line].size() > 0)
        fail($sformatf("line 0x%0h: %0d memory writes with no record", line, write_results[line].size()));
    end
    foreach (write_jobs[line]) begin
      if (write_jobs[line].size() > 0)
        fail($sformatf("line 0x%0h: %s record with its memory write missing", line, write_jobs[line][0].kind.name()));
    end
    bi_checks(1'b1);
    undecided_mark_checks(0, 1'b1);
  endfunction

  // Everything in flight is dropped, and the model restarts. The environment
  // loads the memory image into it again.
  function void reset();
    foreach (outstanding[h]) outstanding[h].delete();
    foreach (in_use[h, s]) in_use[h][s] = 0;
    last_index.delete();
    last_response.delete();
    last_seq.delete();
    owner_writes.delete();
    reads.delete();
    write_jobs.delete();
    write_results.delete();
    walk_written.delete();
    walk_failed_at.delete();
    walk_answered_at.delete();
    replay.delete();
    pair_reset();
    foreach (contained[s]) begin
      contained[s] = 1'b0;
      failed_writebacks[s].delete();
      flag_failures[s].delete();
    end
    bi_reset();
    lam_model_reset(int'(combine), int'(half), int'(ecc), int'(cas128));
    lam_model_set_bi(int'(bi));
    model_errors = 0;
  endfunction

endclass

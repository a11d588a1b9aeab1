typedef struct {
  logic [DATA_W-1:0] data;
  bit                poison;
  logic [TAG_W-1:0]  tag;
  longint unsigned   cycle;  // response taken
  longint unsigned   since;  // its READ_S record
  lam_txn            txn;    // its READ_S
} lam_bi_copy_t;

// A kept copy or a read of one, waiting for the reference model to reach it.
class lam_bi_copy_check;
  int unsigned host;
  line_t line;
  lam_bi_copy_t copy;
  bit from_read;
  longint unsigned cycle;
endclass

class lam_bi_copies;

  lam_scoreboard sb;
  longint unsigned cycle;
  int unsigned errors;

  // MARKED HOSTS
  // A marked host may keep stale copies, so a check of its copies is
  // excused in the cycles in which the scoreboard has it marked, from the
  // mark to the setup cycle of the write that clears it. A check that fails
  // while the host may be marked waits there for a read of BI_UNRESP.

  // COPIES HELD, BY LINE
  logic [NUM_HOSTS-1:0] holders[line_t];
  lam_bi_copy_t held[NUM_HOSTS][line_t];

  // CHANGES SEEN ON THE TRACE
  // Each TR_OP record of an operation that changes its line counts one.
  // A READ_S record notes the count, and a copy kept from its response must
  // find it unchanged. A change takes effect when its slot issues, SlotToRecord
  // cycles ahead of its record.
  localparam int unsigned SlotToRecord = 9;
  longint unsigned changes[line_t];
  longint unsigned change_cycles[line_t][$];
  typedef struct {
    longint unsigned changes;
    longint unsigned cycle;
    bit grant;
  } lam_shared_record_t;
  lam_shared_record_t shared_records[logic [HOST_W+TAG_W-1:0]][$];

  // EXTENT UPDATES THAT REMOVED A HOST
  longint unsigned revoked[int unsigned][NUM_HOSTS];
  lam_extent_t extents[int unsigned];

  // PENDING BIS PER HOST, TAKEN AND NOT ANSWERED
  typedef struct {
    lam_bi_t bi;
    longint unsigned shown;  // first valid at the port
    longint unsigned cycle;  // taken
  } lam_bi_pending_t;
  lam_bi_pending_t pending[NUM_HOSTS][$];

  // ANSWERED BIS NOT YET FOLLOWED BY A CHANGE RECORD OF THEIR LINE
  // The next owner may send its BIs as soon as the slot before it issues,
  // so a BI taken within RecordLead cycles of a record may belong to the
  // next change. A change record follows its BI_ACKs by AckToRecord cycles
  // or more.
  localparam int unsigned RecordLead = 4;
  localparam int unsigned AckToRecord = 16;
  typedef struct {
    int unsigned host;
    bit recall;
    longint unsigned taken;
    longint unsigned answered;
  } lam_bi_answered_t;
  lam_bi_answered_t answered[line_t][$];

  lam_bi_copy_check waiting[$];

  // COUNTS
  longint unsigned bis[NUM_HOSTS];
  longint unsigned acks[NUM_HOSTS];
  longint unsigned stray_acks[NUM_HOSTS];
  longint unsigned kept_copies;
  longint unsigned used_once_copies;
  longint unsigned granted;
  longint unsigned refused;
  longint unsigned copies_compared;
  longint unsigned reads_compared;
  longint unsigned change_records;
  longint unsigned bi_latency_max;

  function new(lam_scoreboard sb);
    this.sb = sb;
  endfunction

  function void fail(string message);
    errors++;
    sb.fail({"copies: ", message});
  endfunction

  function void fail_host(int unsigned host, string message);
    fail($sformatf("host %0d: %s", host, message));
  endfunction

  // The host is reset and forgets the BIs it has not answered.
  function void forget(int unsigned host);
    pending[host].delete();
  endfunction

  function bit excused(int unsigned host, longint unsigned at);
    return sb.mark_state(host, at) == 1;
  endfunction

  function void fail_unless_marked(int unsigned host, string message, longint unsigned at);
    if (excused(host, at)) return;
    sb.fail_unless_marked(host, {"copies: ", $sformatf("host %0d: %s", host, message)}, at);
  endfunction

  // TRACE
  function void trace(int slice, lam_trace_t rec, longint unsigned cycle);
    this.cycle = cycle;
    if (rec.kind != TR_OP || sb.status_is_error(rec.status)) return;
    if (rec.op == OP_READ_S) begin
      lam_shared_record_t record;
      record.changes = changes.exists(rec.line) ? changes[rec.line] : 0;
      record.cycle = cycle;
      record.grant = rec.grant;
      shared_records[{rec.host, rec.tag}].push_back(record);
      if (rec.grant) granted++;
      else refused++;
      return;
    end
    if (!changes_line(rec.op)) return;
    change_records++;
    changes[rec.line] = changes.exists(rec.line) ? changes[rec.line] + 1 : 1;
    change_cycles[rec.line].push_back(cycle);
    check_answers(rec, cycle);
    check_recent_drops(rec, cycle);
    if (!holders.exists(rec.line)) return;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (holders[rec.line][h])
        fail_unless_marked(h, $sformatf("holds line 0x%0h (kept at %0d) at the %s record of host %0d tag %0d", rec.line,
                                        held[h][rec.line].cycle, rec.op.name(), rec.host, rec.tag), cycle);
    end
  endfunction

  // Every BI for the line taken well before a change record must have been
  // answered, or its host marked, and its answer must lead the record.
  function void check_answers(lam_trace_t rec, longint unsigned cycle);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int i = 0; i < pending[h].size(); i++) begin
        if (pending[h][i].bi.line == rec.line && pending[h][i].cycle + RecordLead < cycle)
          fail_unless_marked(h, $sformatf("%s record of host %0d tag %0d on line 0x%0h while the host has not answered its BI taken at %0d",
                                          rec.op.name(), rec.host, rec.tag, rec.line, pending[h][i].cycle), cycle);
      end
    end
    if (!answered.exists(rec.line)) return;
    for (int i = 0; i < answered[rec.line].size(); i++) begin
      lam_bi_answered_t entry = answered[rec.line][i];
      if (entry.taken + RecordLead >= cycle) continue;
      if (!entry.recall && entry.answered + AckToRecord > cycle)
        fail_unless_marked(entry.host, $sformatf("%s record of host %0d tag %0d on line 0x%0h %0d cycles after the host answered its BI, %0d at least",
                                                 rec.op.name(), rec.host, rec.tag, rec.line, cycle - entry.answered,
                                                 AckToRecord), cycle);
      answered[rec.line].delete(i);
      i--;
    end
  endfunction

  // The host drops a copy when it takes the BI, so a copy still held when
  // the change's slot issued, SlotToRecord cycles before its record, missed
  // its BI or was dropped by one that the change did not wait for.
  typedef struct {
    longint unsigned kept;
    longint unsigned dropped;
  } lam_bi_held_t;
  lam_bi_held_t last_held[NUM_HOSTS][line_t];

  function void check_recent_drops(lam_trace_t rec, longint unsigned cycle);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      lam_bi_held_t span;
      if (!last_held[h].exists(rec.line)) continue;
      span = last_held[h][rec.line];
      if (span.kept + SlotToRecord <= cycle && span.dropped + SlotToRecord > cycle
          && !(holders.exists(rec.line) && holders[rec.line][h]))
        fail_unless_marked(h, $sformatf("held line 0x%0h until %0d, %0d cycles before the %s record of host %0d tag %0d, when its slot had issued",
                                        rec.line, span.dropped, cycle - span.dropped, rec.op.name(), rec.host, rec.tag),
                           cycle - SlotToRecord);
    end
  endfunction

  // A write that removes hosts from an extent completes only after their
  // copies of its lines are gone.
  function void extent_write(int unsigned extent, lam_extent_t value, longint unsigned cycle);
    lam_extent_t old;
    line_t line;
    this.cycle = cycle;
    old.host_mask = '0;
    old.atomics_en = 1'b0;
    if (extents.exists(extent)) old = extents[extent];
    extents[extent] = value;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (!old.host_mask[h] || value.host_mask[h]) continue;
      revoked[extent][h] = cycle;
      if (held[h].size() == 0) continue;
      void'(held[h].first(line));
      do begin
        if (extent_of_line(line) == extent)
          fail_unless_marked(h, $sformatf("still holds line 0x%0h when the write removing it from extent %0d completes",
                                          line, extent), cycle);
      end while (held[h].next(line));
    end
  endfunction

  // HOST EVENTS
  function void kept(int unsigned host, line_t line, lam_bi_copy_t copy, longint unsigned cycle);
    lam_shared_record_t record;
    logic [HOST_W+TAG_W-1:0] key = {HOST_W'(host), copy.tag};
    lam_bi_copy_check check;
    this.cycle = cycle;
    kept_copies++;
    if (!holders.exists(line)) holders[line] = '0;
    holders[line][host] = 1'b1;

    if (!shared_records.exists(key) || shared_records[key].size() == 0) begin
      fail_host(host, $sformatf("copy of line 0x%0h kept from a READ_S with no trace record", line));
      held[host][line] = copy;
      return;
    end
    record = shared_records[key].pop_front();
    copy.since = record.cycle;
    held[host][line] = copy;
    last_held[host][line].kept = cycle;
    last_held[host][line].dropped = '1;
    if (!record.grant) fail_host(host, $sformatf("READ_S of line 0x%0h answered with grant, its record has none", line));
    begin
      longint unsigned now_changes = changes.exists(line) ? changes[line] : 0;
      if (now_changes != record.changes) begin
        // excused only if the host was marked at the first change's record
        longint unsigned first = cycle;
        foreach (change_cycles[line][i]) begin
          if (change_cycles[line][i] > record.cycle && change_cycles[line][i] < first) first = change_cycles[line][i];
        end
        fail_unless_marked(host, $sformatf("kept line 0x%0h, changed %0d times between its READ_S record at %0d and the response",
                                           line, now_changes - record.changes, record.cycle), first);
      end
      if (extent_removed(host, line, record.cycle))
        fail_unless_marked(host, $sformatf("kept line 0x%0h after an extent write removed the host", line),
                           revoked[extent_of_line(line)][host]);
    end

    check = new();
    check.host = host;
    check.line = line;
    check.copy = copy;
    check.cycle = cycle;
    waiting.push_back(check);
  endfunction

  function bit extent_removed(int unsigned host, line_t line, longint unsigned after);
    int unsigned extent = extent_of_line(line);
    return revoked.exists(extent) && revoked[extent][host] > after;
  endfunction

  function void used_once(int unsigned host, line_t line, lam_txn txn, lam_host_rsp_t rsp, bit spoiled,
                          longint unsigned cycle);
    logic [HOST_W+TAG_W-1:0] key = {HOST_W'(host), rsp.tag};
    this.cycle = cycle;
    used_once_copies++;
    if (shared_records.exists(key) && shared_records[key].size() > 0) begin
      lam_shared_record_t record = shared_records[key].pop_front();
      if (rsp.status == ST_OK && record.grant != rsp.grant)
        fail_host(host, $sformatf("READ_S of line 0x%0h answered with grant %b, its record has %b", line, rsp.grant,
                                  record.grant));
    end
  endfunction

  function void dropped(int unsigned host, line_t line, string why, longint unsigned cycle);
    this.cycle = cycle;
    if (holders.exists(line)) begin
      holders[line][host] = 1'b0;
      if (holders[line] == '0) holders.delete(line);
    end
    held[host].delete(line);
    if (last_held[host].exists(line)) last_held[host][line].dropped = cycle;
  endfunction

  function void cache_read(int unsigned host, line_t line, lam_bi_copy_t copy, longint unsigned cycle);
    lam_bi_copy_check check = new();
    check.host = host;
    check.line = line;
    check.copy = held[host].exists(line) ? held[host][line] : copy;
    check.from_read = 1'b1;
    check.cycle = cycle;
    waiting.push_back(check);
  endfunction

  // BI CHANNEL
  function void bi_taken(int unsigned host, lam_bi_t bi, longint unsigned shown, longint unsigned cycle);
    lam_bi_pending_t entry;
    this.cycle = cycle;
    bis[host]++;
    if (bi.id.slice != bi.line[0])
      fail_host(host, $sformatf("BI of line 0x%0h names slice %0d", bi.line, bi.id.slice));
    if (!bi.id.recall && bi.id.index >= LOCK_ENTRIES)
      fail_host(host, $sformatf("BI of line 0x%0h from lock entry %0d", bi.line, bi.id.index));
    if (bi.id.recall && bi.id.index >= RECALL_SLOTS)
      fail_host(host, $sformatf("BI of line 0x%0h from recall slot %0d", bi.line, bi.id.index));
    entry.bi = bi;
    entry.shown = shown;
    entry.cycle = cycle;
    pending[host].push_back(entry);
  endfunction

  function void ack_sent(int unsigned host, lam_bi_id_t id, line_t line, bit stray, longint unsigned cycle);
    this.cycle = cycle;
    if (stray) begin
      stray_acks[host]++;
      return;
    end
    acks[host]++;
    for (int i = 0; i < pending[host].size(); i++) begin
      if (pending[host][i].bi.id == id && pending[host][i].bi.line == line) begin
        lam_bi_answered_t entry;
        if (cycle - pending[host][i].cycle > bi_latency_max) bi_latency_max = cycle - pending[host][i].cycle;
        entry.host = host;
        entry.recall = id.recall;
        entry.taken = pending[host][i].cycle;
        entry.answered = cycle;
        answered[line].push_back(entry);
        pending[host].delete(i);
        return;
      end
    end
  endfunction

  // EVERY EDGE
  function void step(longint unsigned cycle);
    this.cycle = cycle;
    for (int i = 0; i < waiting.size(); i++) begin
      if (compare(waiting[i])) begin
        waiting.delete(i);
        i--;
      end
    end
  endfunction

  // A kept copy must equal the value the model gave its READ_S. A read of
  // a copy at cycle t saw the line's current value if no change took effect
  // from its READ_S record to t, which the trace shows by t + SlotToRecord,
  // and if the copy equals the model's value at its READ_S record. A line
  // poisoned by a memory or ECC error sends no BI, so such poison is not a
  // change here. Returns 0 while the trace or the model lags. With settled
  // set the engine is quiet, so every change that took effect is already on
  // the trace and a read need not wait for the records behind it.
  function bit compare(lam_bi_copy_check check, bit settled = 1'b0);
    lam_host_rsp_t expected;
    if (check.from_read && !settled && cycle < check.cycle + SlotToRecord) return 1'b0;
    if (!check.copy.txn.expected_valid) return 1'b0;
    expected = check.copy.txn.expected;
    if (!check.from_read) begin
      copies_compared++;
      if (check.copy.poison != expected.poison || (!expected.poison && check.copy.data !== expected.data))
        fail_host(check.host, $sformatf("copy of line 0x%0h kept at %0d differs in %s from the line at its READ_S record",
                                        check.line, check.cycle, check.copy.poison != expected.poison ? "poison" : "data"));
      return 1'b1;
    end
    begin
      int unsigned missed = 0;
      longint unsigned first = '1;
      reads_compared++;
      if (change_cycles.exists(check.line)) begin
        for (int i = 0; i < change_cycles[check.line].size(); i++) begin
          longint unsigned at = change_cycles[check.line][i];
          if (at > check.copy.since && at <= check.cycle + SlotToRecord && !excused(check.host, at)) begin
            missed++;
            if (at < first) first = at;
          end
        end
      end
      if (missed > 0)
        fail_unless_marked(check.host, $sformatf("read its copy of line 0x%0h at %0d after %0d changes that took effect since its READ_S record at %0d",
                                                 check.line, check.cycle, missed, check.copy.since), first);
    end
    return 1'b1;
  endfunction

  // RESET
  function void reset();
    holders.delete();
    foreach (held[h]) held[h].delete();
    changes.delete();
    change_cycles.delete();
    foreach (last_held[h]) last_held[h].delete();
    shared_records.delete();
    revoked.delete();
    extents.delete();
    foreach (pending[h]) pending[h].delete();
    answered.delete();
    waiting.delete();
  endfunction

  // Hosts read their copies up to the last cycle. Once no request or record
  // is pending, the reads still inside their window are compared with the
  // whole trace, which can no longer grow.
  function void final_check();
    bit settled = sb.pending() == 0;
    foreach (waiting[i]) begin
      if (!compare(waiting[i], settled))
        fail_host(waiting[i].host, $sformatf("copy of line 0x%0h from %0d never compared with the model%s",
                                             waiting[i].line, waiting[i].cycle,
                                             settled ? "" : ", requests or records still pending"));
    end
    waiting.delete();
  endfunction

  function void report();
    string text = "";
    for (int h = 0; h < NUM_HOSTS; h++) text = {text, $sformatf(" %0d/%0d", bis[h], acks[h])};
    $display("copies: BIs/BI_ACKs per host%s, %0d stray BI_ACKs sent", text, stray_acks.sum());
    $display("copies: %0d READ_S granted and %0d refused on the trace, %0d copies kept, %0d responses used once, %0d change records",
             granted, refused, kept_copies, used_once_copies, change_records);
    $display("copies: %0d kept copies compared with the model and %0d cache reads with the trace, longest BI answer %0d cycles",
             copies_compared, reads_compared, bi_latency_max);
  endfunction

endclass

class lam_host_agent;

  typedef struct {
    lam_host_req_t req;
    int unsigned   gap;     // idle cycles before the request is presented
    bit            auto_tag;
    bit            cached;  // READ_S served from the copy, EVICT dropped when no copy is held
    bit            same_tag;  // takes the tag of the message presented before it
  } item_t;

  // A READ_S from its presentation until its response. Its response is kept
  // only if no BI for its line was taken from its acceptance on, and no
  // EVICT of its line was sent after it.
  typedef struct {
    logic [TAG_W-1:0] tag;
    line_t            line;
    bit               spoiled;
    bit               accepted;
  } shared_read_t;

  typedef struct {
    lam_bi_id_t      id;
    line_t           line;
    longint unsigned due;
    bit              stray;
  } bi_answer_t;

  int unsigned host;
  virtual lam_host_if vif;
  lam_scoreboard sb;
  lam_bi_copies copies;

  item_t queue[$];
  int unsigned gap_count;
  bit [TAG_W-1:0] next_tag;
  logic [TAG_W-1:0] last_tag;

  // RESPONSE CHANNEL BEHAVIOUR
  int unsigned rsp_ready_permille = 1000;
  bit rsp_stopped;
  int rsp_credits = -1;  // responses still taken, no limit if negative

  // BI CHANNEL BEHAVIOUR
  int unsigned bi_ready_permille = 1000;
  bit bi_stopped;  // stops taking BIs
  int unsigned ack_delay_min = 1;
  int unsigned ack_delay_max = 8;
  int unsigned late_acks;  // the next BIs taken are answered after late_delay
  int unsigned late_delay = 2000;
  bit ack_never;  // BIs taken are never answered
  bit ack_on_take;  // a BI is answered in the cycle in which it is taken

  // HOST CACHE
  // silent drops and EVICTs of random copies, and reads of random copies,
  // per thousand cycles
  int unsigned drop_permille;
  int unsigned evict_permille;
  int unsigned cache_read_permille;
  lam_bi_copy_t cache[line_t];
  shared_read_t shared_reads[$];

  // BI CHANNEL STATE
  bi_answer_t answers[$];  // taken BIs and stray answers, by due cycle
  lam_bi_t bis_seen[$];
  longint unsigned bi_cycles[$];
  bi_answer_t acks_done[$];
  longint unsigned ack_cycles[$];
  bit answering;
  bi_answer_t answer_now;
  bit bi_was_waiting;
  lam_bi_t bi_waiting;
  longint unsigned bi_shown;  // first cycle the BI at the port was valid
  longint unsigned bis_taken;
  longint unsigned acks_sent;
  longint unsigned bis_unanswered;
  longint unsigned evicts_sent;
  longint unsigned drops;
  longint unsigned kept;
  longint unsigned used_once;
  longint unsigned cache_reads;

  // PORT STATE SEEN AT THE LAST EDGE
  longint unsigned cycle;
  bit presenting;
  longint unsigned present_cycle;
  longint unsigned accepted;
  longint unsigned last_accept_cycle;
  longint unsigned first_accept_cycle;  // first accept since reset
  longint unsigned first_ready_cycle;  // first rise since reset
  bit was_ready;
  bit taken;  // request accepted at the last edge
  bit ack_taken;  // BI_ACK transferred at the last edge

  function new(int unsigned host, virtual lam_host_if vif, lam_scoreboard sb, lam_bi_copies copies);
    this.host = host;
    this.vif  = vif;
    this.sb   = sb;
    this.copies = copies;
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.rsp_ready = 1'b0;
    vif.bi_ready = 1'b0;
    vif.bi_ack_valid = 1'b0;
    vif.bi_ack = '0;
  endfunction

  // STIMULUS
  function void push(lam_host_req_t req, int unsigned gap = 0, bit auto_tag = 1'b1, bit cached = 1'b0);
    item_t item;
    item.req = req;
    item.gap = gap;
    item.auto_tag = auto_tag;
    item.cached = cached;
    queue.push_back(item);
  endfunction

  // Two messages that follow each other at the port with nothing between
  // them, the second after the given idle cycles. With auto_tag the first
  // takes the next tag and the second the same one, unless new_tag gives it
  // a tag of its own.
  function void push_pair(lam_host_req_t first, lam_host_req_t second, int unsigned gap = 0,
                          int unsigned between = 0, bit auto_tag = 1'b1, bit new_tag = 1'b0);
    item_t item;
    item.req = first;
    item.gap = gap;
    item.auto_tag = auto_tag;
    queue.push_back(item);
    item.req = second;
    item.gap = between;
    item.auto_tag = auto_tag && new_tag;
    item.same_tag = auto_tag && !new_tag;
    queue.push_back(item);
  endfunction

  // A BI_ACK that answers no BI of this host, sent after the delay.
  function void push_stray_ack(lam_bi_id_t id, int unsigned delay = 0);
    bi_answer_t answer;
    answer.id = id;
    answer.line = '0;
    answer.due = cycle + delay;
    answer.stray = 1'b1;
    add_answer(answer);
  endfunction

  function bit idle();
    foreach (answers[i]) begin
      if (!answers[i].stray && ack_never) continue;
      return 1'b0;
    end
    return queue.size() == 0 && !vif.req_valid && !answering;
  endfunction

  function bit holds(line_t line);
    return cache.exists(line);
  endfunction

  // The host reads its copy, which the checker compares with the line's value.
  function bit read_cache(line_t line);
    if (!cache.exists(line)) return 1'b0;
    cache_reads++;
    copies.cache_read(host, line, cache[line], cycle);
    return 1'b1;
  endfunction

  function void drop(line_t line, string why);
    if (!cache.exists(line)) return;
    cache.delete(line);
    copies.dropped(host, line, why, cycle);
  endfunction

  // The copies go, and each READ_S outstanding is used once.
  function void drop_all(string why);
    line_t lines[$];
    foreach (cache[line]) lines.push_back(line);
    foreach (lines[i]) drop(lines[i], why);
    foreach (shared_reads[i]) shared_reads[i].spoiled = 1'b1;
  endfunction

  function void spoil(line_t line, bit accepted_only = 1'b0);
    foreach (shared_reads[i]) begin
      if (shared_reads[i].line == line && (shared_reads[i].accepted || !accepted_only)) shared_reads[i].spoiled = 1'b1;
    end
  endfunction

  function void add_answer(bi_answer_t answer);
    int i = 0;
    while (i < answers.size() && answers[i].due <= answer.due) i++;
    answers.insert(i, answer);
  endfunction

  // SAMPLE AT THE CLOCK EDGE
  // BIs are taken before responses, so that a BI and a READ_S response of
  // its line at one edge leave the response used once.
  function void sample(longint unsigned cycle);
    this.cycle = cycle;
    if (vif.req_ready && !was_ready) first_ready_cycle = cycle;
    was_ready |= vif.req_ready;

    taken = vif.req_valid && vif.req_ready;
    if (taken) begin
      if (first_accept_cycle == 0) first_accept_cycle = cycle;
      accepted++;
      last_accept_cycle = cycle;
      if (vif.req.op == OP_READ_S) begin
        foreach (shared_reads[i]) begin
          if (!shared_reads[i].accepted && shared_reads[i].tag == vif.req.tag) begin
            shared_reads[i].accepted = 1'b1;
            break;
          end
        end
      end
      sb.accept(host, vif.req, cycle);
    end

    sample_bi();

    if (vif.rsp_valid && !presenting) begin
      presenting = 1'b1;
      present_cycle = cycle;
    end
    if (vif.rsp_valid && vif.rsp_ready) begin
      lam_txn txn = find_txn(vif.rsp);
      if (txn != null && txn.req.op == OP_READ_S) shared_response(txn, vif.rsp);
      sb.response(host, vif.rsp, present_cycle, cycle);
      presenting = 1'b0;
      if (rsp_credits > 0) rsp_credits--;
    end

    if (drop_permille > 0 && cache.size() > 0 && $urandom_range(999) < drop_permille) drop(random_copy(), "silent drop");
    if (cache_read_permille > 0 && cache.size() > 0 && $urandom_range(999) < cache_read_permille)
      void'(read_cache(random_copy()));
  endfunction

  function void sample_bi();
    if (vif.bi_valid && !bi_was_waiting) bi_shown = cycle;
    if (vif.bi_valid && vif.bi_ready) begin
      bi_answer_t answer;
      bis_taken++;
      if (sb.verbose)
        $display("[%0d] BI to host %0d line 0x%0h slice %0d recall %0d index %0d gen %0d", cycle, host, vif.bi.line,
                 vif.bi.id.slice, vif.bi.id.recall, vif.bi.id.index, vif.bi.id.gen);
      bis_seen.push_back(vif.bi);
      bi_cycles.push_back(cycle);
      copies.bi_taken(host, vif.bi, bi_shown, cycle);
      drop(vif.bi.line, "BI");
      spoil(vif.bi.line, 1'b1);
      answer.id = vif.bi.id;
      answer.line = vif.bi.line;
      answer.stray = 1'b0;
      if (ack_never) begin
        answer.due = '1;
        bis_unanswered++;
      end else if (answering && ack_on_take && !answer_now.stray && answer_now.id == vif.bi.id) begin
        answer.due = '1;  // answered at this edge, see drive()
      end else if (late_acks > 0) begin
        late_acks--;
        answer.due = cycle + late_delay;
      end else begin
        answer.due = cycle + $urandom_range(ack_delay_max, ack_delay_min);
      end
      if (answer.due != '1) add_answer(answer);
    end
    if (bi_was_waiting && !vif.bi_valid) sb.bi_withdrawn_at(host, bi_waiting.line, cycle);
    else if (bi_was_waiting && vif.bi != bi_waiting)
      copies.fail_host(host, $sformatf("BI of line 0x%0h changed before it was taken", bi_waiting.line));
    bi_was_waiting = vif.bi_valid && !vif.bi_ready;
    bi_waiting = vif.bi;

    ack_taken = vif.bi_ack_valid && vif.bi_ack_ready;
    if (ack_taken) begin
      acks_sent++;
      if (sb.verbose)
        $display("[%0d] BI_ACK from host %0d line 0x%0h index %0d gen %0d%s", cycle, host, answer_now.line,
                 answer_now.id.index, answer_now.id.gen, answer_now.stray ? " (stray)" : "");
      acks_done.push_back(answer_now);
      ack_cycles.push_back(cycle);
      copies.ack_sent(host, answer_now.id, answer_now.line, answer_now.stray, cycle);
      answering = 1'b0;
    end
  endfunction

  // The halves of a pair share a tag and are told apart by half.
  function lam_txn find_txn(lam_host_rsp_t rsp);
    for (int i = 0; i < sb.outstanding[host].size(); i++) begin
      lam_txn txn = sb.outstanding[host][i];
      if (txn.responded || txn.req.tag != rsp.tag || txn.req.pair != rsp.pair) continue;
      if (!rsp.pair || txn.req.addr[SLICE_BIT] == rsp.half) return txn;
    end
    return null;
  endfunction

  function void shared_response(lam_txn txn, lam_host_rsp_t rsp);
    shared_read_t read;
    bit found;
    line_t line = line_of(txn.req.addr);
    foreach (shared_reads[i]) begin
      if (shared_reads[i].tag == rsp.tag && shared_reads[i].accepted) begin
        read = shared_reads[i];
        shared_reads.delete(i);
        found = 1'b1;
        break;
      end
    end
    if (!found) return;
    if (!sb.status_is_error(rsp.status) && rsp.grant && !read.spoiled && !cache.exists(line)) begin
      lam_bi_copy_t copy;
      copy.data = rsp.data;
      copy.poison = rsp.poison;
      copy.tag = rsp.tag;
      copy.cycle = cycle;
      copy.txn = txn;
      cache[line] = copy;
      kept++;
      copies.kept(host, line, copy, cycle);
    end else begin
      used_once++;
      copies.used_once(host, line, txn, rsp, read.spoiled, cycle);
    end
  endfunction

  function line_t random_copy();
    int unsigned pick = $urandom_range(cache.size() - 1);
    foreach (cache[line]) begin
      if (pick == 0) return line;
      pick--;
    end
    return '0;
  endfunction

  // DRIVE BETWEEN EDGES
  function void drive();
    item_t item;

    if (!vif.req_valid || taken) begin
      taken = 1'b0;
      if (gap_count > 0 || queue.size() == 0) begin
        if (gap_count > 0) gap_count--;
        vif.req_valid = 1'b0;
        if (gap_count == 0 && queue.size() == 0 && evict_permille > 0 && cache.size() > 0
            && $urandom_range(999) < evict_permille) begin
          lam_host_req_t req = '0;
          req.op = OP_EVICT;
          req.addr = ADDR_W'({random_copy(), 6'b0});
          item.req = req;
          item.auto_tag = 1'b1;
          present(item);
        end
      end else if (queue[0].gap > 0) begin
        gap_count = queue[0].gap - 1;
        queue[0].gap = 0;
        vif.req_valid = 1'b0;
      end else begin
        item = queue.pop_front();
        present(item);
      end
    end

    if (rsp_stopped || rsp_credits == 0) vif.rsp_ready = 1'b0;
    else vif.rsp_ready = ($urandom_range(999) < rsp_ready_permille);

    if (bi_stopped) vif.bi_ready = 1'b0;
    else vif.bi_ready = ($urandom_range(999) < bi_ready_permille);

    // The BI_ACK is presented with bi_ready, so both transfer at one edge.
    if (ack_on_take && !ack_never && !answering && vif.bi_valid && vif.bi_ready) begin
      answer_now.id = vif.bi.id;
      answer_now.line = vif.bi.line;
      answer_now.due = cycle;
      answer_now.stray = 1'b0;
      answering = 1'b1;
    end
    if (!answering && answers.size() > 0 && answers[0].due <= cycle) begin
      answer_now = answers.pop_front();
      answering = 1'b1;
    end
    vif.bi_ack_valid = answering;
    vif.bi_ack.id = answering ? answer_now.id : '0;
  endfunction

  // A READ_S counts as outstanding from here for its BIs, and an EVICT drops
  // the copy here.
  function void present(item_t item);
    line_t line = line_of(item.req.addr);
    if (item.cached && item.req.op == OP_READ_S && cache.exists(line)) begin
      void'(read_cache(line));
      vif.req_valid = 1'b0;
      return;
    end
    if (item.cached && item.req.op == OP_EVICT && !cache.exists(line)) begin
      vif.req_valid = 1'b0;
      return;
    end
    if (item.auto_tag) begin
      item.req.tag = next_tag;
      next_tag++;
    end
    if (item.same_tag) item.req.tag = last_tag;
    last_tag = item.req.tag;
    if (item.req.op == OP_READ_S) begin
      shared_read_t read;
      read.tag = item.req.tag;
      read.line = line;
      read.spoiled = 1'b0;
      read.accepted = 1'b0;
      shared_reads.push_back(read);
    end
    if (item.req.op == OP_EVICT) begin
      evicts_sent++;
      drop(line, "EVICT");
      spoil(line);
    end
    vif.req_valid = 1'b1;
    vif.req = item.req;
  endfunction

  // A software reset of the host alone, which forgets the BIs it has not
  // answered. A test that keeps them breaks the host rules on purpose.
  function void host_reset(bit forget_bis = 1'b1);
    drop_all("host reset");
    if (!forget_bis) return;
    answers.delete();
    copies.forget(host);
  endfunction

  // RESET WITH THE ENGINE
  function void reset();
    queue.delete();
    was_ready = 1'b0;
    first_accept_cycle = 0;
    gap_count = 0;
    presenting = 1'b0;
    taken = 1'b0;
    drop_all("reset");
    shared_reads.delete();
    answers.delete();
    answering = 1'b0;
    ack_taken = 1'b0;
    bi_was_waiting = 1'b0;
    vif.req_valid = 1'b0;
    vif.rsp_ready = 1'b0;
    vif.bi_ready = 1'b0;
    vif.bi_ack_valid = 1'b0;
  endfunction

endclass

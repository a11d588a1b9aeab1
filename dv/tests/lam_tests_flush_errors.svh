// FLUSH FAILURE FLAG

class lam_flush_error_test extends lam_spec_test;
  localparam int unsigned HeldWrite = 300;  // extra cycles on a held write response

  function lam_host_req_t posted_req(line_t line, int unsigned kind);
    case (kind % 3)
      0: return request(OP_ADD_P, ET_U32, addr_of(line), '1, random_data());
      1: return fadd_req(line, ET_F64, F64_ONE);
      default: return request(OP_MAX_P, ET_S16, addr_of(line), 64'h0000_FFFF_0000_FFFF, random_data());
    endcase
  endfunction

  // Host posts to a line that is alone in its set, a miss of host 1 evicts
  // it, and the eviction's write fails once or on both attempts. Returns
  // after the last write response of the line.
  task automatic fail_eviction(int unsigned slice, int unsigned host, int unsigned attempts, bit decerr,
                               output line_t line, input int unsigned kind = 0);
    int unsigned set;
    line_t other;
    lam_probe posted;
    lam_line_history history;

    take_set(slice, set);
    line = fresh_line(slice, set);
    other = fresh_line(slice, set);
    pin_ways(slice, set);
    posted = issue(host, posted_req(line, kind));
    wait_done(posted);
    expect_rsp(posted, ST_OK, 0, "posted op");

    env.mem.write_err_lines[line] = attempts;
    env.mem.decerr_permille = decerr ? 1000 : 0;
    void'(issue(1, fetch_add_req(other, 0, 1)));
    wait_count(line, "b", 2);
    env.mem.decerr_permille = 0;
    step(2);

    history = monitor.line(line);
    check(history.records.size() > 0 && history.records[history.records.size()-1].kind == TR_WRITEBACK
          && history.records[history.records.size()-1].op == lam_op_e'(0),  // op 0 marks an eviction
          $sformatf("line 0x%0h: the last record is not its eviction writeback", line));
    check(history.b.size() == 2 && history.b[0].resp[1] && history.b[1].resp[1] == (attempts == 2),
          $sformatf("line 0x%0h: %0d write responses, a failure and a reissue that %s expected", line,
                    history.b.size(), attempts == 2 ? "fails" : "succeeds"));
  endtask

  // status of the FLUSH's record in a slice
  function lam_status_e half_status(lam_probe flush, int unsigned slice);
    for (int i = flush_records.size() - 1; i >= 0; i--) begin
      if (flush_slices[i] == slice && flush_records[i].host == flush.host && flush_records[i].tag == flush.req.tag
          && flush_cycles[i] >= flush.accept_cycle)
        return lam_status_e'(flush_records[i].status);
    end
    return lam_status_e'(7);
  endfunction

  // the response, and each half: the failed slice's and the other's
  function void expect_flush(lam_probe flush, lam_status_e status, int unsigned slice, string what);
    lam_status_e other = status == ST_DECODE_ERR ? ST_DECODE_ERR : ST_OK;
    expect_rsp(flush, status, 0, what);
    if (!flush.responded) return;
    check(half_status(flush, slice) == status,
          $sformatf("host %0d FLUSH (%s): record of slice %0d has %s, %s expected", flush.host, what, slice,
                    half_status(flush, slice).name(), status.name()));
    check(half_status(flush, 1 - slice) == other,
          $sformatf("host %0d FLUSH (%s): record of slice %0d has %s, %s expected", flush.host, what, 1 - slice,
                    half_status(flush, 1 - slice).name(), other.name()));
  endfunction

  function void expect_after(lam_probe flush, line_t line, string what);
    lam_line_history history = monitor.line(line);
    if (history.b.size() == 0) return;
    check(flush.accept_cycle > history.b[history.b.size()-1].cycle,
          $sformatf("host %0d FLUSH (%s) accepted at %0d, not after the last write response of line 0x%0h at %0d",
                    flush.host, what, flush.accept_cycle, line, history.b[history.b.size()-1].cycle));
  endfunction

  // A slice in containment stays so until reset.
  task automatic end_variant(int unsigned attempts);
    wait_quiet();
    env.mem.write_err_lines.delete();
    env.mem.write_extra_lines.delete();
    if (attempts == 2) renew();
  endtask
endclass

// Host 3's reductions are in a line whose eviction writeback fails, once or
// on both attempts, and is answered before host 3 sends its FLUSH. The FLUSH
// over the line waits for nothing, and reports the failure.
class flush_failure_before_wait_test extends lam_flush_error_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 8; variant++) begin
      int unsigned slice = variant % 2;
      int unsigned attempts = 1 + (variant / 2) % 2;
      line_t line;
      lam_probe flush;

      fail_eviction(slice, 3, attempts, variant >= 4, line, variant);
      flush = issue(3, flush_of(line));
      wait_quiet();
      expect_after(flush, line, "over the failed line");
      expect_flush(flush, ST_MEM_ERR, slice, $sformatf("after %0d failed attempts", attempts));
      end_variant(attempts);
    end
  endtask
endclass

// R13: host 3 posts to line A in one cache entry. A reduction of host 5 to
// line B of the same set evicts A and refills the entry with B while A's
// write response is held, and that response fails. The failure belongs to
// host 3, whose FLUSH over A reports it once, and not to host 5. The FLUSH of
// host 3 is sent after the failure, or while A's write is still held.
class flush_failure_refilled_entry_test extends lam_flush_error_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 8; variant++) begin
      int unsigned slice = variant % 2;
      int unsigned attempts = 1 + (variant / 2) % 2;
      bit held = variant >= 4;
      int unsigned set;
      line_t line;
      line_t refill;
      lam_probe posted;
      lam_probe reduction;
      lam_probe flush;
      lam_probe again;
      lam_probe other;
      string what = $sformatf("%0d failed attempts, FLUSH sent %s", attempts,
                              held ? "while the write is held" : "after the failure");

      take_set(slice, set);
      line = fresh_line(slice, set);
      refill = fresh_line(slice, set);
      pin_ways(slice, set);
      posted = issue(3, posted_req(line, variant));
      wait_done(posted);

      env.mem.write_err_lines[line] = attempts;
      env.mem.write_extra_lines[line] = HeldWrite;
      reduction = issue(5, posted_req(refill, variant + 1));
      wait_done(reduction);
      check(reduction.rec.miss && count_of(line, "aw") == 1 && count_of(line, "b") == 0,
            $sformatf("line 0x%0h: the refill with line 0x%0h did not come while the eviction write was held",
                      line, refill));

      if (!held) wait_count(line, "b", 2, 3 * HeldWrite);
      flush = issue(3, flush_of(line));
      wait_quiet();
      if (held) check(flush.accept_cycle < event_cycle(line, "b", 0),
                      $sformatf("host 3 FLUSH accepted at %0d, after the failure at %0d", flush.accept_cycle,
                                event_cycle(line, "b", 0)));
      else expect_after(flush, line, what);
      expect_flush(flush, ST_MEM_ERR, slice, what);

      again = issue(3, flush_of(line));
      wait_quiet();
      expect_flush(again, ST_OK, slice, {"second FLUSH, ", what});
      other = issue(5, flush_of(refill));
      wait_quiet();
      expect_flush(other, ST_OK, slice, {"host of the refilled line, ", what});
      end_variant(attempts);
    end
  endtask
endclass

// Host 3's line fails its eviction writeback, answered before host 2 sends
// its FLUSH. Host 2 sent a fetching op to that line and posted ops to another
// line of the slice, so neither of its FLUSHes reports the failure.
class flush_failure_other_host_test extends lam_flush_error_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 4; variant++) begin
      int unsigned slice = variant % 2;
      int unsigned set;
      line_t line;
      line_t other;
      line_t elsewhere;
      lam_probe fetched;
      lam_probe posted;
      lam_probe elsewhere_posted;
      lam_probe flush_line;
      lam_probe flush_elsewhere;

      take_set(slice, set);
      elsewhere = fresh_line(slice, set);
      elsewhere_posted = issue(2, posted_req(elsewhere, variant));
      wait_done(elsewhere_posted);

      take_set(slice, set);
      line = fresh_line(slice, set);
      other = fresh_line(slice, set);
      pin_ways(slice, set);
      fetched = issue(2, fetch_add_req(line, 3, 1));
      wait_done(fetched);
      posted = issue(3, posted_req(line, variant + 1));
      wait_done(posted);
      env.mem.write_err_lines[line] = 1;
      env.mem.decerr_permille = variant >= 2 ? 1000 : 0;
      void'(issue(1, fetch_add_req(other, 0, 1)));
      wait_count(line, "b", 2);
      env.mem.decerr_permille = 0;
      step(2);

      flush_line = issue(2, flush_of(line));
      wait_quiet();
      expect_after(flush_line, line, "over the failed line");
      expect_flush(flush_line, ST_OK, slice, "host 2 over the failed line");
      flush_elsewhere = issue(2, flush_of(elsewhere));
      wait_quiet();
      expect_flush(flush_elsewhere, ST_OK, slice, "host 2 over its own posted line");
      end_variant(1);
    end
  endtask
endclass

// A FLUSH walk writeback of host 3's line fails and is waited for, so the
// FLUSH that wrote it reports ST_MEM_ERR, and host 3's next FLUSH, with no
// failure in between, reports ST_OK. When the walk is another host's, that
// FLUSH reports the failure, and host 3's next FLUSH reports it once more.
class flush_failure_reported_once_test extends lam_flush_error_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 8; variant++) begin
      int unsigned slice = variant % 2;
      int unsigned attempts = 1 + (variant / 2) % 2;
      bit by_other = variant >= 4;
      line_t line = fresh_line(slice);
      lam_probe posted;
      lam_probe walker;
      lam_probe flush;
      lam_probe again;
      string what = $sformatf("%0d failed walk writeback attempts by host %0d", attempts, by_other ? 2 : 3);

      posted = issue(3, posted_req(line, variant));
      wait_done(posted);
      wait_quiet();
      env.mem.write_err_lines[line] = attempts;
      env.mem.decerr_permille = variant % 4 == 3 ? 1000 : 0;
      walker = issue(by_other ? 2 : 3, flush_of(line));
      wait_quiet();
      env.mem.decerr_permille = 0;
      check(count_of(line, "b") >= 2 && monitor.line(line).b[count_of(line, "b") - 2].resp[1],
            $sformatf("line 0x%0h: walk writeback did not fail", line));
      expect_flush(walker, ST_MEM_ERR, slice, what);

      if (by_other) begin
        flush = issue(3, flush_of(line));
        wait_quiet();
        expect_flush(flush, ST_MEM_ERR, slice, {"host 3 after ", what});
      end
      again = issue(3, flush_of(line));
      wait_quiet();
      expect_flush(again, ST_OK, slice, {"host 3 again after ", what});
      end_variant(attempts);
    end
  endtask
endclass

// The flag keeps no address. Host 3's line fails its eviction writeback,
// and a FLUSH of host 3 over another line of the slice, over a line of the
// other slice or with length zero reports it. Host 2's FLUSH over the failed
// line and host 3's FLUSH with a decode error leave host 3's bit set.
class flush_failure_out_of_range_test extends lam_flush_error_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 6; variant++) begin
      int unsigned slice = variant % 2;
      line_t line;
      line_t target;
      logic [63:0] length = LINE_BYTES;
      lam_host_req_t decode_req = '0;
      lam_probe bystander;
      lam_probe decode;
      lam_probe flush;
      string what;

      fail_eviction(slice, 3, 1, 1'b0, line, variant);
      case (variant / 2)
        0: begin
          target = fresh_line(slice);
          what = "over another line of the slice";
        end
        1: begin
          target = fresh_line(1 - slice);
          what = "over a line of the other slice";
        end
        default: begin
          target = line;
          length = 0;
          what = "with length zero";
        end
      endcase

      bystander = issue(2, flush_of(line));
      wait_quiet();
      expect_flush(bystander, ST_OK, slice, "host 2 over the failed line");
      decode_req = flush_of(line);
      decode_req.addr[45] = 1'b1;
      decode = issue(3, decode_req);
      wait_quiet();
      expect_flush(decode, ST_DECODE_ERR, slice, "decode error");
      flush = issue(3, flush_of(target, length));
      wait_quiet();
      expect_after(flush, line, what);
      expect_flush(flush, ST_MEM_ERR, slice, what);
      end_variant(1);
    end
  endtask
endclass

// A reset clears the flag: host 3's line fails its eviction writeback, the
// block is reset, and host 3's FLUSH over the line reports ST_OK.
class flush_failure_reset_test extends lam_flush_error_test;
  virtual task run();
    begin_spec();
    set_latency(40);
    for (int variant = 0; variant < 4; variant++) begin
      int unsigned slice = variant % 2;
      int unsigned attempts = 1 + variant / 2;
      line_t line;
      lam_probe flush;

      fail_eviction(slice, 3, attempts, 1'b0, line, variant);
      env.mem.write_err_lines.delete();
      renew();
      flush = issue(3, flush_of(line));
      wait_quiet();
      expect_flush(flush, ST_OK, slice, $sformatf("after %0d failed attempts and a reset", attempts));
    end
  endtask
endclass

function automatic lam_test create_flush_error_test(string name);
  case (name)
    "flush_failure_before_wait": begin flush_failure_before_wait_test t = new(); return t; end
    "flush_failure_refilled_entry": begin flush_failure_refilled_entry_test t = new(); return t; end
    "flush_failure_other_host": begin flush_failure_other_host_test t = new(); return t; end
    "flush_failure_reported_once": begin flush_failure_reported_once_test t = new(); return t; end
    "flush_failure_out_of_range": begin flush_failure_out_of_range_test t = new(); return t; end
    "flush_failure_reset": begin flush_failure_reset_test t = new(); return t; end
    default: return null;
  endcase
endfunction

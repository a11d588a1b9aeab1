// BACK-INVALIDATION COVER CASES

// Host 0 sends each class of operation to a line that no host, one host,
// four hosts and all eight hosts hold.
class bi_holder_classes_test extends lam_bi_test;
  localparam int unsigned Classes = 6;

  function lam_host_req_t class_req(int unsigned operation, line_t line);
    case (operation)
      0: return read_req(line);
      1: return read_s_req(line);
      2: return evict_req(line);
      3: return write_req(line, random_data());
      4: return fetch_add_req(line, 0, 1);
      default: return request(OP_ADD_P, ET_S32, addr_of(line), '1, random_data());
    endcase
  endfunction

  virtual task run();
    int unsigned counts[] = '{0, 1, 4, NUM_HOSTS};
    line_t lines[$];
    begin_bi_test();
    for (int operation = 0; operation < Classes; operation++) begin
      foreach (counts[c]) begin
        line_t line = filter_line((operation + c) % 2, 900 + 4 * operation + c);
        lam_probe probe;

        // Host 0 shares last, so only the case of eight includes it.
        for (int h = 0; h < counts[c]; h++) share(NUM_HOSTS - 1 - h, line);
        probe = issue(0, class_req(operation, line));
        wait_done(probe);
        check(probe.rsp.status == ST_OK, $sformatf("%s of line 0x%0h with %0d holders: status %s", probe.req.op.name(),
                                                   line, counts[c], probe.rsp.status.name()));
        if (changes_line(probe.req.op))
          check(bi_count_all(line) == counts[c], $sformatf("%s of line 0x%0h: %0d BIs for %0d holders",
                                                           probe.req.op.name(), line, bi_count_all(line), counts[c]));
        else
          check(bi_count_all(line) == 0, $sformatf("%s of line 0x%0h sent %0d BIs", probe.req.op.name(), line,
                                                   bi_count_all(line)));
        lines.push_back(line);
      end
    end
    wait_quiet();
    write_all(lines);
  endtask
endclass

// Hosts 0 and 1 hold every line of three full filter sets and one line of
// extent 1. A READ_S into each set recalls a victim. Host 0 answers the
// first recall and never answers the second, which marks it, so the third
// recall and an extent update that removes host 0 send it no BI.
class bi_recall_outcomes_test extends lam_bi_test;
  localparam int unsigned Timeout = 300;

  virtual task run();
    line_t held[3][$];
    line_t incoming[3];
    line_t revoked;
    line_t lines[$];
    lam_probe fetch;
    lam_probe refused;
    longint unsigned from;

    begin_bi_test();
    set_bi_timeout(Timeout);
    open_extents(1);
    for (int s = 0; s < 3; s++) begin
      filter_lines(held[s], s % 2, FilterWays);
      incoming[s] = filter_line(s % 2, filter_set_of(held[s][0]));
      share_all(0, held[s]);
      share_all(1, held[s]);
      foreach (held[s][i]) lines.push_back(held[s][i]);
      lines.push_back(incoming[s]);
    end
    revoked = filter_line(0, 980, 1);
    share(0, revoked);
    share(1, revoked);
    lines.push_back(revoked);

    // ANSWERED
    fetch = issue(2, read_s_req(incoming[0]));
    wait_done(fetch);
    expect_grant_bit(fetch, 1, "recall answered");
    check(bi_count_all(incoming[0]) == 0, "READ_S of a new line sent a BI for it");

    // TIMED OUT
    env.hosts[0].ack_never = 1'b1;
    fetch = issue(3, read_s_req(incoming[1]));
    wait_done(fetch, 4 * Timeout);
    expect_grant_bit(fetch, 1, "recall timed out");
    expect_unresp(8'h01, "recall timed out");

    // NEVER SENT
    from = now();
    fetch = issue(4, read_s_req(incoming[2]));
    wait_done(fetch, 4 * Timeout);
    expect_grant_bit(fetch, 1, "victim holder marked");
    begin
      int unsigned recalled = 0;
      foreach (held[2][i]) begin
        check(bi_count(0, held[2][i], from) == 0, $sformatf("marked host 0 got a BI for line 0x%0h", held[2][i]));
        recalled += bi_count(1, held[2][i], from);
      end
      check(recalled == 1, $sformatf("third recall sent host 1 %0d BIs, expected 1", recalled));
    end
    refused = issue(0, read_s_req(filter_line(1, 990)));
    wait_done(refused);
    expect_grant_bit(refused, 0, "host 0 marked");

    from = now();
    env.set_extent(1, 8'hFE, 1'b1);
    check(bi_count(0, revoked, from) == 0, $sformatf("marked host 0 got a BI for line 0x%0h when it left extent 1",
                                                     revoked));
    check(bi_count(1, revoked, from) == 0, $sformatf("host 1 got a BI for line 0x%0h, which it may keep", revoked));
    check(env.hosts[1].holds(revoked), $sformatf("host 1 dropped line 0x%0h", revoked));

    // Host 0 is reset before its mark is cleared.
    wait_quiet();
    env.hosts[0].ack_never = 1'b0;
    env.hosts[0].host_reset();
    clear_unresp(8'h01);
    clear_log(ERR_BI_TIMEOUT);
    write_reg(REG_IRQ_STATUS, 32'h100);
    env.set_extent(1, 8'hFF, 1'b1);
    write_all(lines);
  endtask
endclass

function automatic lam_test create_bi_cover_test(string name);
  case (name)
    "bi_holder_classes": begin bi_holder_classes_test t = new(); return t; end
    "bi_recall_outcomes": begin bi_recall_outcomes_test t = new(); return t; end
    default: return null;
  endcase
endfunction

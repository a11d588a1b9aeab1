// EXTENT WALK ACROSS ADJACENT SETS

// Host 2 leaves extent 1 while a line of the extent is locked in a set next
// to lines that host 2 holds. The walk issues the read of the next set in
// the cycle in which a row comes back, so each case puts the lock and the
// recalls in adjacent sets:
// - two lines in set k, the lock in set k + 1
// - two lines in set k, the lock and a third line in set k + 1, whose row
//   finds the walk buffer full
// - the lock in set k, a line in set k + 1
// Host 2 must get one BI for each of its lines, host 4 none for the line it
// keeps, and the extent write must wait for the lock's write response.
class bi_walk_adjacent_sets_test extends lam_bi_test;
  localparam int unsigned WriteHold = 1200;  // added to the locking WRITE's write response
  localparam logic [NUM_HOSTS-1:0] KeptHosts = 8'b1111_1011;

  // A WRITE miss keeps its line locked until its write response, and the
  // extent write does not wait for that response. Host 5 holds the line
  // first, so that the line has a filter way for the lock to pin.
  task automatic lock_by_write(line_t line, output lam_probe probe);
    int unsigned writes = count_of(line, "aw");
    share(5, line);
    env.mem.write_extra_lines[line] = WriteHold;
    probe = issue(6, write_req(line, random_data()));
    wait_count(line, "aw", writes + 1);
  endtask

  task automatic revoke(string name, line_t recalled[$], line_t kept, line_t locked, lam_probe write);
    longint unsigned from = now();
    longint unsigned done;
    env.set_extent(1, KeptHosts, 1'b1);
    done = now();
    foreach (recalled[i]) begin
      check(bi_count(2, recalled[i], from) == 1, $sformatf("%s: host 2 got %0d BIs for line 0x%0h, expected 1", name,
                                                            bi_count(2, recalled[i], from), recalled[i]));
      check(!env.hosts[2].holds(recalled[i]), $sformatf("%s: host 2 holds line 0x%0h after it left extent 1", name,
                                                        recalled[i]));
    end
    check(bi_count(4, kept, from) == 0, $sformatf("%s: host 4 got a BI for line 0x%0h, which it keeps", name, kept));
    check(env.hosts[4].holds(kept), $sformatf("%s: host 4 dropped line 0x%0h", name, kept));
    wait_done(write, 2 * WriteHold);
    check(count_of(locked, "b") == 1 && done > event_cycle(locked, "b"),
          $sformatf("%s: extent write completed at %0d, before the write response of locked line 0x%0h at %0d", name,
                    done, locked, event_cycle(locked, "b")));
    env.mem.write_extra_lines.delete(locked);
    wait_quiet();
    env.set_extent(1, '1, 1'b1);
  endtask

  virtual task run();
    line_t lines[$];
    begin_bi_test();
    open_extents(1, 1);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int variant = 0; variant < 3; variant++) begin
        int unsigned set = 300 + 8 * variant;
        string name = $sformatf("slice %0d, %s", slice,
                                variant == 0 ? "lock after two lines" :
                                variant == 1 ? "lock and a dropped row after two lines" : "line after a lock");
        line_t recalled[$];
        line_t locked;
        lam_probe write;
        if (variant < 2) begin
          recalled.push_back(filter_line(slice, set, 1));
          recalled.push_back(filter_line(slice, set, 1));
          locked = filter_line(slice, set + 1, 1);
          if (variant == 1) recalled.push_back(filter_line(slice, set + 1, 1));
        end else begin
          locked = filter_line(slice, set, 1);
          recalled.push_back(filter_line(slice, set + 1, 1));
        end
        share_all(2, recalled);
        share(4, recalled[0]);
        lock_by_write(locked, write);
        revoke(name, recalled, recalled[0], locked, write);
        foreach (recalled[i]) lines.push_back(recalled[i]);
        lines.push_back(locked);
      end
    end
    write_all(lines);
  endtask
endclass

function automatic lam_test create_bi_walk_test(string name);
  case (name)
    "bi_walk_adjacent_sets": begin bi_walk_adjacent_sets_test t = new(); return t; end
    default: return null;
  endcase
endfunction

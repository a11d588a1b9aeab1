// TWO-LINE OPERATIONS: FLAGS AROUND PAIRS

// Host 0 sends two FLUSHes of disjoint lines in slice 0, one after the other,
// while the TR_OP record of a pair half in slice 0 waits for its partner's.
// The first FLUSH writes back a line without sticky flags and the second one
// a line with overflow and inexact set, so only the second reports them. The
// pair's slice-0 line is poisoned in memory, so that half votes no and is
// answered at once, and the slice-1 line is filled late.
class pair_flush_flags_test extends lam_pair_flow_base;
  localparam int unsigned SlowFill = 800;  // read latency of the pair's line in slice 1
  localparam logic [4:0] OverflowInexact = 5'b00101;

  virtual task run();
    bit go;
    line_t block;
    line_t plain;
    line_t flagged;
    lam_pair_probe pair;
    lam_probe first;
    lam_probe second;

    begin_pair_run(go);
    if (!go) return;
    set_latency(40);

    // Dirty lines of the two FLUSHes
    plain = fresh_line(0);
    flagged = fresh_line(0);
    void'(issue(2, uniform_write(flagged, F64_MAX)));
    wait_quiet();
    void'(issue(2, fetch_add_req(plain, 0, 1, ET_U64)));
    void'(issue(2, fetch_add_req(flagged, 7, 0, ET_U64)));
    wait_quiet();
    void'(issue(2, fadd_req(flagged, ET_F64, F64_MAX, 2)));
    wait_quiet();

    // Pair held open in slice 0
    block = fresh_block();
    env.mem.preload(half_line(block, 0), random_data(), 1'b1);
    env.mem.read_latency_lines[half_line(block, 1)] = SlowFill;
    pair = issue_pair(1, pair_req(OP_FETCH_ADD, ET_U64, block));
    wait_done(pair.half[0]);

    first = issue(0, flush_of(plain));
    wait_done(first);
    second = issue(0, flush_of(flagged));
    wait_done(second);
    check(!pair.half[1].responded,
          "the pair's slice-1 half was answered before the second FLUSH, so the FLUSHes did not meet the open pair");

    wait_pair(pair, 2 * SlowFill);
    env.mem.read_latency_lines.delete(half_line(block, 1));
    wait_quiet();

    expect_pair(pair, ST_OK, ST_NOT_APPLIED, 0, "pair on a poisoned line");
    expect_rsp(first, ST_OK, 0, "first FLUSH");
    expect_rsp(second, ST_OK, 0, "second FLUSH");
    check(first.rsp.flags == '0,
          $sformatf("first FLUSH (line 0x%0h) answered flags %b, none expected", plain, first.rsp.flags));
    check(second.rsp.flags == OverflowInexact,
          $sformatf("second FLUSH (line 0x%0h) answered flags %b, %b expected", flagged, second.rsp.flags,
                    OverflowInexact));
  endtask
endclass

function automatic lam_test create_pair_flags_test(string name);
  case (name)
    "pair_flush_flags": begin pair_flush_flags_test t = new(); return t; end
    default: return null;
  endcase
endfunction

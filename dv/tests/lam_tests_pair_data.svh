// PAIR SLOTS IN THE DATA PIPELINE

// Directed pairs on the slots that a half takes in the data pipeline: a
// double CAS that applies and one that fails on one compare, fetching pairs
// on a line poisoned in the cache and in memory, and a double-bit ECC error
// that lands on a parked half between its probe and its final slot. Each
// step checks both responses and the trace records of both halves.
class pair_data_test extends lam_pair_test;

  localparam int unsigned UNCORR_COUNTER = 12;  // ecc_uncorr

  // CACHE RAM
  function int find_entry(line_t line);
    int unsigned set = cache_set_of(line, cache_lines);
    line_t tag = line >> ($clog2(sets()) + 1);
    for (int way = 0; way < CACHE_WAYS; way++) begin
      int unsigned entry = set * CACHE_WAYS + way;
      lam_lcache_pkg::lam_cstate_e state;
      line_t entry_tag;
`ifdef LAM_GATE_LEVEL
      $fatal(1, "the pair data test runs on the RTL only");
`else
      if (slice_of(line) == 0) begin
        state = $root.tb.dut.gen_slice[0].slice_unit.u_tag.state_q[entry];
        entry_tag = line_t'($root.tb.dut.gen_slice[0].slice_unit.u_tag.tag_q[entry]);
      end else begin
        state = $root.tb.dut.gen_slice[1].slice_unit.u_tag.state_q[entry];
        entry_tag = line_t'($root.tb.dut.gen_slice[1].slice_unit.u_tag.tag_q[entry]);
      end
`endif
      if (state != lam_lcache_pkg::CS_INVALID && entry_tag == tag) return entry;
    end
    return -1;
  endfunction

  function void flip_bit(int unsigned slice, int unsigned entry, int unsigned position);
`ifdef LAM_GATE_LEVEL
    $fatal(1, "the pair data test runs on the RTL only");
`else
    if (slice == 0) begin
      $root.tb.dut.gen_slice[0].slice_unit.u_pipe.data_ram.gen_flops.memory_q[entry][position] =
          !$root.tb.dut.gen_slice[0].slice_unit.u_pipe.data_ram.gen_flops.memory_q[entry][position];
    end else begin
      $root.tb.dut.gen_slice[1].slice_unit.u_pipe.data_ram.gen_flops.memory_q[entry][position] =
          !$root.tb.dut.gen_slice[1].slice_unit.u_pipe.data_ram.gen_flops.memory_q[entry][position];
    end
`endif
  endfunction

  // Two bits of the lane that holds the given 64-bit element. The model
  // learns of the poison as in the ECC tests, by a poisoned memory write
  // that drops its cached copy.
  function void corrupt_double(line_t line, int unsigned element);
    int entry = find_entry(line);
    check(entry >= 0, $sformatf("line 0x%0h is not cached", line));
    if (entry < 0) return;
    flip_bit(slice_of(line), entry, element * 64 + 5);
    flip_bit(slice_of(line), entry, element * 64 + 40);
    lam_model_mem_write(line, '0, 1);
  endfunction

  // LINES
  function logic [DATA_W-1:0] numbered_data(int unsigned seed);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 8; e++) data[64*e+:64] = {32'(seed), 32'(e)};
    return data;
  endfunction

  // A WRITE miss goes to memory, so the line is then taken into the cache
  // by a FETCH_ADD of zero, and poisoned there by a WRITE hit if asked.
  task automatic memory_line(line_t line, logic [DATA_W-1:0] data);
    void'(issue(0, write_req(line, data)));
    wait_quiet();
  endtask

  task automatic cached_line(line_t line, logic [DATA_W-1:0] data, bit poison = 1'b0);
    memory_line(line, data);
    void'(issue(0, fetch_add_req(line, 0, 0)));
    wait_quiet();
    if (poison) begin
      void'(issue(0, write_req(line, data, '1, 1'b1)));
      wait_quiet();
    end
    check(find_entry(line) >= 0, $sformatf("line 0x%0h is not cached", line));
  endtask

  function logic [63:0] element_of(logic [DATA_W-1:0] data, int unsigned element);
    return data[64*element+:64];
  endfunction

  // RECORDS
  // The records of both halves after the given counts: one TR_OP each,
  // with pair set, the expected applied bit and one pair entry, and for a
  // WRITE or fetching half one TR_PROBE ahead of it.
  function void expect_records(lam_pair_probe pair, int unsigned from[NUM_SLICES], bit applied, string title);
    int entry[NUM_SLICES];
    for (int h = 0; h < NUM_SLICES; h++) begin
      line_t line = line_of(pair.half[h].req.addr);
      lam_line_history history = monitor.line(line);
      int ops = 0;
      int probes = 0;
      bit probe_first = 1'b0;
      string name = $sformatf("%s, half %0d", title, h);
      entry[h] = -1;
      for (int i = from[h]; i < history.records.size(); i++) begin
        lam_trace_t rec = history.records[i];
        if (rec.host != pair.host || rec.tag != pair.half[h].req.tag) continue;
        if (!(rec.kind inside {TR_OP, TR_PROBE})) continue;
        check(rec.pair, $sformatf("%s: %s record with pair 0", name, rec.kind.name()));
        if (entry[h] < 0) entry[h] = rec.pair_entry;
        check(rec.pair_entry == entry[h], $sformatf("%s: records with entries %0d and %0d", name, entry[h],
                                                    rec.pair_entry));
        if (rec.kind == TR_PROBE) begin
          probes++;
          probe_first = (ops == 0);
          check(!rec.applied && rec.status == ST_OK && rec.flags == '0,
                $sformatf("%s: TR_PROBE with applied %b, status %s, flags %b", name, rec.applied, rec.status.name(),
                          rec.flags));
        end else begin
          ops++;
          check(rec.applied == applied, $sformatf("%s: TR_OP with applied %b, expected %b", name, rec.applied,
                                                  applied));
          check(rec.status == pair.half[h].rsp.status && rec.poison == pair.half[h].rsp.poison,
                $sformatf("%s: TR_OP status %s poison %b, response %s poison %b", name, rec.status.name(),
                          rec.poison, pair.half[h].rsp.status.name(), pair.half[h].rsp.poison));
        end
      end
      check(ops == 1, $sformatf("%s: %0d TR_OP records", name, ops));
      if (pair.half[h].req.op != OP_READ)
        check(probes == 1 && probe_first, $sformatf("%s: %0d TR_PROBE records%s", name, probes,
                                                    probes == 1 && !probe_first ? ", after the TR_OP" : ""));
      else check(probes == 0, $sformatf("%s: %0d TR_PROBE records for a READ half", name, probes));
    end
    check(entry[0] == entry[1], $sformatf("%s: halves traced with entries %0d and %0d", title, entry[0], entry[1]));
  endfunction

  function void mark(lam_pair_req_t pair, output int unsigned from[NUM_SLICES]);
    for (int h = 0; h < NUM_SLICES; h++) from[h] = monitor.line(line_of(pair.half[h].addr)).records.size();
  endfunction

  // A pair sent and answered, with its records checked
  task automatic run_pair(int unsigned host, lam_pair_req_t req, bit applied, string title,
                          output lam_pair_probe pair);
    int unsigned from[NUM_SLICES];
    mark(req, from);
    pair = issue_pair(host, req);
    wait_pair(pair);
    wait_quiet();
    expect_records(pair, from, applied, title);
  endtask

  task automatic read_pair(line_t line, output lam_pair_probe pair, input string title);
    run_pair(7, pair_read(line), 1'b1, title, pair);
    expect_pair(pair, ST_OK, ST_OK, 1, title);
  endtask

  // STEPS
  // Both compares succeed: both new values are stored, match 1 in both.
  // The first line is cached and the second is probed at its fill.
  task automatic cas_applied(line_t line);
    logic [DATA_W-1:0] data[NUM_SLICES] = '{numbered_data(1), numbered_data(2)};
    int unsigned element[NUM_SLICES] = '{2, 5};
    logic [63:0] swap[NUM_SLICES] = '{64'hA0A0_0000_0000_0002, 64'hA1A1_0000_0000_0005};
    lam_pair_probe pair;
    lam_pair_probe reader;
    string title = "CAS pair, both compares equal";
    cached_line(half_line(line, 0), data[0]);
    memory_line(half_line(line, 1), data[1]);
    run_pair(1, pair_cas(ET_U64, line, element[0], element[1], element_of(data[0], element[0]),
                         element_of(data[1], element[1]), swap[0], swap[1]), 1'b1, title, pair);
    expect_pair(pair, ST_OK, ST_OK, 1, title);
    for (int h = 0; h < NUM_SLICES; h++) begin
      check(pair.half[h].rsp.match && !pair.half[h].rsp.poison,
            $sformatf("%s, half %0d: match %b poison %b", title, h, pair.half[h].rsp.match, pair.half[h].rsp.poison));
      check(element_of(pair.half[h].rsp.data, element[h]) == element_of(data[h], element[h]),
            $sformatf("%s, half %0d: old element 0x%h, expected 0x%h", title, h,
                      element_of(pair.half[h].rsp.data, element[h]), element_of(data[h], element[h])));
    end
    read_pair(line, reader, {title, ", READ pair after it"});
    for (int h = 0; h < NUM_SLICES; h++)
      check(element_of(reader.half[h].rsp.data, element[h]) == swap[h],
            $sformatf("%s, half %0d: line holds 0x%h, expected the new value 0x%h", title, h,
                      element_of(reader.half[h].rsp.data, element[h]), swap[h]));
  endtask

  // The second compare fails on two cached lines: nothing is stored, both
  // answer ST_OK with their old elements and match 0.
  task automatic cas_failed(line_t line);
    logic [DATA_W-1:0] data[NUM_SLICES] = '{numbered_data(3), numbered_data(4)};
    int unsigned element[NUM_SLICES] = '{7, 0};
    lam_pair_probe pair;
    lam_pair_probe reader;
    string title = "CAS pair, second compare different";
    for (int h = 0; h < NUM_SLICES; h++) cached_line(half_line(line, h), data[h]);
    run_pair(2, pair_cas(ET_U64, line, element[0], element[1], element_of(data[0], element[0]),
                         ~element_of(data[1], element[1]), 64'hB0, 64'hB1), 1'b0, title, pair);
    expect_pair(pair, ST_OK, ST_OK, 0, title);
    for (int h = 0; h < NUM_SLICES; h++) begin
      check(!pair.half[h].rsp.match && !pair.half[h].rsp.poison && pair.half[h].rsp.flags == '0,
            $sformatf("%s, half %0d: match %b poison %b flags %b", title, h, pair.half[h].rsp.match,
                      pair.half[h].rsp.poison, pair.half[h].rsp.flags));
      check(element_of(pair.half[h].rsp.data, element[h]) == element_of(data[h], element[h]),
            $sformatf("%s, half %0d: old element 0x%h, expected 0x%h", title, h,
                      element_of(pair.half[h].rsp.data, element[h]), element_of(data[h], element[h])));
    end
    read_pair(line, reader, {title, ", READ pair after it"});
    for (int h = 0; h < NUM_SLICES; h++)
      check(reader.half[h].rsp.data == data[h], $sformatf("%s, half %0d: line changed", title, h));
  endtask

  // The second line is poisoned in the cache: that half answers ST_OK
  // with poison 1, the first ST_NOT_APPLIED, and neither line changes.
  task automatic fetch_on_poisoned_line(line_t line);
    logic [DATA_W-1:0] data = numbered_data(5);
    lam_pair_probe pair;
    lam_pair_probe reader;
    string title = "FETCH_ADD pair, second line poisoned in the cache";
    cached_line(half_line(line, 0), data);
    cached_line(half_line(line, 1), numbered_data(6), 1'b1);
    run_pair(3, pair_req(OP_FETCH_ADD, ET_U64, line, 1, 1, 64'h10, 64'h10), 1'b0, title, pair);
    expect_half(pair.half[0], ST_NOT_APPLIED, 0, title);
    expect_half(pair.half[1], ST_OK, 0, title);
    check(!pair.half[0].rsp.poison && element_of(pair.half[0].rsp.data, 1) == element_of(data, 1),
          $sformatf("%s, half 0: poison %b, old element 0x%h, expected 0x%h", title, pair.half[0].rsp.poison,
                    element_of(pair.half[0].rsp.data, 1), element_of(data, 1)));
    check(pair.half[1].rsp.poison, $sformatf("%s, half 1: poison 0", title));
    read_pair(line, reader, {title, ", READ pair after it"});
    check(reader.half[0].rsp.data == data && !reader.half[0].rsp.poison, $sformatf("%s: first line changed", title));
    check(reader.half[1].rsp.poison, $sformatf("%s: second line lost its poison", title));
  endtask

  // Both lines miss and the second fill returns poison: the probes are the
  // fills, with miss 1 in their records.
  task automatic fetch_on_poisoned_fill(line_t line);
    lam_pair_probe pair;
    string title = "SWAP pair, second fill poisoned";
    env.mem.preload(half_line(line, 1), numbered_data(7), 1'b1);
    run_pair(4, pair_req(OP_SWAP, ET_U64, line, 3, 3, 64'h77, 64'h77), 1'b0, title, pair);
    expect_half(pair.half[0], ST_NOT_APPLIED, 0, title);
    expect_half(pair.half[1], ST_OK, 0, title);
    check(pair.half[1].rsp.poison, $sformatf("%s, half 1: poison 0", title));
    for (int h = 0; h < NUM_SLICES; h++) begin
      lam_line_history history = monitor.line(half_line(line, h));
      int probes = 0;
      foreach (history.records[i])
        if (history.records[i].kind == TR_PROBE && history.records[i].tag == pair.half[h].req.tag) begin
          probes++;
          check(history.records[i].miss, $sformatf("%s, half %0d: fill probe with miss 0", title, h));
        end
      check(probes == 1, $sformatf("%s, half %0d: %0d TR_PROBE records", title, h, probes));
    end
  endtask

  // The first half hits, probes and parks while the second waits for its
  // fill. A double-bit error is planted in the parked line, so the final
  // slot of the applied pair finds it at D2: it still applies, the line
  // stays poisoned and the response has poison 1.
  task automatic ecc_between_probe_and_final(line_t line);
    line_t first = half_line(line, 0);
    logic [DATA_W-1:0] data = numbered_data(8);
    int unsigned probes_before;
    int unsigned from[NUM_SLICES];
    lam_pair_req_t req = pair_req(OP_FETCH_ADD, ET_U64, line, 2, 2, 64'h1, 64'h1);
    int unsigned waited = 0;
    int unsigned saved = env.mem.latency_min;
    logic [APB_DATA_W-1:0] uncorr_before;
    logic [APB_DATA_W-1:0] uncorr_after;
    lam_pair_probe pair;
    lam_probe reader;
    string title = "FETCH_ADD pair, double-bit error in the parked first line";

    cached_line(first, data);
    read_counter(0, UNCORR_COUNTER, uncorr_before);
    probes_before = records_of(first, TR_PROBE);
    mark(req, from);
    set_latency(400);
    pair = issue_pair(5, req);
    while (records_of(first, TR_PROBE) == probes_before && waited++ < 300) step();
    check(records_of(first, TR_PROBE) == probes_before + 1, $sformatf("%s: no probe of the first half", title));
    check(!pair.half[0].responded && !pair.half[1].responded,
          $sformatf("%s: answered before the second fill", title));
    corrupt_double(first, 2);
    set_latency(saved);
    wait_pair(pair);
    wait_quiet();
    expect_pair(pair, ST_OK, ST_OK, 1, title);
    expect_records(pair, from, 1'b1, title);
    check(pair.half[0].rsp.poison, $sformatf("%s, half 0: poison 0", title));
    check(!pair.half[1].rsp.poison, $sformatf("%s, half 1: poison 1", title));
    read_counter(0, UNCORR_COUNTER, uncorr_after);
    check(uncorr_after == uncorr_before + 1, $sformatf("%s: ecc_uncorr rose by %0d", title,
                                                       uncorr_after - uncorr_before));
    reader = issue(6, read_req(first));
    wait_done(reader);
    check(reader.rsp.poison, $sformatf("%s: first line not poisoned after the final slot", title));

    // The flush writes the poisoned line back, so memory and the model agree.
    void'(issue(6, flush_of(first)));
    wait_quiet();
  endtask

  virtual task run();
    line_t block[$];
    begin_pair();
    for (int i = 0; i < 5; i++) block.push_back(half_line(fresh_line(0), 0));

    if (!pair_build) begin
      lam_pair_probe pair = issue_pair(0, pair_cas(ET_U64, block[0], 0, 0, 0, 0, 1, 1));
      wait_pair(pair);
      expect_pair(pair, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "CAS pair without LAM_PAIR");
      return;
    end

    cas_applied(block[0]);
    cas_failed(block[1]);
    fetch_on_poisoned_line(block[2]);
    fetch_on_poisoned_fill(block[3]);
    if (env.sb.ecc) ecc_between_probe_and_final(block[4]);
    else $display("LAM_ECC is off: the double-bit error between probe and final slot is not planted");
    wait_quiet();
  endtask
endclass

function automatic lam_test create_pair_data_test(string name);
  case (name)
    "pair_data": begin pair_data_test t = new(); return t; end
    default: return null;
  endcase
endfunction

// PAIR HALVES IN THE SLICE'S CONTROL

// Directed pairs on the control paths of a half: a WRITE pair on two cached
// lines, a fetching pair on two missing lines, a CAS pair whose compare
// fails on a line that is filled by its probe, and a pair whose half in
// slice 1 waits for a way until its wait ends in a retry. Each step checks
// both responses and then the two lines through a READ pair.
class pair_slice_test extends lam_pair_test;

  localparam int unsigned WayHold = 600;  // fill latency that keeps a set's ways taken

  // LINES
  function logic [DATA_W-1:0] numbered_data(int unsigned seed);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 8; e++) data[64*e+:64] = {32'(seed), 32'(e)};
    return data;
  endfunction

  function logic [63:0] element_of(logic [DATA_W-1:0] data, int unsigned element);
    return data[64*element+:64];
  endfunction

  // A WRITE miss goes to memory, and a FETCH_ADD of zero then takes the
  // line into the cache.
  task automatic memory_line(line_t line, logic [DATA_W-1:0] data);
    void'(issue(0, write_req(line, data)));
    wait_quiet();
  endtask

  task automatic cached_line(line_t line, logic [DATA_W-1:0] data);
    memory_line(line, data);
    void'(issue(0, fetch_add_req(line, 0, 0)));
    wait_quiet();
  endtask

  task automatic send_pair(int unsigned host, lam_pair_req_t req, output lam_pair_probe pair);
    pair = issue_pair(host, req);
    wait_pair(pair);
  endtask

  // Both lines read by a READ pair, element by element
  task automatic expect_lines(line_t block, logic [DATA_W-1:0] data[NUM_SLICES], string title);
    lam_pair_probe reader;
    send_pair(7, pair_read(block), reader);
    expect_pair(reader, ST_OK, ST_OK, 1, {title, ", READ pair after it"});
    for (int h = 0; h < NUM_SLICES; h++) begin
      for (int e = 0; e < LINE_BYTES / 8; e++)
        check(element_of(reader.half[h].rsp.data, e) == element_of(data[h], e),
              $sformatf("%s, line %0d element %0d holds 0x%h, expected 0x%h", title, h, e,
                        element_of(reader.half[h].rsp.data, e), element_of(data[h], e)));
    end
  endtask

  // STEPS
  // Both lines cached, the second half with a partial mask
  task automatic cached_write();
    line_t block = fresh_line(0);
    logic [DATA_W-1:0] data[NUM_SLICES] = '{numbered_data(11), numbered_data(12)};
    logic [DATA_W-1:0] written[NUM_SLICES] = '{numbered_data(21), numbered_data(22)};
    logic [MASK_W-1:0] mask = {(MASK_W / 2) {2'b10}};
    logic [DATA_W-1:0] expected[NUM_SLICES];
    lam_pair_probe pair;
    string title = "WRITE pair on two cached lines";

    for (int h = 0; h < NUM_SLICES; h++) cached_line(half_line(block, h), data[h]);
    send_pair(1, pair_write(block, written[0], written[1], '1, mask), pair);
    expect_pair(pair, ST_OK, ST_OK, 1, title);
    expected[0] = written[0];
    for (int b = 0; b < MASK_W; b++) expected[1][8*b+:8] = mask[b] ? written[1][8*b+:8] : data[1][8*b+:8];
    expect_lines(block, expected, title);
  endtask

  // Both lines only in memory: each half allocates, probes at its fill and
  // applies at its final slot.
  task automatic missing_fetch();
    line_t block = fresh_line(0);
    logic [DATA_W-1:0] data[NUM_SLICES] = '{numbered_data(31), numbered_data(32)};
    int unsigned element[NUM_SLICES] = '{3, 6};
    logic [63:0] operand[NUM_SLICES] = '{64'd5, 64'd7};
    lam_pair_probe pair;
    string title = "FETCH_ADD pair on two missing lines";

    for (int h = 0; h < NUM_SLICES; h++) memory_line(half_line(block, h), data[h]);
    send_pair(2, pair_req(OP_FETCH_ADD, ET_U64, block, element[0], element[1], operand[0], operand[1]), pair);
    expect_pair(pair, ST_OK, ST_OK, 1, title);
    for (int h = 0; h < NUM_SLICES; h++) begin
      check(element_of(pair.half[h].rsp.data, element[h]) == element_of(data[h], element[h]),
            $sformatf("%s, half %0d: old element 0x%h, expected 0x%h", title, h,
                      element_of(pair.half[h].rsp.data, element[h]), element_of(data[h], element[h])));
      data[h][64*element[h]+:64] = element_of(data[h], element[h]) + operand[h];
    end
    expect_lines(block, data, title);
  endtask

  // The first line cached, the second missing with a compare that fails at
  // its fill probe. Neither line changes, and both halves answer their old
  // elements with match 0.
  task automatic cas_fails();
    line_t block = fresh_line(0);
    logic [DATA_W-1:0] data[NUM_SLICES] = '{numbered_data(41), numbered_data(42)};
    int unsigned element[NUM_SLICES] = '{1, 4};
    lam_pair_probe pair;
    string title = "CAS pair, compare of the missing line different";

    cached_line(half_line(block, 0), data[0]);
    memory_line(half_line(block, 1), data[1]);
    send_pair(3, pair_cas(ET_U64, block, element[0], element[1], element_of(data[0], element[0]),
                          ~element_of(data[1], element[1]), 64'hC0, 64'hC1), pair);
    expect_pair(pair, ST_OK, ST_OK, 0, title);
    for (int h = 0; h < NUM_SLICES; h++) begin
      check(!pair.half[h].rsp.match && !pair.half[h].rsp.poison,
            $sformatf("%s, half %0d: match %b poison %b", title, h, pair.half[h].rsp.match,
                      pair.half[h].rsp.poison));
      check(element_of(pair.half[h].rsp.data, element[h]) == element_of(data[h], element[h]),
            $sformatf("%s, half %0d: old element 0x%h, expected 0x%h", title, h,
                      element_of(pair.half[h].rsp.data, element[h]), element_of(data[h], element[h])));
    end
    expect_lines(block, data, title);
  endtask

  // Every way of the block's set in slice 1 waits for a slow fill, so the
  // second half's way wait ends and it votes for a retry. Its partner in
  // slice 0 probes, parks and is answered ST_RETRY by the decision. The same
  // pair sent again once the fills are done applies.
  task automatic way_wait_retry();
    int unsigned set;
    line_t fillers[$];
    line_t block;
    logic [DATA_W-1:0] data[NUM_SLICES] = '{numbered_data(51), numbered_data(52)};
    int unsigned saved = env.mem.latency_min;
    lam_probe filled[$];
    lam_pair_probe pair;
    lam_pair_req_t req;
    string title = "FETCH_ADD pair whose half in slice 1 waits for a way";

    take_set(1, set);
    block = fresh_line(0, set);
    for (int h = 0; h < NUM_SLICES; h++) memory_line(half_line(block, h), data[h]);
    for (int i = 0; i < CACHE_WAYS; i++) fillers.push_back(fresh_line(1, set));
    set_latency(WayHold);
    foreach (fillers[i]) filled.push_back(issue(i % NUM_HOSTS, fetch_add_req(fillers[i], i, 1)));
    foreach (fillers[i]) wait_count(fillers[i], "ar", 1);
    set_latency(saved);

    req = pair_req(OP_FETCH_ADD, ET_U64, block, 2, 5, 64'd9, 64'd10);
    send_pair(4, req, pair);
    expect_pair(pair, ST_RETRY, ST_RETRY, 0, title);
    for (int h = 0; h < NUM_SLICES; h++)
      check(pair.half[h].rsp.data == '0 && !pair.half[h].rsp.poison && !pair.half[h].rsp.match,
            $sformatf("%s, half %0d: ST_RETRY with data or poison or match", title, h));
    check(!filled[0].responded, $sformatf("%s: the set's fills answered before the retry", title));
    wait_quiet();
    foreach (filled[i]) expect_half(filled[i], ST_OK, 0, "fill that held a way");
    expect_lines(block, data, title);

    send_pair(4, req, pair);
    expect_pair(pair, ST_OK, ST_OK, 1, {title, ", sent again"});
    data[0][64*2+:64] = element_of(data[0], 2) + 64'd9;
    data[1][64*5+:64] = element_of(data[1], 5) + 64'd10;
    expect_lines(block, data, {title, ", sent again"});
  endtask

  virtual task run();
    logic [APB_DATA_W-1:0] base[NUM_SLICES][4];
    begin_pair();
    if (!pair_build) begin
      lam_pair_probe pair;
      $display("no LAM_PAIR in this build: the test checks only that pairs are refused");
      send_pair(0, pair_read(fresh_line(0)), pair);
      expect_pair(pair, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "READ pair without LAM_PAIR");
      return;
    end
    read_pair_counters(base);
    cached_write();
    missing_fetch();
    cas_fails();
    way_wait_retry();
    check_pair_counters(base, "pair_slice");
  endtask
endclass

function automatic lam_test create_pair_slice_test(string name);
  case (name)
    "pair_slice": begin pair_slice_test t = new(); return t; end
    default: return null;
  endcase
endfunction

// TWO-LINE OPERATIONS: ORDER, FLOW AND FIGURES

class lam_pair_flow_base extends lam_pair_test;

  // Without LAM_PAIR every message with pair set is a request error on its
  // own, and that is all a pair test checks on such a build.
  task automatic begin_pair_run(output bit go);
    begin_pair();
    go = pair_build;
    if (go) begin
      read_pair_counters(pair_base);
      return;
    end
    $display("no LAM_PAIR in this build: the test checks only that pairs are refused");
    begin
      line_t block = fresh_block();
      lam_pair_probe read = issue_pair(0, pair_read(block));
      lam_pair_probe cas = issue_pair(1, pair_cas(ET_U64, block, 0, 0, 0, 0, 1, 1));
      wait_pair(read);
      wait_pair(cas);
      expect_pair(read, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "READ pair without LAM_PAIR");
      expect_pair(cas, ST_REQUEST_ERR, ST_REQUEST_ERR, 0, "CAS pair without LAM_PAIR");
    end
  endtask

  // HOST THREADS
  // Each host runs host_thread() on its own, and the call returns once all
  // have finished. The environment's own processes are children of the test
  // too, so a wait fork cannot be used here.
  virtual task automatic host_thread(int unsigned host);
  endtask

  task automatic run_hosts(logic [NUM_HOSTS-1:0] hosts = '1);
    int unsigned finished = 0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (!hosts[h]) continue;
      fork
        automatic int unsigned host = h;
        begin
          host_thread(host);
          finished++;
        end
      join_none
    end
    wait (finished == $countones(hosts));
  endtask

  // A pair sent again while it is answered ST_RETRY, which a pair that
  // meets other requests in its cache set may be.
  task automatic apply_pair(int unsigned host, lam_pair_req_t pair, int unsigned attempts = 20);
    for (int i = 0; i < attempts; i++) begin
      lam_pair_probe probe = issue_pair(host, pair);
      wait_pair(probe);
      if (probe.half[0].rsp.status != ST_RETRY) return;
    end
    check(1'b0, $sformatf("pair on block 0x%0h answered ST_RETRY %0d times", line_of(pair.half[0].addr), attempts));
  endtask

  // BLOCKS AND ELEMENTS
  // A block is named by its line in slice 0.
  function line_t fresh_block(int set = -1);
    return fresh_line(0, set);
  endfunction

  function logic [63:0] element64(lam_probe probe, int unsigned element);
    return probe.rsp.data[64*element+:64];
  endfunction

  function logic [DATA_W-1:0] line_of_u64(logic [63:0] value);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 8; e++) data[64*e+:64] = value;
    return data;
  endfunction

  function bit applied(lam_pair_probe probe);
    return probe.done() && probe.half[0].rsp.applied && probe.half[1].rsp.applied;
  endfunction

  function string pair_name(lam_pair_probe probe);
    return $sformatf("host %0d pair %s.%s block 0x%0h tag %0d", probe.host, probe.half[0].req.op.name(),
                     probe.half[0].req.etype.name(), line_of(probe.half[0].req.addr), probe.half[0].req.tag);
  endfunction

  // Cycles from the acceptance of the second half to the later response
  function longint unsigned pair_latency(lam_pair_probe probe);
    longint unsigned last = probe.half[0].response_cycle > probe.half[1].response_cycle ?
                            probe.half[0].response_cycle : probe.half[1].response_cycle;
    return last - probe.half[1].accept_cycle;
  endfunction

  // A figure printed for the documents, in the form the test list collects,
  // with the specification's rule if it has one.
  function void report_figure(string name, real value, string unit, string relation = "", real limit = 0.0);
    if (relation == "") begin
      $display("TARGET %s: %0.3f %s, no requirement", name, value, unit);
    end else begin
      bit met = relation == "<=" ? value <= limit : value >= limit;
      $display("TARGET %s: %0.3f %s, rule %s %0.3f, %s", name, value, unit, relation, limit, met ? "met" : "missed");
      check(met, $sformatf("%s missed", name));
    end
  endfunction

  // PAIR COUNTERS
  // Counters 22 to 25 against the scoreboard's records since begin_pair_run
  // or the last reset.
  logic [APB_DATA_W-1:0] pair_base[NUM_SLICES][4];

  task automatic check_pair_counts(string what);
    check_pair_counters(pair_base, what);
  endtask
endclass

// Eight hosts on four cached blocks, each host one operation at a time.
// Elements of each line: 0 to 3 hold the version that WRITE pairs write into
// both lines, 4 counts FETCH_ADD pairs and 5 CAS pairs, and 6 takes single
// FETCH_ADDs. A READ pair must see equal versions and counters in both
// lines, and two single READs of the block, the second sent after the
// first's response, must see the pair counters in the order of the merged
// trace, so never lower in the second. The scoreboard's torn-block checker
// watches the versions too.
class pair_order_test extends lam_pair_flow_base;
  localparam int unsigned Blocks = 4;
  localparam int unsigned Actions = 80;  // per host
  localparam int unsigned FetchElement = 4;
  localparam int unsigned CasElement = 5;

  line_t blocks[Blocks];
  longint unsigned fetch_pairs[Blocks];
  longint unsigned cas_pairs[Blocks];
  logic [63:0] cas_seen[NUM_HOSTS][Blocks];
  int unsigned read_pairs;
  int unsigned read_sequences;
  int unsigned cas_failed;

  function void check_block(lam_pair_probe probe, string what);
    logic [63:0] version = element64(probe.half[0], 0);
    for (int h = 0; h < NUM_SLICES; h++) begin
      for (int e = 0; e < 4; e++)
        check(element64(probe.half[h], e) == version,
              $sformatf("%s %s: torn block, line %0d element %0d holds 0x%h, element 0 of line 0 0x%h",
                        pair_name(probe), what, h, e, element64(probe.half[h], e), version));
    end
    check(element64(probe.half[0], FetchElement) == element64(probe.half[1], FetchElement),
          $sformatf("%s %s: FETCH_ADD pair count %0d in line 0 and %0d in line 1", pair_name(probe), what,
                    element64(probe.half[0], FetchElement), element64(probe.half[1], FetchElement)));
    check(element64(probe.half[0], CasElement) == element64(probe.half[1], CasElement),
          $sformatf("%s %s: CAS pair count %0d in line 0 and %0d in line 1", pair_name(probe), what,
                    element64(probe.half[0], CasElement), element64(probe.half[1], CasElement)));
  endfunction

  function lam_pair_req_t version_write(line_t block, logic [63:0] version);
    return pair_write(block, line_of_u64(version), line_of_u64(version), MASK_W'(32'hFFFF_FFFF),
                      MASK_W'(32'hFFFF_FFFF));
  endfunction

  virtual task automatic host_thread(int unsigned host);
    for (int i = 0; i < Actions; i++) begin
      int unsigned b = $urandom_range(Blocks - 1);
      lam_pair_probe probe;
      lam_probe single;
      case ($urandom_range(9))
        0, 1: begin
          probe = issue_pair(host, version_write(blocks[b], {8'(host + 1), 24'(i + 1), 32'($urandom)}));
          wait_pair(probe);
          expect_pair(probe, ST_OK, ST_OK, 1, "version write");
        end
        2, 3: begin
          probe = issue_pair(host, pair_read(blocks[b]));
          wait_pair(probe);
          expect_pair(probe, ST_OK, ST_OK, 1, "READ pair");
          check_block(probe, "READ pair");
          cas_seen[host][b] = element64(probe.half[0], CasElement);
          read_pairs++;
        end
        4: begin
          probe = issue_pair(host, pair_req(OP_FETCH_ADD, ET_U64, blocks[b], FetchElement, FetchElement));
          wait_pair(probe);
          expect_pair(probe, ST_OK, ST_OK, 1, "FETCH_ADD pair");
          check(element64(probe.half[0], FetchElement) == element64(probe.half[1], FetchElement),
                $sformatf("%s: old counts %0d and %0d differ", pair_name(probe), element64(probe.half[0], FetchElement),
                          element64(probe.half[1], FetchElement)));
          fetch_pairs[b] += applied(probe);
        end
        5: begin
          logic [127:0] compare = 128'(cas_seen[host][b]);
          probe = issue_pair(host, pair_cas(ET_U64, blocks[b], CasElement, CasElement, compare, compare, compare + 1,
                                            compare + 1));
          wait_pair(probe);
          expect_pair(probe, ST_OK, ST_OK, -1, "CAS pair");
          check(probe.half[0].rsp.match == applied(probe) && probe.half[1].rsp.match == applied(probe),
                $sformatf("%s: match %b and %b with applied %b", pair_name(probe), probe.half[0].rsp.match,
                          probe.half[1].rsp.match, applied(probe)));
          check(element64(probe.half[0], CasElement) == element64(probe.half[1], CasElement),
                $sformatf("%s: old counts %0d and %0d differ", pair_name(probe), element64(probe.half[0], CasElement),
                          element64(probe.half[1], CasElement)));
          cas_pairs[b] += applied(probe);
          cas_failed += !applied(probe);
          cas_seen[host][b] = applied(probe) ? cas_seen[host][b] + 1 : element64(probe.half[0], CasElement);
        end
        6, 7: begin
          int unsigned first = $urandom_range(1);
          lam_probe earlier = issue(host, read_req(half_line(blocks[b], first)));
          lam_probe later;
          wait_done(earlier);
          later = issue(host, read_req(half_line(blocks[b], 1 - first)));
          wait_done(later);
          check(element64(later, FetchElement) >= element64(earlier, FetchElement)
                && element64(later, CasElement) >= element64(earlier, CasElement),
                $sformatf("host %0d block 0x%0h: READ of line %0d saw pair counts %0d and %0d, the READ of line %0d after it %0d and %0d",
                          host, blocks[b], first, element64(earlier, FetchElement), element64(earlier, CasElement),
                          1 - first, element64(later, FetchElement), element64(later, CasElement)));
          read_sequences++;
        end
        8: begin
          single = issue(host, fetch_add_req(half_line(blocks[b], $urandom_range(1)), 6, 1, ET_U64));
          wait_done(single);
        end
        default: begin
          single = issue(host, read_req(half_line(blocks[b], $urandom_range(1))));
          wait_done(single);
        end
      endcase
    end
  endtask

  virtual task run();
    lam_pair_probe starts[$];
    bit go;
    begin_pair_run(go);
    if (!go) return;
    foreach (cas_seen[h, b]) cas_seen[h][b] = '0;
    foreach (blocks[b]) begin
      blocks[b] = fresh_block();
      env.sb.torn.watch(blocks[b]);
      starts.push_back(issue_pair(b % NUM_HOSTS, pair_write(blocks[b], '0, '0)));
    end
    foreach (starts[i]) begin
      wait_pair(starts[i]);
      expect_pair(starts[i], ST_OK, ST_OK, 1, "block start");
    end

    run_hosts();

    foreach (blocks[b]) begin
      lam_pair_probe probe = issue_pair(0, pair_read(blocks[b]));
      wait_pair(probe);
      expect_pair(probe, ST_OK, ST_OK, 1, "final READ pair");
      check_block(probe, "final READ pair");
      check(element64(probe.half[0], FetchElement) == fetch_pairs[b]
            && element64(probe.half[0], CasElement) == cas_pairs[b],
            $sformatf("block 0x%0h: counts %0d and %0d at the end, %0d FETCH_ADD and %0d CAS pairs applied", blocks[b],
                      element64(probe.half[0], FetchElement), element64(probe.half[0], CasElement), fetch_pairs[b],
                      cas_pairs[b]));
    end
    check_pair_counts("pair_order");
    $display("pair_order: %0d READ pairs and %0d read sequences checked, %0d CAS pairs not applied", read_pairs,
             read_sequences, cas_failed);
    $display("pair_order: the torn-block checker saw %0d WRITE pairs, %0d READ pairs and %0d READs",
             env.sb.torn.writes_seen, env.sb.torn.read_pairs_checked, env.sb.torn.reads_checked);
    check(env.sb.torn.read_pairs_checked > 0, "the torn-block checker checked no READ pair");
  endtask
endclass

// Every port loaded with pairs and single requests, each host on lines of
// its own that stay cached, so that only the arbiters make hosts wait. The
// bound monitor in the arbiter checks the pair and single bounds; the test
// requires that every host keeps completing both kinds.
class pair_fairness_test extends lam_pair_flow_base;
  localparam int unsigned PerHost = 160;
  localparam int unsigned GapLimit = 1000;  // cycles between completions of a host

  line_t blocks[NUM_HOSTS];
  line_t singles[NUM_HOSTS][NUM_SLICES];
  lam_pair_probe pairs[NUM_HOSTS][$];
  lam_probe others[NUM_HOSTS][$];

  // Longest time without a completion of one kind while some were open
  function longint unsigned longest_gap(longint unsigned accepted[$], longint unsigned answered[$]);
    longint unsigned gap = 0;
    accepted.sort();
    answered.sort();
    foreach (answered[i]) begin
      longint unsigned since = i == 0 ? accepted[0] : (answered[i-1] > accepted[i] ? answered[i-1] : accepted[i]);
      if (answered[i] - since > gap) gap = answered[i] - since;
    end
    return gap;
  endfunction

  virtual task run();
    bit go;
    longint unsigned worst_pair = 0;
    longint unsigned worst_single = 0;
    begin_pair_run(go);
    if (!go) return;

    // lines cached
    foreach (blocks[h]) begin
      blocks[h] = fresh_block();
      void'(issue_pair(h, pair_write(blocks[h], random_data(), random_data())));
      foreach (singles[h][s]) begin
        singles[h][s] = fresh_line(s);
        void'(issue(h, fetch_add_req(singles[h][s])));
      end
    end
    wait_quiet();

    // LOAD
    foreach (blocks[h]) begin
      for (int i = 0; i < PerHost; i++) begin
        if (i % 2 == 0) begin
          lam_op_e op = i % 4 == 0 ? OP_FETCH_ADD : OP_READ;
          pairs[h].push_back(issue_pair(h, op == OP_READ ? pair_read(blocks[h])
                                               : pair_req(OP_FETCH_ADD, ET_U64, blocks[h], i % 8, (i + 1) % 8)));
        end else begin
          line_t line = singles[h][(i / 2) % NUM_SLICES];
          others[h].push_back(issue(h, i % 4 == 1 ? read_req(line) : fetch_add_req(line, i % 8, 1)));
        end
      end
    end
    wait_quiet();

    foreach (blocks[h]) begin
      longint unsigned accepted[$];
      longint unsigned answered[$];
      longint unsigned gap;
      foreach (pairs[h][i]) begin
        expect_pair(pairs[h][i], ST_OK, ST_OK, 1, "fairness load");
        accepted.push_back(pairs[h][i].half[1].accept_cycle);
        answered.push_back(pairs[h][i].half[0].response_cycle > pairs[h][i].half[1].response_cycle ?
                           pairs[h][i].half[0].response_cycle : pairs[h][i].half[1].response_cycle);
      end
      gap = longest_gap(accepted, answered);
      if (gap > worst_pair) worst_pair = gap;
      check(gap <= GapLimit, $sformatf("host %0d: %0d cycles without a pair completing", h, gap));
      accepted.delete();
      answered.delete();
      foreach (others[h][i]) begin
        expect_rsp(others[h][i], ST_OK, 0, "fairness load");
        accepted.push_back(others[h][i].accept_cycle);
        answered.push_back(others[h][i].response_cycle);
      end
      gap = longest_gap(accepted, answered);
      if (gap > worst_single) worst_single = gap;
      check(gap <= GapLimit, $sformatf("host %0d: %0d cycles without a single request completing", h, gap));
    end
    $display("pair_fairness: longest wait for a completion %0d cycles for pairs and %0d for single requests",
             worst_pair, worst_single);
    check_pair_counts("pair_fairness");
  endtask
endclass

// One pair at a time on an idle engine, both lines cached, plain and without
// holders. The latency runs from the acceptance of the second half to the
// later of the two responses.
class pair_latency_test extends lam_pair_flow_base;
  localparam int unsigned ReadLimit = 17;
  localparam int unsigned ChangeLimit = 29;
  localparam int unsigned Repeats = 4;

  line_t block;

  task automatic measure(string name, lam_pair_req_t pair, int unsigned limit, bit applied_expected = 1'b1,
                         int unsigned between = 0);
    longint unsigned worst = 0;
    for (int i = 0; i < Repeats; i++) begin
      lam_pair_probe probe = issue_pair(i % NUM_HOSTS, pair, 0, between);
      wait_pair(probe);
      wait_quiet();
      expect_pair(probe, ST_OK, ST_OK, applied_expected, name);
      check(!probe.half[0].rec.miss && !probe.half[1].rec.miss, $sformatf("%s: a half missed", name));
      if (pair_latency(probe) > worst) worst = pair_latency(probe);
    end
    report_figure($sformatf("pair_latency_%s", name), real'(worst),
                  "cycles from the second half's acceptance to both responses valid", "<=", real'(limit));
  endtask

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    block = fresh_block();
    for (int h = 0; h < NUM_SLICES; h++) void'(issue(h, fetch_add_req(half_line(block, h), 0, 1)));
    wait_quiet();

    measure("read", pair_read(block), ReadLimit);
    measure("read_gap", pair_read(block), ReadLimit, 1'b1, 3);
    measure("write", pair_write(block, random_data(), random_data()), ChangeLimit);
    measure("write_partial", pair_write(block, random_data(), random_data(), random_mask(), random_mask()),
            ChangeLimit);
    measure("fetch_add", pair_req(OP_FETCH_ADD, ET_U64, block, 1, 2, 5, 7), ChangeLimit);
    measure("swap", pair_req(OP_SWAP, ET_S32, block, 3, 9, 11, 13), ChangeLimit);
    measure("fetch_max", pair_req(OP_FETCH_MAX, ET_S64, block, 4, 4, 1, 1), ChangeLimit);
    measure("fetch_fadd", pair_req(OP_FETCH_FADD, ET_F64, block, 5, 6, 64'h3FF0_0000_0000_0000,
                                   64'h3FF0_0000_0000_0000), ChangeLimit);

    // CAS with the values the line holds, then with values it cannot hold
    begin
      lam_pair_probe reader = issue_pair(0, pair_read(block));
      logic [63:0] value[NUM_SLICES];
      longint unsigned worst = 0;
      wait_pair(reader);
      foreach (value[h]) value[h] = element64(reader.half[h], 7);
      for (int i = 0; i < Repeats; i++) begin
        lam_pair_probe probe = issue_pair(i % NUM_HOSTS, pair_cas(ET_U64, block, 7, 7, value[0], value[1],
                                                                  value[0] + 1, value[1] + 1));
        wait_pair(probe);
        wait_quiet();
        expect_pair(probe, ST_OK, ST_OK, 1, "cas");
        foreach (value[h]) value[h]++;
        if (pair_latency(probe) > worst) worst = pair_latency(probe);
      end
      report_figure("pair_latency_cas", real'(worst), "cycles from the second half's acceptance to both responses valid",
                    "<=", real'(ChangeLimit));
    end
    measure("cas_failed", pair_cas(ET_U64, block, 6, 6, 64'hDEAD_0000_0000_0001, 64'hDEAD_0000_0000_0002, 0, 0),
            ChangeLimit, 1'b0);
  endtask
endclass

// Pairs from eight hosts to random blocks that stay cached, two blocks in
// each cache set, sent as fast as the ports take them. Each pair has one
// TR_OP record in each slice, so the rate is the records of both slices
// over two.
class pair_throughput_test extends lam_pair_flow_base;
  localparam int unsigned Blocks = 64;
  localparam int unsigned PerHost = 300;
  localparam int unsigned Settle = 300;
  localparam int unsigned Window = 1200;

  line_t blocks[Blocks];

  function lam_pair_req_t mixed(line_t block, int unsigned kind);
    case (kind % 4)
      0: return pair_read(block);
      1: return pair_write(block, random_data(), random_data(), random_mask(), random_mask());
      2: return pair_req(OP_FETCH_ADD, ET_U64, block, $urandom_range(7), $urandom_range(7));
      default: return pair_cas(ET_U64, block, 2, 2, 0, 0, 1, 1);
    endcase
  endfunction

  task automatic phase(string name, int unsigned kind);
    longint unsigned first;
    longint unsigned first_cycle;
    lam_pair_probe probes[$];
    foreach (env.hosts[h]) begin
      for (int i = 0; i < PerHost; i++)
        probes.push_back(issue_pair(h, mixed(blocks[$urandom_range(Blocks - 1)], kind < 4 ? kind : $urandom_range(3))));
    end
    wait_cycles(Settle);
    first = env.sb.op_records[0] + env.sb.op_records[1];
    first_cycle = env.cycle;
    wait_cycles(Window);
    report_figure($sformatf("pair_throughput_%s", name),
                  real'(env.sb.op_records[0] + env.sb.op_records[1] - first) / 2.0 / real'(env.cycle - first_cycle),
                  "pairs per cycle from eight hosts to random cached blocks");
    wait_quiet();
    foreach (probes[i]) check(probes[i].half[0].rsp.status != ST_RETRY,
                              $sformatf("%s: answered ST_RETRY with every line cached", pair_name(probes[i])));
  endtask

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    foreach (blocks[b]) begin
      blocks[b] = fresh_block(b % sets());
      void'(issue_pair(b % NUM_HOSTS, pair_write(blocks[b], random_data(), random_data())));
    end
    wait_quiet();
    phase("read", 0);
    phase("fetch_add", 2);
    phase("mixed", 4);
    check_pair_counts("pair_throughput");
  endtask
endclass

// Eight hosts count up a two-line counter on one block by CAS pairs. Each
// host reads the block with a READ pair, sends a CAS pair that adds one to
// both lines, and reads again after a CAS that was not applied.
class pair_dcas_one_block_test extends lam_pair_flow_base;
  localparam int unsigned PerHost = 24;  // applied CAS pairs of each host
  localparam int unsigned Element = 3;

  line_t block;
  int unsigned cas_sent;
  int unsigned cas_applied;
  int unsigned reads_sent;

  virtual task automatic host_thread(int unsigned host);
    int unsigned done = 0;
    while (done < PerHost) begin
      lam_pair_probe reader = issue_pair(host, pair_read(block));
      lam_pair_probe cas;
      logic [63:0] value;
      wait_pair(reader);
      reads_sent++;
      expect_pair(reader, ST_OK, ST_OK, 1, "counter read");
      value = element64(reader.half[0], Element);
      check(element64(reader.half[1], Element) == value,
            $sformatf("host %0d: counter reads %0d in line 0 and %0d in line 1", host, value,
                      element64(reader.half[1], Element)));
      cas = issue_pair(host, pair_cas(ET_U64, block, Element, Element, value, value, value + 1, value + 1));
      wait_pair(cas);
      cas_sent++;
      expect_pair(cas, ST_OK, ST_OK, -1, "counter CAS");
      check(cas.half[0].rsp.match == applied(cas) && cas.half[1].rsp.match == applied(cas),
            $sformatf("%s: match %b and %b with applied %b", pair_name(cas), cas.half[0].rsp.match,
                      cas.half[1].rsp.match, applied(cas)));
      if (applied(cas)) done++;
    end
    cas_applied += done;
  endtask

  virtual task run();
    bit go;
    longint unsigned first_cycle;
    longint unsigned cycles;
    lam_pair_probe probe;
    begin_pair_run(go);
    if (!go) return;
    block = fresh_block();
    probe = issue_pair(0, pair_write(block, '0, '0));
    wait_pair(probe);
    wait_quiet();

    first_cycle = env.cycle;
    run_hosts();
    cycles = env.cycle - first_cycle;

    probe = issue_pair(0, pair_read(block));
    wait_pair(probe);
    check(element64(probe.half[0], Element) == cas_applied && element64(probe.half[1], Element) == cas_applied,
          $sformatf("counter ends at %0d and %0d after %0d applied CAS pairs", element64(probe.half[0], Element),
                    element64(probe.half[1], Element), cas_applied));
    $display("pair_dcas_one_block: %0d CAS pairs sent, %0d applied, %0d READ pairs, %0d cycles", cas_sent, cas_applied,
             reads_sent, cycles);
    report_figure("pair_dcas_one_block", real'(cas_applied) / real'(cycles),
                  "applied CAS pairs per cycle with eight hosts on one block");
    check_pair_counts("pair_dcas_one_block");
  endtask
endclass

// RANDOM TRAFFIC WITH PAIRS
// Random pairs of every two-line form, with broken pairs now and then, mixed
// with the random single requests of the other tests. Twelve blocks share
// one cache set in both slices, so halves miss, wait for ways and are
// retried, and four blocks have sets of their own.
class lam_pair_random_base extends lam_pair_flow_base;
  localparam int unsigned SharedBlocks = 12;
  localparam int unsigned OwnBlocks = 4;

  int unsigned weight_pair = 30;
  int unsigned weight_broken = 2;
  int unsigned weight_read_s = 0;
  int unsigned weight_evict = 0;
  int unsigned weight_flush = 0;
  int unsigned ecc_permille;  // single-bit flips per cycle, in thousandths
  line_t blocks[$];
  line_t lines[$];
  lam_ecc_test ecc;
  bit flipped[line_t][int unsigned];  // code words of a line flipped once
  int unsigned flip_count;

  function void choose_blocks(int unsigned extents = 2);
    int unsigned set = $urandom_range(sets() - 1);
    for (int i = 0; i < SharedBlocks; i++) blocks.push_back(make_line(0, set, 16'h5000 + 64 * i, i % extents));
    for (int i = 0; i < OwnBlocks; i++) blocks.push_back(make_line(0, (set + 1 + i) % sets(), 16'h5800 + i, 0));
    foreach (blocks[b]) begin
      lines.push_back(half_line(blocks[b], 0));
      lines.push_back(half_line(blocks[b], 1));
    end
  endfunction

  function lam_etype_e pick(lam_etype_e types[$]);
    return types[$urandom_range(types.size() - 1)];
  endfunction

  // A pair of a random two-line form, on random elements
  function lam_pair_req_t mixed_pair(line_t block);
    lam_op_e op;
    lam_etype_e etype;
    case ($urandom_range(7))
      0: op = OP_READ;
      1: op = OP_WRITE;
      2: op = OP_FETCH_ADD;
      3: op = OP_FETCH_FADD;
      4: op = OP_SWAP;
      5: op = $urandom_range(1) ? OP_FETCH_MIN : OP_FETCH_MAX;
      default: op = OP_CAS;
    endcase
    case (op)
      OP_FETCH_ADD: etype = pick('{ET_S32, ET_U32, ET_S64, ET_U64});
      OP_FETCH_FADD: etype = pick('{ET_F32, ET_F64});
      OP_SWAP: etype = pick('{ET_S32, ET_U32, ET_F32, ET_S64, ET_U64, ET_F64});
      OP_FETCH_MIN, OP_FETCH_MAX: etype = pick('{ET_S32, ET_S64, ET_U32, ET_U64, ET_F32, ET_F64});
      OP_CAS: etype = env.sb.cas128 && $urandom_range(5) == 0 ? ET_B128 : pick('{ET_S32, ET_U32, ET_F32, ET_S64, ET_U64,
                                                                                 ET_F64});
      default: etype = ET_U64;
    endcase
    // a CAS compares with zero now and then, which WRITE pairs of zeros make true
    if (op == OP_WRITE && $urandom_range(3) == 0) return pair_write(block, '0, '0);
    if (op == OP_CAS && $urandom_range(1))
      return pair_cas(etype, block, $urandom_range(63), $urandom_range(63), '0, '0,
                      {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom});
    return pair_req(op, etype, block, $urandom_range(63), $urandom_range(63), {$urandom, $urandom, $urandom, $urandom},
                    {$urandom, $urandom, $urandom, $urandom}, {$urandom, $urandom, $urandom, $urandom},
                    {$urandom, $urandom, $urandom, $urandom});
  endfunction

  function lam_host_req_t bi_req(lam_op_e op, line_t line);
    return request(op, lam_etype_e'($urandom_range(15)), addr_of(line, $urandom_range(63)), random_mask(),
                   random_data(), $urandom_range(15) == 0);
  endfunction

  function lam_host_req_t flush_range(line_t line);
    lam_host_req_t req = request(OP_FLUSH, ET_U64, addr_of(line), '0, random_data());
    req.data[63:0] = 64'(LINE_BYTES * $urandom_range(64, 1));
    return req;
  endfunction

  // Everything goes to the host agents directly, so that the hosts may also
  // send EVICTs of their own. The scoreboard checks every response.
  function void random_pairs(int unsigned per_host, logic [NUM_HOSTS-1:0] hosts = '1);
    int unsigned total = weight_pair + weight_broken + weight_read_s + weight_evict + weight_flush + 100;
    foreach (env.hosts[h]) begin
      if (!hosts[h]) continue;
      for (int i = 0; i < per_host; i++) begin
        line_t block = blocks[$urandom_range(blocks.size() - 1)];
        line_t line = half_line(block, $urandom_range(1));
        int unsigned choice = $urandom_range(total - 1);
        int unsigned gap = $urandom_range(gap_max);
        if (choice < weight_pair) begin
          lam_pair_req_t pair = mixed_pair(block);
          env.hosts[h].push_pair(pair.half[0], pair.half[1], gap, $urandom_range(3) == 0 ? $urandom_range(4) : 0);
          continue;
        end
        choice -= weight_pair;
        if (choice < weight_broken) begin
          lam_pair_fault_e fault = lam_pair_fault_e'($urandom_range(PAIR_POISON_SECOND));
          lam_pair_req_t pair = pair_fault(mixed_pair(block), fault);
          env.hosts[h].push_pair(pair.half[0], pair.half[1], gap, 0, 1'b1, fault == PAIR_TAG);
          continue;
        end
        choice -= weight_broken;
        if (choice < weight_read_s) env.hosts[h].push(bi_req(OP_READ_S, line), gap, 1'b1, $urandom_range(3) == 0);
        else if (choice < weight_read_s + weight_evict)
          env.hosts[h].push(bi_req(OP_EVICT, line), gap, 1'b1, $urandom_range(1));
        else if (choice < weight_read_s + weight_evict + weight_flush) send(h, flush_range(line), gap);
        else send(h, random_req(line), gap);
      end
    end
  endfunction

  // SINGLE-BIT ECC ERRORS
  // A bit of a cached line's RAM word is flipped now and then, each code
  // word of a line at most once, so that no word ever holds two flipped
  // bits and every error stays correctable.
  task automatic flip_bits();
    if (ecc_permille == 0 || !env.sb.ecc) return;
    ecc = new();
    ecc.env = env;
    ecc.cache_lines = cache_lines;
    fork
      forever begin
        @(negedge env.ctl.clk);
        if (ecc_permille > 0 && !env.in_reset && $urandom_range(999) < ecc_permille) begin
          line_t line = lines[$urandom_range(lines.size() - 1)];
          int unsigned word = $urandom_range(NUM_LANES);
          int entry = ecc.find_entry(line);
          if (entry >= 0 && !(flipped.exists(line) && flipped[line].exists(word))) begin
            flipped[line][word] = 1'b1;
            flip_count++;
            ecc.flip_bit(slice_of(line), entry, ecc.any_bit(word));
          end
        end
      end
    join_none
  endtask

  function void hosts_share();
    foreach (env.hosts[h]) begin
      env.hosts[h].ack_delay_min = 1;
      env.hosts[h].ack_delay_max = $urandom_range(40, 1);
      env.hosts[h].bi_ready_permille = $urandom_range(1000, 600);
      env.hosts[h].drop_permille = 2;
      env.hosts[h].evict_permille = 5;
      env.hosts[h].cache_read_permille = 20;
    end
  endfunction
endclass

// Pairs among every other operation: READ_S and EVICT with hosts that keep
// copies and answer BIs late, posted ops, FLUSH and request errors, with
// response backpressure, SLVERR and DECERR on memory and single-bit ECC
// errors in the cache.
class pair_random_test extends lam_pair_random_base;
  localparam int unsigned PerHost = 300;

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    open_extents(1);
    choose_blocks();
    weight_other = 40;
    weight_error = 2;
    weight_read_s = back_invalidation ? 20 : 0;
    weight_evict = back_invalidation ? 6 : 0;
    weight_flush = 2;
    ecc_permille = 40;
    if (back_invalidation) hosts_share();
    backpressure(850, 850);
    env.mem.read_err_permille = 15;
    env.mem.write_err_permille = 15;
    env.mem.decerr_permille = 300;
    env.mem.exokay_permille = 50;
    flip_bits();
    random_pairs(PerHost);
    wait_quiet();
    ecc_permille = 0;
    $display("pair_random: %0d code words flipped", flip_count);
    check_pair_counts("pair_random");
  endtask
endclass

// WRITE pairs with a version in both lines and READ pairs on blocks that
// miss and are evicted often, while reads, fills and writebacks fail. A
// READ pair whose halves are both answered ST_OK without poison must see
// one version in both lines.
class pair_random_errors_test extends lam_pair_random_base;
  localparam int unsigned PerHost = 200;

  int unsigned reads_compared;
  int unsigned reads_poisoned;

  virtual task automatic host_thread(int unsigned host);
    for (int i = 0; i < PerHost; i++) begin
      line_t block = blocks[$urandom_range(blocks.size() - 1)];
      case ($urandom_range(5))
        0, 1: begin
          logic [DATA_W-1:0] version = line_of_u64({8'(host + 1), 24'(i), 32'($urandom)});
          void'(issue_pair(host, pair_write(block, version, version, MASK_W'(8'hFF), MASK_W'(8'hFF)),
                           $urandom_range(3)));
        end
        2: void'(issue(host, read_req(half_line(block, $urandom_range(1))), $urandom_range(3)));
        3: void'(issue(host, fetch_add_req(half_line(block, $urandom_range(1)), 4, 1, ET_U64), $urandom_range(3)));
        default: begin
          lam_pair_probe reader = issue_pair(host, pair_read(block), $urandom_range(3));
          wait_pair(reader);
          if (reader.half[0].rsp.status == ST_OK && reader.half[1].rsp.status == ST_OK && !reader.half[0].rsp.poison
              && !reader.half[1].rsp.poison) begin
            reads_compared++;
            check(element64(reader.half[0], 0) == element64(reader.half[1], 0),
                  $sformatf("%s: torn block, version 0x%h in line 0 and 0x%h in line 1", pair_name(reader),
                            element64(reader.half[0], 0), element64(reader.half[1], 0)));
          end else begin
            reads_poisoned++;
          end
        end
      endcase
    end
  endtask

  virtual task run();
    bit go;
    begin_pair_run(go);
    if (!go) return;
    choose_blocks(1);
    foreach (blocks[b]) env.sb.torn.watch(blocks[b]);

    // the version in data[63:0] of both lines is written first, so that a
    // line read from memory holds one too
    foreach (blocks[b]) apply_pair(b % NUM_HOSTS, pair_write(blocks[b], '0, '0));
    wait_quiet();
    backpressure(900, 900);
    env.mem.read_err_permille = 60;
    env.mem.write_err_permille = 60;
    env.mem.decerr_permille = 300;
    run_hosts();
    wait_quiet();
    $display("pair_random_errors: %0d READ pairs compared, %0d with an error or poison", reads_compared,
             reads_poisoned);
    check(reads_compared > 0, "no READ pair was answered without error");
    check_pair_counts("pair_random_errors");
  endtask
endclass

// Resets under random traffic with pairs, one of them while a host holds a
// first half at its port with nothing behind it. After each reset every
// host sends pairs again, its first message with pair set a first half.
class pair_reset_traffic_test extends lam_pair_random_base;
  virtual task run();
    bit go;
    bit opened;
    begin_pair_run(go);
    if (!go) return;
    open_extents(1);
    choose_blocks();
    weight_other = 30;
    weight_error = 2;
    weight_flush = 1;
    for (int round = 0; round < 3; round++) begin
      backpressure(round == 1 ? 600 : 950, 900);
      random_pairs(120, 8'h7F);
      if (round != 1) begin
        lam_pair_req_t lone = mixed_pair(blocks[0]);
        env.hosts[7].push(lone.half[0], $urandom_range(20));
      end
      wait_cycles($urandom_range(700, 200));
      env.reset($urandom_range(20, 2));
      monitor.reset();
      env.sb.clear_counts();
      foreach (pair_base[s, i]) pair_base[s][i] = 0;

      foreach (env.hosts[h]) begin
        lam_pair_req_t pair = mixed_pair(blocks[h % blocks.size()]);
        env.hosts[h].push_pair(pair.half[0], pair.half[1]);
      end
      opened = 1'b0;
      fork
        begin
          env.set_extent(0, 8'hFF, 1'b1);
          opened = 1'b1;
        end
      join_none
      env.wait_ready();
      wait (opened);
      env.set_extent(1, 8'hFF, 1'b1);
      wait_quiet();
      check_pair_counts($sformatf("pair_reset_traffic round %0d", round));
    end
    random_pairs(60);
    wait_quiet();
  endtask
endclass

function automatic lam_test create_pair_flow_test(string name);
  case (name)
    "pair_order": begin pair_order_test t = new(); return t; end
    "pair_fairness": begin pair_fairness_test t = new(); return t; end
    "pair_latency": begin pair_latency_test t = new(); return t; end
    "pair_throughput": begin pair_throughput_test t = new(); return t; end
    "pair_dcas_one_block": begin pair_dcas_one_block_test t = new(); return t; end
    "pair_random": begin pair_random_test t = new(); return t; end
    "pair_random_errors": begin pair_random_errors_test t = new(); return t; end
    "pair_reset_traffic": begin pair_reset_traffic_test t = new(); return t; end
    default: return null;
  endcase
endfunction

// CASES OF THE PROTOCOL MODEL CHECK

// PORT MONITOR
// The monitor samples the ports at the clock edge, as the environment does,
// and keeps per line what each port showed, so that a test can time its
// stimulus from port events and check the order in which things happened.
class lam_probe;
  int unsigned     host;
  lam_host_req_t   req;
  bit              accepted;
  longint unsigned accept_cycle;
  bit              traced;
  longint unsigned trace_cycle;
  lam_trace_t      rec;
  bit              responded;
  longint unsigned response_cycle;
  lam_host_rsp_t   rsp;
endclass

typedef struct {
  longint unsigned     cycle;
  logic [AXI_ID_W-1:0] id;
  logic [1:0]          resp;
  bit                  user;
} lam_axi_event_t;

class lam_line_history;
  lam_axi_event_t  ar[$];
  lam_axi_event_t  r[$];
  lam_axi_event_t  aw[$];
  lam_axi_event_t  w[$];
  lam_axi_event_t  b[$];
  lam_trace_t      records[$];
  longint unsigned record_cycles[$];

  // cycle of the n-th record of a kind, or 0 if there is none
  function longint unsigned record_cycle(lam_trace_kind_e kind, int unsigned n = 0);
    foreach (records[i]) begin
      if (records[i].kind != kind) continue;
      if (n == 0) return record_cycles[i];
      n--;
    end
    return 0;
  endfunction
endclass

class lam_port_monitor;
  lam_env env;
  longint unsigned cycle;
  lam_probe waiting[NUM_HOSTS][$];  // sent, not yet accepted
  lam_probe open[NUM_HOSTS][$];  // accepted, not yet answered
  lam_line_history lines[line_t];
  line_t read_lines[NUM_SLICES][RD_SLOTS];
  line_t write_lines[NUM_SLICES][WR_SLOTS];
  line_t unpaired[NUM_SLICES][$];  // AWs still waiting for their W

  function new(lam_env env);
    this.env = env;
  endfunction

  function lam_line_history line(line_t address);
    if (!lines.exists(address)) lines[address] = new();
    return lines[address];
  endfunction

  task automatic run();
    forever begin
      @(posedge env.ctl.clk);
      cycle++;
      if (!env.in_reset) sample();
    end
  endtask

  function void sample();
    foreach (env.mem.vif[s]) sample_axi(s);
    foreach (env.hosts[h]) sample_accept(h);
    foreach (env.ctl.trace_valid[s]) begin
      if (env.ctl.trace_valid[s]) sample_trace(env.ctl.trace[s]);
    end
    foreach (env.hosts[h]) sample_response(h);
  endfunction

  function lam_axi_event_t axi_event(logic [AXI_ID_W-1:0] id, logic [1:0] resp = '0, bit user = 1'b0);
    lam_axi_event_t event_now;
    event_now.cycle = cycle;
    event_now.id = id;
    event_now.resp = resp;
    event_now.user = user;
    return event_now;
  endfunction

  function void sample_axi(int s);
    virtual lam_axi_if port = env.mem.vif[s];
    line_t address;

    if (port.arvalid && port.arready) begin
      address = port.ar.addr[POOL_ADDR_W-1:LINE_OFFSET_W];
      read_lines[s][port.ar.id%RD_SLOTS] = address;
      line(address).ar.push_back(axi_event(port.ar.id));
    end
    if (port.rvalid && port.rready) begin
      address = read_lines[s][port.r.id%RD_SLOTS];
      line(address).r.push_back(axi_event(port.r.id, port.r.resp, port.r.user));
    end
    if (port.awvalid && port.awready) begin
      address = port.aw.addr[POOL_ADDR_W-1:LINE_OFFSET_W];
      write_lines[s][port.aw.id%WR_SLOTS] = address;
      line(address).aw.push_back(axi_event(port.aw.id));
      unpaired[s].push_back(address);
    end
    if (port.wvalid && port.wready && unpaired[s].size() > 0) begin
      address = unpaired[s].pop_front();
      line(address).w.push_back(axi_event('0, '0, port.w.user));
    end
    if (port.bvalid && port.bready && !env.mem.b_now[s].stray) begin
      address = write_lines[s][port.b.id%WR_SLOTS];
      line(address).b.push_back(axi_event(port.b.id, port.b.resp));
    end
  endfunction

  // Requests are accepted in the order they were pushed, per host.
  function void sample_accept(int h);
    virtual lam_host_if port = env.hosts[h].vif;
    if (port.req_valid && port.req_ready && waiting[h].size() > 0) begin
      lam_probe probe = waiting[h].pop_front();
      probe.accepted = 1'b1;
      probe.accept_cycle = cycle;
      probe.req = port.req;
      open[h].push_back(probe);
    end
  endfunction

  function void sample_trace(lam_trace_t rec);
    if (rec.kind == TR_OP) begin
      foreach (open[rec.host][i]) begin
        lam_probe probe = open[rec.host][i];
        if (probe.traced || probe.req.tag != rec.tag || probe.req.op == OP_FLUSH) continue;
        if (probe.req.pair && line_of(probe.req.addr) != rec.line) continue;
        probe.traced = 1'b1;
        probe.trace_cycle = cycle;
        probe.rec = rec;
        break;
      end
    end
    if (rec.kind != TR_FLUSH) begin
      line(rec.line).records.push_back(rec);
      line(rec.line).record_cycles.push_back(cycle);
    end
  endfunction

  function void sample_response(int h);
    virtual lam_host_if port = env.hosts[h].vif;
    if (!(port.rsp_valid && port.rsp_ready)) return;
    foreach (open[h][i]) begin
      lam_probe probe = open[h][i];
      if (probe.req.tag != port.rsp.tag) continue;
      if (port.rsp.pair && !(probe.req.pair && probe.req.addr[SLICE_BIT] == port.rsp.half)) continue;
      probe.responded = 1'b1;
      probe.response_cycle = cycle;
      probe.rsp = port.rsp;
      open[h].delete(i);
      break;
    end
  endfunction

  function void reset();
    foreach (waiting[h]) begin
      waiting[h].delete();
      open[h].delete();
    end
    foreach (unpaired[s]) unpaired[s].delete();
  endfunction
endclass

// SHARED STEPS
class lam_model_test extends lam_test;
  localparam logic [31:0] F32_ONE = 32'h3F80_0000;
  localparam logic [31:0] F32_TWO = 32'h4000_0000;
  localparam logic [31:0] F32_THREE = 32'h4040_0000;
  localparam logic [31:0] F32_FOUR = 32'h4080_0000;
  localparam logic [31:0] F32_SEVEN = 32'h40E0_0000;
  localparam logic [63:0] F64_ONE_HALF = 64'h3FF8_0000_0000_0000;
  localparam int unsigned HoldCycles = 400;  // fills that keep a way busy

  lam_port_monitor monitor;
  int unsigned next_index = 16'h4000;
  int unsigned next_set[NUM_SLICES];
  line_t used[$];  // lines touched since the last reset
  int notes[string][int];  // histograms of port distances

  task automatic begin_test();
    start();
    monitor = new(env);
    fork
      monitor.run();
    join_none
    step();
  endtask

  // One clock edge, then past the edge so that the monitor, the environment
  // and the engine have all seen it. A request pushed now is presented
  // from the next falling edge, so with no gap it is accepted at now() + 1.
  task automatic step(int unsigned count = 1);
    repeat (count) @(posedge env.ctl.clk);
    #1ns;
  endtask

  function longint unsigned now();
    return monitor.cycle;
  endfunction

  function lam_probe issue(int unsigned host, lam_host_req_t req, int unsigned gap = 0);
    lam_probe probe = new();
    probe.host = host;
    probe.req = req;
    env.hosts[host].push(req, gap);
    monitor.waiting[host].push_back(probe);
    if (req.op != OP_FLUSH) used.push_back(line_of(req.addr));
    return probe;
  endfunction

  // accepted in the given cycle if the port is ready then
  function lam_probe issue_at(int unsigned host, lam_host_req_t req, longint unsigned cycle);
    return issue(host, req, cycle > now() + 1 ? int'(cycle - now() - 1) : 0);
  endfunction

  function void set_latency(int unsigned cycles);
    env.mem.latency_min = cycles;
    env.mem.latency_max = cycles;
  endfunction

  // ADDRESSES
  function int unsigned sets();
    return cache_lines / CACHE_WAYS;
  endfunction

  function line_t fresh_line(int unsigned slice, int set = -1);
    int unsigned index = next_index++;
    return make_line(slice, set < 0 ? index % sets() : set, index);
  endfunction

  // A cache set untouched since reset. When a slice has used all of its
  // sets the engine is reset, after the lines it may hold are read back.
  task automatic take_set(int unsigned slice, output int unsigned set);
    if (next_set[slice] >= sets()) renew();
    set = next_set[slice]++;
  endtask

  task automatic renew();
    wait_quiet();
    env.mem.read_err_lines.delete();
    env.mem.write_err_lines.delete();
    foreach (used[i]) env.hosts[i % NUM_HOSTS].push(read_req(used[i]));
    wait_quiet();
    used.delete();
    env.reset(16);
    monitor.reset();
    start();
    foreach (next_set[s]) next_set[s] = 0;
    step();
  endtask

  // Seven fills to a fresh set are held in memory for a long time, so that
  // their ways are taken and a line filled after them is the only one that
  // a miss to the set can evict.
  task automatic pin_ways(int unsigned slice, int unsigned set, int unsigned hold = HoldCycles);
    line_t pinned[$];
    int unsigned saved = env.mem.latency_min;
    for (int i = 0; i < CACHE_WAYS - 1; i++) pinned.push_back(fresh_line(slice, set));
    set_latency(hold);
    foreach (pinned[i]) void'(issue(4 + i % 4, fetch_add_req(pinned[i], i, 1)));
    foreach (pinned[i]) wait_count(pinned[i], "ar", 1);
    set_latency(saved);
  endtask

  // WAITING ON PORT EVENTS
  function int unsigned count_of(line_t line, string what);
    lam_line_history history = monitor.line(line);
    case (what)
      "ar": return history.ar.size();
      "r": return history.r.size();
      "aw": return history.aw.size();
      "w": return history.w.size();
      "b": return history.b.size();
      default: return history.records.size();
    endcase
  endfunction

  // cycle of the n-th transfer of a kind on the line, or 0 if there is none
  function longint unsigned event_cycle(line_t line, string what, int unsigned n = 0);
    lam_line_history history = monitor.line(line);
    if (count_of(line, what) <= n) return 0;
    case (what)
      "ar": return history.ar[n].cycle;
      "r": return history.r[n].cycle;
      "aw": return history.aw[n].cycle;
      "w": return history.w[n].cycle;
      default: return history.b[n].cycle;
    endcase
  endfunction

  task automatic wait_count(line_t line, string what, int unsigned count, int unsigned limit = 3000);
    int unsigned waited = 0;
    while (count_of(line, what) < count) begin
      if (waited++ == limit) begin
        check(1'b0, $sformatf("line 0x%0h: %0d %s transfers expected, %0d seen after %0d cycles", line, count, what,
                              count_of(line, what), limit));
        return;
      end
      step();
    end
  endtask

  task automatic wait_done(lam_probe probe, int unsigned limit = 5000);
    int unsigned waited = 0;
    while (!probe.responded) begin
      if (waited++ == limit) begin
        check(1'b0, $sformatf("host %0d %s addr 0x%0h: no response after %0d cycles", probe.host,
                              probe.req.op.name(), probe.req.addr, limit));
        return;
      end
      step();
    end
  endtask

  // REQUESTS
  function lam_host_req_t flush_req(line_t line, logic [63:0] length = LINE_BYTES);
    lam_host_req_t req = request(OP_FLUSH, ET_U64, addr_of(line), '0, random_data());
    req.data[63:0] = length;
    return req;
  endfunction

  function logic [DATA_W-1:0] f32_line(logic [31:0] value);
    logic [DATA_W-1:0] data;
    for (int e = 0; e < LINE_BYTES / 4; e++) data[32*e+:32] = value;
    return data;
  endfunction

  // The operand in every element, and the mask over the first elements.
  function lam_host_req_t fadd_req(line_t line, lam_etype_e etype, logic [63:0] value, int unsigned elements = 0);
    int unsigned size = 1 << etype_log2_bytes(etype);
    int unsigned count = elements == 0 ? LINE_BYTES / size : elements;
    logic [DATA_W-1:0] data = '0;
    logic [MASK_W-1:0] mask = '0;
    for (int e = 0; e < LINE_BYTES / size; e++) begin
      for (int b = 0; b < size; b++) begin
        data[8*(e*size+b)+:8] = value[8*b+:8];
        mask[e*size+b] = e < count;
      end
    end
    return request(OP_FADD_P, etype, addr_of(line), mask, data);
  endfunction

  function lam_host_req_t fetch_fadd_req(line_t line, lam_etype_e etype = ET_F64, logic [63:0] value = F64_ONE_HALF,
                                         int unsigned element = 1);
    return atomic_req(OP_FETCH_FADD, etype, line, element, 128'(value));
  endfunction

  // CHECKS
  function void expect_rsp(lam_probe probe, lam_status_e status, int poison = -1, string what = "");
    string name = $sformatf("host %0d %s line 0x%0h%s", probe.host, probe.req.op.name(), line_of(probe.req.addr),
                            what == "" ? "" : {" (", what, ")"});
    if (!probe.responded) begin
      check(1'b0, {name, ": no response"});
      return;
    end
    check(probe.rsp.status == status,
          $sformatf("%s: status %s, expected %s", name, probe.rsp.status.name(), status.name()));
    if (poison >= 0)
      check(probe.rsp.poison == 1'(poison), $sformatf("%s: poison %b, expected %0d", name, probe.rsp.poison, poison));
  endfunction

  // The first elements of the memory line hold the F32 value, unpoisoned.
  function void expect_memory_f32(line_t line, logic [31:0] value, int unsigned elements, string when);
    bit held = env.mem.image_data.exists(line) && !env.mem.image_poison[line];
    for (int e = 0; held && e < elements; e++) held = env.mem.image_data[line][32*e+:32] == value;
    check(held, $sformatf("line 0x%0h: memory does not hold 0x%h in elements 0 to %0d %s", line, value, elements - 1,
                          when));
  endfunction

  function void expect_data_f32(lam_probe probe, logic [31:0] value, int unsigned elements);
    bit held = probe.responded;
    for (int e = 0; held && e < elements; e++) held = probe.rsp.data[32*e+:32] == value;
    check(held, $sformatf("host %0d READ line 0x%0h: elements 0 to %0d are not 0x%h", probe.host,
                          line_of(probe.req.addr), elements - 1, value));
  endfunction

  // DISTANCES SEEN AT THE PORTS
  function void note(string name, int value);
    notes[name][value]++;
  endfunction

  function int count_in(string name, int low, int high);
    int total = 0;
    if (!notes.exists(name)) return 0;
    foreach (notes[name][value]) if (value >= low && value <= high) total += notes[name][value];
    return total;
  endfunction

  // A sweep must reach the window it was built for, or it tested nothing.
  function void require_each(string name, int low, int high);
    for (int value = low; value <= high; value++)
      check(notes.exists(name) && notes[name].exists(value),
            $sformatf("%s: distance %0d never reached (window %0d to %0d)", name, value, low, high));
  endfunction

  function void require_some(string name, int low, int high, int minimum = 1);
    check(count_in(name, low, high) >= minimum,
          $sformatf("%s: %0d runs in the window %0d to %0d, at least %0d needed", name, count_in(name, low, high), low,
                    high, minimum));
  endfunction

  virtual function void report();
    foreach (notes[name]) begin
      string text = "";
      foreach (notes[name][value]) text = {text, $sformatf(" %0d:%0d", value, notes[name][value])};
      $display("distances %s (value:runs)%s", name, text);
    end
  endfunction
endclass

// M1: a READ arrives after the return slot of a READ miss to its line and
// before that miss has answered. It must not join a lock entry that the
// return slot freed.
class read_after_return_slot_test extends lam_model_test;
  virtual task run();
    int unsigned latencies[] = '{27, 40, 50};
    begin_test();
    foreach (latencies[l]) begin
      set_latency(latencies[l]);
      for (int delta = -4; delta <= 14; delta++) begin
        line_t line = fresh_line((delta + 4) % 2);
        lam_probe first;
        lam_probe second;
        lam_probe third;
        longint unsigned returned;

        first = issue(0, read_req(line));
        wait_count(line, "ar", 1);
        second = issue_at(1, read_req(line), event_cycle(line, "ar", 0) + latencies[l] + 1 + delta);
        third = issue(2, read_req(line), delta + 30);
        wait_quiet();

        returned = event_cycle(line, "r", 0);
        note("accept after return", int'(second.accept_cycle - returned));
        if (second.accept_cycle > returned && second.accept_cycle < first.response_cycle)
          note("between return and response", int'(second.accept_cycle - returned));
        expect_rsp(first, ST_OK, 0);
        expect_rsp(second, ST_OK, 0);
        expect_rsp(third, ST_OK, 0);
        check(second.rsp.data == first.rsp.data && third.rsp.data == first.rsp.data,
              $sformatf("line 0x%0h: READs of an unchanged line returned different data", line));
      end
    end
    require_some("between return and response", 1, 100, 10);
  endtask
endclass

// M2: host 0's reductions accumulate on a line, host 1's FETCH_ADD starts a
// fold, and host 0's FLUSH is swept across the fold. At the FLUSH response
// memory must hold the reduction.
class flush_racing_fold_test extends lam_model_test;
  virtual task run();
    begin_test();
    if (!env.sb.combine) $display("LAM_COMBINE is off: no fold is made, so the FLUSH races only the FETCH_ADD");
    for (int offset = -2; offset <= 24; offset++) begin
      for (int settled = 0; settled < 2; settled++) begin
        line_t line = fresh_line((offset + 2) % 2);
        lam_probe fetch;
        lam_probe flush;

        void'(issue(0, write_req(line, f32_line(F32_ONE))));
        wait_quiet();
        void'(issue(0, fadd_req(line, ET_F32, 64'(F32_TWO), 8)));
        if (settled) wait_quiet();

        // FLUSH accepted offset cycles after the FETCH_ADD
        fetch = issue(1, fetch_add_req(line, 6, 1, ET_U64), offset < 0 ? -offset : 0);
        flush = issue(0, flush_req(line), offset > 0 ? offset : 0);
        wait_done(flush);
        expect_rsp(flush, ST_OK, 0);
        expect_memory_f32(line, F32_THREE, 8, "at the FLUSH response");
        wait_quiet();
        if (fetch.traced && flush.responded) note("flush after fetch", int'(flush.accept_cycle - fetch.accept_cycle));
      end
    end
  endtask
endclass

// M3: the line holding host 0's reductions is the only victim for a miss
// to its set, and host 0's FLUSH is swept across its eviction. At the FLUSH
// response memory must hold the reduction.
class flush_racing_eviction_test extends lam_model_test;
  virtual task run();
    begin_test();
    for (int offset = -4; offset <= 20; offset++) begin
      int unsigned slice = (offset + 4) % 2;
      int unsigned set;
      line_t line;
      line_t other;
      lam_probe fill;
      lam_probe flush;

      take_set(slice, set);
      line = fresh_line(slice, set);
      other = fresh_line(slice, set);
      void'(issue(0, write_req(line, f32_line(F32_ONE))));
      wait_quiet();
      pin_ways(slice, set);
      fill = issue(0, fadd_req(line, ET_F32, 64'(F32_TWO), 8));
      wait_done(fill);

      void'(issue(1, fetch_add_req(other, 0, 1), offset < 0 ? -offset : 0));
      flush = issue(0, flush_req(line), offset > 0 ? offset : 0);
      wait_done(flush);
      expect_rsp(flush, ST_OK, 0);
      expect_memory_f32(line, F32_THREE, 8, "at the FLUSH response");
      wait_quiet();
      if (monitor.line(line).record_cycle(TR_WRITEBACK) != 0)
        note("flush before writeback record",
             int'(monitor.line(line).record_cycle(TR_WRITEBACK)) - int'(flush.accept_cycle));
    end
  endtask
endclass

// M4: a FLUSH writeback fails, and a miss in its set needs the line's way
// while the reissue is in flight. The way is no victim until the reissue has
// answered, and the eviction then leaves the line's value in memory without
// poison.
class flush_writeback_retry_eviction_test extends lam_model_test;
  virtual task run();
    begin_test();
    set_latency(45);
    for (int delta = 0; delta <= 30; delta += 2) begin
      int unsigned slice = (delta / 2) % 2;
      int unsigned set;
      line_t line;
      line_t other;
      lam_probe fill;
      lam_probe flush;
      lam_probe reader;
      lam_line_history history;

      take_set(slice, set);
      line = fresh_line(slice, set);
      other = fresh_line(slice, set);
      pin_ways(slice, set);
      fill = issue(0, fetch_add_req(line, 1, 5));
      wait_done(fill);

      env.mem.write_err_lines[line] = 1;
      flush = issue(1, flush_req(line));
      wait_count(line, "b", 1);
      step(delta);
      void'(issue(0, fetch_add_req(other, 0, 1)));
      wait_quiet();
      env.mem.write_err_lines.delete(line);
      reader = issue(2, read_req(line));
      wait_quiet();

      history = monitor.line(line);
      expect_rsp(flush, ST_MEM_ERR, 0);
      expect_rsp(reader, ST_OK, 0, "after the eviction");
      check(env.mem.image_poison.exists(line) && !env.mem.image_poison[line],
            $sformatf("line 0x%0h: memory left poisoned after the eviction writeback", line));
      check(history.aw.size() >= 3, $sformatf("line 0x%0h: %0d writes, the FLUSH writeback, its reissue and the eviction expected",
                                              line, history.aw.size()));
      if (history.aw.size() >= 3 && history.b.size() >= 2) begin
        check(history.aw[2].cycle > history.b[1].cycle,
              $sformatf("line 0x%0h: eviction writeback sent before the reissue answered", line));
        if (history.record_cycle(TR_WRITEBACK, 1) != 0)
          note("reissue response before eviction record", int'(history.record_cycle(TR_WRITEBACK, 1)) - int'(history.b[1].cycle));
      end
    end
    require_some("reissue response before eviction record", 1, 1000);
    check(count_in("reissue response before eviction record", -1000, 0) == 0,
          "eviction record of a line before the response of its reissue");
  endtask
endclass

// M5: a line is evicted by a reduction to another line of its set, and a
// READ of it is swept across the eviction slot. The READ must fetch the
// line only after the writeback's response, and see the FETCH_ADD.
class read_behind_eviction_test extends lam_model_test;
  virtual task run();
    int unsigned latencies[] = '{27, 50};
    begin_test();
    foreach (latencies[l]) begin
      for (int gap = 0; gap <= 18; gap++) begin
        int unsigned slice = gap % 2;
        int unsigned set;
        line_t line;
        line_t other;
        lam_probe producer;
        lam_probe reader;
        lam_line_history history;

        take_set(slice, set);
        line = fresh_line(slice, set);
        other = fresh_line(slice, set);
        set_latency(latencies[l]);
        pin_ways(slice, set);
        producer = issue(0, fetch_add_req(line, 2, 7));
        wait_done(producer);

        void'(issue(0, gap % 2 ? fadd_req(other, ET_F32, 64'(F32_TWO)) : fadd_req(other, ET_F64, F64_ONE_HALF)));
        reader = issue(1, read_req(line), gap);
        wait_quiet();

        history = monitor.line(line);
        expect_rsp(reader, ST_OK, 0);
        if (reader.traced && reader.rec.miss && history.b.size() > 0 && history.ar.size() > 1)
          check(history.ar[1].cycle > history.b[0].cycle,
                $sformatf("line 0x%0h: READ sent to memory before the writeback answered", line));
        if (history.record_cycle(TR_WRITEBACK) != 0)
          note("accept before writeback record", int'(history.record_cycle(TR_WRITEBACK)) - int'(reader.accept_cycle));
        if (history.b.size() > 0 && reader.traced && reader.rec.miss && reader.accept_cycle < history.b[0].cycle)
          note("miss accepted before writeback response", int'(history.b[0].cycle) - int'(reader.accept_cycle));
      end
    end
    require_some("accept before writeback record", 8, 13, 4);
    require_some("miss accepted before writeback response", 1, 1000, 3);
  endtask
endclass

// M6: a READ miss fails, its line is rewritten poisoned, then a partial
// WRITE misses on it. The line must stay poisoned.
class poison_rewrite_partial_write_test extends lam_model_test;
  virtual task run();
    begin_test();
    for (int decerr = 0; decerr < 2; decerr++) begin
      env.mem.decerr_permille = decerr ? 1000 : 0;
      for (int gap = 0; gap <= 40; gap += 2) begin
        line_t line = fresh_line(gap / 2 % 2);
        lam_probe miss;
        lam_probe writer;
        lam_probe reader;

        env.mem.read_err_lines[line] = 1;
        miss = issue(1, read_req(line));
        writer = issue(0, write_req(line, random_data(), MASK_W'(8'hFF) << (8 * (gap % 8))), gap);
        reader = issue(0, read_req(line));
        wait_quiet();

        expect_rsp(miss, ST_MEM_ERR, 1, "memory error");
        expect_rsp(writer, ST_OK, 0);
        expect_rsp(reader, ST_OK, 1, "after the partial WRITE");
        check(env.mem.image_poison.exists(line) && env.mem.image_poison[line],
              $sformatf("line 0x%0h: poison lost in memory after a partial WRITE", line));
        if (writer.traced) note("write record miss", writer.rec.miss);
      end
    end
    env.mem.decerr_permille = 0;
  endtask
endclass

// M7 without FLUSH: the eviction writeback of M fails, and a WRITE miss to M
// is held behind its reissue while the poison rewrite of another line L is
// sent. Each write must carry its own slot's data.
class write_data_by_slot_test extends lam_model_test;
  virtual task run();
    begin_test();
    set_latency(45);
    for (int delta = 4; delta <= 48; delta += 2) begin
      int unsigned slice = (delta / 2) % 2;
      int unsigned set;
      line_t held;
      line_t victim_taker;
      line_t failing;
      lam_probe producer;
      lam_probe reader;
      lam_probe writer;
      lam_line_history history;

      take_set(slice, set);
      held = fresh_line(slice, set);
      victim_taker = fresh_line(slice, set);
      failing = fresh_line(slice, (set + 1) % sets());
      pin_ways(slice, set);
      producer = issue(0, fetch_add_req(held, 0, 3));
      wait_done(producer);

      env.mem.write_err_lines[held] = 1;
      env.mem.read_err_lines[failing] = 1;
      void'(issue(0, fetch_add_req(victim_taker, 0, 1)));
      wait_count(held, "aw", 1);
      reader = issue_at(2, read_req(failing), event_cycle(held, "aw", 0) + delta);
      wait_count(held, "b", 1);
      writer = issue(1, write_req(held, random_data(), random_mask()));
      wait_quiet();

      history = monitor.line(held);
      expect_rsp(reader, ST_MEM_ERR, 1);
      expect_rsp(writer, ST_OK, 0);
      if (history.aw.size() >= 3 && monitor.line(failing).aw.size() > 0 && writer.traced
          && event_cycle(failing, "aw", 0) > writer.trace_cycle && event_cycle(failing, "aw", 0) < history.aw[2].cycle)
        note("poison write sent ahead of the held WRITE", int'(history.aw[2].cycle - event_cycle(failing, "aw", 0)));

      reader = issue(3, read_req(failing));
      void'(issue(4, read_req(held)));
      wait_quiet();
      expect_rsp(reader, ST_OK, 1, "poisoned line read again");
    end
    require_some("poison write sent ahead of the held WRITE", 1, 1000);
  endtask
endclass

// M7: a FLUSH writeback of M is held behind the reissue of M's earlier
// writeback while the poison rewrite of L is sent. Each write must carry
// its own slot's data.
class flush_write_data_by_slot_test extends lam_model_test;
  virtual task run();
    begin_test();
    set_latency(45);
    for (int delta = 4; delta <= 60; delta += 2) begin
      int unsigned slice = (delta / 2) % 2;
      line_t held = fresh_line(slice);
      line_t failing = fresh_line(slice);
      lam_probe first;
      lam_probe second;
      lam_probe reader;
      lam_line_history history;

      void'(issue(0, fetch_add_req(held, 0, 3)));
      wait_quiet();
      env.mem.write_err_lines[held] = 1;
      env.mem.read_err_lines[failing] = 1;
      first = issue(0, flush_req(held));
      wait_count(held, "aw", 1);
      if (monitor.line(held).aw.size() == 0) begin
        wait_quiet();
        continue;
      end
      reader = issue_at(2, read_req(failing), event_cycle(held, "aw", 0) + delta);
      wait_count(held, "b", 1);
      void'(issue(0, fetch_add_req(held, 1, 1)));
      second = issue(1, flush_req(held));
      wait_quiet();

      history = monitor.line(held);
      expect_rsp(first, ST_MEM_ERR, 0);
      expect_rsp(reader, ST_MEM_ERR, 1);
      if (history.aw.size() >= 3 && monitor.line(failing).aw.size() > 0
          && event_cycle(failing, "aw", 0) < history.aw[2].cycle)
        note("poison write sent ahead of the held writeback", int'(history.aw[2].cycle - event_cycle(failing, "aw", 0)));

      reader = issue(3, read_req(failing));
      void'(issue(4, read_req(held)));
      wait_quiet();
      expect_rsp(reader, ST_OK, 1, "poisoned line read again");
    end
    require_some("poison write sent ahead of the held writeback", 1, 1000);
  endtask
endclass

// M8: two FLUSHes write the same line back in turn, and the first writeback
// fails. Its reissue must go ahead of the held second writeback, and both
// FLUSHes complete, the first with a memory error.
class flush_retry_ahead_of_held_write_test extends lam_model_test;
  virtual task run();
    begin_test();
    set_latency(45);
    for (int offset = 0; offset <= 40; offset += 4) begin
      line_t line = fresh_line((offset / 4) % 2);
      lam_probe first;
      lam_probe second;
      lam_probe reader;
      lam_line_history history;

      void'(issue(0, write_req(line, f32_line(F32_ONE))));
      wait_quiet();
      void'(issue(0, fadd_req(line, ET_F32, 64'(F32_TWO), 8)));
      wait_quiet();
      env.mem.write_err_lines[line] = 1;
      first = issue(0, flush_req(line));
      void'(issue(1, fadd_req(line, ET_F32, 64'(F32_FOUR), 8), offset));
      second = issue(1, flush_req(line));
      wait_quiet();
      reader = issue(2, read_req(line));
      wait_quiet();

      history = monitor.line(line);
      expect_rsp(first, ST_MEM_ERR, 0);
      check(second.responded && second.rsp.status inside {ST_OK, ST_MEM_ERR},
            $sformatf("line 0x%0h: second FLUSH did not complete with ST_OK or ST_MEM_ERR", line));
      expect_rsp(reader, ST_OK, 0);
      expect_data_f32(reader, F32_SEVEN, 8);
      if (history.record_cycle(TR_WRITEBACK, 1) != 0 && history.b.size() >= 2)
        note("second writeback record before reissue response",
             int'(history.b[1].cycle) - int'(history.record_cycle(TR_WRITEBACK, 1)));
    end
    require_some("second writeback record before reissue response", 1, 1000);
  endtask
endclass

// M8 with a stray B: the second FLUSH's writeback waits behind the first
// one's, and memory sends an error B carrying the waiting slot's ID. The
// memory manager drops it, so both FLUSHes complete with ST_OK, the line
// stays clean, and a third FLUSH writes nothing.
class flush_stray_b_test extends lam_model_test;
  localparam int unsigned SlowResponse = 300;
  localparam int unsigned RecordLimit = 1000;

  // The stray B breaks the memory rule that b_id_known_a checks.
  function void allow_stray_b(bit allow);
    if (allow) begin
      $assertoff(0, $root.tb.dut.gen_slice[0].slice_unit.u_mreq.mreq_chk.b_id_known_a);
      $assertoff(0, $root.tb.dut.gen_slice[1].slice_unit.u_mreq.mreq_chk.b_id_known_a);
    end else begin
      $asserton(0, $root.tb.dut.gen_slice[0].slice_unit.u_mreq.mreq_chk.b_id_known_a);
      $asserton(0, $root.tb.dut.gen_slice[1].slice_unit.u_mreq.mreq_chk.b_id_known_a);
    end
  endfunction

  virtual task run();
    begin_test();
    set_latency(45);
    for (int round = 0; round < 4; round++) begin
      int unsigned slice = round % 2;
      line_t line = fresh_line(slice);
      logic [1:0] resp = round < 2 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      logic [AXI_ID_W-1:0] waiting_slot;
      int unsigned writes;
      int unsigned answers;
      longint unsigned taken;
      int unsigned waited;
      lam_probe first;
      lam_probe second;
      lam_probe third;
      lam_probe reader;

      void'(issue(0, write_req(line, f32_line(F32_ONE))));
      wait_quiet();
      void'(issue(0, fadd_req(line, ET_F32, 64'(F32_TWO), 8)));
      wait_quiet();
      writes = count_of(line, "aw");
      answers = count_of(line, "b");

      // Every write slot is free here, so the second writeback takes the
      // lowest slot that the first one left.
      env.mem.write_extra_latency = SlowResponse;
      first = issue(0, flush_req(line));
      wait_count(line, "aw", writes + 1);
      void'(issue(1, fadd_req(line, ET_F32, 64'(F32_FOUR), 8)));
      second = issue(1, flush_req(line));
      for (waited = 0; monitor.line(line).record_cycle(TR_WRITEBACK, 1) == 0 && waited < RecordLimit; waited++) step();
      step(8);
      waiting_slot = monitor.line(line).aw[writes].id == 0 ? 1 : 0;
      check(monitor.line(line).record_cycle(TR_WRITEBACK, 1) != 0,
            $sformatf("line 0x%0h: no record of the second writeback", line));
      check(count_of(line, "aw") == writes + 1 && count_of(line, "b") == answers,
            $sformatf("line 0x%0h: the first writeback answered before the stray B", line));

      allow_stray_b(1'b1);
      taken = env.mem.strays_taken[slice];
      env.mem.send_stray_b(slice, waiting_slot, resp);
      while (env.mem.strays_taken[slice] == taken) step();
      step(2);
      allow_stray_b(1'b0);
      wait_quiet();
      env.mem.write_extra_latency = 0;

      expect_rsp(first, ST_OK, 0);
      expect_rsp(second, ST_OK, 0, "stray B on its waiting slot");
      check(count_of(line, "aw") == writes + 2 && monitor.line(line).aw[writes+1].id == waiting_slot,
            $sformatf("line 0x%0h: second writeback not sent once from slot %0d", line, waiting_slot));

      third = issue(2, flush_req(line));
      wait_quiet();
      reader = issue(2, read_req(line));
      wait_quiet();
      expect_rsp(third, ST_OK, 0);
      check(count_of(line, "aw") == writes + 2,
            $sformatf("line 0x%0h: %0d writebacks, the line was made dirty again by the stray B", line,
                      count_of(line, "aw") - writes));
      expect_rsp(reader, ST_OK, 0);
      expect_data_f32(reader, F32_SEVEN, 8);
    end
  endtask
endclass

// M9: every write slot is held by a slow WRITE miss or a slow eviction
// writeback when 64 READ misses fail in consecutive cycles. Each READ must
// answer at once with poison, its poison rewrite waits for a slot, and the
// requests queued on its line wait for that rewrite.
class read_errors_without_write_slot_test extends lam_model_test;
  localparam int unsigned RequestSlots = WR_SLOTS - WB_RESERVED_SLOTS;
  localparam int unsigned Failing = 64;
  localparam int unsigned LockRoom = 2;  // lock candidates left to each held line
  localparam int unsigned SlowCycles = 600;

  virtual task run();
    line_t writes[$];
    line_t failing[$];
    line_t dirty[$];
    lam_lock_model entries = new();
    lam_probe reads[$];
    lam_probe later[$];
    longint unsigned first_release = 0;
    int unsigned writebacks = 0;
    int unsigned early_rewrites = 0;

    begin_test();
    set_latency(30);

    // every held line has lock candidates to spare
    for (int index = 0; writes.size() + failing.size() < RequestSlots + Failing; index++) begin
      line_t line = make_line(0, index % 32, 16'h2000 + index / 32);
      if (!entries.admit(line, LockRoom)) continue;
      if (writes.size() < RequestSlots) writes.push_back(line);
      else failing.push_back(line);
    end

    // dirty lines whose eviction takes the slots kept for writebacks
    set_lines(dirty, 0, 9, CACHE_WAYS, 16'h2100);
    foreach (dirty[i]) void'(issue(i % NUM_HOSTS, fetch_add_req(dirty[i], 0, 1)));
    wait_quiet();

    // slow writes take every write slot
    set_latency(SlowCycles);
    foreach (writes[i]) void'(issue(i % NUM_HOSTS, write_req(writes[i], random_data())));
    foreach (writes[i]) wait_count(writes[i], "w", 1);
    for (int i = 0; i < WB_RESERVED_SLOTS; i++) void'(issue(i, fetch_add_req(make_line(0, 9, 16'h2110 + i), 0, 1)));
    for (int waited = 0; writebacks < WB_RESERVED_SLOTS && waited < 1000; waited++) begin
      step();
      writebacks = 0;
      foreach (dirty[i]) writebacks += count_of(dirty[i], "w");
    end
    check(writebacks == WB_RESERVED_SLOTS, $sformatf("%0d slow eviction writebacks sent, %0d expected", writebacks,
                                                     WB_RESERVED_SLOTS));
    set_latency(30);

    foreach (failing[i]) begin
      env.mem.read_err_lines[failing[i]] = 1;
      reads.push_back(issue(i % NUM_HOSTS, read_req(failing[i])));
    end
    foreach (reads[i]) begin
      while (!reads[i].accepted) step();
    end
    foreach (failing[i]) begin
      lam_host_req_t req = '0;
      case (i % 3)
        0: req = fetch_add_req(failing[i], 0, 1);
        1: req = read_req(failing[i]);
        default: req = write_req(failing[i], random_data(), 64'h0000_0000_FFFF_0000);
      endcase
      later.push_back(issue((i + 3) % NUM_HOSTS, req));
    end
    wait_quiet();

    foreach (writes[i]) begin
      lam_line_history history = monitor.line(writes[i]);
      if (history.b.size() > 0 && (first_release == 0 || history.b[0].cycle < first_release))
        first_release = history.b[0].cycle;
    end
    foreach (dirty[i]) begin
      lam_line_history history = monitor.line(dirty[i]);
      if (history.b.size() > 0 && (first_release == 0 || history.b[0].cycle < first_release))
        first_release = history.b[0].cycle;
    end
    check(first_release != 0, "no write response seen for the slow writes");

    foreach (failing[i]) begin
      lam_line_history history = monitor.line(failing[i]);
      expect_rsp(reads[i], ST_MEM_ERR, 1);
      check(reads[i].response_cycle < first_release,
            $sformatf("line 0x%0h: READ with a memory error answered at %0d, only after a write slot freed at %0d",
                      failing[i], reads[i].response_cycle, first_release));
      expect_rsp(later[i], ST_OK, later[i].req.op == OP_WRITE ? 0 : 1, "behind the poison rewrite");
      if (history.b.size() > 0 && later[i].traced)
        check(later[i].trace_cycle > history.b[0].cycle,
              $sformatf("line 0x%0h: request took effect before the poison rewrite answered", failing[i]));
      if (history.aw.size() > 0 && history.aw[0].cycle < first_release) early_rewrites++;
    end
    check(early_rewrites == 0, $sformatf("%0d poison rewrites sent while all %0d write slots were held", early_rewrites,
                                         WR_SLOTS));

    foreach (failing[i]) reads[i] = issue(i % NUM_HOSTS, read_req(failing[i]));
    wait_quiet();
    foreach (failing[i]) expect_rsp(reads[i], ST_OK, 1, "read again");
  endtask
endclass

// WRITE misses and poison rewrites held by slow write responses fill the
// request share of the write slots. The slots kept for writebacks stay free,
// so an eviction still gets one at once.
class reserved_write_slots_test extends lam_model_test;
  localparam int unsigned RequestSlots = WR_SLOTS - WB_RESERVED_SLOTS;
  localparam int unsigned Writes = 16;
  localparam int unsigned Failing = 64;
  localparam int unsigned LockRoom = 2;  // lock candidates left to each held line
  localparam int unsigned SlowResponse = 800;
  localparam int unsigned EvictionLimit = 40;  // accept to the victim's AW

  line_t requests[$];

  // request writes sent and not yet answered
  function int unsigned request_writes_held();
    int unsigned held = 0;
    foreach (requests[i]) held += count_of(requests[i], "aw") - count_of(requests[i], "b");
    return held;
  endfunction

  virtual task run();
    line_t writes[$];
    line_t failing[$];
    line_t dirty[$];
    lam_lock_model entries = new();
    lam_probe reads[$];
    lam_probe miss;
    int unsigned most_held = 0;
    longint unsigned victim_aw = 0;

    begin_test();
    set_latency(30);

    // every held line has lock candidates to spare
    for (int index = 0; writes.size() + failing.size() < Writes + Failing; index++) begin
      line_t line = make_line(0, index % 32, 16'h2600 + index / 32);
      if (cache_set_of(line, cache_lines) == 9 || !entries.admit(line, LockRoom)) continue;
      if (writes.size() < Writes) writes.push_back(line);
      else failing.push_back(line);
      requests.push_back(line);
    end

    // a set of dirty lines, one of which the miss below evicts
    set_lines(dirty, 0, 9, CACHE_WAYS, 16'h2700);
    foreach (dirty[i]) void'(issue(i % NUM_HOSTS, fetch_add_req(dirty[i], 0, 1)));
    wait_quiet();

    // slow write responses, reads answered at once, every READ fails
    env.mem.write_extra_latency = SlowResponse;
    foreach (writes[i]) void'(issue(i % NUM_HOSTS, write_req(writes[i], random_data())));
    foreach (failing[i]) begin
      env.mem.read_err_lines[failing[i]] = 1;
      reads.push_back(issue(i % NUM_HOSTS, read_req(failing[i])));
    end

    // request writes take their share, then get time to take more
    for (int waited = 0; most_held < RequestSlots && waited < 2000; waited++) begin
      step();
      if (request_writes_held() > most_held) most_held = request_writes_held();
    end
    repeat (100) begin
      step();
      if (request_writes_held() > most_held) most_held = request_writes_held();
    end
    check(most_held >= RequestSlots, $sformatf("only %0d request writes held, %0d needed to fill their share",
                                               most_held, RequestSlots));
    check(most_held <= RequestSlots, $sformatf("%0d request writes held at once, %0d write slots are theirs",
                                               most_held, RequestSlots));

    // the eviction must not wait for a write response
    miss = issue(0, fetch_add_req(make_line(0, 9, 16'h2710), 0, 1));
    while (!miss.accepted) step();
    for (int waited = 0; victim_aw == 0 && waited < EvictionLimit + 100; waited++) begin
      step();
      foreach (dirty[i]) begin
        if (count_of(dirty[i], "aw") > 0) victim_aw = event_cycle(dirty[i], "aw", 0);
      end
    end
    check(victim_aw != 0 && victim_aw - miss.accept_cycle <= EvictionLimit,
          $sformatf("eviction writeback AW %0s after the miss was accepted, at most %0d cycles allowed",
                    victim_aw == 0 ? "not seen" : $sformatf("%0d cycles", victim_aw - miss.accept_cycle),
                    EvictionLimit));
    if (victim_aw != 0) note("eviction AW after accept", int'(victim_aw - miss.accept_cycle));

    wait_quiet();
    env.mem.write_extra_latency = 0;
    foreach (reads[i]) expect_rsp(reads[i], ST_MEM_ERR, 1);
    foreach (failing[i]) reads[i] = issue(i % NUM_HOSTS, read_req(failing[i]));
    wait_quiet();
    foreach (failing[i]) expect_rsp(reads[i], ST_OK, 1, "read again");
  endtask
endclass

// READ misses of four hosts fail, and slow write responses hold their
// poison rewrites, so each keeps its request-buffer entry after its
// response. Requests of seven hosts queued behind those lines then take
// every other entry they may. The last host, idle until now, must still
// get its reserve in slice 0 and its answers long before the rewrites end.
class reserve_with_held_entries_test extends lam_model_test;
  localparam int unsigned Failing = 64;
  localparam int unsigned FailingHosts = 4;
  localparam int unsigned Waiters = 40;  // per host
  localparam int unsigned LockRoom = 4;  // lock candidates left to each failing line, one fewer for the others
  localparam int unsigned SlowResponse = 2500;
  localparam int unsigned AnswerLimit = 300;  // cycles from issue to response
  localparam int unsigned LastHost = NUM_HOSTS - 1;

  virtual task run();
    line_t failing[$];
    line_t own[$];
    lam_lock_model entries = new();
    lam_probe reads[$];
    lam_probe waiters[$];
    lam_probe last[$];
    longint unsigned sent;
    longint unsigned first_b = 0;
    int unsigned held = 0;

    begin_test();
    set_latency(30);

    // failing lines and the last host's lines, with lock candidates to spare
    for (int index = 0; failing.size() + own.size() < Failing + HOST_RESERVE; index++) begin
      line_t line = make_line(0, index % 32, 16'h2900 + index / 32);
      if (failing.size() < Failing) begin
        if (entries.admit(line, LockRoom)) failing.push_back(line);
      end else begin
        if (entries.admit(line, LockRoom - 1)) own.push_back(line);
      end
    end

    // failing READs answer at once, their rewrites wait for write responses
    env.mem.write_extra_latency = SlowResponse;
    foreach (failing[i]) begin
      env.mem.read_err_lines[failing[i]] = 1;
      reads.push_back(issue(i % FailingHosts, read_req(failing[i])));
    end
    foreach (reads[i]) wait_done(reads[i], 1000);

    // requests behind the held lines from every host but the last
    for (int host = 0; host < LastHost; host++) begin
      for (int i = 0; i < Waiters; i++) begin
        waiters.push_back(issue(host, read_req(failing[(host * Waiters + i) % Failing])));
      end
    end
    step(600);
    for (int host = 0; host < LastHost; host++) held += env.sb.in_use[host][0];
    $display("hosts 0 to %0d: %0d requests unanswered in slice 0, %0d READs keep their entries", LastHost - 1, held,
             Failing);
    check(held + Failing >= RBUF_ENTRIES - HOST_RESERVE,
          $sformatf("only %0d requests and %0d kept entries in slice 0, so the request buffer was never near full",
                    held, Failing));

    // the last host's reserve
    sent = now();
    foreach (own[i]) last.push_back(issue(LastHost, read_req(own[i])));
    foreach (last[i]) wait_done(last[i], AnswerLimit);
    foreach (failing[i]) begin
      if (count_of(failing[i], "b") > 0 && (first_b == 0 || event_cycle(failing[i], "b", 0) < first_b))
        first_b = event_cycle(failing[i], "b", 0);
    end
    foreach (last[i]) begin
      expect_rsp(last[i], ST_OK, 0, "within the reserve");
      if (last[i].responded) begin
        check(last[i].response_cycle - sent <= AnswerLimit,
              $sformatf("host %0d READ line 0x%0h answered %0d cycles after it was sent, at most %0d allowed", LastHost,
                        own[i], last[i].response_cycle - sent, AnswerLimit));
        check(first_b == 0 || last[i].response_cycle < first_b,
              $sformatf("host %0d READ line 0x%0h answered at %0d, after the first rewrite's write response at %0d",
                        LastHost, own[i], last[i].response_cycle, first_b));
        note("last host answer after send", int'(last[i].response_cycle - sent));
      end
    end

    wait_quiet();
    env.mem.write_extra_latency = 0;
    foreach (reads[i]) expect_rsp(reads[i], ST_MEM_ERR, 1);
    foreach (waiters[i]) expect_rsp(waiters[i], ST_OK, 1, "behind the poison rewrite");
  endtask
endclass

// M10: a WRITE miss whose writes keep failing completes with a memory error
// after one attempt, and leaves memory and poison as they were. A writeback
// that fails on both attempts puts its slice in containment, and every
// later read from memory in that slice returns poison until reset.
class writes_failing_twice_test extends lam_model_test;
  virtual task run();
    int unsigned gaps[] = '{0, 4, 16, 60};
    logic [APB_DATA_W-1:0] status;
    begin_test();

    foreach (gaps[g]) begin
      int unsigned gap = gaps[g];
      for (int partial = 0; partial < 2; partial++) begin
        line_t line = fresh_line((g + partial) % 2);
        lam_probe writer;
        lam_probe reader;
        env.mem.write_err_lines[line] = -1;
        writer = issue(0, write_req(line, random_data(), partial ? 64'h0000_0000_0000_FF00 : '1));
        reader = issue(1, read_req(line), gap);
        wait_quiet();
        env.mem.write_err_lines.delete(line);
        expect_rsp(writer, ST_MEM_ERR, 0);
        expect_rsp(reader, ST_OK, 0);
        check(reader.rsp.data == env.mem.initial_data(line),
              $sformatf("line 0x%0h: READ after a failed WRITE does not return the old data", line));
        check(monitor.line(line).aw.size() == 1,
              $sformatf("line 0x%0h: failed WRITE sent %0d times, once expected", line, monitor.line(line).aw.size()));
      end
    end
    read_reg(REG_STATUS, status);
    check(status[9:8] == 2'b00, $sformatf("STATUS 0x%0h: containment after WRITE errors alone", status));

    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned set;
      line_t line;
      line_t other;
      lam_probe producer;
      lam_probe reader;
      lam_probe same_slice[$];
      lam_probe other_slice;

      take_set(slice, set);
      line = fresh_line(slice, set);
      other = fresh_line(slice, set);
      pin_ways(slice, set);
      producer = issue(0, fetch_add_req(line, 0, 9));
      wait_done(producer);
      env.mem.write_err_lines[line] = 2;
      void'(issue(0, fetch_add_req(other, 0, 1)));
      wait_count(line, "b", 2);
      step();
      reader = issue(1, read_req(line));
      for (int i = 0; i < 2; i++) same_slice.push_back(issue(2 + i, read_req(fresh_line(slice))));
      other_slice = issue(5, read_req(fresh_line(1 - slice)));
      wait_quiet();

      expect_rsp(reader, ST_OK, 1, "contained");
      foreach (same_slice[i]) expect_rsp(same_slice[i], ST_OK, 1, "other line, contained slice");
      expect_rsp(other_slice, ST_OK, 0, "other slice");
      read_reg(REG_STATUS, status);
      check(status[9:8] == 2'(1 << slice), $sformatf("STATUS 0x%0h after slice %0d failed a writeback twice", status, slice));

      renew();
      read_reg(REG_STATUS, status);
      check(status[9:8] == 2'b00, $sformatf("STATUS 0x%0h: containment kept over reset", status));
      reader = issue(1, read_req(fresh_line(slice)));
      wait_quiet();
      expect_rsp(reader, ST_OK, 0, "after reset");
    end
  endtask
endclass

// M11: a WRITE miss answered with an error once completes with a memory
// error at that response and is not sent again. Memory keeps its old line,
// so a READ behind it returns the old data without poison.
class write_miss_error_test extends lam_model_test;
  virtual task run();
    int unsigned latencies[] = '{27, 50};
    int unsigned gaps[] = '{0, 1, 2, 3, 5, 8, 13, 21, 34, 55};
    begin_test();
    foreach (latencies[l]) begin
      set_latency(latencies[l]);
      for (int kind = 0; kind < 3; kind++) begin
        foreach (gaps[g]) begin
          line_t line = fresh_line((kind + g) % 2);
          lam_probe writer;
          lam_probe reader;
          lam_line_history history;

          env.mem.write_err_lines[line] = 1;
          writer = issue(0, write_req(line, random_data(), kind == 1 ? random_mask() : '1, kind == 2));
          reader = issue(1, read_req(line), gaps[g]);
          wait_quiet();
          env.mem.write_err_lines.delete(line);

          history = monitor.line(line);
          expect_rsp(writer, ST_MEM_ERR, 0);
          expect_rsp(reader, ST_OK, 0);
          check(reader.rsp.data == env.mem.initial_data(line),
                $sformatf("line 0x%0h: READ after a failed WRITE does not return the old data", line));
          check(history.aw.size() == 1,
                $sformatf("line 0x%0h: failed WRITE sent %0d times, once expected", line, history.aw.size()));
          if (history.b.size() > 0) begin
            check(writer.response_cycle > history.b[0].cycle,
                  $sformatf("line 0x%0h: WRITE answered before its write response", line));
            check(reader.trace_cycle > history.b[0].cycle,
                  $sformatf("line 0x%0h: READ took effect before the failed WRITE answered", line));
          end
        end
      end
    end
  endtask
endclass

// P1: the eviction writeback of a line is swept across the last slots that
// wrote it, for each producer class, and READ and FETCH_ADD consumers
// follow each producer at distances of 0 to 8 cycles.
class eviction_issue_distance_test extends lam_model_test;
  localparam int unsigned Producers = 6;
  string producer_names[Producers] = '{"fp fill", "fetch_fadd", "fetch_add", "write", "fadd_p f32", "fadd_p f64"};

  function lam_host_req_t producer_req(int unsigned producer, line_t line);
    case (producer)
      0, 1: return fetch_fadd_req(line);
      2: return fetch_add_req(line, 3, 11);
      3: return write_req(line, random_data(), 64'h0000_0000_00FF_FF00);
      4: return fadd_req(line, ET_F32, 64'(F32_TWO));
      default: return fadd_req(line, ET_F64, F64_ONE_HALF);
    endcase
  endfunction

  virtual task run();
    begin_test();
    set_latency(30);

    // eviction writeback as the consumer
    for (int producer = 0; producer < Producers; producer++) begin
      for (int offset = 0; offset <= 10; offset++) begin
        int unsigned slice = offset % 2;
        int unsigned set;
        line_t line;
        line_t other;
        lam_probe first;
        longint unsigned written;

        take_set(slice, set);
        line = fresh_line(slice, set);
        other = fresh_line(slice, set);
        pin_ways(slice, set);
        if (producer == 0) begin
          first = issue(0, producer_req(producer, line));
          void'(issue(1, read_req(line), 1));
          wait_count(line, "ar", 1);
          void'(issue_at(2, fetch_add_req(other, 0, 1), event_cycle(line, "ar", 0) + env.mem.latency_min + 1 + offset - 6));
        end else begin
          lam_probe fill = issue(0, fetch_add_req(line, 0, 1));
          wait_done(fill);
          first = issue(0, producer_req(producer, line));
          void'(issue(2, fetch_add_req(other, 0, 1), offset));
        end
        wait_quiet();

        written = monitor.line(line).record_cycle(TR_WRITEBACK);
        if (written != 0 && first.traced) note({"writeback after ", producer_names[producer]},
                                                int'(written - first.trace_cycle));
        else check(1'b0, $sformatf("line 0x%0h: no writeback record after %s", line, producer_names[producer]));
      end
    end

    // READ and FETCH_ADD as the consumer
    for (int producer = 1; producer < Producers; producer++) begin
      for (int consumer = 0; consumer < 2; consumer++) begin
        for (int gap = 0; gap <= 8; gap++) begin
          line_t line = fresh_line(gap % 2);
          lam_probe first;
          lam_probe second;
          void'(issue(0, fetch_add_req(line, 0, 1)));
          wait_quiet();
          first = issue(0, producer_req(producer, line));
          second = issue(1, consumer ? fetch_add_req(line, 5, 1) : read_req(line), gap);
          wait_quiet();
          if (first.traced && second.traced)
            note({consumer ? "fetch_add after " : "read after ", producer_names[producer]},
                 int'(second.trace_cycle) - int'(first.trace_cycle));
        end
      end
    end

    for (int producer = 0; producer < Producers; producer++)
      require_some({"writeback after ", producer_names[producer]}, 1, 8);
    for (int producer = 1; producer < Producers; producer++) begin
      require_some({"read after ", producer_names[producer]}, 1, 8);
      require_some({"fetch_add after ", producer_names[producer]}, 1, 8);
    end
  endtask
endclass

// P2: the next owner of a line filled by an FP operation is granted right
// behind it. It may issue no earlier than four cycles after the fill slot,
// and it sees the FP result.
class fp_fill_next_owner_test extends lam_model_test;
  function lam_host_req_t producer_req(int unsigned producer, line_t line);
    case (producer)
      0: return fetch_fadd_req(line, ET_F64);
      1: return fetch_fadd_req(line, ET_F32, 64'(F32_THREE), 3);
      2: return fadd_req(line, ET_F32, 64'(F32_TWO));
      default: return fadd_req(line, ET_F64, F64_ONE_HALF);
    endcase
  endfunction

  function lam_host_req_t consumer_req(int unsigned consumer, line_t line);
    case (consumer)
      0: return read_req(line);
      1: return fetch_add_req(line, 2, 1, ET_U64);
      2: return write_req(line, random_data(), 64'h0000_00FF_0000_00F0);
      default: return fetch_fadd_req(line, ET_F64, F64_ONE_HALF, 1);
    endcase
  endfunction

  // Every slot on a line that follows an FP add or a fold on it issues at
  // least four cycles later, which the trace shows as record distance.
  function void check_spacing(line_t line);
    lam_line_history history = monitor.line(line);
    for (int i = 1; i < history.records.size(); i++) begin
      lam_trace_t earlier = history.records[i-1];
      bit four_stage = earlier.kind == TR_FOLD
          || (earlier.kind == TR_OP && earlier.status == ST_OK && !earlier.poison
              && earlier.op inside {OP_FETCH_FADD, OP_FADD_P});
      if (four_stage)
        check(history.record_cycles[i] - history.record_cycles[i-1] >= 4,
              $sformatf("line 0x%0h: %s record %0d cycles after a %s record", line, history.records[i].kind.name(),
                        history.record_cycles[i] - history.record_cycles[i-1],
                        earlier.kind == TR_FOLD ? "fold" : earlier.op.name()));
    end
  endfunction

  virtual task run();
    int unsigned latencies[] = '{27, 50};
    begin_test();
    foreach (latencies[l]) begin
      set_latency(latencies[l]);
      for (int producer = 0; producer < 4; producer++) begin
        for (int consumer = 0; consumer < 4; consumer++) begin
          for (int gap = 0; gap <= 3; gap++) begin
            line_t line = fresh_line((producer + gap) % 2);
            lam_probe first;
            lam_probe second;
            first = issue(0, producer_req(producer, line));
            second = issue(1, consumer_req(consumer, line), gap);
            wait_quiet();
            check_spacing(line);
            if (first.traced && second.traced && second.trace_cycle > first.trace_cycle)
              note($sformatf("next owner after producer %0d", producer), int'(second.trace_cycle - first.trace_cycle));
          end
        end
      end
    end
    for (int producer = 0; producer < 4; producer++)
      require_some($sformatf("next owner after producer %0d", producer), 4, 12);
  endtask
endclass

// P3: a READ to a line is accepted across the return slot of a miss to
// that line, so that its lock lookup meets the free of the lock entry. It
// must complete every time, as a waiter or as the next owner.
class read_at_return_slot_test extends lam_model_test;
  virtual task run();
    int unsigned latencies[] = '{27, 38, 50};
    begin_test();
    foreach (latencies[l]) begin
      set_latency(latencies[l]);
      for (int allocate = 0; allocate < 2; allocate++) begin
        for (int delta = -10; delta <= 8; delta++) begin
          line_t line = fresh_line((delta + 10) % 2);
          lam_probe first;
          lam_probe second;

          first = issue(0, allocate ? fetch_add_req(line, 0, 1) : read_req(line));
          wait_count(line, "ar", 1);
          second = issue_at(1, read_req(line), event_cycle(line, "ar", 0) + latencies[l] + 1 + delta);
          wait_quiet();

          expect_rsp(first, ST_OK, 0);
          expect_rsp(second, ST_OK, 0);
          if (!allocate) check(second.rsp.data == first.rsp.data,
                               $sformatf("line 0x%0h: second READ returned other data", line));
          if (monitor.line(line).r.size() > 0)
            note(allocate ? "accept after fill" : "accept after read return",
                 int'(second.accept_cycle) - int'(event_cycle(line, "r", 0)));
        end
      end
    end
    require_each("accept after read return", -6, 4);
    require_each("accept after fill", -6, 4);
  endtask
endclass

// P4: a READ of a line is accepted across the eviction slot of that line,
// so that its tag lookup meets the slot. It must become a miss, wait for the
// writeback and return the line's value, and never hang.
class read_at_eviction_slot_test extends lam_model_test;
  virtual task run();
    int unsigned latencies[] = '{27, 50};
    begin_test();
    foreach (latencies[l]) begin
      for (int gap = 0; gap <= 20; gap++) begin
        int unsigned slice = gap % 2;
        int unsigned set;
        line_t line;
        line_t other;
        lam_probe producer;
        lam_probe reader;
        lam_line_history history;
        longint unsigned written;

        take_set(slice, set);
        line = fresh_line(slice, set);
        other = fresh_line(slice, set);
        set_latency(latencies[l]);
        pin_ways(slice, set);
        producer = issue(1, fetch_fadd_req(line));
        wait_done(producer);
        void'(issue(0, fetch_add_req(other, 0, 1)));
        reader = issue(0, read_req(line), gap);
        wait_quiet();

        history = monitor.line(line);
        written = history.record_cycle(TR_WRITEBACK);
        expect_rsp(reader, ST_OK, 0);
        if (written == 0) begin
          check(1'b0, $sformatf("line 0x%0h: no eviction writeback record", line));
          continue;
        end
        note("accept before writeback record", int'(written) - int'(reader.accept_cycle));
        if (reader.traced && reader.trace_cycle > written) begin
          check(reader.rec.miss, $sformatf("line 0x%0h: READ after the eviction served as a hit", line));
          if (history.ar.size() > 1 && history.b.size() > 0)
            check(history.ar[1].cycle > history.b[0].cycle,
                  $sformatf("line 0x%0h: READ sent to memory before the writeback answered", line));
        end
      end
    end
    require_some("accept before writeback record", -4, 14, 10);
  endtask
endclass

// P5: a FETCH_ADD and a READ to an unlocked line are granted in consecutive
// cycles. Only one of them may own the line at a time, and the later one
// sees the earlier one.
class unlocked_line_back_to_back_test extends lam_model_test;
  virtual task run();
    int unsigned latencies[] = '{27, 50};
    begin_test();
    foreach (latencies[l]) begin
      set_latency(latencies[l]);
      for (int cached = 0; cached < 2; cached++) begin
        for (int read_first = 0; read_first < 2; read_first++) begin
          for (int gap = 0; gap <= 2; gap++) begin
            line_t line = fresh_line((gap + read_first) % 2);
            lam_probe adder;
            lam_probe reader;
            int unsigned reads_before;
            int unsigned reads;

            if (cached) begin
              void'(issue(2, fetch_add_req(line, 3, 1)));
              wait_quiet();
            end
            reads_before = monitor.line(line).ar.size();
            if (read_first) begin
              reader = issue(0, read_req(line));
              adder = issue(1, fetch_add_req(line, 1, 5), gap);
            end else begin
              adder = issue(1, fetch_add_req(line, 1, 5));
              reader = issue(0, read_req(line), gap);
            end
            wait_quiet();

            reads = monitor.line(line).ar.size() - reads_before;
            expect_rsp(adder, ST_OK, 0);
            expect_rsp(reader, ST_OK, 0);
            if (!adder.traced || !reader.traced) continue;
            check(adder.rec.seq - reader.rec.seq == 1 || reader.rec.seq - adder.rec.seq == 1,
                  $sformatf("line 0x%0h: sequence numbers %0d and %0d are not consecutive", line, adder.rec.seq,
                            reader.rec.seq));
            if (cached) check(reads == 0, $sformatf("line 0x%0h: cached line read from memory", line));
            else if (adder.trace_cycle < reader.trace_cycle)
              check(reads == 1, $sformatf("line 0x%0h: %0d memory reads, the fill alone expected", line, reads));
            else check(reads <= 2, $sformatf("line 0x%0h: %0d memory reads for two requests", line, reads));
            note("accept distance", int'(reader.accept_cycle) - int'(adder.accept_cycle));
          end
        end
      end
    end
  endtask
endclass

function automatic lam_test create_model_test(string name);
  case (name)
    "read_after_return_slot": begin read_after_return_slot_test t = new(); return t; end
    "flush_racing_fold": begin flush_racing_fold_test t = new(); return t; end
    "flush_racing_eviction": begin flush_racing_eviction_test t = new(); return t; end
    "flush_writeback_retry_eviction": begin flush_writeback_retry_eviction_test t = new(); return t; end
    "read_behind_eviction": begin read_behind_eviction_test t = new(); return t; end
    "poison_rewrite_partial_write": begin poison_rewrite_partial_write_test t = new(); return t; end
    "write_data_by_slot": begin write_data_by_slot_test t = new(); return t; end
    "flush_write_data_by_slot": begin flush_write_data_by_slot_test t = new(); return t; end
    "flush_retry_ahead_of_held_write": begin flush_retry_ahead_of_held_write_test t = new(); return t; end
    "flush_stray_b": begin flush_stray_b_test t = new(); return t; end
    "read_errors_without_write_slot": begin read_errors_without_write_slot_test t = new(); return t; end
    "reserved_write_slots": begin reserved_write_slots_test t = new(); return t; end
    "reserve_with_held_entries": begin reserve_with_held_entries_test t = new(); return t; end
    "writes_failing_twice": begin writes_failing_twice_test t = new(); return t; end
    "write_miss_error": begin write_miss_error_test t = new(); return t; end
    "eviction_issue_distance": begin eviction_issue_distance_test t = new(); return t; end
    "fp_fill_next_owner": begin fp_fill_next_owner_test t = new(); return t; end
    "read_at_return_slot": begin read_at_return_slot_test t = new(); return t; end
    "read_at_eviction_slot": begin read_at_eviction_slot_test t = new(); return t; end
    "unlocked_line_back_to_back": begin unlocked_line_back_to_back_test t = new(); return t; end
    default: return null;
  endcase
endfunction

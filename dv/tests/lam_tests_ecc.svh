// CACHE ECC

// The ports cannot cause an ECC error, so these tests flip bits of a cached
// line's word in the cache data RAM through a hierarchical reference. The
// reference model knows nothing of ECC. After a double-bit error the test
// writes the line into the model's memory as poisoned, which drops the
// model's cached copy, so that the model then expects what the engine does
// with a poisoned line. The line is evicted before the end, which makes the
// engine write the poison to memory as well.
class lam_ecc_test extends lam_error_test;

  // RAM word: 16 data lanes, the touched mask, then 8 check bits for each
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned TOUCHED_LSB = DATA_W * 2;
  localparam int unsigned CHECK_LSB = TOUCHED_LSB + ACC_ELEMS;
  localparam int unsigned TOUCHED_WORD = NUM_LANES;
  localparam int unsigned CORR_COUNTER = 11;
  localparam int unsigned UNCORR_COUNTER = 12;

  int unsigned expected_corr[NUM_SLICES];
  int unsigned expected_uncorr[NUM_SLICES];
  lam_host_rsp_t seen[NUM_HOSTS][$];

  // RESPONSES
  // Responses are recorded as the host ports take them, so that a step can
  // look at its own after it has quiesced.
  task automatic watch_responses();
    fork
      forever begin
        @(posedge env.ctl.clk);
        foreach (env.hosts[h]) begin
          if (env.hosts[h].vif.rsp_valid && env.hosts[h].vif.rsp_ready) seen[h].push_back(env.hosts[h].vif.rsp);
        end
      end
    join_none
  endtask

  function void clear_responses();
    foreach (seen[h]) seen[h].delete();
  endfunction

  function lam_host_rsp_t last_response(int unsigned host);
    lam_host_rsp_t rsp = '0;
    check(seen[host].size() != 0, $sformatf("host %0d has no response", host));
    if (seen[host].size() != 0) rsp = seen[host][$];
    return rsp;
  endfunction

  // CACHE RAM
  // Tag and RAM of the line's slice, found by the set and tag of the line.
  function int find_entry(line_t line);
    int unsigned sets = cache_lines / CACHE_WAYS;
    int unsigned set = cache_set_of(line, cache_lines);
    line_t tag = line >> ($clog2(sets) + 1);
    for (int way = 0; way < CACHE_WAYS; way++) begin
      int unsigned entry = set * CACHE_WAYS + way;
      lam_lcache_pkg::lam_cstate_e state;
      line_t entry_tag;
`ifdef LAM_GATE_LEVEL
      // A netlist has no tag array to reach into.
      $fatal(1, "the ECC tests run on the RTL only");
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
    $fatal(1, "the ECC tests run on the RTL only");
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

  // Bit of the RAM word that holds bit index of code word, where a code
  // word is a data lane or the touched mask, followed by its check bits.
  function int unsigned word_bit(int unsigned word, int unsigned index);
    int unsigned width = (word == TOUCHED_WORD) ? ACC_ELEMS : LANE_W;
    int unsigned data_lsb = (word == TOUCHED_WORD) ? TOUCHED_LSB : word * LANE_W;
    if (index < width) return data_lsb + index;
    return CHECK_LSB + word * CHECK_W + index - width;
  endfunction

  function int unsigned word_size(int unsigned word);
    return ((word == TOUCHED_WORD) ? ACC_ELEMS : LANE_W) + CHECK_W;
  endfunction

  // Flips bits of the line's RAM word, or only reports what it would have
  // flipped in a build without ECC.
  function void corrupt(line_t line, int unsigned positions[$]);
    int entry = find_entry(line);
    check(entry >= 0, $sformatf("line 0x%0h is not cached", line));
    if (entry < 0 || !env.sb.ecc) return;
    foreach (positions[i]) flip_bit(slice_of(line), entry, positions[i]);
  endfunction

  // Two distinct bits of one code word
  function void corrupt_double(line_t line, int unsigned word);
    int unsigned first = $urandom_range(word_size(word) - 1);
    int unsigned second = (first + 1 + $urandom_range(word_size(word) - 2)) % word_size(word);
    corrupt(line, '{word_bit(word, first), word_bit(word, second)});
    if (env.sb.ecc) begin
      lam_model_mem_write(line, '0, 1);
      expected_uncorr[slice_of(line)]++;
    end
  endfunction

  // One bit at each position given, each in its own code word, found by
  // one slot
  function void corrupt_single(line_t line, int unsigned positions[$]);
    corrupt(line, positions);
    if (env.sb.ecc) expected_corr[slice_of(line)]++;
  endfunction

  function int unsigned any_bit(int unsigned word);
    return word_bit(word, $urandom_range(word_size(word) - 1));
  endfunction

  // REGISTERS
  task automatic check_counters(string step);
    logic [APB_DATA_W-1:0] count;
    for (int s = 0; s < NUM_SLICES; s++) begin
      read_counter(s, CORR_COUNTER, count);
      check(count == expected_corr[s], $sformatf("%s: slice %0d ecc_corr counts %0d, expected %0d", step, s, count,
                                                 expected_corr[s]));
      read_counter(s, UNCORR_COUNTER, count);
      check(count == expected_uncorr[s], $sformatf("%s: slice %0d ecc_uncorr counts %0d, expected %0d", step, s,
                                                   count, expected_uncorr[s]));
    end
  endtask

  // Checks the log record of the class and clears it. A host below 0 is not
  // compared, since an eviction slot has no requester.
  task automatic check_log(lam_err_class_e cls, bit valid, line_t line, int host, string step);
    logic [APB_ADDR_W-1:0] log = REG_ERR_LOG + APB_ADDR_W'(16 * cls);
    logic [ADDR_W-1:0] addr = addr_of(line);
    logic [APB_DATA_W-1:0] data;
    read_reg(log, data);
    check(data[0] == valid, $sformatf("%s: ERR_LOG %s VALID reads %0d", step, cls.name(), data[0]));
    if (!valid || !data[0]) return;
    if (host >= 0) begin
      read_reg(log + 4, data);
      check(data[HOST_W-1:0] == HOST_W'(host), $sformatf("%s: ERR_LOG %s HOST reads %0d, expected %0d", step,
                                                        cls.name(), data[HOST_W-1:0], host));
    end
    read_reg(log + 8, data);
    check(data == addr[31:0], $sformatf("%s: ERR_LOG %s ADDR_LO reads 0x%08h, expected 0x%08h", step, cls.name(),
                                        data, addr[31:0]));
    read_reg(log + 12, data);
    check(data == 32'(addr[ADDR_W-1:32]), $sformatf("%s: ERR_LOG %s ADDR_HI reads 0x%08h, expected 0x%08h", step,
                                                   cls.name(), data, addr[ADDR_W-1:32]));
    write_reg(log, 32'h1);
  endtask

  // One step: the counters, then the record of its error class if ECC is
  // built, or no record of either class if not.
  task automatic check_step(lam_err_class_e cls, line_t line, int host, string step);
    check_counters(step);
    check_log(cls, env.sb.ecc, line, host, step);
    check_log(cls == ERR_ECC_CORR ? ERR_ECC_UNCORR : ERR_ECC_CORR, 1'b0, line, host, step);
  endtask

  task automatic allocate(line_t line, int unsigned host = 0);
    send(host, fetch_add_req(line, 0, 1));
    wait_quiet();
  endtask

  // The lines leave the cache, so that memory and the model agree on them
  // at the end. A pass that leaves one cached is repeated.
  task automatic evict_all(line_t lines[$], int unsigned first_index);
    for (int pass = 0; pass < 4; pass++) begin
      bit cached = 1'b0;
      foreach (lines[i]) cached |= (find_entry(lines[i]) >= 0);
      if (!cached) return;
      evict(lines[0], first_index + 2 * CACHE_WAYS * pass);
    end
    foreach (lines[i]) check(find_entry(lines[i]) < 0, $sformatf("line 0x%0h stays cached", lines[i]));
  endtask

  task automatic start_ecc();
    start();
    watch_responses();
    if (!env.sb.ecc) $display("LAM_ECC is off: no bits are flipped, and the ECC counters and log must stay clear");
  endtask
endclass

// Single-bit errors in each part of the word, met by a READ, by fetching
// atomics issued back to back and by an eviction slot. Each is corrected,
// counted once and logged, and the corrected line is written back, so a
// second access counts nothing. The eviction's writeback and every later
// read of memory are compared with the model.
class ecc_single_bit_test extends lam_ecc_test;
  virtual task run();
    start_ecc();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned set = 9 + 13 * slice;

      // one bit in a lane of the plain line, a check bit, a lane above the
      // plain line, the touched mask, and one bit in each of two lanes
      for (int step = 0; step < 5; step++) begin
        line_t line = make_line(slice, set, 5000 + step);
        int unsigned host = (step + slice) % NUM_HOSTS;
        lam_host_rsp_t earlier;
        lam_host_rsp_t later;
        string name = $sformatf("slice %0d single-bit step %0d", slice, step);

        allocate(line);
        clear_responses();
        send(host, read_req(line));
        wait_quiet();
        earlier = last_response(host);
        case (step)
          0: corrupt_single(line, '{any_bit(0)});
          1: corrupt_single(line, '{word_bit(5, LANE_W + $urandom_range(CHECK_W - 1))});
          2: corrupt_single(line, '{any_bit(15)});
          3: corrupt_single(line, '{any_bit(TOUCHED_WORD)});
          default: corrupt_single(line, '{any_bit(2), any_bit(11)});
        endcase
        clear_responses();
        send(host, read_req(line));
        wait_quiet();
        later = last_response(host);
        check(later.status == ST_OK && !later.poison && later.data == earlier.data,
              $sformatf("%s: READ gave status %s poison %b, data %s", name, later.status.name(), later.poison,
                        later.data == earlier.data ? "kept" : "changed"));
        check_step(ERR_ECC_CORR, line, host, name);
        send((host + 1) % NUM_HOSTS, read_req(line));
        wait_quiet();
        check_counters({name, ", second READ"});
      end

      // fetching atomics back to back: the first slot corrects, the others
      // take the corrected line by forwarding
      begin
        line_t line = make_line(slice, set, 5010);
        string name = $sformatf("slice %0d single-bit atomics", slice);
        allocate(line);
        corrupt_single(line, '{any_bit(0)});
        foreach (env.hosts[h]) send(h, fetch_add_req(line, h % 2, h + 1));
        wait_quiet();
        check_counters(name);
        check_log(ERR_ECC_CORR, env.sb.ecc, line, -1, name);
      end

      // an eviction slot meets the error and writes the corrected line
      begin
        line_t line = make_line(slice, set, 5020);
        string name = $sformatf("slice %0d single-bit eviction", slice);
        allocate(line);
        corrupt_single(line, '{any_bit(3)});
        evict_all('{line}, 5100);
        check_step(ERR_ECC_CORR, line, -1, name);
        send(2, read_req(line));
        wait_quiet();
      end
    end
  endtask
endclass

// Double-bit errors met by a READ, by fetching atomics back to back, by a
// partial and a full WRITE, by a full WRITE close behind the READ that finds
// the error, by the fold of an accumulating line, by a posted add to it and
// by an eviction slot. The line is poisoned and counted once: READ and
// atomics return poison and atomics change nothing, a partial WRITE leaves
// the line poisoned and a full one clears it, an accumulating line becomes
// plain, and the eviction writes the poison to memory.
class ecc_double_bit_test extends lam_ecc_test;
  function logic [DATA_W-1:0] f32_line(logic [31:0] value);
    return {(DATA_W / 32) {value}};
  endfunction

  task automatic expect_poison(int unsigned host, bit poison, string name);
    lam_host_rsp_t rsp = last_response(host);
    check(rsp.status == ST_OK && rsp.poison == (poison && env.sb.ecc),
          $sformatf("%s: response status %s poison %b", name, rsp.status.name(), rsp.poison));
  endtask

  virtual task run();
    start_ecc();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      int unsigned set = 17 + 5 * slice;
      line_t lines[$];
      line_t behind[$];

      // READ, then READ again: the line stays poisoned and is counted once
      begin
        line_t line = make_line(slice, set, 6000);
        string name = $sformatf("slice %0d double-bit READ", slice);
        lines.push_back(line);
        allocate(line);
        corrupt_double(line, 6);
        clear_responses();
        send(3, read_req(line));
        wait_quiet();
        expect_poison(3, 1'b1, name);
        check_step(ERR_ECC_UNCORR, line, 3, name);
        clear_responses();
        send(4, read_req(line));
        wait_quiet();
        expect_poison(4, 1'b1, {name, ", second READ"});
        check_counters({name, ", second READ"});
      end

      // fetching atomics back to back: every one returns poison
      begin
        line_t line = make_line(slice, set, 6001);
        string name = $sformatf("slice %0d double-bit atomics", slice);
        lines.push_back(line);
        allocate(line);
        corrupt_double(line, 0);
        clear_responses();
        foreach (env.hosts[h]) send(h, fetch_add_req(line, h, 1));
        wait_quiet();
        foreach (env.hosts[h]) expect_poison(h, 1'b1, $sformatf("%s, host %0d", name, h));
        check_counters(name);
        check_log(ERR_ECC_UNCORR, env.sb.ecc, line, -1, name);
      end

      // partial and full WRITE
      for (int full = 0; full < 2; full++) begin
        line_t line = make_line(slice, set, 6002 + full);
        string name = $sformatf("slice %0d double-bit %s WRITE", slice, full ? "full" : "partial");
        lines.push_back(line);
        allocate(line);
        corrupt_double(line, TOUCHED_WORD);
        send(5, write_req(line, random_data(), full ? '1 : 64'h0000_FFFF_0000_00FF));
        wait_quiet();
        check_step(ERR_ECC_UNCORR, line, 5, name);
        clear_responses();
        send(6, read_req(line));
        wait_quiet();
        expect_poison(6, !full, name);
      end

      // a full WRITE close behind the READ that finds the error, at several
      // issue distances: the READ's poison must not land on the line after
      // the WRITE has replaced it
      for (int gap = 0; gap < 6; gap++) begin
        line_t line = make_line(slice, set + 1, 6010 + gap);
        string name = $sformatf("slice %0d double-bit READ, full WRITE %0d behind", slice, gap);
        behind.push_back(line);
        allocate(line);
        corrupt_double(line, 1);
        clear_responses();
        send(3, read_req(line));
        send(4, write_req(line, random_data()), gap);
        wait_quiet();
        expect_poison(3, 1'b1, name);
        check_step(ERR_ECC_UNCORR, line, 3, name);
        clear_responses();
        send(5, read_req(line));
        wait_quiet();
        expect_poison(5, 1'b0, {name, ", READ after the WRITE"});
      end

      // accumulating line: its fold meets the error, and the line becomes
      // a plain poisoned one
      begin
        line_t line = make_line(slice, set, 6004);
        string name = $sformatf("slice %0d double-bit accumulating line", slice);
        lines.push_back(line);
        send(0, write_req(line, f32_line(32'h3F80_0000)));
        wait_quiet();
        send(1, request(OP_FADD_P, ET_F32, addr_of(line), '1, f32_line(32'h4000_0000)));
        wait_quiet();
        corrupt_double(line, 9);
        clear_responses();
        send(2, read_req(line));
        wait_quiet();
        expect_poison(2, 1'b1, name);
        check_step(ERR_ECC_UNCORR, line, 2, name);
        send(1, request(OP_FADD_P, ET_F32, addr_of(line), '1, f32_line(32'h4000_0000)));
        clear_responses();
        send(3, read_req(line));
        wait_quiet();
        expect_poison(3, 1'b1, {name, ", after a posted add"});
      end

      // accumulating line: a posted add of its own format meets the error,
      // and the line becomes plain, so the READ needs no fold
      begin
        line_t line = make_line(slice, set, 6007);
        string name = $sformatf("slice %0d double-bit posted add", slice);
        longint unsigned folds;
        lines.push_back(line);
        send(0, write_req(line, f32_line(32'h3F80_0000)));
        wait_quiet();
        send(1, request(OP_FADD_P, ET_F32, addr_of(line), '1, f32_line(32'h4000_0000)));
        wait_quiet();
        corrupt_double(line, 4);
        clear_responses();
        send(2, request(OP_FADD_P, ET_F32, addr_of(line), '1, f32_line(32'h4000_0000)));
        wait_quiet();
        expect_poison(2, 1'b1, name);
        check_step(ERR_ECC_UNCORR, line, 2, name);
        folds = env.sb.kind_records[slice][TR_FOLD];
        clear_responses();
        send(3, read_req(line));
        wait_quiet();
        expect_poison(3, 1'b1, {name, ", READ"});
        if (env.sb.ecc)
          check(env.sb.kind_records[slice][TR_FOLD] == folds, $sformatf("%s: the READ folded the line", name));
      end

      // an eviction slot meets the error and writes the line poisoned
      begin
        line_t line = make_line(slice, set, 6005);
        string name = $sformatf("slice %0d double-bit eviction", slice);
        lines.push_back(line);
        allocate(line);
        corrupt_double(line, 12);
        evict_all('{line}, 6100);
        check_step(ERR_ECC_UNCORR, line, -1, name);
        clear_responses();
        send(7, read_req(line));
        wait_quiet();
        expect_poison(7, 1'b1, {name, ", READ from memory"});
      end

      // every poisoned line has gone to memory
      evict_all(lines, 6200);
      evict_all(behind, 6300);
      foreach (lines[i]) send(i % NUM_HOSTS, read_req(lines[i]));
      wait_quiet();
      check_counters($sformatf("slice %0d after the evictions", slice));
    end
  endtask
endclass

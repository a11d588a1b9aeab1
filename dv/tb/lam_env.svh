class lam_env;

  virtual lam_ctl_if ctl;
  lam_host_agent hosts[NUM_HOSTS];
  lam_axi_mem mem;
  lam_apb_bfm apb;
  lam_scoreboard sb;
  lam_bi_copies copies;

  longint unsigned cycle;
  bit in_reset;
  int unsigned resets;
  lam_extent_t extents[int unsigned];  // values written since the last reset

  // EXTENT TABLE CLEAR AFTER RESET
  localparam int unsigned ClearMin = 2048;
  localparam int unsigned ClearMax = 2064;
  longint unsigned release_cycle;
  longint unsigned ready_delay;  // cycles from release to host_req_ready

  function new(virtual lam_ctl_if ctl, virtual lam_host_if host_vif[NUM_HOSTS],
               virtual lam_axi_if axi_vif[NUM_SLICES], virtual lam_apb_if apb_vif, bit combine, bit half,
               bit ecc, bit cas128, int unsigned image_seed);
    this.ctl = ctl;
    sb = new(combine, half, ecc, cas128);
    copies = new(sb);
    mem = new(axi_vif, sb, image_seed);
    apb = new(apb_vif);
    foreach (hosts[h]) hosts[h] = new(h, host_vif[h], sb, copies);

    // rst_n starts high, so that the first reset is a real falling edge
    // after time 0 and cannot be missed by the engine's processes
    ctl.rst_n = 1'b1;
    in_reset = 1'b1;
    sb.reset();
    copies.reset();
  endfunction

  // ONE CLOCK EDGE
  // Everything seen at an edge is passed on in one order: trace records,
  // requests accepted and responses, memory traffic, then the APB write that
  // ends. Inputs change only between edges, at the falling edge.
  function void tick();
    virtual lam_apb_if port = apb.vif;
    cycle++;

    // The ports are quiet in reset, which the port checker asserts. They are
    // not sampled then, since after power-up the first edge in reset can
    // still show the flops' start values.
    if (in_reset) begin
      sb.step(cycle);
      return;
    end
    foreach (ctl.trace_valid[s]) begin
      if (!ctl.trace_valid[s]) continue;
      sb.trace(s, ctl.trace[s], cycle);
      copies.trace(s, ctl.trace[s], cycle);
    end
    foreach (hosts[h]) hosts[h].sample(cycle);
    mem.sample(cycle);
    if (port.psel && port.penable && port.pready && port.pwrite && !port.pslverr && port.paddr >= REG_EXTENT) begin
      int unsigned extent = (port.paddr - REG_EXTENT) >> 2;
      lam_extent_t value = port.pwdata[$bits(lam_extent_t)-1:0];
      extents[extent] = value;
      sb.extent_write(extent, value, cycle);
      copies.extent_write(extent, value, cycle);
    end
    sb.step(cycle);
    copies.step(cycle);
  endfunction

  function void drive();
    foreach (hosts[h]) hosts[h].drive();
    mem.drive(cycle);
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge ctl.clk);
  endtask

  // RESET
  // rst_n falls between edges, as an asynchronous reset may, and the host
  // links, memory and APB requester are reset with the engine.
  task automatic reset(int unsigned cycles = 8);
    #1ns;
    ctl.rst_n = 1'b0;
    in_reset = 1'b1;
    resets++;
    ready_delay = 0;
    foreach (hosts[h]) hosts[h].reset();
    mem.reset();
    apb.reset();
    sb.reset();
    copies.reset();
    extents.delete();
    foreach (mem.image_data[line]) lam_model_mem_write(line, mem.image_data[line], mem.image_poison[line]);
    repeat (cycles) @(posedge ctl.clk);
    #1ns;
    ctl.rst_n = 1'b1;
    in_reset = 1'b0;
    release_cycle = cycle;
  endtask

  // Every port must become ready together, within the clear window after
  // release. The edge that samples ready high comes one after its rise.
  task automatic wait_ready();
    while (!all_ready()) begin
      @(negedge ctl.clk);
      if (cycle - release_cycle > 4 * ClearMax) $fatal(1, "host ports not ready %0d cycles after reset", cycle - release_cycle);
    end
    if (ready_delay == 0) begin
      foreach (hosts[h]) begin
        longint delay = longint'(hosts[h].first_ready_cycle) - 1 - longint'(release_cycle);
        if (delay < ClearMin || delay > ClearMax)
          sb.fail($sformatf("host %0d ready %0d cycles after reset release, outside %0d to %0d", h, delay, ClearMin,
                            ClearMax));
        ready_delay = delay;
      end
    end
  endtask

  // ready seen at an edge since reset, on every port
  function bit all_ready();
    foreach (hosts[h]) begin
      if (!hosts[h].was_ready) return 1'b0;
    end
    return 1'b1;
  endfunction

  // EXTENT TABLE
  task automatic set_extent(int unsigned extent, logic [NUM_HOSTS-1:0] host_mask, bit atomics_en);
    lam_extent_t value;
    value.host_mask = host_mask;
    value.atomics_en = atomics_en;
    apb.write(REG_EXTENT + APB_ADDR_W'(4 * extent), APB_DATA_W'(value));
  endtask

  // QUIESCE
  function bit quiet();
    foreach (hosts[h]) begin
      if (!hosts[h].idle()) return 1'b0;
    end
    return sb.pending() == 0 && mem.idle();
  endfunction

  task automatic wait_quiet(int unsigned limit = 4 * WATCHDOG_CYCLES);
    int unsigned waited = 0;
    while (!quiet()) begin
      @(posedge ctl.clk);
      if (++waited > limit) begin
        $error("no quiesce after %0d cycles: %0d requests or records pending", limit, sb.pending());
        sb.final_check();
        $fatal(1, "stopped");
      end
    end
    repeat (4) @(posedge ctl.clk);
  endtask

  // END OF TEST
  // Lines that may still be dirty in the caches are read back, then the
  // memory image must equal the model's on every line.
  task automatic finish(bit read_back = 1'b1);
    int unsigned count;
    line_t lines[$];
    bit opened[int unsigned];

    // A host that drops copies on its own would send an EVICT after the
    // quiesce, so that stops first.
    foreach (hosts[h]) begin
      hosts[h].rsp_stopped = 1'b0;
      hosts[h].rsp_credits = -1;
      hosts[h].bi_stopped = 1'b0;
      hosts[h].evict_permille = 0;
    end
    mem.read_err_permille = 0;
    mem.write_err_permille = 0;
    wait_quiet();
    // The checks that wait for the mark are settled by the last BI_UNRESP.
    if (sb.bi) begin
      logic [APB_DATA_W-1:0] unresp;
      apb.read(REG_BI_UNRESP, unresp);
      repeat (2) @(posedge ctl.clk);
    end
    sb.final_check();
    if (read_back) begin
      foreach (mem.image_data[line]) lines.push_back(line);
      foreach (lines[i]) begin
        int unsigned extent = extent_of_line(lines[i]);
        if (opened.exists(extent)) continue;
        opened[extent] = 1'b1;
        if (!extents.exists(extent) || extents[extent].host_mask != 8'hFF)
          set_extent(extent, 8'hFF, extents.exists(extent) ? extents[extent].atomics_en : 1'b0);
      end
      foreach (lines[i]) begin
        lam_host_req_t req = '0;
        req.op = OP_READ;
        req.addr = ADDR_W'({lines[i], 6'b0});
        req.mask = '1;
        hosts[i % NUM_HOSTS].push(req);
      end
      wait_quiet();
      sb.final_check();
    end
    copies.final_check();
    // a poisoned line has no defined data, and 2 marks a line whose last
    // writeback failed twice, so that memory holds an unknown older value
    foreach (mem.image_data[line]) begin
      logic [DATA_W-1:0] data;
      int poison;
      lam_model_mem_read(line, data, poison);
      if (poison == 2) continue;
      count++;
      if (poison != int'(mem.image_poison[line]) || (poison == 0 && data !== mem.image_data[line]))
        sb.fail($sformatf("line 0x%0h: memory at the end differs from the model in %s", line,
                          poison != int'(mem.image_poison[line]) ? "poison" : "data"));
    end
    copies.report();
    if (sb.bi) sb.bi_report();
    $display("end: %0d requests checked, %0d records, %0d memory reads (%0d failed), %0d writes (%0d failed), %0d lines compared",
             sb.checked, sb.all_records[0] + sb.all_records[1], mem.reads_done[0] + mem.reads_done[1],
             mem.reads_failed, mem.writes_done[0] + mem.writes_done[1], mem.writes_failed, count);
    if (mem.reads_done[0] + mem.reads_done[1] + mem.writes_done[0] + mem.writes_done[1] > 0)
      $display("memory: fastest answer %0d cycles, %0d reads and %0d writes answered in the next cycle",
               mem.fastest_answer, mem.reads_next_cycle, mem.writes_next_cycle);
  endtask

endclass

class lam_axi_mem;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t line;
    longint unsigned asked;
    longint unsigned due;
    logic [1:0] resp;
    logic [DATA_W-1:0] data;
    logic poison;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t line;
    longint unsigned aw_cycle;
  } aw_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t line;
    longint unsigned asked;
    longint unsigned due;
    logic [1:0] resp;
    lam_axi_w_t w;
    bit stray;  // sent by send_stray_b(), no write behind it
  } write_t;

  virtual lam_axi_if vif[NUM_SLICES];
  lam_scoreboard sb;

  // MEMORY IMAGE
  logic [DATA_W-1:0] image_data[line_t];
  bit image_poison[line_t];
  int unsigned image_seed;

  // LATENCY AND BACKPRESSURE
  // A response drawn with latency d is valid at the edge d + 1 cycles after
  // its request (the AR, or the W beat for a write), so the defaults answer
  // in 28 to 51 cycles. set_answer_cycles() takes the edge distance itself.
  int unsigned latency_min = 27;
  int unsigned latency_max = 50;
  int unsigned write_extra_latency;  // added to every write response
  int unsigned write_extra_lines[line_t];  // added to the write responses of a line
  int unsigned write_extra_next[line_t];  // added to the next write response of a line only
  int unsigned write_extra_poisoned[line_t];  // added to the next write response of a line with WUSER 1 only

  // Early answers replace the range above while set, as a controller that
  // answers from its own queues would. A share of them come in the cycle
  // after the request. A range from early_kept up is still used, because
  // tests set such latencies to keep slots and cache ways busy.
  bit early;
  int unsigned early_last = 30;
  int unsigned early_next_permille = 250;
  int unsigned early_kept = 100;
  int unsigned arready_permille = 1000;
  int unsigned awready_permille = 1000;
  int unsigned wready_permille = 1000;
  int unsigned read_latency_lines[line_t];  // fixed read latency of a line, in place of the drawn one

  // ERROR INJECTION
  int unsigned read_err_permille;
  int unsigned write_err_permille;
  int unsigned decerr_permille;  // share of injected errors that are DECERR
  int unsigned exokay_permille;  // share of successes answered EXOKAY
  int read_err_lines[line_t];    // failures left on a line, negative for every access
  int write_err_lines[line_t];
  longint unsigned reads_failed;
  longint unsigned writes_failed;

  // STRAY RESPONSES
  // A B with an ID chosen by the test, as a faulty subordinate would send.
  // It goes out when the B channel is next free and changes nothing here.
  write_t strays[NUM_SLICES][$];
  longint unsigned strays_taken[NUM_SLICES];

  // CHANNEL STATE PER SLICE
  read_t reads[NUM_SLICES][$];
  aw_t aws[NUM_SLICES][$];
  lam_axi_w_t ws[NUM_SLICES][$];
  write_t writes[NUM_SLICES][$];
  bit read_id_busy[NUM_SLICES][RD_SLOTS];
  bit write_id_busy[NUM_SLICES][WR_SLOTS];
  int unsigned lines_writing[line_t];
  int unsigned lines_reading[line_t];
  bit r_busy[NUM_SLICES];
  read_t r_now[NUM_SLICES];
  bit b_busy[NUM_SLICES];
  write_t b_now[NUM_SLICES];
  longint unsigned reads_done[NUM_SLICES];
  longint unsigned writes_done[NUM_SLICES];
  longint unsigned reads_next_cycle;   // answered in the cycle after the AR
  longint unsigned writes_next_cycle;  // answered in the cycle after the W beat
  longint unsigned fastest_answer = '1;

  // PREVIOUS EDGE, FOR STABILITY CHECKS
  bit ar_wait[NUM_SLICES];
  bit aw_wait[NUM_SLICES];
  bit w_wait[NUM_SLICES];
  lam_axi_ax_t ar_last[NUM_SLICES];
  lam_axi_ax_t aw_last[NUM_SLICES];
  lam_axi_w_t w_last[NUM_SLICES];

  function new(virtual lam_axi_if vif[NUM_SLICES], lam_scoreboard sb, int unsigned image_seed);
    this.vif = vif;
    this.sb = sb;
    this.image_seed = image_seed;
    foreach (vif[s]) begin
      vif[s].awready = 1'b0;
      vif[s].wready = 1'b0;
      vif[s].arready = 1'b0;
      vif[s].rvalid = 1'b0;
      vif[s].bvalid = 1'b0;
      vif[s].r = '0;
      vif[s].b = '0;
    end
  endfunction

  // IMAGE ACCESS
  // A line is given its first contents when it is first touched, in both the
  // image here and the reference model, so any line can be used without set-up.
  function logic [DATA_W-1:0] initial_data(line_t line);
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 32; i++) begin
      data[32*i+:32] = 32'(line) * 32'h9E37_79B9 ^ 32'(i) * 32'h85EB_CA6B ^ image_seed
          ^ 32'(line >> 32) * 32'hC2B2_AE35;
    end
    return data;
  endfunction

  function void touch(line_t line);
    if (!image_data.exists(line)) preload(line, initial_data(line), 1'b0);
  endfunction

  function void preload(line_t line, logic [DATA_W-1:0] data, bit poison);
    image_data[line] = data;
    image_poison[line] = poison;
    lam_model_mem_write(line, data, poison);
  endfunction

  function logic [1:0] draw_error(ref int lines[line_t], input line_t line, input int unsigned permille);
    bit fail;
    if (lines.exists(line) && lines[line] != 0) begin
      fail = 1'b1;
      if (lines[line] > 0) lines[line]--;
    end else begin
      fail = permille > 0 && $urandom_range(999) < permille;
    end
    if (!fail) return ($urandom_range(999) < exokay_permille) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
    return ($urandom_range(999) < decerr_permille) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
  endfunction

  function longint unsigned draw_due(longint unsigned cycle);
    if (early && latency_min < early_kept) begin
      if ($urandom_range(999) < early_next_permille) return cycle;
      return cycle + $urandom_range(early_last - 1);
    end
    return cycle + $urandom_range(latency_max, latency_min);
  endfunction

  function void set_answer_cycles(int unsigned first, int unsigned last);
    latency_min = first - 1;
    latency_max = last - 1;
  endfunction

  // ADDRESS CHANNEL RULES
  function void check_ax(string name, int s, lam_axi_ax_t ax);
    if (ax.len != 8'd0) sb.fail($sformatf("AXI%0d %s: burst length %0d, single beats only", s, name, ax.len));
    if (ax.size != AXI_SIZE_64B) sb.fail($sformatf("AXI%0d %s: size %0d, 64 bytes expected", s, name, ax.size));
    if (ax.burst != AXI_BURST_INCR) sb.fail($sformatf("AXI%0d %s: burst type %0d, INCR expected", s, name, ax.burst));
    if (ax.addr[LINE_OFFSET_W-1:0] != '0) sb.fail($sformatf("AXI%0d %s: address 0x%0h not line aligned", s, name, ax.addr));
    if (ax.addr[SLICE_BIT] != 1'(s)) sb.fail($sformatf("AXI%0d %s: line 0x%0h belongs to the other slice", s, name, ax.addr >> LINE_OFFSET_W));
  endfunction

  // SAMPLE AT THE CLOCK EDGE
  function void sample(longint unsigned cycle);
    foreach (vif[s]) sample_slice(s, cycle);
  endfunction

  function void sample_slice(int s, longint unsigned cycle);
    virtual lam_axi_if port = vif[s];
    line_t line;

    // handshake stability
    if (ar_wait[s] && (!port.arvalid || port.ar !== ar_last[s])) sb.fail($sformatf("AXI%0d AR dropped or changed before ARREADY", s));
    if (aw_wait[s] && (!port.awvalid || port.aw !== aw_last[s])) sb.fail($sformatf("AXI%0d AW dropped or changed before AWREADY", s));
    if (w_wait[s] && (!port.wvalid || port.w !== w_last[s])) sb.fail($sformatf("AXI%0d W dropped or changed before WREADY", s));
    ar_wait[s] = port.arvalid && !port.arready;
    aw_wait[s] = port.awvalid && !port.awready;
    w_wait[s] = port.wvalid && !port.wready;
    ar_last[s] = port.ar;
    aw_last[s] = port.aw;
    w_last[s] = port.w;

    // read address
    if (port.arvalid && port.arready) begin
      read_t read;
      check_ax("AR", s, port.ar);
      line = port.ar.addr[POOL_ADDR_W-1:LINE_OFFSET_W];
      if (port.ar.id >= RD_SLOTS) sb.fail($sformatf("AXI%0d AR: ID %0d out of range", s, port.ar.id));
      else if (read_id_busy[s][port.ar.id]) sb.fail($sformatf("AXI%0d AR: ID %0d already in flight", s, port.ar.id));
      else read_id_busy[s][port.ar.id] = 1'b1;
      if (lines_writing.exists(line) && lines_writing[line] > 0)
        sb.fail($sformatf("AXI%0d AR: line 0x%0h read with a write in flight", s, line));
      lines_reading[line]++;
      touch(line);
      read.id = port.ar.id;
      read.line = line;
      read.asked = cycle;
      read.due = read_latency_lines.exists(line) ? cycle + read_latency_lines[line] : draw_due(cycle);
      read.resp = draw_error(read_err_lines, line, read_err_permille);
      read.data = image_data[line];
      read.poison = image_poison[line];
      if (read.resp[1]) reads_failed++;
      reads[s].push_back(read);
    end

    // write address and data, W never ahead of its AW
    if (port.awvalid && port.awready) begin
      aw_t aw;
      check_ax("AW", s, port.aw);
      line = port.aw.addr[POOL_ADDR_W-1:LINE_OFFSET_W];
      if (port.aw.id >= WR_SLOTS) sb.fail($sformatf("AXI%0d AW: ID %0d out of range", s, port.aw.id));
      else if (write_id_busy[s][port.aw.id]) sb.fail($sformatf("AXI%0d AW: ID %0d already in flight", s, port.aw.id));
      else write_id_busy[s][port.aw.id] = 1'b1;
      if (lines_writing.exists(line) && lines_writing[line] > 0)
        sb.fail($sformatf("AXI%0d AW: second write to line 0x%0h in flight", s, line));
      if (lines_reading.exists(line) && lines_reading[line] > 0)
        sb.fail($sformatf("AXI%0d AW: line 0x%0h written with a read in flight", s, line));
      lines_writing[line]++;
      touch(line);
      aw.id = port.aw.id;
      aw.line = line;
      aw.aw_cycle = cycle;
      aws[s].push_back(aw);
    end
    if (port.wvalid && port.wready) begin
      if (!port.w.last) sb.fail($sformatf("AXI%0d W: WLAST low on a single-beat write", s));
      ws[s].push_back(port.w);
      if (ws[s].size() > aws[s].size()) begin
        sb.fail($sformatf("AXI%0d W: data beat before its AW", s));
        void'(ws[s].pop_back());
      end
    end
    while (aws[s].size() > 0 && ws[s].size() > 0) begin
      write_t write;
      aw_t aw = aws[s].pop_front();
      write.id = aw.id;
      write.line = aw.line;
      write.w = ws[s].pop_front();
      write.asked = cycle;
      write.due = draw_due(cycle) + write_extra_latency;
      if (write_extra_lines.exists(write.line)) write.due += write_extra_lines[write.line];
      if (write_extra_next.exists(write.line)) begin
        write.due += write_extra_next[write.line];
        write_extra_next.delete(write.line);
      end
      if (write.w.user && write_extra_poisoned.exists(write.line)) begin
        write.due += write_extra_poisoned[write.line];
        write_extra_poisoned.delete(write.line);
      end
      writes[s].push_back(write);
    end

    // read data
    if (r_busy[s] && port.rready) begin
      read_id_busy[s][r_now[s].id] = 1'b0;
      lines_reading[r_now[s].line]--;
      r_busy[s] = 1'b0;
      reads_done[s]++;
      if (cycle - r_now[s].asked == 1) reads_next_cycle++;
      if (cycle - r_now[s].asked < fastest_answer) fastest_answer = cycle - r_now[s].asked;
      sb.memory_read(s, r_now[s].line, r_now[s].resp, r_now[s].data, r_now[s].poison, cycle);
    end

    // write response, the image changes when the response is given
    if (b_busy[s] && port.bready && b_now[s].stray) begin
      b_busy[s] = 1'b0;
      strays_taken[s]++;
    end else if (b_busy[s] && port.bready) begin
      write_t write = b_now[s];
      logic [1:0] resp = write.resp;
      write_id_busy[s][write.id] = 1'b0;
      lines_writing[write.line]--;
      b_busy[s] = 1'b0;
      writes_done[s]++;
      if (cycle - write.asked == 1) writes_next_cycle++;
      if (cycle - write.asked < fastest_answer) fastest_answer = cycle - write.asked;
      if (!resp[1]) begin
        for (int i = 0; i < MASK_W; i++) begin
          if (write.w.strb[i]) image_data[write.line][8*i+:8] = write.w.data[8*i+:8];
        end
        if (&write.w.strb) image_poison[write.line] = write.w.user;
        else image_poison[write.line] = image_poison[write.line] | write.w.user;
      end
      sb.memory_write(s, write.line, write.id, resp, write.w, image_data[write.line],
                      image_poison[write.line], cycle);
    end
  endfunction

  // DRIVE BETWEEN EDGES
  function void drive(longint unsigned cycle);
    foreach (vif[s]) drive_slice(s, cycle);
  endfunction

  function void drive_slice(int s, longint unsigned cycle);
    virtual lam_axi_if port = vif[s];

    port.arready = $urandom_range(999) < arready_permille;
    port.awready = $urandom_range(999) < awready_permille;
    port.wready = $urandom_range(999) < wready_permille;

    // one read beat at a time, the earliest due first, so IDs return out of order
    if (!r_busy[s]) begin
      int pick = -1;
      for (int i = 0; i < reads[s].size(); i++) begin
        if (reads[s][i].due <= cycle && (pick < 0 || reads[s][i].due < reads[s][pick].due)) pick = i;
      end
      if (pick >= 0) begin
        lam_axi_r_t r;
        r_now[s] = reads[s][pick];
        reads[s].delete(pick);
        r_busy[s] = 1'b1;
        r.id = r_now[s].id;
        r.data = r_now[s].data;
        r.resp = r_now[s].resp;
        r.last = 1'b1;
        r.user = r_now[s].poison;
        port.r = r;
      end
    end
    port.rvalid = r_busy[s];

    if (!b_busy[s] && strays[s].size() > 0) begin
      lam_axi_b_t b;
      b_now[s] = strays[s].pop_front();
      b_busy[s] = 1'b1;
      b.id = b_now[s].id;
      b.resp = b_now[s].resp;
      port.b = b;
    end
    if (!b_busy[s]) begin
      int pick = -1;
      for (int i = 0; i < writes[s].size(); i++) begin
        if (writes[s][i].due <= cycle && (pick < 0 || writes[s][i].due < writes[s][pick].due)) pick = i;
      end
      if (pick >= 0) begin
        lam_axi_b_t b;
        b_now[s] = writes[s][pick];
        writes[s].delete(pick);
        b_busy[s] = 1'b1;
        b.id = b_now[s].id;
        b.resp = draw_error(write_err_lines, b_now[s].line, write_err_permille);
        b_now[s].resp = b.resp;
        if (b.resp[1]) writes_failed++;
        port.b = b;
      end
    end
    port.bvalid = b_busy[s];
  endfunction

  function void send_stray_b(int s, logic [AXI_ID_W-1:0] id, logic [1:0] resp);
    write_t stray;
    stray.id = id;
    stray.resp = resp;
    stray.stray = 1'b1;
    strays[s].push_back(stray);
  endfunction

  // STATE
  function bit idle();
    foreach (vif[s]) begin
      if (reads[s].size() > 0 || aws[s].size() > 0 || ws[s].size() > 0 || writes[s].size() > 0
          || strays[s].size() > 0 || r_busy[s] || b_busy[s])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Transfers in flight are dropped and the image is kept, as a memory
  // controller reset together with the engine would do.
  function void reset();
    foreach (vif[s]) begin
      reads[s].delete();
      aws[s].delete();
      ws[s].delete();
      writes[s].delete();
      strays[s].delete();
      for (int i = 0; i < $size(read_id_busy, 2); i++) read_id_busy[s][i] = 1'b0;
      for (int i = 0; i < $size(write_id_busy, 2); i++) write_id_busy[s][i] = 1'b0;
      r_busy[s] = 1'b0;
      b_busy[s] = 1'b0;
      ar_wait[s] = 1'b0;
      aw_wait[s] = 1'b0;
      w_wait[s] = 1'b0;
      vif[s].rvalid = 1'b0;
      vif[s].bvalid = 1'b0;
      vif[s].arready = 1'b0;
      vif[s].awready = 1'b0;
      vif[s].wready = 1'b0;
    end
    lines_writing.delete();
    lines_reading.delete();
  endfunction

endclass

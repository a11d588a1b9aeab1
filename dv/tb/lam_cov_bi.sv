// Cover points of back-invalidation, seen at the engine's ports and on its commit trace.
module lam_cov_bi
  import lam_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          [NUM_HOSTS-1:0] host_req_valid,
    input logic          [NUM_HOSTS-1:0] host_req_ready,
    input lam_host_req_t [NUM_HOSTS-1:0] host_req,
    input logic          [NUM_HOSTS-1:0] host_rsp_valid,
    input logic          [NUM_HOSTS-1:0] host_rsp_ready,
    input lam_host_rsp_t [NUM_HOSTS-1:0] host_rsp,

    input logic        [NUM_HOSTS-1:0] bi_valid,
    input logic        [NUM_HOSTS-1:0] bi_ready,
    input lam_bi_t     [NUM_HOSTS-1:0] bi,
    input logic        [NUM_HOSTS-1:0] bi_ack_valid,
    input logic        [NUM_HOSTS-1:0] bi_ack_ready,
    input lam_bi_ack_t [NUM_HOSTS-1:0] bi_ack,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic [APB_DATA_W-1:0] apb_prdata,

    input logic       [NUM_SLICES-1:0] trace_valid,
    input lam_trace_t [NUM_SLICES-1:0] trace
);

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [NUM_HOSTS-1:0] hosts_t;

  localparam int CLASS_NONE = -1;
  localparam int CLASS_READ = 0;
  localparam int CLASS_READ_S = 1;
  localparam int CLASS_EVICT = 2;
  localparam int CLASS_WRITE = 3;
  localparam int CLASS_FETCH = 4;
  localparam int CLASS_POSTED = 5;

  localparam int RECALL_ANSWERED = 0;
  localparam int RECALL_TIMED_OUT = 1;
  localparam int RECALL_UNRESPONSIVE = 2;

  localparam int GRANTED = 0;
  localparam int REFUSED = 1;
  localparam int REFUSED_MARKED = 2;

  localparam int BI_FIRST = 0;
  localparam int RESPONSE_FIRST = 1;

  // A BI from its first cycle valid at the port until its answer or its
  // deadline. An answer transferred before the deadline is in time.
  typedef struct {
    lam_bi_id_t id;
    line_t      line;
    longint     deadline;
  } pending_bi_t;

  longint cycle;
  int timeout;
  hosts_t marked;
  hosts_t waiting;  // a BI was valid and not taken at the last edge
  hosts_t holders[line_t];
  hosts_t stale[line_t];  // held when the host was marked
  lam_extent_t extents[int];
  pending_bi_t pending[NUM_HOSTS][$];

  line_t shared_tag[NUM_HOSTS][int];
  int shared_count[NUM_HOSTS][line_t];

  // A change accepted while other hosts had a READ_S of its line open. The
  // race ends at the change's record, with or without a BI.
  typedef struct {
    logic [HOST_W+TAG_W-1:0] change;
    hosts_t hosts;
  } race_t;
  race_t races[line_t][$];

  // A request's holder count at acceptance, sampled at its record if it
  // has no intake error.
  typedef struct {
    int class_value;
    int holder_value;
  } accepted_t;
  accepted_t accepted[logic [HOST_W+TAG_W-1:0]][$];

  hosts_t extent_marked;  // marked at the setup of the extent write in progress

  function automatic int extent_of(line_t line);
    return int'(line[LINE_ADDR_W-1:EXTENT_LSB-LINE_OFFSET_W]);
  endfunction

  function automatic bit intake_error(lam_status_e status);
    return status inside {ST_DECODE_ERR, ST_ACCESS_ERR, ST_REQUEST_ERR};
  endfunction

  function automatic int class_of(lam_op_e op);
    if (op == OP_READ) return CLASS_READ;
    if (op == OP_READ_S) return CLASS_READ_S;
    if (op == OP_EVICT) return CLASS_EVICT;
    if (op == OP_WRITE) return CLASS_WRITE;
    if (is_fetching(op)) return CLASS_FETCH;
    if (is_posted(op)) return CLASS_POSTED;
    return CLASS_NONE;
  endfunction

  // OPERATION CLASS BY HOLDERS AT ACCEPTANCE
  covergroup holders_cg with function sample(int class_value, int holder_value);
    operation: coverpoint class_value {
      bins read = {CLASS_READ};
      bins read_s = {CLASS_READ_S};
      bins evict = {CLASS_EVICT};
      bins write = {CLASS_WRITE};
      bins fetching = {CLASS_FETCH};
      bins posted = {CLASS_POSTED};
    }
    holders: coverpoint holder_value {
      bins none = {0};
      bins one = {1};
      bins several = {[2 : 7]};
      bins all = {8};
    }
    operation_x_holders: cross operation, holders;
  endgroup

  // RECALL BI BY OUTCOME
  covergroup recall_cg with function sample(int outcome_value);
    outcome: coverpoint outcome_value {
      bins answered = {RECALL_ANSWERED};
      bins timed_out = {RECALL_TIMED_OUT};
      bins host_unresponsive = {RECALL_UNRESPONSIVE};
    }
  endgroup

  // READ_S GRANT
  covergroup grant_cg with function sample(int grant_value);
    grant: coverpoint grant_value {
      bins granted = {GRANTED};
      bins refused = {REFUSED};
      bins refused_marked = {REFUSED_MARKED};
    }
  endgroup

  // BI AND READ_S RESPONSE ORDER AT THE HOST
  covergroup order_cg with function sample(int order_value);
    order: coverpoint order_value {
      bins bi_first = {BI_FIRST};
      bins response_first = {RESPONSE_FIRST};
    }
  endgroup

  holders_cg holders_cov = new;
  recall_cg recall_cov = new;
  grant_cg grant_cov = new;
  order_cg order_cov = new;

  // HOLDER RECORD
  function automatic int holder_count(line_t line);
    return holders.exists(line) ? $countones(holders[line]) : 0;
  endfunction

  function automatic void drop_holder(line_t line, int host);
    if (holders.exists(line)) holders[line][host] = 1'b0;
  endfunction

  // The host stops being a holder of every line, and its other BIs end
  // with the mark.
  function automatic void mark(int host);
    line_t lines[$];
    if (marked[host]) return;
    marked[host] = 1'b1;
    // A line whose recall BI to the host is pending is counted with that BI.
    foreach (holders[line]) begin
      bit recalling = 1'b0;
      foreach (pending[host][i]) if (pending[host][i].id.recall && pending[host][i].line == line) recalling = 1'b1;
      if (holders[line][host] && !recalling) lines.push_back(line);
      else if (holders[line][host]) holders[line][host] = 1'b0;
    end
    foreach (lines[i]) begin
      holders[lines[i]][host] = 1'b0;
      if (!stale.exists(lines[i])) stale[lines[i]] = '0;
      stale[lines[i]][host] = 1'b1;
    end
    foreach (pending[host][i]) if (pending[host][i].id.recall) recall_cov.sample(RECALL_UNRESPONSIVE);
    pending[host].delete();
  endfunction

  function automatic void unmark(int host);
    line_t lines[$];
    marked[host] = 1'b0;
    foreach (stale[line]) if (stale[line][host]) lines.push_back(line);
    foreach (lines[i]) stale[lines[i]][host] = 1'b0;
  endfunction

  // Marked holders that a recall of the line leaves out, each counted once.
  function automatic void skip_marked(line_t line, hosts_t hosts);
    hosts_t skipped;
    if (!stale.exists(line)) return;
    skipped = stale[line] & hosts & marked;
    for (int host = 0; host < NUM_HOSTS; host++) begin
      if (skipped[host]) recall_cov.sample(RECALL_UNRESPONSIVE);
    end
    stale[line] &= ~skipped;
  endfunction

  function automatic bit raced(int host, line_t line);
    if (!races.exists(line)) return 1'b0;
    foreach (races[line][i]) if (races[line][i].hosts[host]) return 1'b1;
    return 1'b0;
  endfunction

  // TRACE RECORDS
  function automatic void sample_trace(lam_trace_t record);
    logic [HOST_W+TAG_W-1:0] key = {record.host, record.tag};
    if (record.kind != TR_OP) return;
    if (accepted.exists(key) && accepted[key].size() > 0) begin
      accepted_t entry = accepted[key].pop_front();
      if (!intake_error(record.status)) holders_cov.sample(entry.class_value, entry.holder_value);
      if (accepted[key].size() == 0) accepted.delete(key);
    end
    if (changes_line(record.op) && races.exists(record.line)) begin
      foreach (races[record.line][i]) begin
        if (races[record.line][i].change != key) continue;
        races[record.line].delete(i);
        break;
      end
      if (races[record.line].size() == 0) races.delete(record.line);
    end
    if (intake_error(record.status)) return;
    if (record.op == OP_READ_S) begin
      if (record.grant) grant_cov.sample(GRANTED);
      else grant_cov.sample(marked[record.host] ? REFUSED_MARKED : REFUSED);
      if (record.grant && !marked[record.host]) begin
        if (!holders.exists(record.line)) holders[record.line] = '0;
        holders[record.line][record.host] = 1'b1;
      end
    end else if (record.op == OP_EVICT) begin
      drop_holder(record.line, int'(record.host));
      if (stale.exists(record.line)) stale[record.line][record.host] = 1'b0;
    end else if (changes_line(record.op)) begin
      holders.delete(record.line);
      stale.delete(record.line);
    end
  endfunction

  // BI CHANNELS
  function automatic void sample_bi(int host, bit extent_busy);
    if (bi_valid[host] && !waiting[host]) begin
      pending_bi_t entry;
      entry.id = bi[host].id;
      entry.line = bi[host].line;
      entry.deadline = cycle + timeout - 2;
      pending[host].push_back(entry);
      if (bi[host].id.recall && !extent_busy) skip_marked(bi[host].line, '1);
    end

    if (bi_valid[host] && bi_ready[host]) begin
      line_t line = bi[host].line;
      if (shared_count[host].exists(line) && shared_count[host][line] > 0) order_cov.sample(BI_FIRST);
      else if (raced(host, line)) order_cov.sample(RESPONSE_FIRST);
      if (races.exists(line)) foreach (races[line][i]) races[line][i].hosts[host] = 1'b0;
    end
    waiting[host] = bi_valid[host] && !bi_ready[host];

    if (bi_ack_valid[host] && bi_ack_ready[host]) begin
      foreach (pending[host][i]) begin
        if (pending[host][i].id == bi_ack[host].id) begin
          if (pending[host][i].id.recall) begin
            recall_cov.sample(RECALL_ANSWERED);
            drop_holder(pending[host][i].line, host);
          end
          pending[host].delete(i);
          break;
        end
      end
    end
  endfunction

  // A BI still pending at its deadline has timed out, and its host is
  // marked from then on.
  function automatic void check_deadlines(int host);
    foreach (pending[host][i]) begin
      if (pending[host][i].deadline <= cycle) begin
        if (pending[host][i].id.recall) begin
          recall_cov.sample(RECALL_TIMED_OUT);
          drop_holder(pending[host][i].line, host);
        end
        pending[host].delete(i);
        mark(host);
        return;
      end
    end
  endfunction

  // REQUESTS AND RESPONSES
  function automatic void sample_request(int host, lam_host_req_t req);
    line_t line = line_t'(req.addr[POOL_ADDR_W-1:LINE_OFFSET_W]);
    int operation = class_of(req.op);
    logic [HOST_W+TAG_W-1:0] key = {HOST_W'(host), req.tag};
    accepted_t entry;
    if (operation == CLASS_NONE) return;
    entry.class_value = operation;
    entry.holder_value = holder_count(line);
    accepted[key].push_back(entry);
    if (req.op == OP_READ_S) begin
      shared_tag[host][int'(req.tag)] = line;
      shared_count[host][line] = (shared_count[host].exists(line) ? shared_count[host][line] : 0) + 1;
    end
    if (changes_line(req.op)) begin
      race_t race;
      race.change = key;
      race.hosts = '0;
      for (int other = 0; other < NUM_HOSTS; other++) begin
        if (shared_count[other].exists(line) && shared_count[other][line] > 0) race.hosts[other] = 1'b1;
      end
      if (race.hosts != '0) races[line].push_back(race);
    end
  endfunction

  function automatic void sample_response(int host, lam_host_rsp_t rsp);
    line_t line;
    if (!shared_tag[host].exists(int'(rsp.tag))) return;
    line = shared_tag[host][int'(rsp.tag)];
    shared_tag[host].delete(int'(rsp.tag));
    shared_count[host][line]--;
    if (shared_count[host][line] == 0) shared_count[host].delete(line);
  endfunction

  // REGISTERS
  function automatic void sample_apb();
    if (apb_psel && !apb_penable && apb_pwrite && apb_paddr >= REG_EXTENT) extent_marked = marked;
    if (!(apb_psel && apb_penable && apb_pready)) return;
    if (apb_pwrite && apb_paddr == REG_BI_TIMEOUT) begin
      timeout = (apb_pwdata[BI_TIMEOUT_W-1:0] == 0) ? 1 : int'(apb_pwdata[BI_TIMEOUT_W-1:0]);
    end
    if (apb_pwrite && apb_paddr == REG_BI_UNRESP) begin
      for (int host = 0; host < NUM_HOSTS; host++) if (apb_pwdata[host]) unmark(host);
    end
    if (!apb_pwrite && apb_paddr == REG_BI_UNRESP) begin
      for (int host = 0; host < NUM_HOSTS; host++) if (apb_prdata[host]) mark(host);
    end
    if (apb_pwrite && apb_paddr >= REG_EXTENT) begin
      int extent = int'((apb_paddr - REG_EXTENT) >> 2);
      lam_extent_t value = lam_extent_t'(apb_pwdata[$bits(lam_extent_t)-1:0]);
      lam_extent_t old = extents.exists(extent) ? extents[extent] : '0;
      // Only a host marked before the walk began is surely left out.
      hosts_t removed = old.host_mask & ~value.host_mask & extent_marked;
      line_t lines[$];
      foreach (stale[line]) if (extent_of(line) == extent) lines.push_back(line);
      foreach (lines[i]) skip_marked(lines[i], removed);
      extents[extent] = value;
    end
  endfunction

  // SAMPLING
  // An extent write's recalls run while its access waits, and send BIs only
  // to the hosts that the write removes, so they are checked at the write.
  always @(posedge clk) begin
    if (!rst_n) begin
      timeout = int'(BI_TIMEOUT_RESET);
      marked = '0;
      waiting = '0;
      extent_marked = '0;
      holders.delete();
      stale.delete();
      extents.delete();
      races.delete();
      accepted.delete();
      for (int host = 0; host < NUM_HOSTS; host++) begin
        pending[host].delete();
        shared_tag[host].delete();
        shared_count[host].delete();
      end
    end else begin
      bit extent_busy;
      cycle++;
      extent_busy = apb_psel && apb_pwrite && apb_paddr >= REG_EXTENT;

      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (trace_valid[slice]) sample_trace(trace[slice]);
      end

      // A BI_ACK in the deadline's own cycle is late, so deadlines come first.
      for (int host = 0; host < NUM_HOSTS; host++) begin
        check_deadlines(host);
        sample_bi(host, extent_busy);
      end

      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (host_rsp_valid[host] && host_rsp_ready[host]) sample_response(host, host_rsp[host]);
      end

      for (int host = 0; host < NUM_HOSTS; host++) begin
        if (host_req_valid[host] && host_req_ready[host]) sample_request(host, host_req[host]);
      end

      sample_apb();
    end
  end

endmodule

bind lam_top lam_cov_bi bi_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_req_valid(host_req_valid),
    .host_req_ready(host_req_ready),
    .host_req      (host_req),
    .host_rsp_valid(host_rsp_valid),
    .host_rsp_ready(host_rsp_ready),
    .host_rsp      (host_rsp),
    .bi_valid      (bi_valid),
    .bi_ready      (bi_ready),
    .bi            (bi),
    .bi_ack_valid  (bi_ack_valid),
    .bi_ack_ready  (bi_ack_ready),
    .bi_ack        (bi_ack),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_paddr     (apb_paddr),
    .apb_pwdata    (apb_pwdata),
    .apb_pready    (apb_pready),
    .apb_prdata    (apb_prdata),
    .trace_valid   (trace_valid),
    .trace         (trace)
);

class lam_host_agent;

  typedef struct {
    lam_host_req_t req;
    int unsigned   gap;     // idle cycles before the request is presented
    bit            auto_tag;
  } item_t;

  int unsigned host;
  virtual lam_host_if vif;
  lam_scoreboard sb;

  item_t queue[$];
  int unsigned gap_count;
  bit [TAG_W-1:0] next_tag;

  // RESPONSE CHANNEL BEHAVIOUR
  int unsigned rsp_ready_permille = 1000;
  bit rsp_stopped;

  // PORT STATE SEEN AT THE LAST EDGE
  bit presenting;
  longint unsigned present_cycle;
  longint unsigned accepted;
  longint unsigned last_accept_cycle;
  longint unsigned first_accept_cycle;  // first accept since reset
  longint unsigned first_ready_cycle;  // first rise since reset
  bit was_ready;
  bit taken;  // request accepted at the last edge

  function new(int unsigned host, virtual lam_host_if vif, lam_scoreboard sb);
    this.host = host;
    this.vif  = vif;
    this.sb   = sb;
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.rsp_ready = 1'b0;
  endfunction

  // STIMULUS
  function void push(lam_host_req_t req, int unsigned gap = 0, bit auto_tag = 1'b1);
    item_t item;
    item.req = req;
    item.gap = gap;
    item.auto_tag = auto_tag;
    queue.push_back(item);
  endfunction

  function bit idle();
    return queue.size() == 0 && !vif.req_valid;
  endfunction

  // SAMPLE AT THE CLOCK EDGE
  function void sample(longint unsigned cycle);
    if (vif.req_ready && !was_ready) first_ready_cycle = cycle;
    was_ready |= vif.req_ready;

    taken = vif.req_valid && vif.req_ready;
    if (taken) begin
      if (first_accept_cycle == 0) first_accept_cycle = cycle;
      accepted++;
      last_accept_cycle = cycle;
      sb.accept(host, vif.req, cycle);
    end

    if (vif.rsp_valid && !presenting) begin
      presenting = 1'b1;
      present_cycle = cycle;
    end
    if (vif.rsp_valid && vif.rsp_ready) begin
      sb.response(host, vif.rsp, present_cycle, cycle);
      presenting = 1'b0;
    end
  endfunction

  // DRIVE BETWEEN EDGES
  function void drive();
    item_t item;

    if (!vif.req_valid || taken) begin
      taken = 1'b0;
      if (gap_count > 0 || queue.size() == 0) begin
        if (gap_count > 0) gap_count--;
        vif.req_valid = 1'b0;
      end else if (queue[0].gap > 0) begin
        gap_count = queue[0].gap - 1;
        queue[0].gap = 0;
        vif.req_valid = 1'b0;
      end else begin
        item = queue.pop_front();
        if (item.auto_tag) begin
          item.req.tag = next_tag;
          next_tag++;
        end
        vif.req_valid = 1'b1;
        vif.req = item.req;
      end
    end

    if (rsp_stopped) vif.rsp_ready = 1'b0;
    else vif.rsp_ready = ($urandom_range(999) < rsp_ready_permille);
  endfunction

  // RESET WITH THE ENGINE
  function void reset();
    queue.delete();
    was_ready = 1'b0;
    first_accept_cycle = 0;
    gap_count = 0;
    presenting = 1'b0;
    taken = 1'b0;
    vif.req_valid = 1'b0;
    vif.rsp_ready = 1'b0;
  endfunction

endclass

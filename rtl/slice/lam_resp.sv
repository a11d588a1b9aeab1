// Per-host completion lists and response delivery of a slice.
module lam_resp
  import lam_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // completions from D7
    input logic                            pipe_resp_valid,
    input logic           [RBUF_IDX_W-1:0] pipe_resp_idx,
    input lam_slice_rsp_t                  pipe_resp,

    // completions of WRITE misses at their write response, data zero
    input logic                            wdone_resp_valid,
    input logic           [RBUF_IDX_W-1:0] wdone_resp_idx,
    input lam_slice_rsp_t                  wdone_resp,

    // poison-rewrite release in the request buffer
    input logic pipe_resp_release,

    // request-buffer release
    output logic                  resp_rbuf_free_valid,
    output logic [RBUF_IDX_W-1:0] resp_rbuf_free_idx,

    // host ports
    output logic                           slice_hport_rsp_valid,
    output lam_slice_rsp_t                 slice_hport_rsp,
    input  logic           [NUM_HOSTS-1:0] hport_slice_rsp_credit
);

  localparam int unsigned RSP_CREDIT_W = $clog2(RSP_CREDITS + 1);
  localparam logic [RSP_CREDIT_W-1:0] CREDITS_AT_RESET = RSP_CREDIT_W'(RSP_CREDITS);

  typedef struct packed {
    logic             pair;
    logic             half;
    logic             applied;
    logic [TAG_W-1:0] tag;
    lam_status_e      status;
    logic             poison;
    logic             match;
    logic             grant;
    lam_fflags_t      flags;
    logic             no_data;
  } header_t;

  // COMPLETION STORE
  // Payload in RAM and header in flops, both indexed by request-buffer
  // entry. An entry is written once, at D7 or at its write response, and
  // read once when it is sent. A write-response completion has no payload,
  // so it takes only a header write and leaves the RAM port to D7.
  header_t [RBUF_ENTRIES-1:0] header_q;
  logic [DATA_W-1:0] payload_read_data;
  logic pick_valid;
  logic [RBUF_IDX_W-1:0] pick_idx;

  always_ff @(posedge clk) begin
    if (pipe_resp_valid) begin
      header_q[pipe_resp_idx] <= '{
          pair: pipe_resp.rsp.pair,
          half: pipe_resp.rsp.half,
          applied: pipe_resp.rsp.applied,
          tag: pipe_resp.rsp.tag,
          status: pipe_resp.rsp.status,
          poison: pipe_resp.rsp.poison,
          match: pipe_resp.rsp.match,
          grant: pipe_resp.rsp.grant,
          flags: pipe_resp.rsp.flags,
          no_data: 1'b0
      };
    end
    if (wdone_resp_valid) begin
      header_q[wdone_resp_idx] <= '{
          pair: wdone_resp.rsp.pair,
          half: wdone_resp.rsp.half,
          applied: wdone_resp.rsp.applied,
          tag: wdone_resp.rsp.tag,
          status: wdone_resp.rsp.status,
          poison: wdone_resp.rsp.poison,
          match: wdone_resp.rsp.match,
          grant: wdone_resp.rsp.grant,
          flags: wdone_resp.rsp.flags,
          no_data: 1'b1
      };
    end
  end

  lam_ram_1r1w #(
      .WORDS(RBUF_ENTRIES),
      .BITS (DATA_W)
  ) payload_ram (
      .clk          (clk),
      .read_enable  (pick_valid),
      .read_address (pick_idx),
      .read_data    (payload_read_data),
      .write_enable (pipe_resp_valid),
      .write_address(pipe_resp_idx),
      .write_data   (pipe_resp.rsp.data)
  );

  // COMPLETION LISTS
  // One FIFO per host, linked through next pointers by request-buffer entry.
  // A completion to an empty list becomes its head at once, so it can be
  // picked in the next cycle. When both inputs complete for one host in the
  // same cycle, the D7 entry goes first. The two are for different lines,
  // because a WRITE miss keeps its line locked until its write response.
  logic [NUM_HOSTS-1:0] list_valid_q;
  logic [NUM_HOSTS-1:0][RBUF_IDX_W-1:0] head_q;
  logic [NUM_HOSTS-1:0][RBUF_IDX_W-1:0] tail_q;
  logic [RBUF_ENTRIES-1:0][RBUF_IDX_W-1:0] next_q;
  logic [NUM_HOSTS-1:0] push_pipe;
  logic [NUM_HOSTS-1:0] push_wdone;
  logic [NUM_HOSTS-1:0] pop;
  logic same_host_pair;
  logic pipe_link;
  logic wdone_link;
  logic [RBUF_IDX_W-1:0] wdone_link_address;
  logic [RBUF_IDX_W-1:0] pick_next;

  assign pick_next = next_q[pick_idx];

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_list
    logic push;
    logic single;
    logic restart;
    logic advance;
    logic [RBUF_IDX_W-1:0] first_idx;
    logic [RBUF_IDX_W-1:0] last_idx;

    assign push_pipe[host] = pipe_resp_valid && (pipe_resp.host == HOST_W'(host));
    assign push_wdone[host] = wdone_resp_valid && (wdone_resp.host == HOST_W'(host));
    assign push = push_pipe[host] || push_wdone[host];
    assign first_idx = push_pipe[host] ? pipe_resp_idx : wdone_resp_idx;
    assign last_idx = push_wdone[host] ? wdone_resp_idx : pipe_resp_idx;
    assign single = (head_q[host] == tail_q[host]);
    assign restart = push && (!list_valid_q[host] || (pop[host] && single));
    assign advance = pop[host] && !single;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        list_valid_q[host] <= 1'b0;
      end else if (push) begin
        list_valid_q[host] <= 1'b1;
      end else if (pop[host] && single) begin
        list_valid_q[host] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[host] <= '0;
      end else if (restart) begin
        head_q[host] <= first_idx;
      end else if (advance) begin
        head_q[host] <= pick_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tail_q[host] <= '0;
      end else if (push) begin
        tail_q[host] <= last_idx;
      end
    end
  end

  // Next pointers are written before they are read, so they need no reset.
  // A push onto a list whose last entry leaves in the same cycle links that
  // entry too, which is harmless because it is never read again. A pair for
  // one host links the D7 entry to the write-response entry.
  assign same_host_pair = pipe_resp_valid && wdone_resp_valid
      && (pipe_resp.host == wdone_resp.host);
  assign pipe_link = pipe_resp_valid && list_valid_q[pipe_resp.host];
  assign wdone_link = same_host_pair || (wdone_resp_valid && list_valid_q[wdone_resp.host]);
  assign wdone_link_address = same_host_pair ? pipe_resp_idx : tail_q[wdone_resp.host];

  always_ff @(posedge clk) begin
    if (pipe_link) begin
      next_q[tail_q[pipe_resp.host]] <= pipe_resp_idx;
    end
    if (wdone_link) begin
      next_q[wdone_link_address] <= wdone_resp_idx;
    end
  end

  // CREDITS
  logic [NUM_HOSTS-1:0][RSP_CREDIT_W-1:0] credit_q;
  logic [NUM_HOSTS-1:0] has_credit;

  for (genvar host = 0; host < NUM_HOSTS; host++) begin : gen_credit
    assign has_credit[host] = (credit_q[host] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[host] <= CREDITS_AT_RESET;
      end else if (hport_slice_rsp_credit[host] != pop[host]) begin
        credit_q[host] <= pop[host] ? credit_q[host] - 1'b1 : credit_q[host] + 1'b1;
      end
    end
  end

  // HOST PICK
  // Deliver 1: round-robin among hosts with a credit and a waiting
  // response, and the payload RAM read of the picked head. Nothing is picked
  // in a cycle with a release, because the request buffer reports the entry
  // that it frees to the host ports in the next cycle, the delivery cycle.
  logic [NUM_HOSTS-1:0] grant;
  logic [   HOST_W-1:0] pick_host;
  logic [NUM_HOSTS-1:0] pick_request;

  assign pick_request = pipe_resp_release ? '0 : (list_valid_q & has_credit);

  lam_rr_arb #(
      .N(NUM_HOSTS)
  ) host_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (pick_request),
      .grant_enable(1'b1),
      .grant_valid (pick_valid),
      .grant       (grant),
      .grant_index (pick_host)
  );

  assign pop = grant;
  assign pick_idx = head_q[pick_host];

  // RESPONSE OUTPUT
  // Deliver 2: the header from flops and the payload from the RAM's read
  // register, which holds until the next pick.
  logic                     rsp_valid_q;
  logic    [    HOST_W-1:0] rsp_host_q;
  logic    [RBUF_IDX_W-1:0] rsp_idx_q;
  header_t                  rsp_header_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      rsp_host_q <= pick_host;
      rsp_idx_q <= pick_idx;
      rsp_header_q <= header_q[pick_idx];
    end
  end

  assign slice_hport_rsp_valid = rsp_valid_q;
  assign slice_hport_rsp = '{
          host: rsp_host_q,
          rsp: '{
              pair: rsp_header_q.pair,
              half: rsp_header_q.half,
              applied: rsp_header_q.applied,
              tag: rsp_header_q.tag,
              status: rsp_header_q.status,
              poison: rsp_header_q.poison,
              match: rsp_header_q.match,
              grant: rsp_header_q.grant,
              flags: rsp_header_q.flags,
              data: rsp_header_q.no_data ? '0 : payload_read_data
          }
      };

  assign resp_rbuf_free_valid = rsp_valid_q;
  assign resp_rbuf_free_idx = rsp_idx_q;

endmodule

// Cover points of the two-line operations, seen at the slice arbiter, lam_pair and the slices.
module lam_cov_pair
  import lam_pkg::*;
#(
    parameter bit LAM_PAIR = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic           [NUM_SLICES-1:0] sarb_slice_valid,
    input lam_slice_req_t [NUM_SLICES-1:0] sarb_slice_req,
    input logic           [NUM_SLICES-1:0] slice_sarb_ready,

    input logic           [NUM_SLICES-1:0] slice_pair_vote_valid,
    input lam_pair_vote_t [NUM_SLICES-1:0] slice_pair_vote,
    input logic           [NUM_SLICES-1:0] pair_slice_dec_valid,
    input lam_pair_dec_t  [NUM_SLICES-1:0] pair_slice_dec,

    input logic       [NUM_SLICES-1:0] slice_csr_trace_valid,
    input lam_trace_t [NUM_SLICES-1:0] slice_csr_trace,

    input logic    [NUM_SLICES-1:0][NUM_HOSTS-1:0] slice_hport_bi_valid,
    input lam_bi_t [NUM_SLICES-1:0][NUM_HOSTS-1:0] slice_hport_bi,
    input logic    [NUM_SLICES-1:0][NUM_HOSTS-1:0] hport_slice_bi_ready,

    input logic                csr_xtbl_valid,
    input logic                csr_xtbl_write,
    input logic [EXTENT_W-1:0] csr_xtbl_extent,
    input logic                xtbl_csr_done
);

  typedef logic [LINE_ADDR_W-1:0] line_t;

  localparam int CLASS_NONE = -1;
  localparam int CLASS_READ = 0;
  localparam int CLASS_WRITE = 1;
  localparam int CLASS_FETCH = 2;  // fetching operations other than CAS
  localparam int CLASS_CAS = 3;

  localparam int OUT_APPLIED = 0;
  localparam int OUT_MISMATCH = 1;
  localparam int OUT_POISON = 2;
  localparam int OUT_RETRY = 3;
  localparam int OUT_INTAKE = 4;

  localparam int FIRST_SLICE_0 = 0;
  localparam int FIRST_SLICE_1 = 1;
  localparam int SAME_CYCLE = 2;

  localparam int SINGLE_AHEAD = 0;
  localparam int SINGLE_BEHIND_PARKED = 1;

  // A request from its intake in a slice to its TR_OP record there
  typedef struct {
    line_t                 line;
    logic [EXTENT_W-1:0]   extent;
    bit                    half;  // admitted pair half
    bit                    single;  // pair clear
    logic [PAIR_IDX_W-1:0] entry;
    lam_op_e               op;
  } flight_t;

  // One use of a pair entry, from the first vote or record to the second
  // TR_OP record
  typedef struct {
    bit [NUM_SLICES-1:0] voted;
    int                  first_slice;
    longint              first_cycle;
    bit                  compare_no;  // a no vote of class compare
    bit                  other_no;    // a no vote of class other
    bit [NUM_SLICES-1:0] recorded;
    bit                  applied;
    bit                  intake_error;
    bit                  retry;
    lam_op_e             op;
  } entry_t;

  longint cycle;
  flight_t flight[NUM_SLICES][int];
  int line_order[NUM_SLICES][line_t][$];  // keys in intake order
  entry_t entries[PAIR_ENTRIES];
  bit parked[NUM_SLICES][PAIR_ENTRIES];
  line_t parked_line[NUM_SLICES][PAIR_ENTRIES];
  bit [NUM_SLICES-1:0] extent_met;

  function automatic int key_of(logic [HOST_W-1:0] host, logic [TAG_W-1:0] tag);
    return int'(host) * 256 + int'(tag);
  endfunction

  function automatic int class_of(lam_op_e op);
    if (op == OP_READ) return CLASS_READ;
    if (op == OP_WRITE) return CLASS_WRITE;
    if (op == OP_CAS) return CLASS_CAS;
    if (is_fetching(op)) return CLASS_FETCH;
    return CLASS_NONE;
  endfunction

  function automatic bit intake_status(lam_status_e status);
    return status inside {ST_DECODE_ERR, ST_ACCESS_ERR, ST_REQUEST_ERR};
  endfunction

  // PAIR CLASS BY OUTCOME
  // Only the combinations that the specification allows are bins.
  covergroup pair_outcome_cg with function sample(int class_value, int outcome_value);
    class_x_outcome: coverpoint {3'(class_value), 3'(outcome_value)} {
      bins read_applied = {{3'(CLASS_READ), 3'(OUT_APPLIED)}};
      bins read_intake_error = {{3'(CLASS_READ), 3'(OUT_INTAKE)}};
      bins write_applied = {{3'(CLASS_WRITE), 3'(OUT_APPLIED)}};
      bins write_poison = {{3'(CLASS_WRITE), 3'(OUT_POISON)}};
      bins write_retry = {{3'(CLASS_WRITE), 3'(OUT_RETRY)}};
      bins write_intake_error = {{3'(CLASS_WRITE), 3'(OUT_INTAKE)}};
      bins fetching_applied = {{3'(CLASS_FETCH), 3'(OUT_APPLIED)}};
      bins fetching_poison = {{3'(CLASS_FETCH), 3'(OUT_POISON)}};
      bins fetching_retry = {{3'(CLASS_FETCH), 3'(OUT_RETRY)}};
      bins fetching_intake_error = {{3'(CLASS_FETCH), 3'(OUT_INTAKE)}};
      bins cas_applied = {{3'(CLASS_CAS), 3'(OUT_APPLIED)}};
      bins cas_mismatch = {{3'(CLASS_CAS), 3'(OUT_MISMATCH)}};
      bins cas_poison = {{3'(CLASS_CAS), 3'(OUT_POISON)}};
      bins cas_retry = {{3'(CLASS_CAS), 3'(OUT_RETRY)}};
      bins cas_intake_error = {{3'(CLASS_CAS), 3'(OUT_INTAKE)}};
    }
  endgroup

  // ORDER OF THE TWO VOTES
  covergroup vote_order_cg with function sample(int order_value);
    order: coverpoint order_value {
      bins slice_0_first = {FIRST_SLICE_0};
      bins slice_1_first = {FIRST_SLICE_1};
      bins same_cycle = {SAME_CYCLE};
    }
  endgroup

  // A PAIR MEETS A SINGLE REQUEST ON ONE OF ITS LINES
  covergroup pair_meet_cg with function sample(int meet_value);
    meet: coverpoint meet_value {
      bins single_ahead = {SINGLE_AHEAD};
      bins single_behind_parked = {SINGLE_BEHIND_PARKED};
    }
  endgroup

  // BI WAIT AND EXTENT UPDATE BY HALF
  covergroup pair_bi_wait_cg with function sample(int half_value);
    half: coverpoint half_value {
      bins half_0 = {0};
      bins half_1 = {1};
    }
  endgroup

  covergroup pair_extent_cg with function sample(int half_value);
    half: coverpoint half_value {
      bins half_0 = {0};
      bins half_1 = {1};
    }
  endgroup

  // A build without LAM_PAIR admits no pair, so its groups are not built
  // and add no bins.
  pair_outcome_cg pair_outcome_cov;
  vote_order_cg vote_order_cov;
  pair_meet_cg pair_meet_cov;
  pair_bi_wait_cg pair_bi_wait_cov;
  pair_extent_cg pair_extent_cov;

  initial begin
    if (LAM_PAIR) begin
      pair_outcome_cov = new;
      vote_order_cov = new;
      pair_meet_cov = new;
      pair_bi_wait_cov = new;
      pair_extent_cov = new;
    end
  end

  // INTAKE
  function automatic void take_in(int slice, lam_slice_req_t request);
    int key = key_of(request.host, request.req.tag);
    line_t line = line_t'(request.req.addr[POOL_ADDR_W-1:LINE_OFFSET_W]);
    flight_t entry;
    bit half = request.req.pair && !request.pair_err;
    bit single = !request.req.pair;

    // A message that failed the port's pair checks is an intake error.
    if (request.req.pair && request.pair_err && class_of(request.req.op) != CLASS_NONE) begin
      pair_outcome_cov.sample(class_of(request.req.op), OUT_INTAKE);
    end
    if (request.req.op == OP_FLUSH) return;

    if (half && line_order[slice].exists(line)) begin
      foreach (line_order[slice][line][i]) begin
        if (flight[slice][line_order[slice][line][i]].single) begin
          pair_meet_cov.sample(SINGLE_AHEAD);
          break;
        end
      end
    end
    if (single) begin
      for (int index = 0; index < PAIR_ENTRIES; index++) begin
        if (parked[slice][index] && parked_line[slice][index] == line) begin
          pair_meet_cov.sample(SINGLE_BEHIND_PARKED);
          break;
        end
      end
    end

    entry.line = line;
    entry.extent = request.req.addr[EXTENT_LSB+:EXTENT_W];
    entry.half = half;
    entry.single = single;
    entry.entry = request.pair_entry;
    entry.op = request.req.op;
    if (flight[slice].exists(key)) drop(slice, key);
    flight[slice][key] = entry;
    line_order[slice][line].push_back(key);
    if (half) parked_line[slice][request.pair_entry] = line;
  endfunction

  function automatic void drop(int slice, int key);
    line_t line = flight[slice][key].line;
    foreach (line_order[slice][line][i]) begin
      if (line_order[slice][line][i] == key) begin
        line_order[slice][line].delete(i);
        break;
      end
    end
    if (line_order[slice][line].size() == 0) line_order[slice].delete(line);
    flight[slice].delete(key);
  endfunction

  // VOTES AND DECISIONS
  function automatic void clear_entry(int index);
    entries[index].voted = '0;
    entries[index].first_slice = 0;
    entries[index].first_cycle = 0;
    entries[index].compare_no = 1'b0;
    entries[index].other_no = 1'b0;
    entries[index].recorded = '0;
    entries[index].applied = 1'b0;
    entries[index].intake_error = 1'b0;
    entries[index].retry = 1'b0;
    entries[index].op = OP_READ;
  endfunction

  function automatic void take_vote(int slice, lam_pair_vote_t vote);
    int index = int'(vote.entry);
    int other = 1 - slice;
    if (vote.vote == PV_WITHDRAW) return;
    if (vote.vote == PV_YES) parked[slice][index] = 1'b1;
    if (vote.vote == PV_NO && vote.cls == PV_COMPARE) entries[index].compare_no = 1'b1;
    if (vote.vote == PV_NO && vote.cls == PV_OTHER) entries[index].other_no = 1'b1;
    if (entries[index].voted[other]) begin
      if (entries[index].first_cycle == cycle) vote_order_cov.sample(SAME_CYCLE);
      else vote_order_cov.sample(entries[index].first_slice == 0 ? FIRST_SLICE_0 : FIRST_SLICE_1);
    end else if (!entries[index].voted[slice]) begin
      entries[index].first_slice = slice;
      entries[index].first_cycle = cycle;
    end
    entries[index].voted[slice] = 1'b1;
  endfunction

  // TRACE
  // The outcome of a pair is taken from its two TR_OP records and its votes.
  // Where two apply, an intake error counts ahead of a retry, a retry ahead
  // of poison and poison ahead of a compare mismatch.
  function automatic void take_record(int slice, lam_trace_t record);
    int key = key_of(record.host, record.tag);
    int index = int'(record.pair_entry);
    int outcome;
    if (record.kind != TR_OP) return;
    if (flight[slice].exists(key)) drop(slice, key);
    if (!record.pair) return;

    parked[slice][index] = 1'b0;
    entries[index].recorded[slice] = 1'b1;
    entries[index].op = record.op;
    entries[index].applied |= record.applied;
    entries[index].intake_error |= intake_status(record.status);
    entries[index].retry |= (record.status == ST_RETRY);
    if (entries[index].recorded != '1) return;

    if (entries[index].applied) outcome = OUT_APPLIED;
    else if (entries[index].intake_error) outcome = OUT_INTAKE;
    else if (entries[index].retry) outcome = OUT_RETRY;
    else if (entries[index].other_no) outcome = OUT_POISON;
    else if (entries[index].compare_no) outcome = OUT_MISMATCH;
    else outcome = -1;
    if (class_of(entries[index].op) != CLASS_NONE && outcome >= 0) begin
      pair_outcome_cov.sample(class_of(entries[index].op), outcome);
    end
    clear_entry(index);
  endfunction

  // BI WAIT
  // The BI of a change is sent by the earliest change in flight on its line
  // in the slice's intake order.
  function automatic void take_bi(int slice, lam_bi_t bi);
    line_t line = bi.line;
    if (bi.id.recall || !line_order[slice].exists(line)) return;
    foreach (line_order[slice][line][i]) begin
      flight_t entry = flight[slice][line_order[slice][line][i]];
      if (!changes_line(entry.op)) continue;
      if (entry.half) pair_bi_wait_cov.sample(slice);
      break;
    end
  endfunction

  // EXTENT UPDATE
  // A half in flight while an update of its extent waits is among the
  // requests that the update waits for.
  function automatic void watch_extent();
    if (!(csr_xtbl_valid && csr_xtbl_write)) return;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      foreach (flight[slice][key]) begin
        if (flight[slice][key].half && flight[slice][key].extent == csr_xtbl_extent) extent_met[slice] = 1'b1;
      end
    end
    if (xtbl_csr_done) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (extent_met[slice]) pair_extent_cov.sample(slice);
      end
      extent_met = '0;
    end
  endfunction

  // SAMPLING
  always @(posedge clk) begin
    if (!rst_n) begin
      extent_met = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        flight[slice].delete();
        line_order[slice].delete();
        for (int index = 0; index < PAIR_ENTRIES; index++) parked[slice][index] = 1'b0;
      end
      for (int index = 0; index < PAIR_ENTRIES; index++) clear_entry(index);
    end else if (LAM_PAIR) begin
      cycle++;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_csr_trace_valid[slice]) take_record(slice, slice_csr_trace[slice]);
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice_pair_vote_valid[slice]) take_vote(slice, slice_pair_vote[slice]);
        if (pair_slice_dec_valid[slice]) parked[slice][pair_slice_dec[slice].entry] = 1'b0;
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int host = 0; host < NUM_HOSTS; host++) begin
          if (slice_hport_bi_valid[slice][host] && hport_slice_bi_ready[slice][host]) begin
            take_bi(slice, slice_hport_bi[slice][host]);
          end
        end
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (sarb_slice_valid[slice] && slice_sarb_ready[slice]) take_in(slice, sarb_slice_req[slice]);
      end
      watch_extent();
    end
  end

endmodule

bind lam_top lam_cov_pair #(
    .LAM_PAIR(LAM_PAIR)
) pair_cov (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sarb_slice_valid     (sarb_slice_valid),
    .sarb_slice_req       (sarb_slice_req),
    .slice_sarb_ready     (slice_sarb_ready),
    .slice_pair_vote_valid(slice_pair_vote_valid),
    .slice_pair_vote      (slice_pair_vote),
    .pair_slice_dec_valid (pair_slice_dec_valid),
    .pair_slice_dec       (pair_slice_dec),
    .slice_csr_trace_valid(slice_csr_trace_valid),
    .slice_csr_trace      (slice_csr_trace),
    .slice_hport_bi_valid (slice_hport_bi_valid),
    .slice_hport_bi       (slice_hport_bi),
    .hport_slice_bi_ready (hport_slice_bi_ready),
    .csr_xtbl_valid       (csr_xtbl_valid),
    .csr_xtbl_write       (csr_xtbl_write),
    .csr_xtbl_extent      (csr_xtbl_extent),
    .xtbl_csr_done        (xtbl_csr_done)
);

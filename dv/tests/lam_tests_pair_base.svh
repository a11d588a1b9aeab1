// TWO-LINE OPERATIONS

typedef struct {
  lam_host_req_t half[NUM_SLICES];  // half[0] has PA[6] = 0 and is sent first
} lam_pair_req_t;

class lam_pair_probe;
  int unsigned host;
  lam_probe half[NUM_SLICES];

  function bit done();
    return half[0].responded && half[1].responded;
  endfunction
endclass

// Ways for the message after a first half to spoil the pair
typedef enum {
  PAIR_TAG,                // another tag
  PAIR_OP,                 // another opcode
  PAIR_ETYPE,              // another element type
  PAIR_ADDR,               // another PA[51:7]
  PAIR_NOT_PAIR,           // pair clear
  PAIR_LOW,                // PA[6] = 0
  PAIR_NO_FORM,            // both halves of an element type with no two-line form
  PAIR_MISALIGNED_FIRST,
  PAIR_MISALIGNED_SECOND,
  PAIR_POISON_FIRST,
  PAIR_POISON_SECOND
} lam_pair_fault_e;

class lam_pair_test extends lam_spec_test;
  bit pair_build;  // BUILD[5]

  // The build's option comes from BUILD, and the scoreboard takes it from
  // here, before the first pair is sent.
  task automatic begin_pair();
    logic [APB_DATA_W-1:0] build;
    begin_spec();
    read_reg(REG_BUILD, build);
    pair_build = build[5];
    env.sb.pair = pair_build;
    check(build[3] == env.sb.cas128, $sformatf("BUILD[3] reads %b, the build has LAM_CAS128 %b", build[3],
                                               env.sb.cas128));
  endtask

  // BUILDING PAIRS
  function line_t half_line(line_t line, int unsigned half);
    line[0] = 1'(half);
    return line;
  endfunction

  // Both halves of op on the block of line. A fetching half's operand sits
  // at its element like a single request's, and the CAS swap value 32 bytes
  // away. READ and WRITE halves get random data and masks.
  function lam_pair_req_t pair_req(lam_op_e op, lam_etype_e etype, line_t line, int unsigned element0 = 0,
                                   int unsigned element1 = 0, logic [127:0] operand0 = 1, logic [127:0] operand1 = 1,
                                   logic [127:0] swap0 = '0, logic [127:0] swap1 = '0);
    lam_pair_req_t pair;
    int unsigned element[NUM_SLICES] = '{element0, element1};
    logic [127:0] operand[NUM_SLICES] = '{operand0, operand1};
    logic [127:0] swap[NUM_SLICES] = '{swap0, swap1};
    for (int h = 0; h < NUM_SLICES; h++) begin
      line_t own = half_line(line, h);
      if (is_fetching(op)) pair.half[h] = atomic_req(op, etype, own, element[h], operand[h], swap[h]);
      else if (op == OP_WRITE) pair.half[h] = request(op, etype, addr_of(own), random_mask(), random_data());
      else pair.half[h] = request(op, etype, addr_of(own), random_mask(), random_data());
      pair.half[h].pair = 1'b1;
    end
    return pair;
  endfunction

  function lam_pair_req_t pair_read(line_t line);
    return pair_req(OP_READ, ET_U64, line);
  endfunction

  function lam_pair_req_t pair_write(line_t line, logic [DATA_W-1:0] data0, logic [DATA_W-1:0] data1,
                                     logic [MASK_W-1:0] mask0 = '1, logic [MASK_W-1:0] mask1 = '1,
                                     bit poison0 = 1'b0, bit poison1 = 1'b0);
    lam_pair_req_t pair = pair_req(OP_WRITE, ET_U64, line);
    pair.half[0].data = data0;
    pair.half[1].data = data1;
    pair.half[0].mask = mask0;
    pair.half[1].mask = mask1;
    pair.half[0].poison = poison0;
    pair.half[1].poison = poison1;
    return pair;
  endfunction

  function lam_pair_req_t pair_cas(lam_etype_e etype, line_t line, int unsigned element0, int unsigned element1,
                                   logic [127:0] compare0, logic [127:0] compare1, logic [127:0] swap0,
                                   logic [127:0] swap1);
    return pair_req(OP_CAS, etype, line, element0, element1, compare0, compare1, swap0, swap1);
  endfunction

  // The pair with one port check broken. PAIR_TAG is made when the pair is
  // sent (see issue_broken).
  function lam_pair_req_t pair_fault(lam_pair_req_t pair, lam_pair_fault_e fault);
    int unsigned size = 1 << etype_log2_bytes(pair.half[0].etype);
    case (fault)
      PAIR_OP: pair.half[1].op = pair.half[1].op == OP_READ ? OP_WRITE : OP_READ;
      PAIR_ETYPE: pair.half[1].etype = pair.half[1].etype == ET_U64 ? ET_S64 : ET_U64;
      PAIR_ADDR: pair.half[1].addr[7 + $urandom_range(POOL_ADDR_W - 8)] ^= 1'b1;
      PAIR_NOT_PAIR: pair.half[1].pair = 1'b0;
      PAIR_LOW: pair.half[1].addr[SLICE_BIT] = 1'b0;
      PAIR_NO_FORM: begin
        for (int h = 0; h < NUM_SLICES; h++) begin
          if (pair.half[h].op inside {OP_READ, OP_WRITE}) pair.half[h].op = OP_READ_S;
          else pair.half[h].etype = ET_S16;
        end
      end
      PAIR_MISALIGNED_FIRST: pair.half[0].addr[2:0] = pair.half[0].addr[2:0] + 3'(size > 1 ? 1 : 0);
      PAIR_MISALIGNED_SECOND: pair.half[1].addr[2:0] = pair.half[1].addr[2:0] + 3'(size > 1 ? 1 : 0);
      PAIR_POISON_FIRST: pair.half[0].poison = 1'b1;
      PAIR_POISON_SECOND: pair.half[1].poison = 1'b1;
      default: ;
    endcase
    return pair;
  endfunction

  // SENDING
  // The halves follow each other at the port, the second after between idle
  // cycles, with one tag from the host's counter.
  function lam_pair_probe issue_pair(int unsigned host, lam_pair_req_t pair, int unsigned gap = 0,
                                     int unsigned between = 0, bit new_tag = 1'b0);
    lam_pair_probe probe = new();
    probe.host = host;
    for (int h = 0; h < NUM_SLICES; h++) begin
      probe.half[h] = new();
      probe.half[h].host = host;
      probe.half[h].req = pair.half[h];
      monitor.waiting[host].push_back(probe.half[h]);
      if (pair.half[h].op != OP_FLUSH) used.push_back(line_of(pair.half[h].addr));
    end
    env.hosts[host].push_pair(pair.half[0], pair.half[1], gap, between, 1'b1, new_tag);
    return probe;
  endfunction

  // The same with the tags given in the halves
  function lam_pair_probe issue_pair_tagged(int unsigned host, lam_pair_req_t pair, int unsigned gap = 0,
                                            int unsigned between = 0);
    lam_pair_probe probe = new();
    probe.host = host;
    for (int h = 0; h < NUM_SLICES; h++) begin
      probe.half[h] = new();
      probe.half[h].host = host;
      probe.half[h].req = pair.half[h];
      monitor.waiting[host].push_back(probe.half[h]);
      if (pair.half[h].op != OP_FLUSH) used.push_back(line_of(pair.half[h].addr));
    end
    env.hosts[host].push_pair(pair.half[0], pair.half[1], gap, between, 1'b0);
    return probe;
  endfunction

  function lam_pair_probe issue_broken(int unsigned host, lam_pair_req_t pair, lam_pair_fault_e fault,
                                       int unsigned gap = 0, int unsigned between = 0);
    return issue_pair(host, pair_fault(pair, fault), gap, between, fault == PAIR_TAG);
  endfunction

  // A first half and any message after it
  function lam_pair_probe issue_first_then(int unsigned host, lam_host_req_t first, lam_host_req_t next,
                                           int unsigned gap = 0, int unsigned between = 0);
    lam_pair_req_t pair;
    pair.half[0] = first;
    pair.half[1] = next;
    return issue_pair(host, pair, gap, between, 1'b1);
  endfunction

  // WAITING AND CHECKS
  task automatic wait_pair(lam_pair_probe probe, int unsigned limit = 5000);
    for (int h = 0; h < NUM_SLICES; h++) wait_done(probe.half[h], limit);
  endtask

  // Status and the pair fields of one response
  function void expect_half(lam_probe probe, lam_status_e status, int applied = -1, string what = "");
    string name = $sformatf("host %0d %s.%s addr 0x%0h%s", probe.host, probe.req.op.name(), probe.req.etype.name(),
                            probe.req.addr, what == "" ? "" : {" (", what, ")"});
    if (!probe.responded) begin
      check(1'b0, {name, ": no response"});
      return;
    end
    check(probe.rsp.status == status,
          $sformatf("%s: status %s, expected %s", name, probe.rsp.status.name(), status.name()));
    check(probe.rsp.pair == probe.req.pair, $sformatf("%s: response pair %b, request pair %b", name, probe.rsp.pair,
                                                      probe.req.pair));
    check(probe.rsp.half == (probe.req.pair && probe.req.addr[SLICE_BIT]),
          $sformatf("%s: response half %b", name, probe.rsp.half));
    if (applied >= 0)
      check(probe.rsp.applied == 1'(applied), $sformatf("%s: applied %b, expected %0d", name, probe.rsp.applied,
                                                        applied));
  endfunction

  function void expect_pair(lam_pair_probe probe, lam_status_e status0, lam_status_e status1, int applied = -1,
                            string what = "");
    expect_half(probe.half[0], status0, applied, what);
    expect_half(probe.half[1], status1, applied, what);
  endfunction
endclass

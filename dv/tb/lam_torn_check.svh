// Torn blocks. Every WRITE pair to a watched block writes one version
// number in data[63:0] of both lines, and only WRITE pairs change the
// block. The applied WRITE pairs are numbered in the order of their TR_OP
// records, which must be the same in both slices. A READ pair must see one
// version in both lines, and a READ of either line, or a READ pair, must
// see a version no older than that of any READ or WRITE pair of the block
// answered before it was accepted. A value that no WRITE pair wrote counts
// as older than all of them.
class lam_torn_check;
  typedef struct {
    longint unsigned cycle;  // response transferred, the later one for a pair
    int              position;
  } lam_torn_done_t;

  lam_scoreboard sb;
  bit watched[line_t];  // by the block's first line
  logic [63:0] versions[line_t][NUM_SLICES][$];
  lam_torn_done_t done[line_t][$];
  longint unsigned reads_checked;
  longint unsigned read_pairs_checked;
  longint unsigned writes_seen;

  function new(lam_scoreboard sb);
    this.sb = sb;
  endfunction

  function line_t block_of(line_t line);
    line[0] = 1'b0;
    return line;
  endfunction

  function void watch(line_t line);
    watched[block_of(line)] = 1'b1;
  endfunction

  // TR_OP of a WRITE half, as it comes
  function void write_record(int slice, lam_trace_t rec, lam_txn txn);
    line_t block = block_of(rec.line);
    int unsigned count;
    if (!watched.exists(block) || !rec.applied) return;
    if (txn.req.mask[7:0] != 8'hFF || txn.partner.req.data[63:0] != txn.req.data[63:0]) begin
      sb.fail($sformatf("block 0x%0h: WRITE pair of host %0d tag %0d carries no single version in data[63:0]", block,
                        txn.host, txn.req.tag));
      return;
    end
    versions[block][slice].push_back(txn.req.data[63:0]);
    writes_seen++;
    count = versions[block][slice].size();
    if (versions[block][1-slice].size() >= count && versions[block][1-slice][count-1] != txn.req.data[63:0])
      sb.fail($sformatf("block 0x%0h: applied WRITE pair %0d wrote version 0x%0h in slice %0d and 0x%0h in slice %0d",
                        block, count - 1, txn.req.data[63:0], slice, versions[block][1-slice][count-1], 1 - slice));
  endfunction

  function int position(line_t block, int slice, logic [63:0] version);
    foreach (versions[block][slice][i]) begin
      if (versions[block][slice][i] == version) return i;
    end
    return -1;
  endfunction

  function void check_floor(line_t block, longint unsigned accepted, int seen, string what);
    int floor = -1;
    foreach (done[block][i]) begin
      if (done[block][i].cycle < accepted && done[block][i].position > floor) floor = done[block][i].position;
    end
    if (seen < floor)
      sb.fail($sformatf("block 0x%0h: %s accepted at %0d saw version number %0d, but number %0d was answered before",
                        block, what, accepted, seen, floor));
  endfunction

  function void add_done(line_t block, longint unsigned cycle, int position);
    lam_torn_done_t entry;
    entry.cycle = cycle;
    entry.position = position;
    done[block].push_back(entry);
  endfunction

  // After each response transferred
  function void response(lam_txn txn);
    line_t line = line_of(txn.req.addr);
    line_t block = block_of(line);
    int slice = slice_of(line);
    lam_host_rsp_t rsp = txn.actual;
    lam_txn other = txn.partner;
    longint unsigned last;

    if (!watched.exists(block) || txn.port_err) return;
    if (!(txn.req.op inside {OP_READ, OP_WRITE}) || rsp.status != ST_OK) return;
    if (txn.req.op == OP_WRITE) begin
      if (other == null) begin
        sb.fail($sformatf("block 0x%0h: single WRITE of host %0d tag %0d to a watched block", block, txn.host,
                          txn.req.tag));
        return;
      end
      txn.torn_done = 1'b1;
      if (!other.torn_done || !rsp.applied) return;
      last = txn.response_cycle > other.response_cycle ? txn.response_cycle : other.response_cycle;
      add_done(block, last, position(block, slice, txn.req.data[63:0]));
      return;
    end

    if (rsp.poison) return;
    txn.torn_done = 1'b1;
    txn.torn_version = rsp.data[63:0];
    if (other == null) begin
      reads_checked++;
      check_floor(block, txn.accept_cycle, position(block, slice, rsp.data[63:0]),
                  $sformatf("READ of line 0x%0h by host %0d tag %0d", line, txn.host, txn.req.tag));
      add_done(block, txn.response_cycle, position(block, slice, rsp.data[63:0]));
      return;
    end
    if (!other.torn_done) return;
    read_pairs_checked++;
    if (other.torn_version != txn.torn_version) begin
      sb.fail($sformatf("block 0x%0h: READ pair of host %0d tag %0d saw version 0x%0h in line 0x%0h and 0x%0h in line 0x%0h",
                        block, txn.host, txn.req.tag, txn.torn_version, line, other.torn_version,
                        line_of(other.req.addr)));
      return;
    end
    last = txn.response_cycle > other.response_cycle ? txn.response_cycle : other.response_cycle;
    check_floor(block, txn.accept_cycle < other.accept_cycle ? txn.accept_cycle : other.accept_cycle,
                position(block, slice, txn.torn_version),
                $sformatf("READ pair of host %0d tag %0d", txn.host, txn.req.tag));
    add_done(block, last, position(block, slice, txn.torn_version));
  endfunction

  function void reset();
    versions.delete();
    done.delete();
  endfunction
endclass

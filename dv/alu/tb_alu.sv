// Unit testbench of lam_alu: random integer ops and table-driven FP vectors.
module tb_alu;
  import lam_pkg::*;
  import lam_alu_ref_pkg::*;

  localparam bit LAM_COMBINE = lam_cfg_pkg::LAM_COMBINE;
  localparam bit LAM_HALF = lam_cfg_pkg::LAM_HALF;
  localparam bit LAM_CAS128 = lam_cfg_pkg::LAM_CAS128;
  localparam int unsigned FIRST_STAGE = 3;
  localparam int unsigned LAST_STAGE = 6;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef struct {
    logic              valid;
    logic              single_stage;
    string             group;
    lam_alu_ctl_t      ctl;
    lam_cline_t        line;
    logic [DATA_W-1:0] data;
    alu_result_t       expected;
  } alu_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic pipe_alu_valid_d3;
  lam_alu_ctl_t pipe_alu_ctl_d3;
  lam_cline_t pipe_alu_line_d3;
  logic [DATA_W-1:0] pipe_alu_data_d3;
  lam_cline_t alu_pipe_line_d3;
  lam_cline_t alu_pipe_line_d4;
  lam_cline_t alu_pipe_line_d5;
  logic alu_pipe_valid_d6;
  lam_cline_t alu_pipe_line_d6;
  logic [DATA_W-1:0] alu_pipe_ret_d6;
  logic alu_pipe_match_d6;
  lam_fflags_t alu_pipe_flags_d6;

  alu_item_t pending[$];
  alu_item_t stage[FIRST_STAGE:LAST_STAGE];
  int unsigned checked[string];
  int unsigned errors = 0;
  int unsigned cycles = 0;
  int unsigned bubble_percent = 10;

  always #5 clk = !clk;

  lam_alu #(
      .LAM_COMBINE(LAM_COMBINE),
      .LAM_HALF(LAM_HALF),
      .LAM_CAS128(LAM_CAS128)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_alu_valid_d3(pipe_alu_valid_d3),
      .pipe_alu_ctl_d3(pipe_alu_ctl_d3),
      .pipe_alu_line_d3(pipe_alu_line_d3),
      .pipe_alu_data_d3(pipe_alu_data_d3),
      .alu_pipe_line_d3(alu_pipe_line_d3),
      .alu_pipe_line_d4(alu_pipe_line_d4),
      .alu_pipe_line_d5(alu_pipe_line_d5),
      .alu_pipe_valid_d6(alu_pipe_valid_d6),
      .alu_pipe_line_d6(alu_pipe_line_d6),
      .alu_pipe_ret_d6(alu_pipe_ret_d6),
      .alu_pipe_match_d6(alu_pipe_match_d6),
      .alu_pipe_flags_d6(alu_pipe_flags_d6)
  );

  // DRIVER
  // Items leave the queue one a cycle, with random bubbles, and their
  // expected results move along with them.
  always @(posedge clk) begin
    for (int s = LAST_STAGE; s > FIRST_STAGE; s--) begin
      stage[s] = stage[s-1];
      stage[s].valid &= rst_n;
    end
    stage[FIRST_STAGE].valid = 1'b0;
    if (rst_n && pending.size() > 0 && ($urandom_range(99) >= bubble_percent)) begin
      stage[FIRST_STAGE] = pending.pop_front();
      stage[FIRST_STAGE].valid = 1'b1;
    end
    pipe_alu_valid_d3 <= stage[FIRST_STAGE].valid;
    pipe_alu_ctl_d3   <= stage[FIRST_STAGE].ctl;
    pipe_alu_line_d3  <= stage[FIRST_STAGE].line;
    pipe_alu_data_d3  <= stage[FIRST_STAGE].data;
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // CHECKER
  task automatic report(input string what, input alu_item_t item, input logic [1023:0] seen,
                        input logic [1023:0] expected);
    errors++;
    if (errors <= 20) begin
      $error("%s %s: seen %h expected %h (mask %h)", item.group, what, seen, expected,
             item.ctl.mask);
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (stage[3].valid && stage[3].single_stage && alu_pipe_line_d3 !== stage[3].expected.line)
      begin
        report("line_d3", stage[3], alu_pipe_line_d3.data, stage[3].expected.line.data);
      end
      if (stage[4].valid && stage[4].single_stage && alu_pipe_line_d4 !== stage[4].expected.line)
      begin
        report("line_d4", stage[4], alu_pipe_line_d4.data, stage[4].expected.line.data);
      end
      if (stage[5].valid && stage[5].single_stage && alu_pipe_line_d5 !== stage[5].expected.line)
      begin
        report("line_d5", stage[5], alu_pipe_line_d5.data, stage[5].expected.line.data);
      end
      if (alu_pipe_valid_d6 !== stage[6].valid) begin
        errors++;
        $error("valid_d6 is %b, expected %b", alu_pipe_valid_d6, stage[6].valid);
      end
      if (stage[6].valid) begin
        if (alu_pipe_line_d6.data !== stage[6].expected.line.data) begin
          report("line_d6", stage[6], alu_pipe_line_d6.data, stage[6].expected.line.data);
        end
        if (alu_pipe_line_d6.touched !== stage[6].expected.line.touched) begin
          report("touched", stage[6], 1024'(alu_pipe_line_d6.touched),
                 1024'(stage[6].expected.line.touched));
        end
        if (alu_pipe_ret_d6 !== stage[6].expected.ret) begin
          report("ret", stage[6], 1024'(alu_pipe_ret_d6), 1024'(stage[6].expected.ret));
        end
        if (alu_pipe_match_d6 !== stage[6].expected.match) begin
          report("match", stage[6], 1024'(alu_pipe_match_d6), 1024'(stage[6].expected.match));
        end
        if (alu_pipe_flags_d6 !== stage[6].expected.flags) begin
          report("flags", stage[6], 1024'(alu_pipe_flags_d6), 1024'(stage[6].expected.flags));
        end
        checked[stage[6].group]++;
      end
    end
  end

  // FP LANE ENABLES
  // A known FP slot must give every lane a known write enable. The merge
  // skips a lane whose enable is X in simulation, but gates may not.
  always @(negedge clk) begin
    if (rst_n && pipe_alu_valid_d3 === 1'b1
        && !$isunknown({pipe_alu_ctl_d3, pipe_alu_line_d3.touched})
        && $isunknown({dut.fp.write_low, dut.fp.write_high})) begin
      errors++;
      if (errors <= 20) begin
        $error("%s: unknown FP lane enable, low %b high %b", stage[3].group, dut.fp.write_low,
               dut.fp.write_high);
      end
    end
  end

  // STIMULUS HELPERS
  function automatic logic [63:0] random64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [DATA_W-1:0] random_line();
    logic [DATA_W-1:0] value;
    for (int k = 0; k < DATA_W / 32; k++) begin
      value[k*32+:32] = $urandom();
    end
    return value;
  endfunction

  // Element values with a bias toward the corners of each kind of compare.
  function automatic logic [63:0] corner_value(input int size, input logic is_fp);
    logic [63:0] ones = width_mask(size);
    logic [63:0] top = 64'd1 << (size * 8 - 1);
    if (is_fp) begin
      logic [63:0] exponent_ones = (size == 8) ? 64'h7FF0_0000_0000_0000 : 64'h7F80_0000;
      logic [63:0] quiet = (size == 8) ? 64'h0008_0000_0000_0000 : 64'h0040_0000;
      unique case ($urandom_range(
          9
      ))
        0: return 64'd0;
        1: return top;
        2: return exponent_ones;
        3: return exponent_ones | top;
        4: return (exponent_ones | quiet | (random64() & (quiet - 1))) & ones;
        5: return (exponent_ones | ((random64() & (quiet - 1)) | 64'd1)) & ones;
        6: return (random64() & (quiet - 1)) | ($urandom_range(1) ? top : 64'd0);
        default: return random64() & ones;
      endcase
    end
    unique case ($urandom_range(
        9
    ))
      0: return 64'd0;
      1: return ones;
      2: return top - 1;
      3: return top;
      4: return 64'($urandom_range(3));
      5: return ones - 64'($urandom_range(3));
      default: return random64() & ones;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] corner_line(input int size, input logic is_fp);
    logic [DATA_W-1:0] value = random_line();
    int step = (size > 8) ? 8 : size;
    for (int offset = 0; offset < MASK_W; offset += step) begin
      if ($urandom_range(1)) begin
        put_element(value, offset, step, 128'(corner_value(step, is_fp)));
      end
    end
    return value;
  endfunction

  function automatic logic [MASK_W-1:0] element_mask(input int offset, input int size);
    return ((MASK_W)'(1) << size) - 1 << offset;
  endfunction

  // Whole elements, each present with one chance in four to all of them.
  function automatic logic [MASK_W-1:0] posted_mask(input int size);
    logic [MASK_W-1:0] mask = '0;
    int percent = 25 * $urandom_range(4);
    for (int offset = 0; offset < MASK_W; offset += size) begin
      if ($urandom_range(99) < percent) begin
        mask |= element_mask(offset, size);
      end
    end
    return mask;
  endfunction

  // Names without the OP_ and ET_ prefixes
  function automatic string op_name(input lam_op_e op);
    string name = op.name();
    return name.substr(3, name.len() - 1);
  endfunction

  function automatic string etype_name(input lam_etype_e etype);
    string name = etype.name();
    return name.substr(3, name.len() - 1);
  endfunction

  // RANDOM INTEGER OPS
  function automatic alu_item_t random_int_item();
    alu_item_t item;
    lam_etype_e etype;
    lam_op_e op;
    int size;
    int offset;
    lam_etype_e fetch_types[$] = '{ET_S32, ET_S64, ET_U32, ET_U64};
    lam_etype_e minmax_types[$] = '{ET_S32, ET_S64, ET_U32, ET_U64, ET_F32, ET_F64};
    lam_etype_e posted_types[$] = '{ET_S8, ET_S16, ET_S32, ET_S64, ET_U8, ET_U16, ET_U32, ET_U64};
    lam_etype_e swap_types[$] = '{ET_S32, ET_S64, ET_U32, ET_U64, ET_F32, ET_F64};
    lam_etype_e cas_types[$] = '{ET_U32, ET_U64, ET_S32, ET_S64};
    lam_op_e ops[$] = '{
        OP_READ,
        OP_WRITE,
        OP_FETCH_ADD,
        OP_SWAP,
        OP_FETCH_MIN,
        OP_FETCH_MAX,
        OP_CAS,
        OP_ADD_P,
        OP_MIN_P,
        OP_MAX_P
    };

    if (LAM_CAS128) begin
      cas_types.push_back(ET_B128);
    end
    op = ops[$urandom_range(ops.size()-1)];
    unique case (op)
      OP_FETCH_ADD: etype = fetch_types[$urandom_range(fetch_types.size()-1)];
      OP_FETCH_MIN, OP_FETCH_MAX: etype = minmax_types[$urandom_range(minmax_types.size()-1)];
      OP_SWAP: etype = swap_types[$urandom_range(swap_types.size()-1)];
      OP_CAS: etype = cas_types[$urandom_range(cas_types.size()-1)];
      OP_ADD_P, OP_MIN_P, OP_MAX_P: etype = posted_types[$urandom_range(posted_types.size()-1)];
      default: etype = lam_etype_e'($urandom_range(ET_B128));
    endcase
    size = element_bytes(etype);

    item.ctl = '0;
    item.ctl.op = op;
    item.ctl.etype = etype;
    item.line.touched = {$urandom()};
    item.line.data = {random_line(), corner_line(size, etype inside {ET_F32, ET_F64})};
    item.data = corner_line(size, etype inside {ET_F32, ET_F64});

    if (is_fetching(op)) begin
      offset = size * $urandom_range(MASK_W / size - 1);
      item.ctl.mask = element_mask(offset, size);
      if ($urandom_range(3) == 0) begin
        put_element(item.data, offset, size, get_element(item.line.data[DATA_W-1:0], offset, size));
      end
    end else if (is_posted(op)) begin
      item.ctl.mask = posted_mask(size);
    end else begin
      item.ctl.mask = {$urandom(), $urandom()};
    end

    item.single_stage = 1'b1;
    item.group = op_name(op);
    if (!(op inside {OP_READ, OP_WRITE})) begin
      item.group = {item.group, ".", etype_name(etype)};
    end
    item.expected = single_stage(item.ctl, item.line, item.data);
    return item;
  endfunction

  task automatic drain();
    while (pending.size() > 0) begin
      @(posedge clk);
    end
    repeat (LAST_STAGE - FIRST_STAGE + 2) @(posedge clk);
  endtask

  `include "tb_alu_fp.svh"

  // RUN
  int unsigned int_items = 20000;

  initial begin
    void'($value$plusargs("int_items=%d", int_items));
    void'($value$plusargs("bubble_percent=%d", bubble_percent));
    void'($value$plusargs("cases=%s", cases_dir));
    stage[3].valid = 1'b0;
    stage[4].valid = 1'b0;
    stage[5].valid = 1'b0;
    stage[6].valid = 1'b0;
    pipe_alu_valid_d3 = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int i = 0; i < int_items; i++) begin
      pending.push_back(random_int_item());
    end

    // Items carry no state between them, so integer and FP items are mixed
    // to exercise every pairing of neighbours in the pipeline.
    run_add_table(ET_F64);
    run_add_table(ET_F32);
    run_minmax_table(ET_F64);
    run_minmax_table(ET_F32);
    if (LAM_HALF) begin
      run_add_table(ET_BF16);
      run_add_table(ET_F16);
    end
    if (LAM_COMBINE) begin
      run_acc_table(ET_F32);
      run_fold_table(ET_F32);
    end
    if (LAM_COMBINE && LAM_HALF) begin
      run_acc_table(ET_BF16);
      run_acc_table(ET_F16);
      run_fold_table(ET_BF16);
      run_fold_table(ET_F16);
    end
    pending.shuffle();
    drain();

    // RESET UNDER TRAFFIC
    // Items in flight are dropped, and the first item after reset issues in
    // the first cycle that reset is released.
    for (int i = 0; i < 200; i++) begin
      pending.push_back(random_int_item());
    end
    repeat (50) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    drain();

    foreach (checked[group]) begin
      $display("alu: %0d vectors of %s", checked[group], group);
    end
    if (errors != 0) begin
      $fatal(1, "alu: %0d mismatches", errors);
    end
    $display("alu: all vectors passed");
    $finish;
  end

endmodule

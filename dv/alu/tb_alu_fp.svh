// FP items of the ALU testbench, built from the generated operand tables.

typedef struct {
  string       op;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] result;
  lam_fflags_t flags;
} fp_vector_t;

string cases_dir = "dv/tests/cases";

// TABLES
task automatic load_table(input string name, output fp_vector_t vectors[$]);
  int fd;
  string line;
  fp_vector_t vector;
  logic [7:0] flags;
  string path = {cases_dir, "/alu_", name, ".txt"};
  vectors = {};
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $fatal(1, "cannot open %s", path);
  end
  while ($fgets(
      line, fd
  ) > 0) begin
    if (line.len() < 2 || line[0] == "#") begin
      continue;
    end
    if ($sscanf(
            line, "%s %h %h %h %h", vector.op, vector.a, vector.b, vector.result, flags
        ) != 5) begin
      $fatal(1, "%s: cannot read line %s", path, line);
    end
    vector.flags = flags[4:0];
    vectors.push_back(vector);
  end
  $fclose(fd);
  if (vectors.size() == 0) begin
    $fatal(1, "%s holds no vectors", path);
  end
endtask

// LAYOUT
// Accumulator slot of element e: 64 bits for F32 data, 32 bits for 16-bit data.
function automatic int slot_bits(input lam_etype_e etype);
  return (etype == ET_F32) ? 64 : 32;
endfunction

function automatic logic [63:0] get_slot(input lam_cline_t line, input lam_etype_e etype,
                                         input int e);
  int bits = slot_bits(etype);
  logic [63:0] value = '0;
  for (int k = 0; k < bits; k++) begin
    value[k] = line.data[e*bits+k];
  end
  return value;
endfunction

function automatic void put_slot(inout lam_cline_t line, input lam_etype_e etype, input int e,
                                 input logic [63:0] value);
  int bits = slot_bits(etype);
  for (int k = 0; k < bits; k++) begin
    line.data[e*bits+k] = value[k];
  end
endfunction

function automatic logic [63:0] random_element(input int size);
  return random64() & width_mask(size);
endfunction

function automatic alu_item_t fp_item(input lam_op_e op, input lam_etype_e etype,
                                      input string group);
  alu_item_t item;
  item.ctl = '0;
  item.ctl.op = op;
  item.ctl.etype = etype;
  item.line.touched = '0;
  item.line.data = {random_line(), random_line()};
  item.data = random_line();
  item.single_stage = 1'b0;
  item.group = group;
  return item;
endfunction

function automatic void expect_unchanged(inout alu_item_t item);
  item.expected.line  = item.line;
  item.expected.ret   = '0;
  item.expected.match = 1'b0;
  item.expected.flags = '0;
endfunction

// FETCHING OPS ON ONE ELEMENT
function automatic alu_item_t fetch_item(input lam_op_e op, input lam_etype_e etype,
                                         input fp_vector_t vector, input string group);
  alu_item_t item = fp_item(op, etype, group);
  int size = element_bytes(etype);
  int offset = size * $urandom_range(MASK_W / size - 1);
  logic [DATA_W-1:0] plain;
  item.single_stage = (op != OP_FETCH_FADD);
  item.ctl.mask = element_mask(offset, size);
  plain = item.line.data[DATA_W-1:0];
  put_element(plain, offset, size, 128'(vector.a));
  item.line.data[DATA_W-1:0] = plain;
  put_element(item.data, offset, size, 128'(vector.b));
  expect_unchanged(item);
  put_element(plain, offset, size, 128'(vector.result));
  item.expected.line.data[DATA_W-1:0] = plain;
  put_element(item.expected.ret, offset, size, 128'(vector.a));
  item.expected.flags = vector.flags;
  return item;
endfunction

// POSTED ADD ROUNDED IN THE STORAGE FORMAT
// Vector i goes to element i, or to a random element when only one is given.
// Elements outside the mask keep their operands and their old value.
function automatic alu_item_t plain_add_item(input lam_etype_e etype, input fp_vector_t vectors[$],
                                             input string group);
  alu_item_t item = fp_item(OP_FADD_P, etype, group);
  int size = element_bytes(etype);
  int count = MASK_W / size;
  logic [DATA_W-1:0] plain = item.line.data[DATA_W-1:0];
  logic [DATA_W-1:0] result;
  int single = $urandom_range(count - 1);
  for (int i = 0; i < vectors.size(); i++) begin
    int e = (vectors.size() == 1) ? single : i;
    put_element(plain, e * size, size, 128'(vectors[i].a));
    put_element(item.data, e * size, size, 128'(vectors[i].b));
  end
  item.line.data[DATA_W-1:0] = plain;
  expect_unchanged(item);
  result = plain;
  for (int i = 0; i < vectors.size(); i++) begin
    int e = (vectors.size() == 1) ? single : i;
    if (vectors.size() == 1 || $urandom_range(3) != 0) begin
      item.ctl.mask |= element_mask(e * size, size);
      put_element(result, e * size, size, 128'(vectors[i].result));
      item.expected.flags |= vectors[i].flags;
    end
  end
  item.expected.line.data[DATA_W-1:0] = result;
  return item;
endfunction

// POSTED ADD INTO THE ACCUMULATOR
// A line entering accumulation holds plain elements. An accumulating line
// holds widened values in touched slots and stored bits in the others.
function automatic alu_item_t acc_add_item(input lam_etype_e etype, input fp_vector_t vectors[$],
                                           input logic entering, input string group);
  alu_item_t item = fp_item(OP_FADD_P, etype, group);
  int size = element_bytes(etype);
  int count = MASK_W / size;
  int single = $urandom_range(count - 1);
  logic [DATA_W-1:0] plain = item.line.data[DATA_W-1:0];
  logic [ACC_ELEMS-1:0] has_vector = '0;
  int vector_of[ACC_ELEMS];

  item.ctl.combine = 1'b1;
  item.ctl.acc = !entering;
  for (int i = 0; i < vectors.size(); i++) begin
    int e = (vectors.size() == 1) ? single : i;
    has_vector[e] = 1'b1;
    vector_of[e]  = i;
    put_element(item.data, e * size, size, 128'(vectors[i].b));
  end

  if (entering) begin
    for (int e = 0; e < count; e++) begin
      if (has_vector[e]) begin
        put_element(plain, e * size, size, 128'(vectors[vector_of[e]].a));
      end
    end
    item.line.data[DATA_W-1:0] = plain;
  end else begin
    item.line.data = '0;
    for (int e = 0; e < count; e++) begin
      logic touched = has_vector[e] ? (vectors[vector_of[e]].op == "next") : $urandom_range(1);
      logic [63:0] value;
      if (has_vector[e]) begin
        value = vectors[vector_of[e]].a;
      end else begin
        value = touched ? random_element(slot_bits(etype) / 8) : random_element(size);
      end
      item.line.touched[e] = touched;
      put_slot(item.line, etype, e, value);
    end
  end

  // Expected accumulator
  expect_unchanged(item);
  if (entering) begin
    item.expected.line.data = '0;
    for (int e = 0; e < count; e++) begin
      put_slot(item.expected.line, etype, e, 64'(get_element(plain, e * size, size)));
    end
  end
  for (int e = 0; e < count; e++) begin
    if (has_vector[e] && (vectors.size() == 1 || $urandom_range(3) != 0)) begin
      item.ctl.mask |= element_mask(e * size, size);
      put_slot(item.expected.line, etype, e, vectors[vector_of[e]].result);
      item.expected.line.touched[e] = 1'b1;
      item.expected.flags |= vectors[vector_of[e]].flags;
    end
  end
  return item;
endfunction

// FOLD
// Touched slots round to the storage format, untouched ones return their
// stored bits, and the line comes back plain.
function automatic alu_item_t fold_item(input lam_etype_e etype, input fp_vector_t vectors[$],
                                        input string group);
  lam_op_e ops[$] = '{OP_READ, OP_WRITE, OP_FETCH_ADD, OP_FADD_P, OP_CAS};
  alu_item_t item = fp_item(ops[$urandom_range(ops.size()-1)], etype, group);
  int size = element_bytes(etype);
  int count = MASK_W / size;
  int single = $urandom_range(count - 1);
  logic [DATA_W-1:0] plain = '0;

  item.ctl.fold  = 1'b1;
  item.ctl.acc   = 1'b1;
  item.ctl.mask  = {$urandom(), $urandom()};
  item.line.data = '0;
  expect_unchanged(item);
  for (int e = 0; e < count; e++) begin
    logic [63:0] raw = random_element(size);
    put_slot(item.line, etype, e, raw);
    put_element(plain, e * size, size, 128'(raw));
  end
  for (int i = 0; i < vectors.size(); i++) begin
    int e = (vectors.size() == 1) ? single : i;
    if (vectors.size() == 1 || $urandom_range(3) != 0) begin
      item.line.touched[e] = 1'b1;
      put_slot(item.line, etype, e, vectors[i].a);
      put_element(plain, e * size, size, 128'(vectors[i].result));
      item.expected.flags |= vectors[i].flags;
    end
  end
  item.expected.line = '{touched: '0, data: CLINE_W'(plain)};
  return item;
endfunction

// TABLE RUNS
function automatic string format_name(input lam_etype_e etype);
  unique case (etype)
    ET_F64:  return "F64";
    ET_F32:  return "F32";
    ET_BF16: return "BF16";
    default: return "F16";
  endcase
endfunction

function automatic string table_prefix(input lam_etype_e etype);
  unique case (etype)
    ET_F64:  return "f64";
    ET_F32:  return "f32";
    ET_BF16: return "bf16";
    default: return "f16";
  endcase
endfunction

task automatic run_add_table(input lam_etype_e etype);
  fp_vector_t vectors[$];
  fp_vector_t chunk[$];
  string name = format_name(etype);
  int count = MASK_W / element_bytes(etype);
  load_table({table_prefix(etype), "_add"}, vectors);
  foreach (vectors[i]) begin
    if (etype inside {ET_F32, ET_F64}) begin
      pending.push_back(fetch_item(OP_FETCH_FADD, etype, vectors[i], {"FETCH_FADD.", name}));
    end
    pending.push_back(plain_add_item(etype, '{vectors[i]}, {"FADD_P.", name, " rounded"}));
  end
  for (int first = 0; first + count <= vectors.size(); first += count) begin
    chunk = vectors[first:first+count-1];
    pending.push_back(plain_add_item(etype, chunk, {"FADD_P.", name, " rounded, full line"}));
  end
endtask

task automatic run_acc_table(input lam_etype_e etype);
  fp_vector_t vectors[$];
  fp_vector_t chunk[$];
  fp_vector_t first_only[$];
  string name = format_name(etype);
  int count = MASK_W / element_bytes(etype);
  load_table({table_prefix(etype), "_acc"}, vectors);
  foreach (vectors[i]) begin
    if (vectors[i].op == "first") begin
      first_only.push_back(vectors[i]);
      pending.push_back(acc_add_item(
                        etype, '{vectors[i]}, 1'b1, {"FADD_P.", name, " entering accumulation"}));
    end
    pending.push_back(
        acc_add_item(etype, '{vectors[i]}, 1'b0, {"FADD_P.", name, " accumulating, ", vectors[i].op}
        ));
  end
  for (int first = 0; first + count <= vectors.size(); first += count) begin
    chunk = vectors[first:first+count-1];
    pending.push_back(acc_add_item(etype, chunk, 1'b0, {"FADD_P.", name, " accumulating, full line"}
                      ));
  end
  for (int first = 0; first + count <= first_only.size(); first += count) begin
    chunk = first_only[first:first+count-1];
    pending.push_back(acc_add_item(
                      etype, chunk, 1'b1, {"FADD_P.", name, " entering accumulation, full line"}));
  end
endtask

task automatic run_fold_table(input lam_etype_e etype);
  fp_vector_t vectors[$];
  fp_vector_t chunk[$];
  string name = format_name(etype);
  int count = MASK_W / element_bytes(etype);
  load_table({table_prefix(etype), "_fold"}, vectors);
  foreach (vectors[i]) begin
    pending.push_back(fold_item(etype, '{vectors[i]}, {"fold.", name}));
  end
  for (int first = 0; first + count <= vectors.size(); first += count) begin
    chunk = vectors[first:first+count-1];
    pending.push_back(fold_item(etype, chunk, {"fold.", name, ", full line"}));
  end
endtask

task automatic run_minmax_table(input lam_etype_e etype);
  fp_vector_t vectors[$];
  string name = format_name(etype);
  load_table({table_prefix(etype), "_minmax"}, vectors);
  foreach (vectors[i]) begin
    lam_op_e op = (vectors[i].op == "min") ? OP_FETCH_MIN : OP_FETCH_MAX;
    pending.push_back(fetch_item(op, etype, vectors[i], {op_name(op), ".", name, " table"}));
  end
endtask

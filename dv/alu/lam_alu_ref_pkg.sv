// Reference results of the single-stage ALU ops, written element by element.
package lam_alu_ref_pkg;
  import lam_pkg::*;

  typedef struct {
    lam_cline_t        line;
    logic [DATA_W-1:0] ret;
    logic              match;
    lam_fflags_t       flags;
  } alu_result_t;

  function automatic int element_bytes(input lam_etype_e etype);
    return 1 << etype_log2_bytes(etype);
  endfunction

  function automatic logic [127:0] get_element(input logic [DATA_W-1:0] line, input int offset,
                                               input int size);
    logic [127:0] value = '0;
    for (int b = 0; b < size; b++) begin
      value[b*8+:8] = line[(offset+b)*8+:8];
    end
    return value;
  endfunction

  function automatic void put_element(inout logic [DATA_W-1:0] line, input int offset,
                                      input int size, input logic [127:0] value);
    for (int b = 0; b < size; b++) begin
      line[(offset+b)*8+:8] = value[b*8+:8];
    end
  endfunction

  function automatic logic [63:0] width_mask(input int size);
    return (size >= 8) ? '1 : ((64'd1 << (size * 8)) - 1);
  endfunction

  // INTEGER ELEMENT OPS
  function automatic logic [63:0] sign_extend(input logic [63:0] value, input int size);
    logic [63:0] result = value & width_mask(size);
    if (size < 8 && value[size*8-1]) begin
      result |= ~width_mask(size);
    end
    return result;
  endfunction

  function automatic logic int_less(input logic [63:0] a, input logic [63:0] b, input int size,
                                    input logic is_signed);
    if (is_signed) begin
      return $signed(sign_extend(a, size)) < $signed(sign_extend(b, size));
    end
    return (a & width_mask(size)) < (b & width_mask(size));
  endfunction

  // FP MINIMUM AND MAXIMUM (IEEE 754-2019)
  function automatic logic fp_is_nan(input logic [63:0] value, input int size);
    if (size == 8) begin
      return value[62:52] == '1 && value[51:0] != 0;
    end
    return value[30:23] == '1 && value[22:0] != 0;
  endfunction

  function automatic logic fp_is_snan(input logic [63:0] value, input int size);
    return fp_is_nan(value, size) && !value[size==8?51 : 22];
  endfunction

  // Total order key: -0 sorts below +0 and negative values reverse.
  function automatic logic [63:0] fp_key(input logic [63:0] value, input int size);
    logic [63:0] bits = value & width_mask(size);
    logic sign = value[size*8-1];
    return sign ? (~bits & width_mask(size)) : (bits | (64'd1 << (size * 8 - 1)));
  endfunction

  function automatic logic [63:0] fp_minmax(input logic [63:0] a, input logic [63:0] b,
                                            input int size, input logic take_max,
                                            output logic invalid);
    logic less;
    invalid = fp_is_snan(a, size) || fp_is_snan(b, size);
    if (fp_is_nan(a, size) || fp_is_nan(b, size)) begin
      return (size == 8) ? 64'h7FF8_0000_0000_0000 : 64'h7FC0_0000;
    end
    less = fp_key(a, size) < fp_key(b, size);
    return (less != take_max) ? a : b;
  endfunction

  // SINGLE-STAGE OPS
  function automatic alu_result_t single_stage(input lam_alu_ctl_t ctl, input lam_cline_t line,
                                               input logic [DATA_W-1:0] data);
    alu_result_t result;
    logic [DATA_W-1:0] old_line = line.data[DATA_W-1:0];
    logic [DATA_W-1:0] new_line = old_line;
    int size = element_bytes(ctl.etype);
    logic is_signed = ctl.etype inside {ET_S8, ET_S16, ET_S32, ET_S64};
    logic is_fp = ctl.etype inside {ET_F32, ET_F64};
    logic take_max = ctl.op inside {OP_FETCH_MAX, OP_MAX_P};

    result.line  = line;
    result.ret   = '0;
    result.match = 1'b0;
    result.flags = '0;

    for (int k = 0; k < MASK_W; k++) begin
      if (is_fetching(ctl.op) && ctl.mask[k]) begin
        result.ret[k*8+:8] = old_line[k*8+:8];
      end
    end

    unique case (ctl.op)
      OP_READ: result.ret = old_line;
      OP_WRITE, OP_SWAP: begin
        for (int k = 0; k < MASK_W; k++) begin
          if (ctl.mask[k]) begin
            new_line[k*8+:8] = data[k*8+:8];
          end
        end
      end
      OP_CAS: begin
        result.match = 1'b1;
        for (int k = 0; k < MASK_W; k++) begin
          if (ctl.mask[k] && old_line[k*8+:8] != data[k*8+:8]) begin
            result.match = 1'b0;
          end
        end
        for (int k = 0; k < MASK_W; k++) begin
          if (ctl.mask[k] && result.match) begin
            new_line[k*8+:8] = data[(k^32)*8+:8];
          end
        end
      end
      OP_FETCH_ADD, OP_ADD_P, OP_FETCH_MIN, OP_FETCH_MAX, OP_MIN_P, OP_MAX_P: begin
        for (int offset = 0; offset < MASK_W; offset += size) begin
          logic [63:0] a = get_element(old_line, offset, size);
          logic [63:0] b = get_element(data, offset, size);
          logic [63:0] value;
          logic invalid = 1'b0;
          if (!ctl.mask[offset]) begin
            continue;
          end
          if (ctl.op inside {OP_FETCH_ADD, OP_ADD_P}) begin
            value = a + b;
          end else if (is_fp) begin
            value = fp_minmax(a, b, size, take_max, invalid);
          end else begin
            value = (int_less(a, b, size, is_signed) != take_max) ? a : b;
          end
          result.flags.nv |= invalid;
          put_element(new_line, offset, size, value);
        end
      end
      default: ;
    endcase

    result.line.data[DATA_W-1:0] = new_line;
    return result;
  endfunction

endpackage

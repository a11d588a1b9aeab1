// Cover points of the issue stage: request class against the line state it meets.
module lam_cov_issue
  import lam_pkg::*;
  import lam_lcache_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          sel_ready,
    input lam_ready_t    ready_head,
    input lam_tag_info_t tag_issue_info,
    input logic          sel_ret,
    input lam_rd_ctx_t   ret_ctx
);

  localparam int STATE_MISS = 0;
  localparam int STATE_CLEAN = 1;
  localparam int STATE_DIRTY = 2;
  localparam int STATE_ACCUMULATING = 3;
  localparam int STATE_OTHER = 4;

  lam_class_e request_class;
  int line_state;

  // The values go in as arguments of sample, because Verilator reads the
  // module variables of a covergroup from one instance of the module only.
  covergroup issue_state_cg with function sample(lam_class_e class_value, int state_value);
    request_class: coverpoint class_value {
      bins read = {CL_READ};
      bins write = {CL_WRITE};
      bins fetch = {CL_FETCH};
      bins posted = {CL_POSTED};
    }
    line_state: coverpoint state_value {
      bins miss = {STATE_MISS};
      bins clean = {STATE_CLEAN};
      bins dirty = {STATE_DIRTY};
      bins accumulating = {STATE_ACCUMULATING};
    }
    class_x_state: cross request_class, line_state;
  endgroup

  issue_state_cg issue_state_cov = new;

  // SAMPLING
  // An owner's first slot is sampled, including one that only starts the
  // fold of its line. A miss is sampled when its data returns from memory,
  // and a WRITE miss when it issues.
  always @(posedge clk) begin
    if (rst_n && sel_ret) begin
      request_class = ret_ctx.req_kind.cls;
      line_state = STATE_MISS;
      issue_state_cov.sample(request_class, line_state);
    end else if (rst_n && sel_ready && !ready_head.poison_wb) begin
      request_class = ready_head.owner.kind.cls;
      if (!ready_head.owner.cached) begin
        line_state = STATE_MISS;
      end else begin
        unique case (tag_issue_info.state)
          CS_CLEAN: line_state = STATE_CLEAN;
          CS_DIRTY: line_state = STATE_DIRTY;
          CS_ACCUM: line_state = STATE_ACCUMULATING;
          default: line_state = STATE_OTHER;
        endcase
      end
      issue_state_cov.sample(request_class, line_state);
    end
  end

endmodule

bind lam_lcache_issue lam_cov_issue issue_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .sel_ready     (sel_ready),
    .ready_head    (ready_head),
    .tag_issue_info(tag_issue_info),
    .sel_ret       (sel_ret),
    .ret_ctx       (ret_ctx)
);

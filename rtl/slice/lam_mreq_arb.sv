// Two-level round-robin pick over the slots of the memory manager.
module lam_mreq_arb #(
    parameter int unsigned N = 64,
    parameter int unsigned GROUP = 8,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] request,
    input  logic                   grant_enable,
    output logic                   grant_valid,
    output logic [          N-1:0] grant,
    output logic [INDEX_WIDTH-1:0] grant_index
);

  // GROUPS
  // A round-robin pointer per group of GROUP slots and one across the groups.
  // This keeps the pick to two short arbiters instead of one wide carry
  // chain, at the cost of strict rotation over all N slots.
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned MEMBER_WIDTH = $clog2(GROUP);
  localparam int unsigned GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PADDED = GROUPS * GROUP;

  if ((GROUP < 2) || ((GROUP & (GROUP - 1)) != 0) || (GROUP_WIDTH + MEMBER_WIDTH < INDEX_WIDTH))
  begin : gen_size_check
    $error("lam_mreq_arb needs a power-of-two group of at least two");
  end

  logic [PADDED-1:0] padded_request;
  logic [PADDED-1:0] padded_grant;
  logic [GROUPS-1:0] group_request;
  logic [GROUPS-1:0] group_grant;
  logic [GROUP_WIDTH-1:0] group_index;
  logic [GROUPS-1:0][MEMBER_WIDTH-1:0] member_index;
  logic [MEMBER_WIDTH-1:0] member_picked;
  logic [GROUP_WIDTH+MEMBER_WIDTH-1:0] full_index;
  logic unused_padding;

  always_comb begin
    padded_request = '0;
    padded_request[N-1:0] = request;
  end

  // MEMBER PICK
  for (genvar group = 0; group < GROUPS; group++) begin : gen_group
    logic [GROUP-1:0] member_grant;

    lam_rr_arb #(
        .N(GROUP)
    ) member_arb (
        .clk         (clk),
        .rst_n       (rst_n),
        .request     (padded_request[group*GROUP+:GROUP]),
        .grant_enable(grant_enable && group_grant[group]),
        .grant_valid (group_request[group]),
        .grant       (member_grant),
        .grant_index (member_index[group])
    );

    assign padded_grant[group*GROUP+:GROUP] = group_grant[group] ? member_grant : '0;
  end

  // GROUP PICK
  lam_rr_arb #(
      .N(GROUPS)
  ) group_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .request     (group_request),
      .grant_enable(grant_enable),
      .grant_valid (grant_valid),
      .grant       (group_grant),
      .grant_index (group_index)
  );

  // The member index is taken through the one-hot group grant, because a
  // group count that is no power of two leaves group_index values with no
  // group.
  always_comb begin
    member_picked = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (group_grant[group]) begin
        member_picked |= member_index[group];
      end
    end
  end

  assign grant = padded_grant[N-1:0];
  assign full_index = {group_index, member_picked};
  assign grant_index = full_index[INDEX_WIDTH-1:0];

  // Padding slots never request, so their grants and the index bits above
  // INDEX_WIDTH stay zero.
  assign unused_padding = ^{padded_grant, full_index};

endmodule

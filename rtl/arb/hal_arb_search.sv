module hal_arb_search #(
    parameter int unsigned N = 257,
    parameter int unsigned GroupW = 4,
    localparam int unsigned IndexWidth = $clog2(N),
    localparam int unsigned Group = 1 << GroupW,
    localparam int unsigned Groups = (N + Group - 1) / Group,
    localparam int unsigned GroupIndexW = IndexWidth - GroupW
) (
    input  logic [         N-1:0] request_i,
    input  logic [IndexWidth-1:0] start_i,
    output logic [         N-1:0] grant_o,
    output logic                  grant_valid_o
);

  `include "hal_assert.svh"

  typedef logic [Group-1:0] member_t;
  typedef logic [Groups-1:0] group_t;

  // The search runs in two levels, inside each group of slots and then over the groups, so that
  // synthesis cannot turn one wide priority search into a long chain.
  function automatic member_t first_member(member_t value);
    member_t seen;
    member_t first;
    seen = '0;
    for (int unsigned j = 0; j < Group; j++) begin
      first[j] = value[j] && !(|seen);
      seen[j]  = value[j];
    end
    return first;
  endfunction

  function automatic group_t first_group(group_t value);
    group_t seen;
    group_t first;
    seen = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      first[g] = value[g] && !(|seen);
      seen[g]  = value[g];
    end
    return first;
  endfunction

  logic [Groups*Group-1:0] request;
  logic [GroupIndexW-1:0] start_group;
  logic [GroupW-1:0] start_member;
  member_t from_start;

  assign request = (Groups * Group)'(request_i);
  assign start_group = start_i[IndexWidth-1:GroupW];
  assign start_member = start_i[GroupW-1:0];

  always_comb begin
    for (int unsigned j = 0; j < Group; j++) begin
      from_start[j] = GroupW'(j) >= start_member;
    end
  end

  // inside each group
  member_t [Groups-1:0] member_after;
  member_t [Groups-1:0] member_any;
  group_t group_after;
  group_t group_any;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      member_t members;
      member_t after;
      members = request[g*Group+:Group];
      if (GroupIndexW'(g) > start_group) begin
        after = members;
      end else if (GroupIndexW'(g) == start_group) begin
        after = members & from_start;
      end else begin
        after = '0;
      end
      member_after[g] = first_member(after);
      member_any[g] = first_member(members);
      group_after[g] = |after;
      group_any[g] = |members;
    end
  end

  // over the groups
  group_t pick_after;
  group_t pick_any;
  logic use_after;
  logic [Groups*Group-1:0] grant;

  assign pick_after = first_group(group_after);
  assign pick_any = first_group(group_any);
  assign use_after = |group_after;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      grant[g*Group+:Group] = use_after ? (pick_after[g] ? member_after[g] : '0) :
          (pick_any[g] ? member_any[g] : '0);
    end
  end

  assign grant_o = grant[N-1:0];
  assign grant_valid_o = |group_any;

  logic unused_pad;
  assign unused_pad = ^grant[Groups*Group-1:N];

  `HAL_ASSERT_INIT(size_check_a, N > Group && IndexWidth > GroupW)

endmodule

// Root table resolve against a lane-order reference

module amb_root_resolve_harness #(
    parameter  int unsigned              LANES    = 2,
    parameter  int unsigned              NODES    = 16,
    localparam int unsigned              ADDR_W   = $clog2(NODES) + 1,
    localparam int unsigned              ENDS     = 2 * LANES,
    localparam int unsigned              HALF     = (LANES + 1) / 2,
    localparam int unsigned              WRITES   = 2 * LANES,
    localparam logic        [ADDR_W-1:0] BOUNDARY = ADDR_W'(NODES)
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_flush,
    input logic [ADDR_W-1:0]             i_cluster_cap,
    input logic                          i_first,
    input logic                          i_fire,
    input logic [ LANES-1:0]             i_lane,
    input logic [ LANES-1:0]             i_query,
    // Roots as the find stage hands them over
    input logic [  ENDS-1:0][ADDR_W-1:0] i_found_addr,
    input logic [  ENDS-1:0][ADDR_W-1:0] i_found_size,
    input logic [  ENDS-1:0]             i_found_parity,
    input logic [  ENDS-1:0]             i_found_capped,
    // Roots of the ends in the table as it stands before the group
    input logic [  ENDS-1:0][ADDR_W-1:0] i_current_addr,
    input logic [  ENDS-1:0][ADDR_W-1:0] i_current_size,
    input logic [  ENDS-1:0]             i_current_parity,
    input logic [  ENDS-1:0]             i_current_capped
);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } root_t;

  typedef struct packed {
    logic [LANES-1:0]  lane;
    logic [LANES-1:0]  query;
    root_t [ENDS-1:0]  current;
    logic [ADDR_W-1:0] cap_first;
    logic [ADDR_W-1:0] cap_fire;
  } group_t;

  typedef struct packed {
    logic [LANES-1:0]             tree;
    logic [LANES-1:0]             active;
    logic [LANES-1:0]             capped_odd;
    logic [LANES-1:0][ADDR_W-1:0] root;
    logic [LANES-1:0]             joined_active;
    logic [LANES-1:0]             joined_inactive;
    logic [LANES-1:0][ADDR_W-1:0] winner;
    logic [LANES-1:0][ADDR_W-1:0] loser;
    root_t [LANES-1:0]            joined;
    root_t [LANES-1:0]            closed;
    root_t [ENDS-1:0]             midway;
  } applied_t;

  // Two roots that name one cluster, whose fields count only away from B
  function automatic logic same_root(root_t a, root_t b);
    return a.addr == b.addr && (a.addr == BOUNDARY
        || (a.size == b.size && a.parity == b.parity && a.capped == b.capped));
  endfunction

  // Classes of a cluster that a union joins: active, or inactive and possibly seen by a query
  function automatic logic root_active(root_t root);
    return root.parity && !root.capped && root.addr != BOUNDARY;
  endfunction

  function automatic logic root_inactive(root_t root);
    return root.addr != BOUNDARY && !root_active(root) &&
        !(root.size == ADDR_W'(1) && !root.parity && !root.capped);
  endfunction

  function automatic logic end_used(logic [LANES-1:0] lane, logic [LANES-1:0] query, int e);
    return lane[e/2] && (e % 2 == 0 || !query[e/2]);
  endfunction

  // Apply a group one lane at a time, as the decode order defines it
  // Only the roots of the group's ends take part, so the clusters are kept as the root of each
  // end. The first half of the lanes sees the cap of the first cycle, the rest that of the fire.
  function automatic applied_t apply(group_t group);
    applied_t              result;
    root_t    [  ENDS-1:0] root;
    root_t                 root_u;
    root_t                 root_v;
    root_t                 winner;
    root_t                 loser;
    logic     [ADDR_W-1:0] cap;
    result = '0;
    root   = group.current;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == HALF) begin
        result.midway = root;
      end
      cap               = (lane < HALF) ? group.cap_first : group.cap_fire;
      root_u            = root[2*lane];
      root_v            = root[2*lane+1];
      result.root[lane] = root_u.addr;
      if (group.lane[lane] && group.query[lane]) begin
        result.active[lane]     = root_u.parity && !root_u.capped && root_u.addr != BOUNDARY;
        result.capped_odd[lane] = root_u.parity && root_u.capped && root_u.addr != BOUNDARY;
      end else if (group.lane[lane] && root_u.addr != root_v.addr) begin
        result.joined_active[lane]   = root_active(root_u) || root_active(root_v);
        result.joined_inactive[lane] = root_inactive(root_u) || root_inactive(root_v);
        if (root_v.addr == BOUNDARY || (root_u.addr != BOUNDARY && (root_v.size > root_u.size
            || (root_v.size == root_u.size && root_v.addr < root_u.addr)))) begin
          winner = root_v;
          loser  = root_u;
        end else begin
          winner = root_u;
          loser  = root_v;
        end
        result.winner[lane] = winner.addr;
        result.loser[lane]  = loser.addr;
        winner.size         = winner.size + loser.size;
        winner.parity       = winner.parity ^ loser.parity;
        winner.capped       = winner.addr != BOUNDARY && winner.size > cap;
        for (int e = 0; e < ENDS; e++) begin
          if (root[e].addr == loser.addr || root[e].addr == winner.addr) begin
            root[e] = winner;
          end
        end
        for (int j = 0; j < LANES; j++) begin
          if (j < lane && result.tree[j]
              && (result.closed[j].addr == loser.addr || result.closed[j].addr == winner.addr)) begin
            result.closed[j] = winner;
          end
        end
        result.joined[lane] = winner;
        result.closed[lane] = winner;
        result.tree[lane]   = 1'b1;
        result.root[lane]   = winner.addr;
      end
    end
    return result;
  endfunction

  // Resolve outputs
  logic     [ LANES-1:0]             res_tree;
  logic     [ LANES-1:0]             res_active;
  logic     [ LANES-1:0]             res_capped_odd;
  logic     [ LANES-1:0][ADDR_W-1:0] res_root;
  logic     [ LANES-1:0]             res_joined_active;
  logic     [ LANES-1:0]             res_joined_inactive;
  logic     [WRITES-1:0]             write_valid;
  logic     [WRITES-1:0][ADDR_W-1:0] write_addr;
  logic     [WRITES-1:0][ADDR_W-1:0] write_parent;
  logic     [WRITES-1:0][ADDR_W-1:0] write_size;
  logic     [WRITES-1:0]             write_parity;
  logic     [WRITES-1:0]             write_capped;

  // Group being resolved and the group resolved last
  logic                              started_r;
  logic                              active;
  logic                              half_r;
  group_t                            group_r;
  root_t    [  ENDS-1:0]             found_r;
  group_t                            last_r;
  logic                              last_valid_r;
  group_t                            group_in;
  group_t                            group_fire;
  root_t    [  ENDS-1:0]             found_in;
  applied_t                          last;
  applied_t                          want;

  // Held group and last group as flat fields
  logic     [  ENDS-1:0][ADDR_W-1:0] found_held_addr;
  logic     [  ENDS-1:0][ADDR_W-1:0] found_held_size;
  logic     [  ENDS-1:0]             found_held_parity;
  logic     [  ENDS-1:0]             found_held_capped;
  logic     [  ENDS-1:0][ADDR_W-1:0] current_held_addr;
  logic     [  ENDS-1:0][ADDR_W-1:0] current_held_size;
  logic     [  ENDS-1:0]             current_held_parity;
  logic     [  ENDS-1:0]             current_held_capped;
  logic     [ LANES-1:0][ADDR_W-1:0] last_closed_addr;
  logic     [ LANES-1:0][ADDR_W-1:0] last_closed_size;
  logic     [ LANES-1:0]             last_closed_parity;
  logic     [ LANES-1:0]             last_closed_capped;

  // Checks
  logic                              protocol_ok;
  logic                              held_ok;
  logic                              group_in_ok;
  logic                              group_ok;
  logic                              results_match;
  logic                              writes_match;
  logic                              last_match;
  logic                              half_match;
  logic                              found_stale;
  logic                              lanes_meet;

  assign active = i_rst_n && !i_flush;

  // Start in reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FORMAL
  initial started_r = 1'b0;

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  always_comb begin
    group_in.lane      = i_lane;
    group_in.query     = i_query;
    group_in.cap_first = i_cluster_cap;
    group_in.cap_fire  = i_cluster_cap;
    for (int e = 0; e < ENDS; e++) begin
      group_in.current[e] = '{
          addr: i_current_addr[e],
          size: i_current_size[e],
          parity: i_current_parity[e],
          capped: i_current_capped[e]
      };
      found_in[e] = '{
          addr: i_found_addr[e],
          size: i_found_size[e],
          parity: i_found_parity[e],
          capped: i_found_capped[e]
      };
    end
    group_fire          = group_r;
    group_fire.cap_fire = i_cluster_cap;
  end

  // Apply the last group and the group in the resolve
  assign last        = apply(last_r);
  assign want        = apply(group_fire);

  // Alternate the first half and the fire
  assign protocol_ok = !(i_first && i_fire) && (!i_first || !half_r) && (!i_fire || half_r);

  // Take a group only with roots that the find stage can hand over after the last group
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      found_held_addr[e]     = found_r[e].addr;
      found_held_size[e]     = found_r[e].size;
      found_held_parity[e]   = found_r[e].parity;
      found_held_capped[e]   = found_r[e].capped;
      current_held_addr[e]   = group_r.current[e].addr;
      current_held_size[e]   = group_r.current[e].size;
      current_held_parity[e] = group_r.current[e].parity;
      current_held_capped[e] = group_r.current[e].capped;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      last_closed_addr[lane]   = last.closed[lane].addr;
      last_closed_size[lane]   = last.closed[lane].size;
      last_closed_parity[lane] = last.closed[lane].parity;
      last_closed_capped[lane] = last.closed[lane].capped;
    end
  end

  amb_root_found_check #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_group_in_check (
      .i_lane              (i_lane),
      .i_query             (i_query),
      .i_found_addr        (i_found_addr),
      .i_found_size        (i_found_size),
      .i_found_parity      (i_found_parity),
      .i_found_capped      (i_found_capped),
      .i_current_addr      (i_current_addr),
      .i_current_size      (i_current_size),
      .i_current_parity    (i_current_parity),
      .i_current_capped    (i_current_capped),
      .i_last_valid        (last_valid_r),
      .i_last_tree         (last.tree),
      .i_last_loser        (last.loser),
      .i_last_winner       (last.winner),
      .i_last_closed_addr  (last_closed_addr),
      .i_last_closed_size  (last_closed_size),
      .i_last_closed_parity(last_closed_parity),
      .i_last_closed_capped(last_closed_capped),
      .o_in_table          (),
      .o_sizes_count       (),
      .o_roots_agree       (),
      .o_roots_left        (),
      .o_found_ok          (),
      .o_ok                (group_in_ok)
  );

  amb_root_found_check #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_group_check (
      .i_lane              (group_r.lane),
      .i_query             (group_r.query),
      .i_found_addr        (found_held_addr),
      .i_found_size        (found_held_size),
      .i_found_parity      (found_held_parity),
      .i_found_capped      (found_held_capped),
      .i_current_addr      (current_held_addr),
      .i_current_size      (current_held_size),
      .i_current_parity    (current_held_parity),
      .i_current_capped    (current_held_capped),
      .i_last_valid        (last_valid_r),
      .i_last_tree         (last.tree),
      .i_last_loser        (last.loser),
      .i_last_winner       (last.winner),
      .i_last_closed_addr  (last_closed_addr),
      .i_last_closed_size  (last_closed_size),
      .i_last_closed_parity(last_closed_parity),
      .i_last_closed_capped(last_closed_capped),
      .o_in_table          (),
      .o_sizes_count       (),
      .o_roots_agree       (),
      .o_roots_left        (),
      .o_found_ok          (),
      .o_ok                (group_ok)
  );

  // The find stage holds the group from the first half until it fires
  always_comb begin
    held_ok = i_lane == group_r.lane && i_query == group_r.query;
    for (int e = 0; e < ENDS; e++) begin
      if (found_in[e] != found_r[e]) begin
        held_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!active) begin
      half_r       <= 1'b0;
      last_valid_r <= 1'b0;
    end else if (i_first) begin
      half_r  <= 1'b1;
      group_r <= group_in;
      found_r <= found_in;
    end else if (i_fire) begin
      half_r       <= 1'b0;
      last_r       <= group_fire;
      last_valid_r <= 1'b1;
    end
  end

  amb_root_resolve #(
      .LANES   (LANES),
      .ADDR_W  (ADDR_W),
      .BOUNDARY(BOUNDARY)
  ) u_resolve (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_cluster_cap    (i_cluster_cap),
      .i_first          (i_first),
      .i_fire           (i_fire),
      .i_lane           (i_lane),
      .i_query          (i_query),
      .i_root_addr      (i_found_addr),
      .i_root_size      (i_found_size),
      .i_root_parity    (i_found_parity),
      .i_root_capped    (i_found_capped),
      .o_tree           (res_tree),
      .o_active         (res_active),
      .o_capped_odd     (res_capped_odd),
      .o_root           (res_root),
      .o_joined_active  (res_joined_active),
      .o_joined_inactive(res_joined_inactive),
      .o_write_valid    (write_valid),
      .o_write_addr     (write_addr),
      .o_write_parent   (write_parent),
      .o_write_size     (write_size),
      .o_write_parity   (write_parity),
      .o_write_capped   (write_capped)
  );

  // Lane results of a fired group
  always_comb begin
    results_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (group_r.lane[lane] && (res_tree[lane] != want.tree[lane]
          || res_root[lane] != want.root[lane] || res_active[lane] != want.active[lane]
          || res_capped_odd[lane] != want.capped_odd[lane]
          || res_joined_active[lane] != want.joined_active[lane]
          || res_joined_inactive[lane] != want.joined_inactive[lane])) begin
        results_match = 1'b0;
      end
    end
  end

  // Writes: each loser points at the root that took it, each root that stays a root carries
  // its new fields, each word is written once, and no other word is written
  always_comb begin
    logic found_write;
    writes_match = 1'b1;
    for (int w = 0; w < WRITES; w++) begin
      if (write_valid[w]) begin
        found_write = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (want.tree[lane] && write_parent[w] != write_addr[w]
              && write_addr[w] == want.loser[lane] && write_parent[w] == want.winner[lane]) begin
            found_write = 1'b1;
          end
          if (want.tree[lane] && write_parent[w] == write_addr[w]
              && write_addr[w] == want.winner[lane] && want.closed[lane].addr == write_addr[w]
              && write_size[w] == want.closed[lane].size
              && write_parity[w] == want.closed[lane].parity
              && write_capped[w] == want.closed[lane].capped) begin
            found_write = 1'b1;
          end
        end
        if (!found_write || write_addr[w] == BOUNDARY) begin
          writes_match = 1'b0;
        end
        for (int k = 0; k < WRITES; k++) begin
          if (k < w && write_valid[k] && write_addr[k] == write_addr[w]) begin
            writes_match = 1'b0;
          end
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (want.tree[lane]) begin
        found_write = 1'b0;
        for (int w = 0; w < WRITES; w++) begin
          if (write_valid[w] && write_addr[w] == want.loser[lane]) begin
            found_write = 1'b1;
          end
        end
        if (!found_write) begin
          writes_match = 1'b0;
        end
        if (want.winner[lane] != BOUNDARY && want.closed[lane].addr == want.winner[lane]) begin
          found_write = 1'b0;
          for (int w = 0; w < WRITES; w++) begin
            if (write_valid[w] && write_addr[w] == want.winner[lane]) begin
              found_write = 1'b1;
            end
          end
          if (!found_write) begin
            writes_match = 1'b0;
          end
        end
      end
    end
  end

  // The resolve keeps the last group's unions and the roots that their winners ended at
  always_comb begin
    last_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (u_resolve.link_last_r[lane].valid != (last_valid_r && last.tree[lane])) begin
        last_match = 1'b0;
      end
      if (u_resolve.link_last_r[lane].valid && (u_resolve.link_last_r[lane].loser
          != last.loser[lane] || u_resolve.link_last_r[lane].winner.addr != last.winner[lane]
          || !same_root(
              u_resolve.closed_last_r[lane], last.closed[lane]
          ))) begin
        last_match = 1'b0;
      end
    end
  end

  // The first half's unions and results, and the ends of the second half after them
  always_comb begin
    half_match = 1'b1;
    for (int lane = 0; lane < HALF; lane++) begin
      if (u_resolve.half_link_r[lane].valid != want.tree[lane]) begin
        half_match = 1'b0;
      end
      if (want.tree[lane] && (u_resolve.half_link_r[lane].loser != want.loser[lane] || !same_root(
              u_resolve.half_link_r[lane].winner, want.joined[lane]
          ))) begin
        half_match = 1'b0;
      end
      if (group_r.lane[lane] && (u_resolve.half_result_r[lane].tree != want.tree[lane]
          || u_resolve.half_result_r[lane].root != want.root[lane]
          || u_resolve.half_result_r[lane].active != want.active[lane]
          || u_resolve.half_result_r[lane].capped_odd != want.capped_odd[lane]
          || u_resolve.half_result_r[lane].joined_active != want.joined_active[lane]
          || u_resolve.half_result_r[lane].joined_inactive != want.joined_inactive[lane])) begin
        half_match = 1'b0;
      end
    end
    for (int e = 2 * HALF; e < ENDS; e++) begin
      if (end_used(
              group_r.lane, group_r.query, e
          ) && !same_root(
              u_resolve.half_root_r[e], want.midway[e]
          )) begin
        half_match = 1'b0;
      end
    end
  end

  // Cases to reach: a found root that the last group changed, and two unions on one root
  always_comb begin
    found_stale = 1'b0;
    for (int e = 0; e < ENDS; e++) begin
      if (end_used(i_lane, i_query, e) && !same_root(found_in[e], group_in.current[e])) begin
        found_stale = 1'b1;
      end
    end
    lanes_meet = 1'b0;
    for (int lane = 1; lane < LANES; lane++) begin
      if (want.tree[lane] && want.tree[lane-1] && (want.winner[lane] == want.winner[lane-1]
          || want.loser[lane] == want.winner[lane-1])) begin
        lanes_meet = 1'b1;
      end
    end
  end

  // Properties for the formal tools
  always @(posedge i_clk) begin
    if (active) begin
      assume (protocol_ok);
      assume (!half_r || held_ok);
      assume (!i_first || group_in_ok);
      assert (!i_fire || results_match);
      assert (!i_fire || writes_match);
      assert (last_match);
      assert (!half_r || group_ok);
      assert (!half_r || half_match);
      cover (i_first && found_stale);
      cover (i_fire && lanes_meet);
      cover (i_fire && lanes_meet && want.winner[LANES-1] == BOUNDARY);
      cover (i_fire && (|want.capped_odd));
    end
  end

  // The same properties for the simulator
`ifndef SYNTHESIS
  p_resolve_lane_order :
  assert property (@(posedge i_clk) disable iff (!active) i_fire |-> results_match);

  p_resolve_writes :
  assert property (@(posedge i_clk) disable iff (!active) i_fire |-> writes_match);

  p_resolve_last_group :
  assert property (@(posedge i_clk) disable iff (!active) last_match);

  p_resolve_group_held :
  assert property (@(posedge i_clk) disable iff (!active) half_r |-> group_ok);

  p_resolve_first_half :
  assert property (@(posedge i_clk) disable iff (!active) half_r |-> half_match);

  c_resolve_found_stale :
  cover property (@(posedge i_clk) disable iff (!active) i_first && found_stale);

  c_resolve_lanes_meet :
  cover property (@(posedge i_clk) disable iff (!active) i_fire && lanes_meet);

  c_resolve_lanes_meet_boundary :
  cover property (@(posedge i_clk) disable iff (!active)
      i_fire && lanes_meet && want.winner[LANES-1] == BOUNDARY);

  c_resolve_capped_odd :
  cover property (@(posedge i_clk) disable iff (!active) i_fire && (|want.capped_odd));
`endif

endmodule

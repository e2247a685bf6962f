// Root table resolve reference check

module tb_root_resolve_check #(
    parameter  int unsigned              LANES    = 4,
    parameter  int unsigned              NODES    = 16,
    localparam int unsigned              ADDR_W   = $clog2(NODES) + 1,
    localparam int unsigned              ENDS     = 2 * LANES,
    localparam int unsigned              WRITES   = 2 * LANES,
    localparam logic        [ADDR_W-1:0] BOUNDARY = ADDR_W'(NODES)
) (
    input logic                          i_clk,
    input logic                          i_start_n,
    input logic [ADDR_W-1:0]             i_cluster_cap,
    input logic                          i_group_valid,
    input logic                          i_group_wait,
    input logic [ LANES-1:0]             i_group_lane,
    input logic [ LANES-1:0]             i_group_query,
    input logic [ LANES-1:0][ADDR_W-1:0] i_group_u,
    input logic [ LANES-1:0][ADDR_W-1:0] i_group_v,
    input logic [  ENDS-1:0]             i_group_stale,
    input logic [ NODES-1:0]             i_start_parity
);

  localparam int unsigned ENTRIES = NODES + 1;

  // Clusters of the reference
  typedef struct packed {
    logic [ENTRIES-1:0][ADDR_W-1:0] root;
    logic [ENTRIES-1:0][ADDR_W-1:0] size;
    logic [ENTRIES-1:0]             parity;
    logic [ENTRIES-1:0]             capped;
  } clusters_t;

  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             query;
    logic [LANES-1:0][ADDR_W-1:0] u;
    logic [LANES-1:0][ADDR_W-1:0] v;
  } group_t;

  typedef struct packed {
    clusters_t                    after;
    logic [LANES-1:0]             tree;
    logic [LANES-1:0]             active;
    logic [LANES-1:0]             capped_odd;
    logic [LANES-1:0][ADDR_W-1:0] root;
    logic [LANES-1:0][ADDR_W-1:0] winner;
    logic [LANES-1:0][ADDR_W-1:0] loser;
    logic [LANES-1:0]             joined_active;
    logic [LANES-1:0]             joined_inactive;
  } applied_t;

  // Apply a group one lane at a time, as the decode order defines it
  function automatic applied_t apply(clusters_t clusters, group_t group, logic [ADDR_W-1:0] cap);
    applied_t              result;
    logic     [ADDR_W-1:0] root_u;
    logic     [ADDR_W-1:0] root_v;
    logic     [ADDR_W-1:0] winner;
    logic     [ADDR_W-1:0] loser;
    result       = '0;
    result.after = clusters;
    for (int lane = 0; lane < LANES; lane++) begin
      root_u            = result.after.root[group.u[lane]];
      root_v            = result.after.root[group.v[lane]];
      result.root[lane] = root_u;
      if (group.lane[lane] && group.query[lane]) begin
        result.active[lane] = result.after.parity[root_u] && !result.after.capped[root_u]
            && root_u != BOUNDARY;
        result.capped_odd[lane] = result.after.parity[root_u] && result.after.capped[root_u]
            && root_u != BOUNDARY;
      end else if (group.lane[lane] && root_u != root_v) begin
        // Classes of the two clusters before the union
        for (int side = 0; side < 2; side++) begin
          logic [ADDR_W-1:0] joined;
          logic              odd;
          logic              lone;
          joined = (side == 0) ? root_u : root_v;
          odd = result.after.parity[joined] && !result.after.capped[joined];
          lone   = result.after.size[joined] == ADDR_W'(1) && !result.after.parity[joined]
              && !result.after.capped[joined];
          if (joined != BOUNDARY && odd) begin
            result.joined_active[lane] = 1'b1;
          end
          if (joined != BOUNDARY && !odd && !lone) begin
            result.joined_inactive[lane] = 1'b1;
          end
        end
        if (root_v == BOUNDARY || (root_u != BOUNDARY
            && (result.after.size[root_v] > result.after.size[root_u]
                || (result.after.size[root_v] == result.after.size[root_u]
                    && root_v < root_u)))) begin
          winner = root_v;
          loser  = root_u;
        end else begin
          winner = root_u;
          loser  = root_v;
        end
        for (int n = 0; n < ENTRIES; n++) begin
          if (result.after.root[n] == loser) begin
            result.after.root[n] = winner;
          end
        end
        result.after.size[winner]   = result.after.size[winner] + result.after.size[loser];
        result.after.parity[winner] = result.after.parity[winner] ^ result.after.parity[loser];
        result.after.capped[winner] = (winner != BOUNDARY) && (result.after.size[winner] > cap);
        result.tree[lane]           = 1'b1;
        result.root[lane]           = winner;
        result.winner[lane]         = winner;
        result.loser[lane]          = loser;
      end
    end
    return result;
  endfunction

  logic      [       3:0]             cycle_r;
  logic                               rst_n;
  logic      [ADDR_W-1:0]             cap_first_r;

  // Clusters before the last resolved group, that group, and the group being resolved
  clusters_t                          before_r;
  group_t                             last_r;
  logic                               last_valid_r;
  group_t                             group_r;
  logic      [  ENDS-1:0]             stale_r;
  logic                               group_valid_r;
  logic                               half_r;
  applied_t                           last_applied;
  clusters_t                          now;
  applied_t                           want;
  logic                               first;
  logic                               fire;

  // Roots as the find stage hands them over
  logic      [  ENDS-1:0][ADDR_W-1:0] root_addr;
  logic      [  ENDS-1:0][ADDR_W-1:0] root_size;
  logic      [  ENDS-1:0]             root_parity;
  logic      [  ENDS-1:0]             root_capped;

  // Resolve outputs
  logic      [ LANES-1:0]             res_tree;
  logic      [ LANES-1:0]             res_active;
  logic      [ LANES-1:0]             res_capped_odd;
  logic      [ LANES-1:0][ADDR_W-1:0] res_root;
  logic      [ LANES-1:0]             res_joined_active;
  logic      [ LANES-1:0]             res_joined_inactive;
  logic      [WRITES-1:0]             write_valid;
  logic      [WRITES-1:0][ADDR_W-1:0] write_addr;
  logic      [WRITES-1:0][ADDR_W-1:0] write_parent;
  logic      [WRITES-1:0][ADDR_W-1:0] write_size;
  logic      [WRITES-1:0]             write_parity;
  logic      [WRITES-1:0]             write_capped;

  // Checks
  logic                               results_match;
  logic                               writes_match;
  logic                               clusters_ok;
  logic                               state_ok;

  assign rst_n = (cycle_r != 0);

  always_ff @(posedge i_clk) begin
    if (!i_start_n) begin
      cycle_r <= '0;
    end else if (cycle_r != '1) begin
      cycle_r <= cycle_r + 1'b1;
    end
  end

  // The cap holds for the whole window
  always_ff @(posedge i_clk) begin
    if (cycle_r == 0) begin
      cap_first_r <= i_cluster_cap;
    end
  end

  always_comb begin
    if (cycle_r != 0) begin
      assume (i_cluster_cap == cap_first_r);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      assume (i_group_u[lane] < BOUNDARY);
      assume (i_group_v[lane] <= BOUNDARY);
    end
  end

  // Clusters after the last group
  assign last_applied = apply(before_r, last_r, cap_first_r);
  assign now          = last_valid_r ? last_applied.after : before_r;
  assign want         = apply(now, group_r, cap_first_r);

  // Hand each end the root that a find could return: the one before the last group's writes
  // when the find read that root's entry before they landed, else the current one
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      logic [ADDR_W-1:0] node;
      node = (e % 2 == 0) ? group_r.u[e/2] : group_r.v[e/2];
      if (stale_r[e] && last_valid_r) begin
        root_addr[e]   = before_r.root[node];
        root_size[e]   = before_r.size[root_addr[e]];
        root_parity[e] = before_r.parity[root_addr[e]];
        root_capped[e] = before_r.capped[root_addr[e]];
      end else begin
        root_addr[e]   = now.root[node];
        root_size[e]   = now.size[root_addr[e]];
        root_parity[e] = now.parity[root_addr[e]];
        root_capped[e] = now.capped[root_addr[e]];
      end
      if (root_addr[e] == BOUNDARY) begin
        root_size[e]   = ADDR_W'(1);
        root_parity[e] = 1'b0;
        root_capped[e] = 1'b0;
      end
    end
  end

  // Take a group, resolve its first half, then fire once the environment lets it
  assign first = group_valid_r && !half_r;
  assign fire  = group_valid_r && half_r && !i_group_wait;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      group_valid_r <= 1'b0;
      half_r        <= 1'b0;
      last_valid_r  <= 1'b0;

      // Start with every node a cluster of its own and free defects
      for (int n = 0; n < ENTRIES; n++) begin
        before_r.root[n]   <= ADDR_W'(n);
        before_r.size[n]   <= ADDR_W'(1);
        before_r.parity[n] <= (n < NODES) && i_start_parity[n];
        before_r.capped[n] <= 1'b0;
      end
    end else begin
      if (!group_valid_r && i_group_valid) begin
        group_valid_r <= 1'b1;
        group_r       <= '{lane: i_group_lane, query: i_group_query, u: i_group_u, v: i_group_v};
        stale_r       <= i_group_stale;
      end else if (fire) begin
        group_valid_r <= 1'b0;
      end
      if (fire) begin
        half_r <= 1'b0;
      end else if (first) begin
        half_r <= 1'b1;
      end
      if (fire) begin
        before_r     <= now;
        last_r       <= group_r;
        last_valid_r <= 1'b1;
      end
    end
  end

  amb_root_resolve #(
      .LANES   (LANES),
      .ADDR_W  (ADDR_W),
      .BOUNDARY(BOUNDARY)
  ) u_resolve (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_flush          (1'b0),
      .i_cluster_cap    (cap_first_r),
      .i_first          (first),
      .i_fire           (fire),
      .i_lane           (group_r.lane),
      .i_query          (group_r.query),
      .i_root_addr      (root_addr),
      .i_root_size      (root_size),
      .i_root_parity    (root_parity),
      .i_root_capped    (root_capped),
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

  // Lane results against the reference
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

  // Writes: every loser joins its new cluster, every written root carries its new fields, and
  // every root that lost or changed is written
  always_comb begin
    logic [ENTRIES-1:0] lost_written;
    logic [ENTRIES-1:0] root_written;
    writes_match = 1'b1;
    lost_written = '0;
    root_written = '0;
    for (int w = 0; w < WRITES; w++) begin
      if (write_valid[w]) begin
        if (write_parent[w] == write_addr[w]) begin
          root_written[write_addr[w]] = 1'b1;
          if (want.after.root[write_addr[w]] != write_addr[w] || write_addr[w] == BOUNDARY
              || write_size[w] != want.after.size[write_addr[w]]
              || write_parity[w] != want.after.parity[write_addr[w]]
              || write_capped[w] != want.after.capped[write_addr[w]]) begin
            writes_match = 1'b0;
          end
        end else begin
          lost_written[write_addr[w]] = 1'b1;
          if (now.root[write_addr[w]] != write_addr[w] || write_addr[w] == BOUNDARY
              || want.after.root[write_addr[w]] == write_addr[w]
              || want.after.root[write_parent[w]] != want.after.root[write_addr[w]]) begin
            writes_match = 1'b0;
          end
        end
      end
    end
    for (int n = 0; n < NODES; n++) begin
      if (now.root[n] == ADDR_W'(n) && want.after.root[n] != ADDR_W'(n) && !lost_written[n]) begin
        writes_match = 1'b0;
      end
      if (want.after.root[n] == ADDR_W'(n) && !root_written[n]
          && (want.after.size[n] != now.size[n] || want.after.parity[n] != now.parity[n]
              || want.after.capped[n] != now.capped[n])) begin
        writes_match = 1'b0;
      end
    end
  end

  // The reference clusters stay a partition whose root sizes count their nodes
  always_comb begin
    logic [ADDR_W-1:0] members;
    clusters_ok = before_r.root[NODES] == BOUNDARY;
    for (int n = 0; n < NODES; n++) begin
      if (before_r.root[n] > BOUNDARY || before_r.root[before_r.root[n]] != before_r.root[n]) begin
        clusters_ok = 1'b0;
      end
      if (before_r.root[n] == ADDR_W'(n)) begin
        members = '0;
        for (int m = 0; m < NODES; m++) begin
          members = members + ADDR_W'(before_r.root[m] == ADDR_W'(n));
        end
        if (before_r.size[n] != members) begin
          clusters_ok = 1'b0;
        end
      end
    end
  end

  // The resolve keeps the last group's unions and the roots that their winners ended at, and
  // holds the first half's results until the group fires
  always_comb begin
    state_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (u_resolve.link_last_r[lane].valid != (last_valid_r && last_applied.tree[lane])) begin
        state_ok = 1'b0;
      end
      if (u_resolve.link_last_r[lane].valid && (u_resolve.link_last_r[lane].loser
          != last_applied.loser[lane]
          || u_resolve.link_last_r[lane].winner.addr != last_applied.winner[lane]
          || u_resolve.closed_last_r[lane].addr != now.root[last_applied.winner[lane]])) begin
        state_ok = 1'b0;
      end
      if (u_resolve.link_last_r[lane].valid && now.root[last_applied.winner[lane]] != BOUNDARY
          && (u_resolve.closed_last_r[lane].size != now.size[now.root[last_applied.winner[lane]]]
          || u_resolve.closed_last_r[lane].parity
          != now.parity[now.root[last_applied.winner[lane]]]
          || u_resolve.closed_last_r[lane].capped
          != now.capped[now.root[last_applied.winner[lane]]])) begin
        state_ok = 1'b0;
      end
    end
    if (group_valid_r && half_r && (u_resolve.half_link_r != u_resolve.first_link
        || u_resolve.half_root_r != u_resolve.second_start
        || u_resolve.half_result_r != u_resolve.first_result)) begin
      state_ok = 1'b0;
    end
    if (!group_valid_r && half_r) begin
      state_ok = 1'b0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (group_valid_r && (group_r.u[lane] >= BOUNDARY || group_r.v[lane] > BOUNDARY)) begin
        state_ok = 1'b0;
      end
      if (last_valid_r && (last_r.u[lane] >= BOUNDARY || last_r.v[lane] > BOUNDARY)) begin
        state_ok = 1'b0;
      end
    end
  end

  // Properties
  p_resolve_lane_order :
  assert property (@(posedge i_clk) disable iff (!rst_n) fire |-> results_match);

  p_resolve_writes :
  assert property (@(posedge i_clk) disable iff (!rst_n) fire |-> writes_match);

  p_reference_clusters :
  assert property (@(posedge i_clk) disable iff (!rst_n) clusters_ok);

  p_resolve_state :
  assert property (@(posedge i_clk) disable iff (!rst_n) state_ok);

endmodule

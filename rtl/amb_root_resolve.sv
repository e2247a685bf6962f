// Root table lane-order resolve

module amb_root_resolve #(
    parameter  int unsigned              LANES    = amb_pkg::LANES,
    parameter  int unsigned              ADDR_W   = amb_pkg::NODE_W,
    parameter  logic        [ADDR_W-1:0] BOUNDARY = ADDR_W'(amb_pkg::BOUNDARY_NODE),
    localparam int unsigned              ENDS     = 2 * LANES,
    localparam int unsigned              HALF     = (LANES + 1) / 2,
    localparam int unsigned              WRITES   = 2 * LANES
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic [ADDR_W-1:0]             i_cluster_cap,
    input  logic                          i_first,
    input  logic                          i_fire,
    // Group from the find stage
    input  logic [ LANES-1:0]             i_lane,
    input  logic [ LANES-1:0]             i_query,
    input  logic [  ENDS-1:0][ADDR_W-1:0] i_root_addr,
    input  logic [  ENDS-1:0][ADDR_W-1:0] i_root_size,
    input  logic [  ENDS-1:0]             i_root_parity,
    input  logic [  ENDS-1:0]             i_root_capped,
    // Lane results
    output logic [ LANES-1:0]             o_tree,
    output logic [ LANES-1:0]             o_active,
    output logic [ LANES-1:0]             o_capped_odd,
    output logic [ LANES-1:0][ADDR_W-1:0] o_root,
    output logic [ LANES-1:0]             o_joined_active,
    output logic [ LANES-1:0]             o_joined_inactive,
    // Root entries to write, parent equal to the address for a winner
    output logic [WRITES-1:0]             o_write_valid,
    output logic [WRITES-1:0][ADDR_W-1:0] o_write_addr,
    output logic [WRITES-1:0][ADDR_W-1:0] o_write_parent,
    output logic [WRITES-1:0][ADDR_W-1:0] o_write_size,
    output logic [WRITES-1:0]             o_write_parity,
    output logic [WRITES-1:0]             o_write_capped,
    // Union record of the last fired group
    output logic [ LANES-1:0]             o_record_link,
    output logic [ LANES-1:0][ADDR_W-1:0] o_record_loser,
    output logic [ LANES-1:0][ADDR_W-1:0] o_record_winner,
    output logic [ LANES-1:0][ADDR_W-1:0] o_record_root_addr,
    output logic [ LANES-1:0][ADDR_W-1:0] o_record_root_size,
    output logic [ LANES-1:0]             o_record_root_parity,
    output logic [ LANES-1:0]             o_record_root_capped
);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] size;
    logic              parity;
    logic              capped;
  } root_t;

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] loser;
    root_t             winner;
  } link_t;

  // Move a root through one applied union
  function automatic root_t follow(root_t root, link_t link);
    root_t result;
    result = root;
    if (link.valid && (root.addr == link.loser || root.addr == link.winner.addr)) begin
      result = link.winner;
    end
    return result;
  endfunction

  // Whether a union of two found roots moves a root that no earlier union of its half moved
  function automatic logic meets(logic [ADDR_W-1:0] addr, logic valid, logic [ADDR_W-1:0] found_u,
                                 logic [ADDR_W-1:0] found_v);
    return valid && (addr == found_u || addr == found_v);
  endfunction

  // Move a root through one union by the two roots that it joined
  // The joined roots are known before the size compare picks the winner, so only the winner
  // itself waits for it.
  function automatic root_t pass(root_t root, logic valid, root_t winner, logic [ADDR_W-1:0] end_u,
                                 logic [ADDR_W-1:0] end_v);
    root_t result;
    result = root;
    if (valid && (root.addr == end_u || root.addr == end_v)) begin
      result = winner;
    end
    return result;
  endfunction

  typedef struct packed {
    link_t             link;
    logic              tree;
    logic              active;
    logic              capped_odd;
    logic [ADDR_W-1:0] root;
    logic              joined_active;
    logic              joined_inactive;
  } lane_result_t;

  function automatic logic root_active(logic [ADDR_W-1:0] addr, logic parity, logic capped);
    return parity && !capped && addr != BOUNDARY;
  endfunction

  // An inactive cluster that an activity query can have seen: not B, and not a lone node without a
  // defect, which joins its first cluster only through a union
  function automatic logic root_inactive(root_t root);
    return root.addr != BOUNDARY && !root_active(root.addr, root.parity, root.capped) &&
        !(root.size == ADDR_W'(1) && !root.parity && !root.capped);
  endfunction

  // Apply one request: a query reads the activity, a union merges two clusters
  function automatic lane_result_t resolve_lane(logic used, logic query, root_t root_u,
                                                root_t root_v, logic [ADDR_W-1:0] cap);
    lane_result_t              result;
    root_t                     winner;
    logic         [ADDR_W-1:0] loser_size;
    logic                      loser_parity;
    logic         [  ADDR_W:0] merged_size;
    result      = '0;
    result.root = root_u.addr;
    if (used && query) begin
      result.active     = root_u.parity && !root_u.capped && (root_u.addr != BOUNDARY);
      result.capped_odd = root_u.parity && root_u.capped && (root_u.addr != BOUNDARY);
    end else if (used && root_u.addr != root_v.addr) begin
      // B always wins, then the larger cluster, then the lower root address
      if (root_v.addr == BOUNDARY || (root_u.addr != BOUNDARY
          && (root_v.size > root_u.size
              || (root_v.size == root_u.size && root_v.addr < root_u.addr)))) begin
        winner            = root_v;
        result.link.loser = root_u.addr;
        loser_size        = root_u.size;
        loser_parity      = root_u.parity;
      end else begin
        winner            = root_u;
        result.link.loser = root_v.addr;
        loser_size        = root_v.size;
        loser_parity      = root_v.parity;
      end
      merged_size = {1'b0, winner.size} + {1'b0, loser_size};
      winner.size = merged_size[ADDR_W] ? '1 : merged_size[ADDR_W-1:0];
      winner.parity = winner.parity ^ loser_parity;
      winner.capped = (winner.addr != BOUNDARY) && (winner.size > cap);
      result.link.valid = 1'b1;
      result.link.winner = winner;
      result.root = winner.addr;
      result.tree = 1'b1;
      result.joined_active = root_active(root_u.addr, root_u.parity, root_u.capped) ||
          root_active(root_v.addr, root_v.parity, root_v.capped);
      result.joined_inactive = root_inactive(root_u) || root_inactive(root_v);
    end
    return result;
  endfunction

  link_t        [LANES-1:0]                  link_new;
  link_t        [LANES-1:0]                  first_link;
  lane_result_t [LANES-1:0]                  first_result;
  lane_result_t [LANES-1:0]                  second_result;
  root_t        [ ENDS-1:0]                  second_start;
  link_t        [LANES-1:0]                  half_link_r;
  root_t        [ ENDS-1:0]                  half_root_r;
  lane_result_t [LANES-1:0]                  half_result_r;
  link_t        [LANES-1:0]                  link_last_r;
  root_t        [LANES-1:0]                  closed_new;
  logic         [LANES-1:0][1:0][ADDR_W-1:0] lane_ends;
  root_t        [LANES-1:0]                  closed_last_r;

  // Resolve in lane order, after the unions of the last group
  // The lanes resolve in two halves on consecutive cycles to keep the chain of unions short.
  // The second half starts from roots that have followed every union of the first.
  always_comb begin
    root_t [ENDS-1:0] root;
    root_t            root_u;
    root_t            root_v;
    root_t            carried;
    first_link    = '0;
    first_result  = '0;
    second_result = '0;
    second_start  = '0;
    lane_ends     = '0;
    for (int e = 0; e < ENDS; e++) begin
      root[e] = '{
          addr: i_root_addr[e],
          size: i_root_size[e],
          parity: i_root_parity[e],
          capped: i_root_capped[e]
      };
      for (int j = LANES - 1; j >= 0; j--) begin
        if (link_last_r[j].valid && (i_root_addr[e] == link_last_r[j].loser
            || i_root_addr[e] == link_last_r[j].winner.addr)) begin
          root[e] = closed_last_r[j];
        end
      end
    end

    // Match the roots that a union of this half meets on the addresses found, not followed.
    // A root not met by an earlier union can only meet a later one on its found address, so the
    // compares leave the union chain and only the carried winners stay on it.
    for (int lane = 0; lane < HALF; lane++) begin
      root_u = root[2*lane];
      root_v = root[2*lane+1];
      for (int j = HALF - 1; j >= 0; j--) begin
        if (j < lane) begin
          carried = first_link[j].winner;
          for (int k = 0; k < HALF; k++) begin
            if (k > j && k < lane) begin
              carried = pass(carried, first_link[k].valid, first_link[k].winner, lane_ends[k][0],
                             lane_ends[k][1]);
            end
          end
          if (meets(root[2*lane].addr, first_link[j].valid, root[2*j].addr, root[2*j+1].addr)) begin
            root_u = carried;
          end
          if (meets(
                  root[2*lane+1].addr, first_link[j].valid, root[2*j].addr, root[2*j+1].addr
              )) begin
            root_v = carried;
          end
        end
      end
      lane_ends[lane] = {root_v.addr, root_u.addr};
      first_result[lane] = resolve_lane(i_lane[lane], i_query[lane], root_u, root_v, i_cluster_cap);
      first_link[lane] = first_result[lane].link;
    end

    for (int e = 2 * HALF; e < ENDS; e++) begin
      second_start[e] = root[e];
      for (int j = HALF - 1; j >= 0; j--) begin
        carried = first_link[j].winner;
        for (int k = j + 1; k < HALF; k++) begin
          carried = pass(carried, first_link[k].valid, first_link[k].winner, lane_ends[k][0],
                         lane_ends[k][1]);
        end
        if (meets(root[e].addr, first_link[j].valid, root[2*j].addr, root[2*j+1].addr)) begin
          second_start[e] = carried;
        end
      end
    end

    link_new = '0;
    for (int lane = 0; lane < HALF; lane++) begin
      link_new[lane] = half_link_r[lane];
    end
    for (int lane = HALF; lane < LANES; lane++) begin
      root_u = half_root_r[2*lane];
      root_v = half_root_r[2*lane+1];
      for (int j = LANES - 1; j >= HALF; j--) begin
        if (j < lane) begin
          carried = link_new[j].winner;
          for (int k = HALF; k < LANES; k++) begin
            if (k > j && k < lane) begin
              carried = pass(carried, link_new[k].valid, link_new[k].winner, lane_ends[k][0],
                             lane_ends[k][1]);
            end
          end
          if (meets(
                  half_root_r[2*lane].addr,
                  link_new[j].valid,
                  half_root_r[2*j].addr,
                  half_root_r[2*j+1].addr
              )) begin
            root_u = carried;
          end
          if (meets(
                  half_root_r[2*lane+1].addr,
                  link_new[j].valid,
                  half_root_r[2*j].addr,
                  half_root_r[2*j+1].addr
              )) begin
            root_v = carried;
          end
        end
      end
      lane_ends[lane] = {root_v.addr, root_u.addr};
      second_result[lane] =
          resolve_lane(i_lane[lane], i_query[lane], root_u, root_v, i_cluster_cap);
      link_new[lane] = second_result[lane].link;
    end
  end

  // Results of both halves
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane < HALF) begin
        o_tree[lane]            = half_result_r[lane].tree;
        o_active[lane]          = half_result_r[lane].active;
        o_capped_odd[lane]      = half_result_r[lane].capped_odd;
        o_root[lane]            = half_result_r[lane].root;
        o_joined_active[lane]   = half_result_r[lane].joined_active;
        o_joined_inactive[lane] = half_result_r[lane].joined_inactive;
      end else begin
        o_tree[lane]            = second_result[lane].tree;
        o_active[lane]          = second_result[lane].active;
        o_capped_odd[lane]      = second_result[lane].capped_odd;
        o_root[lane]            = second_result[lane].root;
        o_joined_active[lane]   = second_result[lane].joined_active;
        o_joined_inactive[lane] = second_result[lane].joined_inactive;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_first) begin
      half_link_r   <= first_link;
      half_root_r   <= second_start;
      half_result_r <= first_result;
    end
  end

  // Write each changed root once, the last lane that touches it wins
  always_comb begin
    o_write_valid  = '0;
    o_write_addr   = '0;
    o_write_parent = '0;
    o_write_size   = '0;
    o_write_parity = '0;
    o_write_capped = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic later;
      later = 1'b0;
      for (int j = 0; j < LANES; j++) begin
        if (j > lane && link_new[j].valid
            && (link_new[j].winner.addr == link_new[lane].winner.addr
                || link_new[j].loser == link_new[lane].winner.addr)) begin
          later = 1'b1;
        end
      end
      if (link_new[lane].valid) begin
        o_write_valid[2*lane]  = 1'b1;
        o_write_addr[2*lane]   = link_new[lane].loser;
        o_write_parent[2*lane] = link_new[lane].winner.addr;
        o_write_size[2*lane]   = ADDR_W'(1);
      end
      if (link_new[lane].valid && !later && link_new[lane].winner.addr != BOUNDARY) begin
        o_write_valid[2*lane+1]  = 1'b1;
        o_write_addr[2*lane+1]   = link_new[lane].winner.addr;
        o_write_parent[2*lane+1] = link_new[lane].winner.addr;
        o_write_size[2*lane+1]   = link_new[lane].winner.size;
        o_write_parity[2*lane+1] = link_new[lane].winner.parity;
        o_write_capped[2*lane+1] = link_new[lane].winner.capped;
      end
    end
  end

  // Carry each winner through the later unions of its group
  // A root that meets a union of the last group ends at that union's carried winner, so the next
  // group replaces LANES chained follows with one compare and select.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      closed_new[j] = link_new[j].winner;
      for (int k = j + 1; k < LANES; k++) begin
        if (k < HALF) begin
          closed_new[j] = follow(closed_new[j], link_new[k]);
        end else begin
          closed_new[j] = pass(closed_new[j], link_new[k].valid, link_new[k].winner,
                               lane_ends[k][0], lane_ends[k][1]);
        end
      end
    end
  end

  // Keep the unions of the last group
  // A find reads no word with a write waiting in the buffer, so its roots can only miss the
  // unions of the group resolved last.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      link_last_r <= '0;
    end else if (i_fire) begin
      link_last_r <= link_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fire) begin
      closed_last_r <= closed_new;
    end
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      o_record_link[j]        = link_last_r[j].valid;
      o_record_loser[j]       = link_last_r[j].loser;
      o_record_winner[j]      = link_last_r[j].winner.addr;
      o_record_root_addr[j]   = closed_last_r[j].addr;
      o_record_root_size[j]   = closed_last_r[j].size;
      o_record_root_parity[j] = closed_last_r[j].parity;
      o_record_root_capped[j] = closed_last_r[j].capped;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic                         half_seen_r;
  logic [LANES-1:0]             held_lane_r;
  logic [LANES-1:0]             held_query_r;
  logic [ ENDS-1:0][ADDR_W-1:0] held_root_addr_r;
  logic [ ENDS-1:0][ADDR_W-1:0] held_root_size_r;
  logic [ ENDS-1:0]             held_root_parity_r;
  logic [ ENDS-1:0]             held_root_capped_r;

  // Track the group from its first half to its fire
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      half_seen_r <= 1'b0;
    end else if (i_first) begin
      half_seen_r <= 1'b1;
    end else if (i_fire) begin
      half_seen_r <= 1'b0;
    end
  end

  // Keep the group as it was at the first half
  always_ff @(posedge i_clk) begin
    if (i_first) begin
      held_lane_r        <= i_lane;
      held_query_r       <= i_query;
      held_root_addr_r   <= i_root_addr;
      held_root_size_r   <= i_root_size;
      held_root_parity_r <= i_root_parity;
      held_root_capped_r <= i_root_capped;
    end
  end

  a_first_fire_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !(i_first && i_fire))
  else $error("root table resolve started and fired a group in one cycle");

  a_first_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_first |-> !half_seen_r)
  else $error("root table resolve started a group before the last one fired");

  a_fire_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_fire |-> half_seen_r)
  else $error("root table resolve fired a group that it had not started");

  a_group_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      half_seen_r |-> {i_lane, i_query, i_root_addr, i_root_size, i_root_parity, i_root_capped}
      == {held_lane_r, held_query_r, held_root_addr_r, held_root_size_r, held_root_parity_r,
          held_root_capped_r})
  else $error("root table resolve group changed between its first half and its fire");

  a_fire_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire |-> !$isunknown(
      {i_lane, i_query, i_root_addr}
  ))
  else $error("root table resolved an unknown root");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_assertions
    a_loser_not_boundary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fire && link_new[lane].valid |-> link_new[lane].loser != BOUNDARY)
    else $error("root table lane %0d made B lose a union", lane);
  end
`endif

endmodule

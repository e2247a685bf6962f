// Root table lane-order reference

module amb_root_reference #(
    parameter  int unsigned              LANES    = 2,
    parameter  int unsigned              NODES    = 16,
    parameter  int unsigned              HALF     = (LANES + 1) / 2,
    localparam int unsigned              ADDR_W   = $clog2(NODES) + 1,
    localparam int unsigned              ENTRIES  = NODES + 1,
    localparam int unsigned              ENDS     = 2 * LANES,
    localparam logic        [ADDR_W-1:0] BOUNDARY = ADDR_W'(NODES)
) (
    input  logic                           i_clk,
    // Request applied in this cycle
    input  logic                           i_apply,
    input  logic [  LANES-1:0]             i_lane,
    input  logic [  LANES-1:0]             i_query,
    input  logic [  LANES-1:0][ADDR_W-1:0] i_u,
    input  logic [  LANES-1:0][ADDR_W-1:0] i_v,
    input  logic [ ADDR_W-1:0]             i_cluster_cap,
    // Clusters before the request: the root of every node and the fields of every root
    output logic [ENTRIES-1:0][ADDR_W-1:0] o_root,
    output logic [ENTRIES-1:0][ADDR_W-1:0] o_size,
    output logic [ENTRIES-1:0]             o_parity,
    output logic [ENTRIES-1:0]             o_capped,
    // Roots of the request's ends before it
    output logic [   ENDS-1:0][ADDR_W-1:0] o_current_addr,
    output logic [   ENDS-1:0][ADDR_W-1:0] o_current_size,
    output logic [   ENDS-1:0]             o_current_parity,
    output logic [   ENDS-1:0]             o_current_capped,
    // Lane results of the request
    output logic [  LANES-1:0]             o_tree,
    output logic [  LANES-1:0]             o_active,
    output logic [  LANES-1:0]             o_capped_odd,
    output logic [  LANES-1:0][ADDR_W-1:0] o_res_root,
    output logic [  LANES-1:0]             o_joined_active,
    output logic [  LANES-1:0]             o_joined_inactive,
    // Roots of the ends after the lanes before HALF, and each union's winner as it left it
    output logic [   ENDS-1:0][ADDR_W-1:0] o_midway_addr,
    output logic [   ENDS-1:0][ADDR_W-1:0] o_midway_size,
    output logic [   ENDS-1:0]             o_midway_parity,
    output logic [   ENDS-1:0]             o_midway_capped,
    output logic [  LANES-1:0][ADDR_W-1:0] o_joined_size,
    output logic [  LANES-1:0]             o_joined_parity,
    output logic [  LANES-1:0]             o_joined_capped,
    // Unions of the request, and the root where each winner ended after it
    output logic [  LANES-1:0][ADDR_W-1:0] o_loser,
    output logic [  LANES-1:0][ADDR_W-1:0] o_winner,
    output logic [  LANES-1:0][ADDR_W-1:0] o_closed_addr,
    output logic [  LANES-1:0][ADDR_W-1:0] o_closed_size,
    output logic [  LANES-1:0]             o_closed_parity,
    output logic [  LANES-1:0]             o_closed_capped
);

  logic [ENTRIES-1:0][ADDR_W-1:0] root_r;
  logic [ENTRIES-1:0][ADDR_W-1:0] size_r;
  logic [ENTRIES-1:0]             parity_r;
  logic [ENTRIES-1:0]             capped_r;
  logic [ENTRIES-1:0][ADDR_W-1:0] root_nxt;
  logic [ENTRIES-1:0][ADDR_W-1:0] size_nxt;
  logic [ENTRIES-1:0]             parity_nxt;
  logic [ENTRIES-1:0]             capped_nxt;

  assign o_root   = root_r;
  assign o_size   = size_r;
  assign o_parity = parity_r;
  assign o_capped = capped_r;

  // Roots of the ends before the request
  always_comb begin
    logic [ADDR_W-1:0] node;
    logic [ADDR_W-1:0] root;
    for (int e = 0; e < ENDS; e++) begin
      node                = (e % 2 == 0) ? i_u[e/2] : i_v[e/2];
      root                = (node <= BOUNDARY) ? root_r[node] : BOUNDARY;
      o_current_addr[e]   = root;
      o_current_size[e]   = (root <= BOUNDARY) ? size_r[root] : '0;
      o_current_parity[e] = (root <= BOUNDARY) ? parity_r[root] : 1'b0;
      o_current_capped[e] = (root <= BOUNDARY) ? capped_r[root] : 1'b0;
    end
  end

  // Apply the lanes one at a time
  always_comb begin
    logic [ADDR_W-1:0] root_u;
    logic [ADDR_W-1:0] root_v;
    logic [ADDR_W-1:0] winner;
    logic [ADDR_W-1:0] loser;
    logic [ADDR_W-1:0] joined;
    logic              joined_active;
    logic [ADDR_W-1:0] node;
    root_nxt          = root_r;
    size_nxt          = size_r;
    parity_nxt        = parity_r;
    capped_nxt        = capped_r;
    o_tree            = '0;
    o_active          = '0;
    o_capped_odd      = '0;
    o_res_root        = '0;
    o_joined_active   = '0;
    o_joined_inactive = '0;
    o_loser           = '0;
    o_winner          = '0;
    o_joined_size     = '0;
    o_joined_parity   = '0;
    o_joined_capped   = '0;
    o_midway_addr     = '0;
    o_midway_size     = '0;
    o_midway_parity   = '0;
    o_midway_capped   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == HALF) begin
        for (int e = 0; e < ENDS; e++) begin
          node               = (e % 2 == 0) ? i_u[e/2] : i_v[e/2];
          root_u             = (node <= BOUNDARY) ? root_nxt[node] : BOUNDARY;
          o_midway_addr[e]   = root_u;
          o_midway_size[e]   = size_nxt[root_u];
          o_midway_parity[e] = parity_nxt[root_u];
          o_midway_capped[e] = capped_nxt[root_u];
        end
      end
      root_u = (i_u[lane] <= BOUNDARY) ? root_nxt[i_u[lane]] : BOUNDARY;
      root_v = (i_v[lane] <= BOUNDARY) ? root_nxt[i_v[lane]] : BOUNDARY;
      o_res_root[lane] = root_u;
      if (i_lane[lane] && i_query[lane]) begin
        o_active[lane]     = parity_nxt[root_u] && !capped_nxt[root_u] && root_u != BOUNDARY;
        o_capped_odd[lane] = parity_nxt[root_u] && capped_nxt[root_u] && root_u != BOUNDARY;
      end else if (i_lane[lane] && root_u != root_v) begin
        for (int side = 0; side < 2; side++) begin
          joined        = (side == 0) ? root_u : root_v;
          joined_active = parity_nxt[joined] && !capped_nxt[joined] && joined != BOUNDARY;
          if (joined_active) begin
            o_joined_active[lane] = 1'b1;
          end
          if (joined != BOUNDARY && !joined_active && !(size_nxt[joined] == ADDR_W'(1)
              && !parity_nxt[joined] && !capped_nxt[joined])) begin
            o_joined_inactive[lane] = 1'b1;
          end
        end

        // B always wins, then the larger cluster, then the lower root address
        if (root_v == BOUNDARY || (root_u != BOUNDARY && (size_nxt[root_v] > size_nxt[root_u]
            || (size_nxt[root_v] == size_nxt[root_u] && root_v < root_u)))) begin
          winner = root_v;
          loser  = root_u;
        end else begin
          winner = root_u;
          loser  = root_v;
        end
        for (int n = 0; n < ENTRIES; n++) begin
          if (root_nxt[n] == loser) begin
            root_nxt[n] = winner;
          end
        end
        size_nxt[winner]      = size_nxt[winner] + size_nxt[loser];
        parity_nxt[winner]    = parity_nxt[winner] ^ parity_nxt[loser];
        capped_nxt[winner]    = (winner != BOUNDARY) && (size_nxt[winner] > i_cluster_cap);
        o_tree[lane]          = 1'b1;
        o_res_root[lane]      = winner;
        o_loser[lane]         = loser;
        o_winner[lane]        = winner;
        o_joined_size[lane]   = size_nxt[winner];
        o_joined_parity[lane] = parity_nxt[winner];
        o_joined_capped[lane] = capped_nxt[winner];
      end
    end

    // Follow each winner to the root that it ended at
    for (int lane = 0; lane < LANES; lane++) begin
      winner                = root_nxt[o_winner[lane]];
      o_closed_addr[lane]   = winner;
      o_closed_size[lane]   = size_nxt[winner];
      o_closed_parity[lane] = parity_nxt[winner];
      o_closed_capped[lane] = capped_nxt[winner];
    end
  end

  // The state starts free, so the harness constrains it
  always_ff @(posedge i_clk) begin
    if (i_apply) begin
      root_r   <= root_nxt;
      size_r   <= size_nxt;
      parity_r <= parity_nxt;
      capped_r <= capped_nxt;
    end
  end

endmodule

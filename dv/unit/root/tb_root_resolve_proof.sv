// Root table resolve proof harness in simulation

`timescale 1ns / 1ps

module tb_root_resolve_proof;

`ifdef ROOT_LANES
  localparam int unsigned LANES = `ROOT_LANES;
`else
  localparam int unsigned LANES = 2;
`endif
  localparam int unsigned NODES = 16;
  localparam int unsigned ADDR_W = $clog2(NODES) + 1;
  localparam int unsigned ENDS = 2 * LANES;
  localparam int unsigned HALF = (LANES + 1) / 2;
  localparam int unsigned BOUNDARY = NODES;
  localparam int unsigned GROUPS = 20_000;

  // Clusters of the table, B included
  typedef struct packed {
    logic [NODES:0][ADDR_W-1:0] root;
    logic [NODES:0][ADDR_W-1:0] size;
    logic [NODES:0]             parity;
    logic [NODES:0]             capped;
  } clusters_t;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 flush;
  logic        [ADDR_W-1:0]             cluster_cap;
  logic                                 first;
  logic                                 fire;
  logic        [ LANES-1:0]             lane;
  logic        [ LANES-1:0]             query;
  logic        [  ENDS-1:0][ADDR_W-1:0] found_addr;
  logic        [  ENDS-1:0][ADDR_W-1:0] found_size;
  logic        [  ENDS-1:0]             found_parity;
  logic        [  ENDS-1:0]             found_capped;
  logic        [  ENDS-1:0][ADDR_W-1:0] current_addr;
  logic        [  ENDS-1:0][ADDR_W-1:0] current_size;
  logic        [  ENDS-1:0]             current_parity;
  logic        [  ENDS-1:0]             current_capped;
  clusters_t                            now;
  clusters_t                            previous;
  int unsigned                          fired;
  int unsigned                          trees;
  int unsigned                          stale;

  amb_root_resolve_harness #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_flush         (flush),
      .i_cluster_cap   (cluster_cap),
      .i_first         (first),
      .i_fire          (fire),
      .i_lane          (lane),
      .i_query         (query),
      .i_found_addr    (found_addr),
      .i_found_size    (found_size),
      .i_found_parity  (found_parity),
      .i_found_capped  (found_capped),
      .i_current_addr  (current_addr),
      .i_current_size  (current_size),
      .i_current_parity(current_parity),
      .i_current_capped(current_capped)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Start a window: every node alone, with random defects
  function automatic clusters_t fresh();
    clusters_t clusters;
    for (int n = 0; n <= NODES; n++) begin
      clusters.root[n]   = ADDR_W'(n);
      clusters.size[n]   = ADDR_W'(1);
      clusters.parity[n] = (n < NODES) && ($urandom_range(0, 1) == 1);
      clusters.capped[n] = 1'b0;
    end
    return clusters;
  endfunction

  // Join two clusters one union at a time, as the decode order defines it
  function automatic clusters_t merge(clusters_t clusters, int node_u, int node_v, int cap);
    int root_u;
    int root_v;
    int winner;
    int loser;
    root_u = clusters.root[node_u];
    root_v = clusters.root[node_v];
    if (root_u == root_v) begin
      return clusters;
    end
    if (root_v == BOUNDARY || (root_u != BOUNDARY && (clusters.size[root_v] > clusters.size[root_u]
        || (clusters.size[root_v] == clusters.size[root_u] && root_v < root_u)))) begin
      winner = root_v;
      loser  = root_u;
    end else begin
      winner = root_u;
      loser  = root_v;
    end
    for (int n = 0; n <= NODES; n++) begin
      if (clusters.root[n] == loser) begin
        clusters.root[n] = ADDR_W'(winner);
      end
    end
    clusters.size[winner]   = clusters.size[winner] + clusters.size[loser];
    clusters.parity[winner] = clusters.parity[winner] ^ clusters.parity[loser];
    clusters.capped[winner] = (winner != BOUNDARY) && (clusters.size[winner] > cap);
    return clusters;
  endfunction

  // Drive one root field set, B as the find stage reports it
  task automatic drive_root(int e, clusters_t clusters, int node, bit as_found);
    int root;
    root = clusters.root[node];
    if (as_found) begin
      found_addr[e]   = ADDR_W'(root);
      found_size[e]   = (root == BOUNDARY) ? ADDR_W'(1) : ADDR_W'(clusters.size[root]);
      found_parity[e] = (root != BOUNDARY) && clusters.parity[root];
      found_capped[e] = (root != BOUNDARY) && clusters.capped[root];
    end else begin
      current_addr[e]   = ADDR_W'(root);
      current_size[e]   = ADDR_W'(clusters.size[root]);
      current_parity[e] = clusters.parity[root];
      current_capped[e] = clusters.capped[root];
    end
  endtask

  // Resolve groups back to back and with gaps, with cap changes and window flushes
  initial begin
    int node_u    [LANES];
    int node_v    [LANES];
    int cap_first;
    int cap_fire;
    rst_n          = 1'b0;
    flush          = 1'b0;
    first          = 1'b0;
    fire           = 1'b0;
    lane           = '0;
    query          = '0;
    found_addr     = '0;
    found_size     = '0;
    found_parity   = '0;
    found_capped   = '0;
    current_addr   = '0;
    current_size   = '0;
    current_parity = '0;
    current_capped = '0;
    cluster_cap    = ADDR_W'($urandom_range(2, NODES));
    fired          = 0;
    trees          = 0;
    stale          = 0;
    now            = fresh();
    previous       = now;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int group = 0; group < GROUPS; group++) begin

      // Pick the requests, often on shared nodes so that lanes meet on one root
      for (int l = 0; l < LANES; l++) begin
        lane[l]   = ($urandom_range(0, 5) != 0);
        query[l]  = ($urandom_range(0, 4) == 0);
        node_u[l] = $urandom_range(0, NODES / 2 - 1);
        node_v[l] = ($urandom_range(0, 7) == 0) ? BOUNDARY : $urandom_range(0, NODES - 1);
        drive_root(2 * l, now, node_u[l], 1'b0);
        drive_root(2 * l + 1, now, node_v[l], 1'b0);

        // Hand over the root before the last group's writes for some ends
        for (int side = 0; side < 2; side++) begin
          if ($urandom_range(0, 1) == 1) begin
            drive_root(2 * l + side, previous, (side == 0) ? node_u[l] : node_v[l], 1'b1);
            if (found_addr[2*l+side] != current_addr[2*l+side]) begin
              stale++;
            end
          end else begin
            drive_root(2 * l + side, now, (side == 0) ? node_u[l] : node_v[l], 1'b1);
          end
        end
      end

      // Resolve the first half, wait, then fire
      first = 1'b1;
      @(negedge clk);
      first     = 1'b0;
      cap_first = cluster_cap;
      repeat ($urandom_range(
          0, 2
      )) begin
        if ($urandom_range(0, 7) == 0) begin
          cluster_cap = ADDR_W'($urandom_range(2, NODES));
        end
        @(negedge clk);
      end
      if ($urandom_range(0, 7) == 0) begin
        cluster_cap = ADDR_W'($urandom_range(2, NODES));
      end
      fire     = 1'b1;
      cap_fire = cluster_cap;
      @(negedge clk);
      fire     = 1'b0;

      // Apply the group to the table model
      previous = now;
      for (int l = 0; l < LANES; l++) begin
        if (lane[l] && !query[l]) begin
          if (now.root[node_u[l]] != now.root[node_v[l]]) begin
            trees++;
          end
          now = merge(now, node_u[l], node_v[l], (l < HALF) ? cap_first : cap_fire);
        end
      end
      fired++;

      // Start a new window now and then
      if ($urandom_range(0, 7) == 0) begin
        flush = 1'b1;
        @(negedge clk);
        flush    = 1'b0;
        now      = fresh();
        previous = now;
      end
      if (group % 5000 == 0) begin
        $display("tb_root_resolve_proof: %0d groups resolved, %0d stale roots handed over", fired,
                 stale);
      end
    end

    $display("tb_root_resolve_proof: %0d lanes, %0d groups resolved, %0d unions, %0d stale roots",
             LANES, fired, trees, stale);
    if (fired == GROUPS && trees > GROUPS / 4 && stale > GROUPS / 20) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule

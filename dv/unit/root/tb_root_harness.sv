// Root table reference check in simulation

`timescale 1ns / 1ps

module tb_root_harness;
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W;

  localparam int unsigned LANES = 2;
  localparam int unsigned NODES = 16;
  localparam int unsigned ADDR_W = $clog2(NODES) + 1;
  localparam int unsigned BANKS = 4;
  localparam logic [ADDR_W-1:0] BOUNDARY = ADDR_W'(NODES);
  localparam int unsigned RUNS = 1_000;
  localparam int unsigned RUN_CYCLES = 200;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [ADDR_W-1:0]  parent;
    logic [ADDR_W-1:0]  size;
    logic               parity;
    logic               capped;
  } entry_t;

  logic                                  clk;
  logic                                  start_n;
  logic        [EPOCH_W-1:0]             epoch;
  logic        [ ADDR_W-1:0]             cluster_cap;
  logic                                  req_valid;
  logic        [  LANES-1:0]             req_lane;
  logic        [  LANES-1:0]             req_query;
  logic        [  LANES-1:0][ADDR_W-1:0] req_u;
  logic        [  LANES-1:0][ADDR_W-1:0] req_v;
  logic        [  LANES-1:0][SLOT_W-1:0] req_slot;
  logic                                  res_ready;
  int unsigned                           retired;
  int unsigned                           deep_finds;
  int unsigned                           boundary_trees;
  int unsigned                           touched_hits;
  logic                                  passed;

`ifdef ROOT_FLIGHT
  amb_root_flight_harness #(
      .LANES     (LANES),
      .NODES     (NODES),
      .FIND_SLOTS(2),
      .QUERIES   (1'b1)
  ) u_flight (
      .i_clk        (clk),
      .i_start_n    (start_n),
      .i_epoch      (epoch),
      .i_cluster_cap(cluster_cap),
      .i_req_valid  (req_valid),
      .i_req_lane   (req_lane),
      .i_req_query  (req_query),
      .i_req_u      (req_u),
      .i_req_v      (req_v),
      .i_req_slot   (req_slot),
      .i_res_ready  (res_ready)
  );
`endif

  amb_root_harness #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_harness (
      .i_clk        (clk),
      .i_start_n    (start_n),
      .i_epoch      (epoch),
      .i_cluster_cap(cluster_cap),
      .i_req_valid  (req_valid),
      .i_req_lane   (req_lane),
      .i_req_query  (req_query),
      .i_req_u      (req_u),
      .i_req_v      (req_v),
      .i_req_slot   (req_slot),
      .i_res_ready  (res_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Write one table word in its bank, in each harness
  task automatic write_entry(int node, entry_t entry);
    case (node % BANKS)
      0: begin
        u_harness.u_root.u_banks.g_bank[0].u_ram.g_array.memory_r[node/BANKS] = entry;
`ifdef ROOT_FLIGHT
        u_flight.u_root.u_banks.g_bank[0].u_ram.g_array.memory_r[node/BANKS] = entry;
`endif
      end
      1: begin
        u_harness.u_root.u_banks.g_bank[1].u_ram.g_array.memory_r[node/BANKS] = entry;
`ifdef ROOT_FLIGHT
        u_flight.u_root.u_banks.g_bank[1].u_ram.g_array.memory_r[node/BANKS] = entry;
`endif
      end
      2: begin
        u_harness.u_root.u_banks.g_bank[2].u_ram.g_array.memory_r[node/BANKS] = entry;
`ifdef ROOT_FLIGHT
        u_flight.u_root.u_banks.g_bank[2].u_ram.g_array.memory_r[node/BANKS] = entry;
`endif
      end
      default: begin
        u_harness.u_root.u_banks.g_bank[3].u_ram.g_array.memory_r[node/BANKS] = entry;
`ifdef ROOT_FLIGHT
        u_flight.u_root.u_banks.g_bank[3].u_ram.g_array.memory_r[node/BANKS] = entry;
`endif
      end
    endcase
  endtask

  // Follow a node to its root in the forest being built
  function automatic int find_root(const ref int parent[NODES+1], input int node);
    while (node != int'(BOUNDARY) && parent[node] != node) begin
      node = parent[node];
    end
    return node;
  endfunction

  // Build a random table by union by size, as the root table itself would leave it
  task automatic load_forest();
    int     parent [NODES+1];
    int     size   [NODES+1];
    int     rank   [NODES+1];
    int     unions;
    int     root_a;
    int     root_b;
    int     winner;
    int     loser;
    int     depth;
    int     node;
    entry_t entry;
    for (int n = 0; n <= NODES; n++) begin
      parent[n] = n;
      size[n]   = 1;
      rank[n]   = 0;
    end

    // Merge random pairs, B among them, and compress some paths
    unions = $urandom_range(0, NODES);
    for (int k = 0; k < unions; k++) begin
      root_a = find_root(parent, $urandom_range(0, NODES - 1));
      root_b = find_root(parent, $urandom_range(0, NODES));
      if (root_a != root_b) begin
        if (root_b == int'(BOUNDARY) || (root_a != int'(BOUNDARY) && (size[root_b] > size[root_a]
            || (size[root_b] == size[root_a] && root_b < root_a)))) begin
          winner = root_b;
          loser  = root_a;
        end else begin
          winner = root_a;
          loser  = root_b;
        end
        parent[loser] = winner;
        size[winner]  = size[winner] + size[loser];
        if (rank[winner] <= rank[loser]) begin
          rank[winner] = rank[loser] + 1;
        end
      end
    end
    for (int n = 0; n < NODES; n++) begin
      if ($urandom_range(0, 7) == 0) begin
        parent[n] = find_root(parent, n);
      end
    end

    // Write the entries, some lone roots with a stale tag
    for (int n = 0; n < NODES; n++) begin
      depth = 0;
      node  = n;
      while (node != int'(BOUNDARY) && parent[node] != node) begin
        node = parent[node];
        depth++;
      end
      if (depth >= 2) begin
        deep_finds++;
      end
      entry        = entry_t'($bits(entry_t)'($urandom));
      entry.epoch  = epoch;
      entry.parent = ADDR_W'(parent[n]);
      if (parent[n] == n) begin
        entry.size = ADDR_W'(size[n]);
        if (size[n] == 1 && $urandom_range(0, 3) == 0) begin
          entry.epoch = epoch + EPOCH_W'($urandom_range(1, (1 << EPOCH_W) - 1));
        end
      end else if (parent[n] == int'(BOUNDARY)) begin
        boundary_trees++;
      end
      write_entry(n, entry);

      // Give the lane-order reference of the induction harness the same clusters
`ifdef ROOT_FLIGHT
      u_flight.u_reference.root_r[n] = ADDR_W'(find_root(parent, n));
      u_flight.rank_r[n]             = 3'(rank[n]);
      if (parent[n] == n) begin
        u_flight.u_reference.size_r[n]   = ADDR_W'(size[n]);
        u_flight.u_reference.parity_r[n] = (entry.epoch == epoch) ? entry.parity : 1'b0;
        u_flight.u_reference.capped_r[n] = (entry.epoch == epoch) ? entry.capped : 1'b0;
      end
`endif
    end
`ifdef ROOT_FLIGHT
    u_flight.u_reference.root_r[NODES] = BOUNDARY;
`endif
  endtask

  // Drive random requests; the harness compares every result with its reference
  always @(negedge clk) begin
    req_valid = ($urandom_range(0, 3) != 0);
    for (int lane = 0; lane < LANES; lane++) begin
      req_lane[lane]  = ($urandom_range(0, 5) != 0);
      req_query[lane] = ($urandom_range(0, 3) == 0);
      req_u[lane]     = ADDR_W'($urandom_range(0, NODES - 1));
      req_v[lane]     = ADDR_W'($urandom_range(0, NODES));
      req_slot[lane]  = SLOT_W'($urandom_range(0, 6));
    end
    res_ready = ($urandom_range(0, 3) != 0);
  end

  always @(posedge clk) begin
    if (u_harness.retire) begin
      retired <= retired + 1;
    end
  end

`ifdef ROOT_FLIGHT
  // Count the requests whose found roots the table of touched roots corrected
  always @(posedge clk) begin
    if (u_flight.rst_n && u_flight.touched_hit) begin
      touched_hits <= touched_hits + 1;
    end
  end
`endif

  // Start every run from a new table
  // The start input is held low for three cycles, so that writes still buffered when the run
  // before it stopped have reached the banks before the new table is written.
  initial begin
    retired        = 0;
    deep_finds     = 0;
    boundary_trees = 0;
    touched_hits   = 0;
    start_n        = 1'b0;
    for (int run = 0; run < RUNS; run++) begin
      @(negedge clk);
      start_n = 1'b0;
      repeat (2) @(negedge clk);
      epoch       = EPOCH_W'($urandom_range(0, (1 << EPOCH_W) - 1));
      cluster_cap = ADDR_W'($urandom_range(2, NODES));
      load_forest();
      @(negedge clk);
      start_n = 1'b1;
      repeat (RUN_CYCLES) @(posedge clk);
      if (run % 100 == 0) begin
        $display("tb_root_harness: run %0d, cap %0d, %0d result groups checked", run, cluster_cap,
                 retired);
      end
    end
    $display(
        "tb_root_harness: %0d runs, %0d result groups checked, %0d nodes 2 or more deep, %0d under B",
        RUNS, retired, deep_finds, boundary_trees);
    passed = retired > RUNS * RUN_CYCLES / 10 && deep_finds > RUNS && boundary_trees > RUNS / 2;
`ifdef ROOT_FLIGHT
    $display("tb_root_harness: %0d requests left the find stage with a root that missed a union",
             touched_hits);
    passed = passed && touched_hits > 0;
`endif
    if (passed) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule

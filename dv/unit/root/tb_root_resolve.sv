// Root table resolve check in simulation

`timescale 1ns / 1ps

module tb_root_resolve;

  localparam int unsigned LANES = 4;
  localparam int unsigned NODES = 16;
  localparam int unsigned ADDR_W = $clog2(NODES) + 1;
  localparam int unsigned ENDS = 2 * LANES;
  localparam int unsigned RUNS = 4_000;
  localparam int unsigned RUN_CYCLES = 40;

  logic                                 clk;
  logic                                 start_n;
  logic        [ADDR_W-1:0]             cluster_cap;
  logic                                 group_valid;
  logic                                 group_wait;
  logic        [ LANES-1:0]             group_lane;
  logic        [ LANES-1:0]             group_query;
  logic        [ LANES-1:0][ADDR_W-1:0] group_u;
  logic        [ LANES-1:0][ADDR_W-1:0] group_v;
  logic        [  ENDS-1:0]             group_stale;
  logic        [ NODES-1:0]             start_parity;
  int unsigned                          fired;
  int unsigned                          trees;

  tb_root_resolve_check #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_harness (
      .i_clk         (clk),
      .i_start_n     (start_n),
      .i_cluster_cap (cluster_cap),
      .i_group_valid (group_valid),
      .i_group_wait  (group_wait),
      .i_group_lane  (group_lane),
      .i_group_query (group_query),
      .i_group_u     (group_u),
      .i_group_v     (group_v),
      .i_group_stale (group_stale),
      .i_start_parity(start_parity)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Drive random groups; ends often share nodes so that lanes meet on one root
  always @(negedge clk) begin
    group_valid = ($urandom_range(0, 3) != 0);
    group_wait  = ($urandom_range(0, 2) == 0);
    for (int lane = 0; lane < LANES; lane++) begin
      group_lane[lane] = ($urandom_range(0, 5) != 0);
      group_query[lane] = ($urandom_range(0, 4) == 0);
      group_u[lane] = ADDR_W'($urandom_range(0, NODES / 2 - 1));
      group_v[lane] = ($urandom_range(0, 7) == 0) ? ADDR_W'(NODES) :
          ADDR_W'($urandom_range(0, NODES - 1));
    end
    group_stale = ENDS'($urandom);
  end

  always @(posedge clk) begin
    if (u_harness.rst_n && u_harness.fire) begin
      fired <= fired + 1;
      trees <= trees + $countones(u_harness.want.tree);
    end
  end

  // Start every run from new defects and a new cap
  initial begin
    fired   = 0;
    trees   = 0;
    start_n = 1'b0;
    for (int run = 0; run < RUNS; run++) begin
      @(negedge clk);
      start_n = 1'b0;
      @(negedge clk);
      cluster_cap  = ADDR_W'($urandom_range(2, NODES));
      start_parity = NODES'($urandom);
      @(negedge clk);
      start_n = 1'b1;
      repeat (RUN_CYCLES) @(posedge clk);
      if (run % 1000 == 0) begin
        $display("tb_root_resolve: run %0d, %0d groups resolved, %0d tree edges", run, fired,
                 trees);
      end
    end
    $display("tb_root_resolve: %0d runs, %0d groups resolved, %0d tree edges", RUNS, fired, trees);
    if (fired > RUNS * RUN_CYCLES / 10 && trees > RUNS * 4) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule

// Root table reference check in simulation

`timescale 1ns / 1ps

module tb_root_harness;
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W;

  localparam int unsigned LANES = 2;
  localparam int unsigned NODES = 16;
  localparam int unsigned ADDR_W = $clog2(NODES) + 1;
  localparam int unsigned BANKS = 4;
  localparam int unsigned CYCLES = 200_000;

  logic                                  clk;
  logic                                  start_n;
  logic        [EPOCH_W-1:0]             epoch;
  logic        [ ADDR_W-1:0]             cluster_cap;
  logic        [  BANKS-1:0]             set_valid;
  logic        [  BANKS-1:0][ADDR_W-1:0] set_node;
  logic                                  req_valid;
  logic        [  LANES-1:0]             req_lane;
  logic        [  LANES-1:0]             req_query;
  logic        [  LANES-1:0][ADDR_W-1:0] req_u;
  logic        [  LANES-1:0][ADDR_W-1:0] req_v;
  logic        [  LANES-1:0][SLOT_W-1:0] req_slot;
  logic                                  res_ready;
  int unsigned                           retired;

  amb_root_harness #(
      .LANES(LANES),
      .NODES(NODES)
  ) u_harness (
      .i_clk        (clk),
      .i_start_n    (start_n),
      .i_epoch      (epoch),
      .i_cluster_cap(cluster_cap),
      .i_set_valid  (set_valid),
      .i_set_node   (set_node),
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

  // Drive random requests; the harness compares every result with its reference
  always @(negedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      set_valid[b] = 1'($urandom);
      set_node[b]  = ADDR_W'({$urandom_range(0, NODES / BANKS - 1), 2'(b)});
    end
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

  initial begin
    retired = 0;
    start_n = 1'b0;
    repeat (2) @(posedge clk);
    start_n <= 1'b1;
    epoch       = EPOCH_W'($urandom_range(0, (1 << EPOCH_W) - 1));
    cluster_cap = ADDR_W'($urandom_range(2, NODES));
    $display("tb_root_harness: %0d lanes, %0d nodes, cap %0d", LANES, NODES, cluster_cap);
    repeat (CYCLES) @(posedge clk);
    $display("tb_root_harness: %0d result groups checked in %0d cycles", retired, CYCLES);
    if (retired > CYCLES / 10) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule

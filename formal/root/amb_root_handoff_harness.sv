// Root table handoff from the find stage to the resolve

module amb_root_handoff_harness
  import amb_pkg::EPOCH_W, amb_pkg::SLOT_W;
#(
    parameter  int unsigned LANES       = 2,
    parameter  int unsigned NODES       = 16,
    parameter  int unsigned FIND_SLOTS  = 2,
    localparam int unsigned ADDR_W      = $clog2(NODES) + 1,
    localparam int unsigned ENDS        = 2 * LANES,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_ADDR_W = $clog2(NODES / BANKS)
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic [    EPOCH_W-1:0]             i_epoch,
    input logic [     ADDR_W-1:0]             i_cluster_cap,
    input logic                               i_flush,
    input logic                               i_clear_valid,
    input logic [BANK_ADDR_W-1:0]             i_clear_word,
    input logic                               i_scrub_valid,
    input logic [BANK_ADDR_W-1:0]             i_scrub_word,
    input logic [    EPOCH_W-1:0]             i_scrub_epoch,
    input logic [      BANKS-1:0]             i_set_valid,
    input logic [      BANKS-1:0][ADDR_W-1:0] i_set_node,
    input logic                               i_req_valid,
    input logic [      LANES-1:0]             i_req_lane,
    input logic [      LANES-1:0]             i_req_query,
    input logic [      LANES-1:0][ADDR_W-1:0] i_req_u,
    input logic [      LANES-1:0][ADDR_W-1:0] i_req_v,
    input logic [      LANES-1:0][SLOT_W-1:0] i_req_slot,
    input logic                               i_res_ready
);

  logic                         started_r;
  logic                         req_ready;
  logic                         res_valid;
  logic [LANES-1:0]             res_lane;
  logic [LANES-1:0]             res_query;
  logic [LANES-1:0]             res_tree;
  logic [LANES-1:0][ADDR_W-1:0] res_node;
  logic [LANES-1:0][ADDR_W-1:0] res_other;
  logic [LANES-1:0][SLOT_W-1:0] res_slot;
  logic [LANES-1:0]             res_active;
  logic [LANES-1:0]             res_capped_odd;
  logic [LANES-1:0][ADDR_W-1:0] res_root;
  logic                         idle;

  // Group seen by the resolve between its first half and its fire
  logic                         active;
  logic                         first;
  logic                         fire;
  logic                         half_r;
  logic [LANES-1:0]             held_lane_r;
  logic [LANES-1:0]             held_query_r;
  logic [ ENDS-1:0][ADDR_W-1:0] held_addr_r;
  logic [ ENDS-1:0][ADDR_W-1:0] held_size_r;
  logic [ ENDS-1:0]             held_parity_r;
  logic [ ENDS-1:0]             held_capped_r;
  logic                         handoff_ok;
  logic                         held_ok;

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

  amb_root #(
      .LANES         (LANES),
      .ADDR_W        (ADDR_W),
      .NODES         (NODES),
      .BOUNDARY_INDEX(NODES),
      .FIND_SLOTS    (FIND_SLOTS)
  ) u_root (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_epoch         (i_epoch),
      .i_cluster_cap   (i_cluster_cap),
      .i_flush         (i_flush),
      .i_clear_valid   (i_clear_valid),
      .i_clear_word    (i_clear_word),
      .i_scrub_valid   (i_scrub_valid),
      .i_scrub_word    (i_scrub_word),
      .i_scrub_epoch   (i_scrub_epoch),
      .i_set_valid     (i_set_valid),
      .i_set_node      (i_set_node),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (req_ready),
      .i_req_lane      (i_req_lane),
      .i_req_query     (i_req_query),
      .i_req_u         (i_req_u),
      .i_req_v         (i_req_v),
      .i_req_slot      (i_req_slot),
      .o_res_valid     (res_valid),
      .i_res_ready     (i_res_ready),
      .o_res_lane      (res_lane),
      .o_res_query     (res_query),
      .o_res_tree      (res_tree),
      .o_res_node      (res_node),
      .o_res_other     (res_other),
      .o_res_slot      (res_slot),
      .o_res_active    (res_active),
      .o_res_capped_odd(res_capped_odd),
      .o_res_root      (res_root),
      .o_res_joined    (),
      .o_idle          (idle)
  );

  assign first = u_root.resolve_first;
  assign fire  = u_root.resolve_fire;

  // Track the group from its first half to its fire
  always_ff @(posedge i_clk) begin
    if (!active) begin
      half_r <= 1'b0;
    end else if (first) begin
      half_r <= 1'b1;
    end else if (fire) begin
      half_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first) begin
      held_lane_r   <= u_root.resolve_lane_r;
      held_query_r  <= u_root.resolve_query_r;
      held_addr_r   <= u_root.resolve_root_addr;
      held_size_r   <= u_root.resolve_root_size;
      held_parity_r <= u_root.resolve_root_parity;
      held_capped_r <= u_root.resolve_root_capped;
    end
  end

  // First half and fire alternate, and the group stays as handed over until it fires
  assign handoff_ok = !(first && fire) && (!first || !half_r) && (!fire || half_r)
      && half_r == u_root.resolve_half_r && (!u_root.resolve_half_r || u_root.resolve_valid_r);
  assign held_ok = !half_r || (held_lane_r == u_root.resolve_lane_r
      && held_query_r == u_root.resolve_query_r && held_addr_r == u_root.resolve_root_addr
      && held_size_r == u_root.resolve_root_size && held_parity_r == u_root.resolve_root_parity
      && held_capped_r == u_root.resolve_root_capped);

  // Properties for the formal tools
  always @(posedge i_clk) begin
    if (active) begin
      assert (handoff_ok);
      assert (held_ok);
    end
  end

  // The same properties for the simulator
`ifndef SYNTHESIS
  p_resolve_handoff :
  assert property (@(posedge i_clk) disable iff (!active) handoff_ok);

  p_resolve_group_held :
  assert property (@(posedge i_clk) disable iff (!active) held_ok);
`endif

endmodule

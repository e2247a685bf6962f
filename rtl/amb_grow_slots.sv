// Slots of a scanned growth group

module amb_grow_slots
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_COUNT;
  import amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_BOUND, amb_pkg::SLOT_DOWN, amb_pkg::SLOT_UP;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::BOUNDARY_NODE;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::geom_shape_t, amb_pkg::geom_pos_t;
#(
    parameter  stab_type_e  TYPE  = TYPE_X,
    parameter  int unsigned LANES = amb_pkg::LANES,
    localparam int unsigned READS = SLOT_COUNT + 1
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  geom_shape_t                                              i_shape,
    input  logic                                                     i_grow,
    input  logic                                                     i_limit,
    input  logic                                                     i_first_pass,
    input  logic        [   LAYER_W-1:0]                             i_first_layer,
    input  logic        [   LAYER_W-1:0]                             i_top_layer,
    input  logic                                                     i_bottom_open,
    input  logic                                                     i_top_open,
    input  logic        [MAX_LAYERS-1:0][ ANC_SLOTS-1:0]             i_front,
    input  logic        [   LAYER_W-1:0]                             i_row,
    input  logic        [     LANES-1:0]                             i_lane,
    input  logic        [     LANES-1:0][     ANC_W-1:0]             i_anc,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]             o_exists,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]             o_boundary,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]             o_front,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]             o_below,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0][NODE_W-1:0] o_node,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0][ LANES-1:0] o_peer,
    output logic        [     LANES-1:0][     READS-1:0]             o_read_want
);

  localparam int unsigned OWN = SLOT_COUNT;

  logic [    LANES-1:0][SPACE_SLOTS-1:0]            geom_exists;
  logic [    LANES-1:0][SPACE_SLOTS-1:0][ANC_W-1:0] geom_anc;
  logic [    LANES-1:0]                             geom_bound;
  logic [ANC_SLOTS-1:0]                             front_same;
  logic [ANC_SLOTS-1:0]                             front_down;
  logic [ANC_SLOTS-1:0]                             front_up;

  // Space neighbours of each lane's ancilla
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    geom_pos_t pos;

    amb_geom_locate u_locate (
        .i_width(i_shape.width),
        .i_anc  (i_anc[lane]),
        .o_pos  (pos)
    );

    amb_geom_anc #(
        .TYPE(TYPE)
    ) u_anc (
        .i_shape       (i_shape),
        .i_anc         (i_anc[lane]),
        .i_pos         (pos),
        .o_anc_valid   (),
        .o_slot_exists (geom_exists[lane]),
        .o_slot_anc    (geom_anc[lane]),
        .o_corner_valid(),
        .o_corner_data (),
        .o_corner_bound(),
        .o_bound_exists(geom_bound[lane]),
        .o_bound_canon ()
    );
  end

  // Select the frontier rows around the scanned row
  always_comb begin
    front_same = '0;
    front_down = '0;
    front_up   = '0;
    for (int r = 0; r < MAX_LAYERS; r++) begin
      if (int'(i_row) == r) begin
        front_same = i_front[r];
      end
      if (int'(i_row) == r + 1) begin
        front_down = i_front[r];
      end
      if (int'(i_row) + 1 == r) begin
        front_up = i_front[r];
      end
    end
  end

  // Far end of every slot of the scanned nodes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ANC_W-1:0] a;
      a = i_anc[lane];
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        o_exists[lane][s]   = geom_exists[lane][s];
        o_boundary[lane][s] = 1'b0;
        o_node[lane][s]     = {i_row, geom_anc[lane][s]};
        o_front[lane][s]    = front_same[geom_anc[lane][s]];
        o_below[lane][s]    = geom_anc[lane][s] < a;
      end
      o_exists[lane][SLOT_BOUND]   = geom_bound[lane];
      o_boundary[lane][SLOT_BOUND] = 1'b1;
      o_node[lane][SLOT_BOUND]     = BOUNDARY_NODE;
      o_front[lane][SLOT_BOUND]    = 1'b0;
      o_below[lane][SLOT_BOUND]    = 1'b0;

      o_below[lane][SLOT_DOWN]     = 1'b1;
      o_node[lane][SLOT_DOWN]      = {i_row - LAYER_W'(1), a};
      o_front[lane][SLOT_DOWN]     = 1'b0;
      if (i_row > i_first_layer) begin
        o_exists[lane][SLOT_DOWN]   = 1'b1;
        o_boundary[lane][SLOT_DOWN] = 1'b0;
        o_front[lane][SLOT_DOWN]    = front_down[a];
      end else begin
        o_exists[lane][SLOT_DOWN]   = i_bottom_open;
        o_boundary[lane][SLOT_DOWN] = 1'b1;
        o_node[lane][SLOT_DOWN]     = BOUNDARY_NODE;
      end

      o_below[lane][SLOT_UP] = 1'b0;
      o_node[lane][SLOT_UP]  = {i_row + LAYER_W'(1), a};
      o_front[lane][SLOT_UP] = 1'b0;
      if (i_row < i_top_layer) begin
        o_exists[lane][SLOT_UP]   = 1'b1;
        o_boundary[lane][SLOT_UP] = 1'b0;
        o_front[lane][SLOT_UP]    = front_up[a];
      end else begin
        o_exists[lane][SLOT_UP]   = i_top_open;
        o_boundary[lane][SLOT_UP] = 1'b1;
        o_node[lane][SLOT_UP]     = BOUNDARY_NODE;
      end
    end
  end

  // Find the growers below in this group
  // They are read before the group grows, so both lanes see the counts before the pass.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        logic lower_grower;
        lower_grower = i_grow && i_lane[lane] && o_exists[lane][s] && !o_boundary[lane][s]
            && o_front[lane][s] && o_below[lane][s];
        for (int j = 0; j < LANES; j++) begin
          o_peer[lane][s][j] = lower_grower && s < SPACE_SLOTS && i_lane[j]
              && i_anc[j] == o_node[lane][s][ANC_W-1:0];
        end
      end
    end
  end

  // Read every far end of a grown or newly active node that has no other source
  // Before the first pass no edge has grown and only edges of weight 0 are fused, so the limits of
  // the first pass need no far end.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        o_read_want[lane][s] = i_lane[lane] && (i_grow || (i_limit && !i_first_pass))
            && o_exists[lane][s] && !o_boundary[lane][s];
      end
      o_read_want[lane][OWN] = i_lane[lane];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_assertions
    a_own_node_real :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lane[lane] |-> i_row >= i_first_layer && i_row <= i_top_layer
        && i_anc[lane] < i_shape.anc_count)
    else $error("growth lane %0d holds a node outside the window", lane);

    a_missing_slot_unread :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_read_want[lane][SLOT_COUNT-1:0] & ~(o_exists[lane] & ~o_boundary[lane])) == '0)
    else $error("read of a missing or boundary slot on lane %0d", lane);

    a_idle_lane_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_lane[lane] |-> o_read_want[lane] == '0 && o_peer[lane] == '0)
    else $error("empty lane %0d asks for node store data", lane);

    for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_slot_assertions
      a_one_peer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_peer[lane][s]))
      else $error("lane %0d slot %0d has two peers for its far end", lane, s);

      a_peer_lower_lane :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (o_peer[lane][s] & ~((LANES)'((1 << lane) - 1))) == '0)
      else $error("lane %0d slot %0d takes its far end from a later lane", lane, s);

      a_far_node_real :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_lane[lane] && o_exists[lane][s] && !o_boundary[lane][s] |->
          o_node[lane][s][ANC_W-1:0] < i_shape.anc_count
          && o_node[lane][s][NODE_W-1:ANC_W] >= i_first_layer
          && o_node[lane][s][NODE_W-1:ANC_W] <= i_top_layer)
      else $error("lane %0d slot %0d points outside the window", lane, s);
    end
  end
`endif

endmodule

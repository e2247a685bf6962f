// Peeling leaf lane

module amb_peel_lane
  import amb_pkg::DIST_W, amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::DATA_W, amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_BOUND, amb_pkg::SLOT_DOWN;
  import amb_pkg::SLOT_BOUND_SECOND;
  import amb_pkg::NODE_COUNT, amb_pkg::BOUNDARY_NODE, amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::correction_t;
  import amb_pkg::CORR_SPACE, amb_pkg::CORR_TIME;
  import amb_pkg::geom_shape_t, amb_pkg::geom_pos_t;
#(
    parameter  stab_type_e  TYPE        = TYPE_X,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned QUEUE_WORDS = NODE_COUNT / BANKS
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_flush,
    input  logic        [    DIST_W-1:0]                i_distance,
    input  logic        [   LAYER_W-1:0]                i_first_layer,
    input  logic        [   LAYER_W-1:0]                i_top_layer,
    input  logic        [MAX_LAYERS-1:0][ANC_SLOTS-1:0] i_anchor,
    // Pushes, the first from a peel while peeling
    input  logic        [           1:0]                i_push_valid,
    input  logic        [           1:0][   NODE_W-1:0] i_push_node,
    input  logic        [           1:0][   SLOT_W-1:0] i_push_slot,
    input  logic        [           1:0]                i_push_defect,
    input  logic                                        i_pop_enable,
    input  logic                                        i_peeling,
    // Two leaves ready to peel
    output logic        [           1:0]                o_req_valid,
    input  logic        [           1:0]                i_req_take,
    output logic        [           1:0][   NODE_W-1:0] o_req_node,
    output logic        [           1:0][   SLOT_W-1:0] o_req_slot,
    output logic        [           1:0]                o_req_defect,
    output logic        [           1:0][   NODE_W-1:0] o_req_other,
    output correction_t [           1:0]                o_req_corr,
    output logic        [           1:0]                o_req_anchor,
    output logic                                        o_empty
);

  localparam int unsigned ADDR_W = $clog2(QUEUE_WORDS);
  localparam int unsigned COUNT_W = $clog2(QUEUE_WORDS + 1);
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned FOUND_DEPTH = 4;

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [SLOT_W-1:0] slot;
    logic              defect;
  } leaf_t;
  localparam int unsigned LEAF_W = $bits(leaf_t);

  leaf_t       [             1:0]             push_leaf;
  logic        [      DIST_W-1:0]             distance_r;
  logic        [             1:0]             ram_en;
  logic        [             1:0]             ram_we;
  logic        [             1:0][ADDR_W-1:0] ram_addr;
  logic        [             1:0][LEAF_W-1:0] ram_wdata;
  logic        [      LEAF_W-1:0]             ram_rdata;
  logic        [      ADDR_W-1:0]             head_r;
  logic        [      ADDR_W-1:0]             tail_r;
  logic        [     COUNT_W-1:0]             count_r;
  logic                                       fetch;
  logic                                       fetch_r;
  logic                                       queue_push;

  // Prefetched leaves
  logic                                       skid_push;
  leaf_t                                      skid_in;
  logic                                       skid_ready;
  logic                                       skid_valid;
  leaf_t                                      skid_head;
  logic                                       skid_pop;
  logic        [SKID_COUNT_W-1:0]             skid_count;

  // Leaves found by peels
  logic                                       found_push;
  logic                                       found_ready;
  logic                                       found_valid;
  leaf_t                                      found_head;
  logic                                       found_pop;
  leaf_t                                      head;
  logic                                       head_valid;

  // Far end of the head leaf
  geom_shape_t                                geom_shape;
  geom_pos_t                                  geom_pos;
  logic        [ SPACE_SLOTS-1:0][ ANC_W-1:0] geom_anc;
  logic        [ SPACE_SLOTS-1:0][DATA_W-1:0] geom_data;
  logic        [      DATA_W-1:0]             geom_canon;
  logic        [ SPACE_SLOTS-1:0]             geom_bound;
  logic        [      DATA_W-1:0]             geom_second;
  logic        [      NODE_W-1:0]             head_other;
  correction_t                                head_corr;
  logic        [             1:0]             req_free;
  logic        [             1:0]             req_load;
  logic                                       head_pop;
  logic        [             1:0]             req_valid_r;
  leaf_t       [             1:0]             req_leaf_r;
  logic        [             1:0][NODE_W-1:0] req_other_r;
  correction_t [             1:0]             req_corr_r;
  logic        [             1:0]             req_anchor_r;

  amb_ram_2p #(
      .WORDS(QUEUE_WORDS),
      .WIDTH(LEAF_W)
  ) u_queue (
      .i_clk    (i_clk),
      .i_a_en   (ram_en[0]),
      .i_a_we   (ram_we[0]),
      .i_a_addr (ram_addr[0]),
      .i_a_wdata(ram_wdata[0]),
      .i_a_wmask({LEAF_W{1'b1}}),
      .o_a_rdata(),
      .i_b_en   (ram_en[1]),
      .i_b_we   (ram_we[1]),
      .i_b_addr (ram_addr[1]),
      .i_b_wdata(ram_wdata[1]),
      .i_b_wmask({LEAF_W{1'b1}}),
      .o_b_rdata(ram_rdata)
  );

  // Register the distance ahead of the geometry lookup. It is written only while the instance
  // is disabled, so the extra cycle is never seen.
  always_ff @(posedge i_clk) begin
    distance_r <= i_distance;
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      push_leaf[k] = '{node: i_push_node[k], slot: i_push_slot[k], defect: i_push_defect[k]};
    end
  end

  // Fetch ahead while the skid buffer has room for every read in flight
  assign fetch = i_pop_enable && !i_push_valid[1] && (count_r != '0) && (skid_count + SKID_COUNT_W'(fetch_r) < SKID_COUNT_W'(SKID_DEPTH));

  // Keep a leaf that a peel finds out of the queue while there is room. It is offered ahead of
  // the queued leaves, so that the peel of a chain does not wait behind the scanned leaves.
  assign found_push = i_peeling && i_push_valid[0] && found_ready;
  assign queue_push = i_push_valid[0] && !found_push;

  // Queue RAM: pushes on port A, then B, pops on port B
  always_comb begin
    ram_en    = '0;
    ram_we    = '0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (queue_push) begin
      ram_en[0]    = 1'b1;
      ram_we[0]    = 1'b1;
      ram_addr[0]  = tail_r;
      ram_wdata[0] = push_leaf[0];
    end
    if (i_push_valid[1]) begin
      ram_en[1]    = 1'b1;
      ram_we[1]    = 1'b1;
      ram_addr[1]  = tail_r + ADDR_W'(i_push_valid[0]);
      ram_wdata[1] = push_leaf[1];
    end else if (fetch) begin
      ram_en[1]   = 1'b1;
      ram_addr[1] = head_r;
    end
  end

  // Step the queue pointers
  always_ff @(posedge i_clk) begin
    logic [COUNT_W-1:0] count;
    logic [ ADDR_W-1:0] tail;
    if (!i_rst_n || i_flush) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
      fetch_r <= 1'b0;
    end else begin
      count = count_r;
      tail  = tail_r;
      for (int k = 0; k < 2; k++) begin
        if (k == 0 ? queue_push : i_push_valid[k]) begin
          count = count + 1'b1;
          tail  = tail + 1'b1;
        end
      end
      if (fetch) begin
        count = count - 1'b1;
        head_r <= head_r + 1'b1;
      end
      count_r <= count;
      tail_r  <= tail;
      fetch_r <= fetch;
    end
  end

  assign skid_push = fetch_r;
  assign skid_in   = leaf_t'(ram_rdata);

  amb_fifo #(
      .WIDTH     (LEAF_W),
      .DEPTH     (SKID_DEPTH),
      .INPUT_HOLD(1'b0)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(skid_push),
      .o_ready(skid_ready),
      .i_data (skid_in),
      .o_valid(skid_valid),
      .i_ready(skid_pop),
      .o_data (skid_head),
      .o_count(skid_count)
  );

  amb_fifo #(
      .WIDTH     (LEAF_W),
      .DEPTH     (FOUND_DEPTH),
      .INPUT_HOLD(1'b0)
  ) u_found (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(found_push),
      .o_ready(found_ready),
      .i_data (push_leaf[0]),
      .o_valid(found_valid),
      .i_ready(found_pop),
      .o_data (found_head),
      .o_count()
  );

  // Offer the found leaves first
  assign head       = found_valid ? found_head : skid_head;
  assign head_valid = found_valid || skid_valid;

  amb_geom_shape #(
      .TYPE(TYPE)
  ) u_geom_shape (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_distance  (distance_r),
      .o_shape     (geom_shape),
      .o_data_count(),
      .o_row0_mask (),
      .o_col0_mask ()
  );

  amb_geom_locate u_geom_locate (
      .i_width(geom_shape.width),
      .i_anc  (head.node[ANC_W-1:0]),
      .o_pos  (geom_pos)
  );

  amb_geom_anc #(
      .TYPE(TYPE)
  ) u_geom (
      .i_shape       (geom_shape),
      .i_anc         (head.node[ANC_W-1:0]),
      .i_pos         (geom_pos),
      .o_anc_valid   (),
      .o_slot_exists (),
      .o_slot_anc    (geom_anc),
      .o_corner_valid(),
      .o_corner_data (geom_data),
      .o_corner_bound(geom_bound),
      .o_bound_exists(),
      .o_bound_canon (geom_canon)
  );

  // Find the second boundary qubit, the highest boundary corner
  always_comb begin
    geom_second = geom_canon;
    for (int s = 0; s < SPACE_SLOTS; s++) begin
      if (geom_bound[s]) begin
        geom_second = geom_data[s];
      end
    end
  end

  // Find the far end and the correction of the head leaf
  always_comb begin
    logic [LAYER_W-1:0] layer;
    logic [  ANC_W-1:0] a;
    layer      = head.node[NODE_W-1:ANC_W];
    a          = head.node[ANC_W-1:0];
    head_other = BOUNDARY_NODE;
    head_corr  = '{kind: CORR_SPACE, layer: layer, index: '0};
    if (head.slot < SLOT_W'(SPACE_SLOTS)) begin
      head_other      = {layer, geom_anc[head.slot[1:0]]};
      head_corr.index = geom_data[head.slot[1:0]];
    end else if (head.slot == SLOT_BOUND) begin
      head_corr.index = geom_canon;
    end else if (head.slot == SLOT_BOUND_SECOND) begin
      head_corr.index = geom_second;
    end else if (head.slot == SLOT_DOWN) begin
      head_corr = '{kind: CORR_TIME, layer: layer - LAYER_W'(1), index: DATA_W'(a)};
      if (layer > i_first_layer) begin
        head_other = {layer - LAYER_W'(1), a};
      end
    end else begin
      head_corr = '{kind: CORR_TIME, layer: layer, index: DATA_W'(a)};
      if (layer < i_top_layer) begin
        head_other = {layer + LAYER_W'(1), a};
      end
    end
  end

  // Load the head leaf into a free request slot, the first one first
  always_comb begin
    req_free    = ~req_valid_r | i_req_take;
    req_load    = '0;
    req_load[0] = head_valid && req_free[0];
    req_load[1] = head_valid && !req_free[0] && req_free[1];
  end

  assign head_pop  = |req_load;
  assign found_pop = found_valid && head_pop;
  assign skid_pop  = !found_valid && skid_valid && head_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      req_valid_r <= '0;
    end else begin
      req_valid_r <= (req_valid_r & ~i_req_take) | req_load;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 2; k++) begin
      if (req_load[k]) begin
        req_leaf_r[k]   <= head;
        req_other_r[k]  <= head_other;
        req_corr_r[k]   <= head_corr;
        req_anchor_r[k] <= amb_peel_pkg::node_bit(i_anchor, head.node);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      o_req_node[k]   = req_leaf_r[k].node;
      o_req_slot[k]   = req_leaf_r[k].slot;
      o_req_defect[k] = req_leaf_r[k].defect;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req_other = req_other_r;
  assign o_req_corr = req_corr_r;
  assign o_req_anchor = req_anchor_r;
  assign o_empty      = (count_r == '0) && !fetch_r && !skid_valid && !found_valid && (req_valid_r == '0);

  // Assertions
`ifndef SYNTHESIS
  // Every node is pushed at most once a window, so the queue never wraps
  a_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= COUNT_W'(QUEUE_WORDS) && tail_r >= head_r)
  else $error("leaf queue overflow");

  a_second_push_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid[1] |-> !i_peeling)
  else $error("second leaf push while peeling");

  a_fetch_lands :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_r |-> skid_ready)
  else $error("prefetched leaf with a full skid buffer");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req_take & ~req_valid_r) == '0)
  else $error("leaf taken with no request");
`endif

endmodule

// Growth engine

module amb_grow
  import amb_pkg::DIST_W, amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::SLOT_COUNT, amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_DOWN, amb_pkg::SLOT_UP;
  import amb_pkg::WEIGHT_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::NODE_COUNT, amb_pkg::BOUNDARY_NODE;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::window_shape_t, amb_pkg::geom_shape_t;
  import amb_pkg::COUNT_W, amb_pkg::node_entry_t, amb_pkg::NODE_ENTRY_W;
  import amb_pkg::MAX_ANC, amb_pkg::cal_row_t, amb_pkg::cal_rows_t;
#(
    parameter  stab_type_e  TYPE        = TYPE_X,
    parameter  int unsigned LANES       = amb_pkg::LANES,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned BANK_WORDS  = NODE_COUNT / BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam int unsigned ENTRY_W     = NODE_ENTRY_W,
    localparam int unsigned PASS_W      = 16
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic          [    DIST_W-1:0]                                 i_distance,
    input  logic                                                           i_flush,
    input  logic                                                           i_launch,
    input  window_shape_t                                                  i_shape,
    // Nodes written by the load
    input  logic          [     BANKS-1:0]                                 i_node_valid,
    input  logic          [     BANKS-1:0][   NODE_W-1:0]                  i_node_addr,
    input  logic          [     BANKS-1:0]                                 i_node_defect,
    input  logic          [     BANKS-1:0]                                 i_node_zero,
    // Expanded calibration weights of this type
    input  cal_rows_t                                                      i_weights,
    // Node store
    output logic          [     BANKS-1:0][    PORTS-1:0]                  o_acc_en,
    output logic          [     BANKS-1:0][    PORTS-1:0]                  o_acc_we,
    output logic          [     BANKS-1:0][    PORTS-1:0][BANK_ADDR_W-1:0] o_acc_word,
    output logic          [     BANKS-1:0][    PORTS-1:0][    ENTRY_W-1:0] o_acc_wdata,
    input  logic          [     BANKS-1:0][    PORTS-1:0][    ENTRY_W-1:0] i_acc_rdata,
    // Root table requests and results
    output logic                                                           o_req_valid,
    input  logic                                                           i_req_ready,
    output logic          [     LANES-1:0]                                 o_req_lane,
    output logic          [     LANES-1:0]                                 o_req_query,
    output logic          [     LANES-1:0][   NODE_W-1:0]                  o_req_u,
    output logic          [     LANES-1:0][   NODE_W-1:0]                  o_req_v,
    output logic          [     LANES-1:0][   SLOT_W-1:0]                  o_req_slot,
    input  logic                                                           i_res_fire,
    input  logic          [     LANES-1:0]                                 i_res_lane,
    input  logic          [     LANES-1:0]                                 i_res_query,
    input  logic          [     LANES-1:0][   NODE_W-1:0]                  i_res_node,
    input  logic          [     LANES-1:0]                                 i_res_active,
    input  logic          [     LANES-1:0]                                 i_res_capped_odd,
    input  logic          [     LANES-1:0][   NODE_W-1:0]                  i_res_root,
    output logic          [MAX_LAYERS-1:0][ANC_SLOTS-1:0]                  o_anchor,
    // Status
    output logic                                                           o_done,
    output logic                                                           o_capped,
    output logic                                                           o_busy,
    output logic          [    PASS_W-1:0]                                 o_passes
);


  localparam int unsigned READS = SLOT_COUNT + 1;
  localparam int unsigned OWN = SLOT_COUNT;
  localparam int unsigned REPORTS = LANES * SLOT_COUNT;
  localparam int unsigned GROUP_COUNT_W = 16;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned STEP_MAX = (1 << WEIGHT_W) - 1;
  localparam int unsigned FUSED_LSB = 0;
  localparam int unsigned COUNT_LSB = SLOT_COUNT;

  typedef enum logic [2:0] {
    PHASE_IDLE  = 3'd0,
    PHASE_ZERO  = 3'd1,
    PHASE_QUERY = 3'd2,
    PHASE_GROW  = 3'd3,
    PHASE_DONE  = 3'd4,
    PHASE_LIMIT = 3'd5
  } phase_e;

  function automatic logic [SLOT_W-1:0] opposite(int slot);
    if (slot < SPACE_SLOTS) begin
      return SLOT_W'(SPACE_SLOTS - 1 - slot);
    end
    return (slot == int'(SLOT_DOWN)) ? SLOT_UP : SLOT_DOWN;
  endfunction

  // Phase and shape
  phase_e                                                         phase_r;
  phase_e                                                         phase_nxt;
  window_shape_t                                                  shape_r;
  logic          [      LAYER_W-1:0]                              first_layer;
  logic          [      LAYER_W-1:0]                              top_layer;
  logic                                                           capped_r;
  logic          [GROUP_COUNT_W-1:0]                              queries_sent_r;
  logic          [GROUP_COUNT_W-1:0]                              queries_back_r;
  logic                                                           scan_start;
  logic                                                           grow_start;
  logic          [       PASS_W-1:0]                              passes_r;

  // Step of the pass
  logic          [     WEIGHT_W-1:0]                              step_r;
  logic          [     WEIGHT_W-1:0]                              step_next;
  logic          [     STEP_MAX-1:0]                              limit_r;
  logic                                                           limit_stage_valid_r;
  logic          [        LANES-1:0][  STEP_MAX-1:0]              limit_stage_r;
  logic          [     STEP_MAX-1:0]                              limit_stage_any;

  // Bitmaps
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              zero_r;
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              cand_r;
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              front_r;
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              last_front_r;
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              anchor_r;
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              scan_rows;
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              slot_rows;
  logic          [    ANC_SLOTS-1:0]                              anc_mask;
  logic          [    ANC_SLOTS-1:0]                              cand_set_same;
  logic          [    ANC_SLOTS-1:0]                              cand_clear_same;
  logic          [    ANC_SLOTS-1:0]                              cand_set_down;
  logic          [    ANC_SLOTS-1:0]                              cand_set_up;
  geom_shape_t                                                    geom_shape;

  // Scan output
  logic                                                           scan_valid;
  logic          [      LAYER_W-1:0]                              scan_row;
  logic          [        LANES-1:0]                              scan_lane;
  logic          [        LANES-1:0][     ANC_W-1:0]              scan_anc;
  logic                                                           scan_take;
  logic                                                           scan_busy;

  // Limit scan of the newly active nodes, which follows the activity results
  logic                                                           limit_on;
  logic          [   MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              limit_rows;
  logic                                                           limit_valid;
  logic          [      LAYER_W-1:0]                              limit_row;
  logic          [        LANES-1:0]                              limit_lane;
  logic          [        LANES-1:0][     ANC_W-1:0]              limit_anc;
  logic                                                           limit_take;
  logic                                                           limit_busy;
  logic                                                           limit_start;
  logic                                                           limit_running_r;
  logic          [        LAYER_W:0]                              limit_next_r;
  logic          [        LAYER_W:0]                              limit_end_r;
  logic          [        LAYER_W:0]                              limit_ready;
  logic          [        LAYER_W:0]                              result_row_r;
  logic                                                           limit_idle;
  logic                                                           query_done;

  // Group offered to the read stage
  logic                                                           group_limit;
  logic                                                           group_limit_r;
  logic                                                           grow_r;
  logic                                                           first_pass_r;
  logic                                                           group_valid;
  logic          [      LAYER_W-1:0]                              group_row;
  logic          [        LANES-1:0]                              group_lane;
  logic          [        LANES-1:0][     ANC_W-1:0]              group_anc;

  // Slots of the scanned group
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              slot_exists;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              slot_boundary;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              slot_front;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              slot_below;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] slot_node;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] slot_peer;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] slot_forward;
  logic          [        LANES-1:0][     READS-1:0]              read_want;
  logic                                                           last_valid_r;

  // Read stage
  logic                                                           read_valid_r;
  logic                                                           read_zero_r;
  logic                                                           read_limit_r;
  logic                                                           read_first_r;
  logic          [      LAYER_W-1:0]                              read_row_r;
  logic          [        LANES-1:0]                              read_lane_r;
  logic          [        LANES-1:0][    NODE_W-1:0]              read_node_r;
  cal_row_t      [        LANES-1:0]                              read_weight_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              read_exists_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              read_boundary_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              read_front_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              read_below_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] read_peer_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] read_forward_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] read_other_r;
  logic          [        LANES-1:0][     READS-1:0]              read_need_r;
  logic          [        LANES-1:0][     READS-1:0]              read_wait_r;
  logic          [        LANES-1:0][     READS-1:0][ BANK_W-1:0] read_bank_r;
  logic          [        LANES-1:0][     READS-1:0]              read_port_r;
  logic          [        LANES-1:0][     READS-1:0][ENTRY_W-1:0] read_data_r;
  logic          [        LANES-1:0][     READS-1:0]              read_grant;
  logic          [        LANES-1:0][     READS-1:0][ BANK_W-1:0] read_grant_bank;
  logic          [        LANES-1:0][     READS-1:0]              read_grant_port;
  logic          [        LANES-1:0][     READS-1:0][ NODE_W-1:0] read_addr;
  logic                                                           read_complete;
  logic                                                           read_fresh_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][ENTRY_W-1:0] forward_data;
  logic                                                           read_advance;
  logic                                                           read_load;

  // Compute
  logic          [        LANES-1:0][SLOT_COUNT-1:0][COUNT_W-1:0] far_count;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              far_fused;
  node_entry_t   [        LANES-1:0]                              new_entry;
  logic          [        LANES-1:0][SLOT_COUNT-1:0]              new_report;
  logic          [        LANES-1:0]                              new_settled;
  logic          [        LANES-1:0][  STEP_MAX-1:0]              new_limit;

  // Write and report stage
  logic                                                           post_load;
  logic                                                           post_valid_r;
  logic          [        LANES-1:0]                              post_write_r;
  logic          [        LANES-1:0][    NODE_W-1:0]              post_node_r;
  node_entry_t   [        LANES-1:0]                              post_entry_r;
  logic          [        LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] post_other_r;
  logic          [      REPORTS-1:0]                              report_r;
  logic          [      REPORTS-1:0]                              report_left;
  logic          [        LANES-1:0]                              report_lane;
  logic          [        LANES-1:0][   REPORTS-1:0]              report_pick;
  logic          [        LANES-1:0]                              write_grant;
  logic                                                           post_free;
  logic                                                           pipe_empty;

  // Row, ancilla and node helpers
  // A window with no layers of this type (a final window at round 0) scans no row.
  assign first_layer = shape_r.bottom_open ? LAYER_W'(1) : LAYER_W'(0);
  assign top_layer   = (shape_r.layers == '0) ? '0 : shape_r.layers - LAYER_W'(1);

  always_comb begin
    for (int a = 0; a < ANC_SLOTS; a++) begin
      anc_mask[a] = (ANC_W'(a) < geom_shape.anc_count);
    end
    for (int r = 0; r < MAX_LAYERS; r++) begin
      logic [ANC_SLOTS-1:0] row;
      case (phase_r)
        PHASE_ZERO:  row = zero_r[r];
        PHASE_QUERY: row = cand_r[r];
        default:     row = front_r[r];
      endcase
      scan_rows[r] = (LAYER_W'(r) >= first_layer && LAYER_W'(r) < shape_r.layers) ? (row & anc_mask)
          : '0;
      limit_rows[r] = (LAYER_W'(r) >= first_layer && LAYER_W'(r) < shape_r.layers
          && (LAYER_W + 1)'(r) >= limit_next_r && (LAYER_W + 1)'(r) < limit_end_r)
          ? (front_r[r] & ~last_front_r[r] & anc_mask) : '0;
      slot_rows[r] = group_limit ? (front_r[r] | last_front_r[r]) : front_r[r];
    end
  end

  amb_grow_iter #(
      .LANES(LANES)
  ) u_iter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(scan_start),
      .i_stop (i_flush),
      .i_rows (scan_rows),
      .i_take (scan_take),
      .o_valid(scan_valid),
      .o_row  (scan_row),
      .o_lane (scan_lane),
      .o_anc  (scan_anc),
      .o_busy (scan_busy)
  );

  // Rows below the latest activity result are final, because results come back in request order.
  // The limit scan takes a row once the row above it is final.
  always_comb begin
    limit_ready = '0;
    if (phase_r == PHASE_LIMIT) begin
      limit_ready = (LAYER_W + 1)'(MAX_LAYERS);
    end else if (!query_done && result_row_r > (LAYER_W + 1)'(1)) begin
      limit_ready = result_row_r - (LAYER_W + 1)'(1);
    end
  end

  assign limit_idle  = !limit_running_r && !limit_busy;
  assign limit_start = limit_on && limit_idle && limit_ready > limit_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_running_r <= 1'b0;
      limit_next_r    <= '0;
      limit_end_r     <= '0;
      result_row_r    <= '0;
    end else begin
      if (phase_r != PHASE_QUERY && phase_nxt == PHASE_QUERY) begin
        limit_next_r <= '0;
        result_row_r <= '0;
      end else if (limit_start) begin
        limit_running_r <= 1'b1;
        limit_end_r     <= limit_ready;
      end else if (limit_running_r && !limit_busy) begin
        limit_running_r <= 1'b0;
        limit_next_r    <= limit_end_r;
      end
      if (i_res_fire && phase_r == PHASE_QUERY && (i_res_query & i_res_lane) != '0) begin
        result_row_r <= {1'b0, i_res_node[0][NODE_W-1:ANC_W]};
      end
    end
  end

  amb_grow_iter #(
      .LANES(LANES)
  ) u_limit_iter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(limit_start),
      .i_stop (i_flush),
      .i_rows (limit_rows),
      .i_take (limit_take),
      .o_valid(limit_valid),
      .o_row  (limit_row),
      .o_lane (limit_lane),
      .o_anc  (limit_anc),
      .o_busy (limit_busy)
  );

  // Offer the limit scan's groups to the read stage during and after the activity queries
  assign group_limit = group_limit_r;
  assign group_valid = group_limit ? limit_valid : scan_valid && phase_r != PHASE_QUERY;
  assign group_row   = group_limit ? limit_row : scan_row;
  assign group_lane  = group_limit ? limit_lane : scan_lane;
  assign group_anc   = group_limit ? limit_anc : scan_anc;

  // Geometry and slots of the scanned group
  amb_geom_shape #(
      .TYPE(TYPE)
  ) u_shape (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_distance  (i_distance),
      .o_shape     (geom_shape),
      .o_data_count(),
      .o_row0_mask (),
      .o_col0_mask ()
  );

  amb_grow_slots #(
      .TYPE (TYPE),
      .LANES(LANES)
  ) u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shape        (geom_shape),
      .i_grow         (grow_r),
      .i_limit        (group_limit),
      .i_first_pass   (first_pass_r),
      .i_first_layer  (first_layer),
      .i_top_layer    (top_layer),
      .i_bottom_open  (shape_r.bottom_open),
      .i_top_open     (shape_r.top_open),
      .i_front        (slot_rows),
      .i_row          (group_row),
      .i_lane         (group_valid ? group_lane : '0),
      .i_anc          (group_anc),
      .i_last_valid   (last_valid_r),
      .i_last_lane    (read_lane_r),
      .i_last_exists  (read_exists_r),
      .i_last_boundary(read_boundary_r),
      .i_last_other   (read_other_r),
      .o_exists       (slot_exists),
      .o_boundary     (slot_boundary),
      .o_front        (slot_front),
      .o_below        (slot_below),
      .o_node         (slot_node),
      .o_peer         (slot_peer),
      .o_forward      (slot_forward),
      .o_read_want    (read_want)
  );

  assign read_complete = read_valid_r && (read_need_r == '0) && (read_wait_r == '0);
  assign read_advance = read_complete && post_free;
  assign read_load = group_valid && (!read_valid_r || read_advance);
  assign scan_take = (phase_r == PHASE_QUERY) ? scan_valid && i_req_ready : read_load && !group_limit;
  assign limit_take = read_load && group_limit;

  // Node store ports, own writes ahead of reads
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < READS; k++) begin
        read_addr[lane][k] = (k == OWN) ? read_node_r[lane] : read_other_r[lane][k];
      end
    end
  end

  amb_grow_ports #(
      .LANES(LANES)
  ) u_ports (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write_valid(post_valid_r),
      .i_write_lane (post_write_r),
      .i_write_node (post_node_r),
      .i_write_entry(post_entry_r),
      .o_write_grant(write_grant),
      .i_read_valid (read_valid_r),
      .i_read_need  (read_need_r),
      .i_read_node  (read_addr),
      .o_read_grant (read_grant),
      .o_read_bank  (read_grant_bank),
      .o_read_port  (read_grant_port),
      .o_acc_en     (o_acc_en),
      .o_acc_we     (o_acc_we),
      .o_acc_word   (o_acc_word),
      .o_acc_wdata  (o_acc_wdata)
  );

  // Read stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_valid_r <= 1'b0;
      read_need_r  <= '0;
      read_wait_r  <= '0;
    end else if (read_load) begin
      read_valid_r <= 1'b1;
      read_need_r  <= read_want;
      read_wait_r  <= '0;
    end else begin
      if (read_advance) begin
        read_valid_r <= 1'b0;
      end
      read_need_r <= read_need_r & ~read_grant;
      read_wait_r <= read_grant;
    end
  end


  // Remember that the last group loaded belongs to this growth scan
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || scan_start) begin
      last_valid_r <= 1'b0;
    end else if (read_load) begin
      last_valid_r <= (phase_r == PHASE_GROW);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_load) begin
      read_zero_r     <= (phase_r == PHASE_ZERO);
      read_limit_r    <= group_limit;
      read_first_r    <= first_pass_r;
      read_row_r      <= group_row;
      read_lane_r     <= group_lane;
      read_exists_r   <= slot_exists;
      read_boundary_r <= slot_boundary;
      read_front_r    <= slot_front;
      read_below_r    <= slot_below;
      read_peer_r     <= slot_peer;
      read_forward_r  <= slot_forward;
      read_other_r    <= slot_node;
      for (int lane = 0; lane < LANES; lane++) begin
        read_node_r[lane] <= {group_row, group_anc[lane]};
        read_weight_r[lane] <= (group_anc[lane] < ANC_W'(MAX_ANC)) ? i_weights[group_anc[lane]] : '0;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < READS; k++) begin
        if (read_grant[lane][k]) begin
          read_bank_r[lane][k] <= read_grant_bank[lane][k];
          read_port_r[lane][k] <= read_grant_port[lane][k];
        end
        if (read_wait_r[lane][k]) begin
          read_data_r[lane][k] <= i_acc_rdata[read_bank_r[lane][k]][read_port_r[lane][k]];
        end else if (read_fresh_r && k < SLOT_COUNT && read_forward_r[lane][k%SLOT_COUNT] != '0) begin
          read_data_r[lane][k] <= forward_data[lane][k%SLOT_COUNT];
        end
      end
    end
  end

  // Take far ends of the group before from the write stage
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        forward_data[lane][s] = '0;
        for (int p = 0; p < LANES; p++) begin
          if (read_forward_r[lane][s][p]) begin
            forward_data[lane][s] = forward_data[lane][s] | post_entry_r[p];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_fresh_r <= 1'b0;
    end else begin
      read_fresh_r <= read_load;
    end
  end

  // Far end of every slot, with no count or fusion before the first pass
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        logic [SLOT_W-1:0] far_slot;
        far_slot           = opposite(s);
        far_count[lane][s] = read_data_r[lane][s][COUNT_LSB+COUNT_W*int'(far_slot)+:COUNT_W];
        far_fused[lane][s] = read_data_r[lane][s][FUSED_LSB+int'(far_slot)];
        if (read_boundary_r[lane][s] || (read_limit_r && read_first_r)) begin
          far_count[lane][s] = '0;
          far_fused[lane][s] = 1'b0;
        end
      end
    end
  end

  // Grow every unfused slot by the step and find the edges that fuse
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [SLOT_COUNT-1:0] peer;

    always_comb begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        peer[s] = (read_peer_r[lane][s] != '0);
      end
    end

    amb_grow_lane u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_check    (read_advance && read_lane_r[lane]),
        .i_zero     (read_zero_r),
        .i_limit    (read_limit_r),
        .i_step     (step_r),
        .i_own      (node_entry_t'(read_data_r[lane][OWN])),
        .i_weight   (read_weight_r[lane]),
        .i_exists   (read_exists_r[lane]),
        .i_boundary (read_boundary_r[lane]),
        .i_front    (read_front_r[lane]),
        .i_below    (read_below_r[lane]),
        .i_peer     (peer),
        .i_far_count(far_count[lane]),
        .i_far_fused(far_fused[lane]),
        .o_entry    (new_entry[lane]),
        .o_report   (new_report[lane]),
        .o_settled  (new_settled[lane]),
        .o_limit    (new_limit[lane])
    );
  end

  // Step limits of a finished group, merged into the running limit a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_stage_valid_r <= 1'b0;
    end else begin
      limit_stage_valid_r <= read_advance && !read_zero_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        limit_stage_r[lane] <= read_lane_r[lane] ? new_limit[lane] : '0;
      end
    end
  end

  always_comb begin
    limit_stage_any = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      limit_stage_any = limit_stage_any | limit_stage_r[lane];
    end
  end

  // Take the smallest limit as the step, and one where no edge sets a limit
  always_comb begin
    step_next = WEIGHT_W'(1);
    for (int j = STEP_MAX - 1; j >= 0; j--) begin
      if (limit_r[j]) begin
        step_next = WEIGHT_W'(j + 1);
      end
    end
  end

  // The limits of a growth scan hold for the next pass, together with those of its new nodes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_r <= '0;
      step_r  <= WEIGHT_W'(1);
    end else if (i_launch && phase_r == PHASE_IDLE) begin
      limit_r <= '0;
    end else if (grow_start) begin
      limit_r <= '0;
      step_r  <= step_next;
    end else if (limit_stage_valid_r) begin
      limit_r <= limit_r | limit_stage_any;
    end
  end

  // Write and report stage
  assign post_free = !post_valid_r || ((post_write_r & ~write_grant) == '0 && report_left == '0
      && (report_r == '0 || i_req_ready));
  assign post_load = read_advance && !read_limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      post_valid_r <= 1'b0;
      post_write_r <= '0;
      report_r     <= '0;
    end else if (post_load) begin
      post_valid_r <= 1'b1;
      post_write_r <= read_zero_r ? '0 : read_lane_r;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int s = 0; s < SLOT_COUNT; s++) begin
          report_r[lane*SLOT_COUNT+s] <= read_lane_r[lane] && new_report[lane][s];
        end
      end
    end else begin
      post_write_r <= post_write_r & ~write_grant;
      if (o_req_valid && i_req_ready && phase_r != PHASE_QUERY) begin
        report_r <= report_left;
      end
      if (post_free) begin
        post_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (post_load) begin
      post_node_r  <= read_node_r;
      post_entry_r <= new_entry;
      post_other_r <= read_other_r;
    end
  end

  // Send the lowest pending reports, up to one a lane
  always_comb begin
    logic [REPORTS-1:0] pending;
    pending = report_r;
    for (int lane = 0; lane < LANES; lane++) begin
      report_pick[lane] = pending & (~pending + 1'b1);
      report_lane[lane] = (pending != '0);
      pending           = pending & (pending - 1'b1);
    end
    report_left = pending;
  end

  // Root table requests: queries straight from the scan, unions from the reports
  // Each pick is one-hot or empty, so the request fields are OR-ed over the report positions.
  always_comb begin
    o_req_valid = 1'b0;
    o_req_lane  = '0;
    o_req_query = '0;
    o_req_u     = '0;
    o_req_v     = '0;
    o_req_slot  = '0;
    if (phase_r == PHASE_QUERY) begin
      o_req_valid = scan_valid;
      o_req_lane  = scan_lane;
      o_req_query = scan_lane;
      for (int lane = 0; lane < LANES; lane++) begin
        o_req_u[lane] = {scan_row, scan_anc[lane]};
      end
    end else begin
      o_req_valid = post_valid_r && (report_r != '0);
      o_req_lane  = report_lane;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int source = 0; source < LANES; source++) begin
          for (int slot = 0; slot < SLOT_COUNT; slot++) begin
            if (report_pick[lane][source*SLOT_COUNT+slot]) begin
              o_req_u[lane]    = o_req_u[lane] | post_node_r[source];
              o_req_v[lane]    = o_req_v[lane] | post_other_r[source][slot];
              o_req_slot[lane] = o_req_slot[lane] | SLOT_W'(slot);
            end
          end
        end
      end
    end
  end

  assign pipe_empty = !read_valid_r && !post_valid_r && !limit_stage_valid_r;
  assign query_done = !scan_busy && queries_sent_r == queries_back_r;

  // Skip the limit scan once an edge limits the step to one
  assign limit_on   = (phase_r == PHASE_QUERY || phase_r == PHASE_LIMIT) && !limit_r[0];

  // Phase sequence: zero-weight fusion, then activity, step limit and growth in turn
  always_comb begin
    phase_nxt  = phase_r;
    scan_start = 1'b0;
    grow_start = 1'b0;
    case (phase_r)
      PHASE_IDLE: begin
        if (i_launch) begin
          phase_nxt  = PHASE_ZERO;
          scan_start = 1'b1;
        end
      end
      PHASE_ZERO, PHASE_GROW: begin
        if (!scan_busy && pipe_empty) begin
          phase_nxt  = PHASE_QUERY;
          scan_start = 1'b1;
        end
      end
      // Wait for the limit scan of the rows already final, then finish it over the rest
      PHASE_QUERY: begin
        if (query_done && limit_idle && pipe_empty) begin
          if (front_r == '0) begin
            phase_nxt = PHASE_DONE;
          end else if (limit_on) begin
            phase_nxt = PHASE_LIMIT;
          end else begin
            phase_nxt  = PHASE_GROW;
            scan_start = 1'b1;
            grow_start = 1'b1;
          end
        end
      end
      PHASE_LIMIT: begin
        if (limit_idle && pipe_empty && (limit_next_r == (LAYER_W + 1)'(MAX_LAYERS) || !limit_on)) begin
          phase_nxt  = PHASE_GROW;
          scan_start = 1'b1;
          grow_start = 1'b1;
        end
      end
      default: phase_nxt = PHASE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r        <= PHASE_IDLE;
      capped_r       <= 1'b0;
      queries_sent_r <= '0;
      queries_back_r <= '0;
    end else begin
      phase_r <= phase_nxt;
      if (phase_r != PHASE_QUERY && phase_nxt == PHASE_QUERY) begin
        capped_r <= 1'b0;
      end else if (i_res_fire && phase_r == PHASE_QUERY && (i_res_capped_odd & i_res_lane) != '0) begin
        capped_r <= 1'b1;
      end
      if (phase_r == PHASE_QUERY && o_req_valid && i_req_ready) begin
        queries_sent_r <= queries_sent_r + 1'b1;
      end
      if (i_res_fire && (i_res_query & i_res_lane) != '0) begin
        queries_back_r <= queries_back_r + 1'b1;
      end
    end
  end

  // Decode the phase ahead for the paths through the geometry of the scanned group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      group_limit_r <= 1'b0;
      grow_r        <= 1'b0;
      first_pass_r  <= 1'b1;
    end else begin
      group_limit_r <= (phase_nxt == PHASE_QUERY || phase_nxt == PHASE_LIMIT);
      grow_r        <= (phase_nxt == PHASE_GROW);
      if (i_launch && phase_r == PHASE_IDLE) begin
        first_pass_r <= 1'b1;
      end else if (grow_start) begin
        first_pass_r <= 1'b0;
      end
    end
  end

  // Count the passes of the window, kept after it ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passes_r <= '0;
    end else if (i_launch && phase_r == PHASE_IDLE) begin
      passes_r <= '0;
    end else if (grow_start && passes_r != '1) begin
      passes_r <= passes_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch && phase_r == PHASE_IDLE) begin
      shape_r <= i_shape;
    end
  end

  // Collect the candidate changes of a finished group by row
  // A settled node is cleared unless a later lane of the group fuses an edge to it, which keeps
  // the order of the lane-by-lane updates.
  always_comb begin
    logic [ANC_SLOTS-1:0] own;
    logic [ANC_SLOTS-1:0] lane_set;
    logic [ANC_SLOTS-1:0] set_later;
    cand_set_same   = '0;
    cand_clear_same = '0;
    cand_set_down   = '0;
    cand_set_up     = '0;
    set_later       = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      own                               = '0;
      own[read_node_r[lane][ANC_W-1:0]] = 1'b1;
      lane_set                          = '0;
      if (read_lane_r[lane] && !read_limit_r) begin
        if (read_zero_r && new_report[lane] != '0) begin
          cand_set_same = cand_set_same | own;
        end
        if (!read_zero_r && new_settled[lane]) begin
          cand_clear_same = cand_clear_same | (own & ~set_later);
        end
        for (int s = 0; s < SPACE_SLOTS; s++) begin
          if (new_report[lane][s] && !read_boundary_r[lane][s]) begin
            lane_set[read_other_r[lane][s][ANC_W-1:0]] = 1'b1;
          end
        end
        if (new_report[lane][SLOT_DOWN] && !read_boundary_r[lane][SLOT_DOWN]) begin
          cand_set_down[read_node_r[lane][ANC_W-1:0]] = 1'b1;
        end
        if (new_report[lane][SLOT_UP] && !read_boundary_r[lane][SLOT_UP]) begin
          cand_set_up[read_node_r[lane][ANC_W-1:0]] = 1'b1;
        end
      end
      cand_set_same = cand_set_same | lane_set;
      set_later     = set_later | lane_set;
    end
  end

  // Bitmaps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      zero_r       <= '0;
      cand_r       <= '0;
      front_r      <= '0;
      last_front_r <= '0;
      anchor_r     <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_node_valid[b] && i_node_zero[b]) begin
          zero_r[i_node_addr[b][NODE_W-1:ANC_W]][i_node_addr[b][ANC_W-1:0]] <= 1'b1;
        end
      end
      if (phase_r != PHASE_QUERY && phase_nxt == PHASE_QUERY) begin
        front_r      <= '0;
        last_front_r <= front_r;
        anchor_r     <= '0;
      end
      if (i_res_fire && phase_r == PHASE_QUERY) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_res_lane[lane] && i_res_query[lane] && i_res_active[lane]) begin
            front_r[i_res_node[lane][NODE_W-1:ANC_W]][i_res_node[lane][ANC_W-1:0]] <= 1'b1;
          end
          if (i_res_lane[lane] && i_res_query[lane] && i_res_capped_odd[lane]) begin
            anchor_r[i_res_root[lane][NODE_W-1:ANC_W]][i_res_root[lane][ANC_W-1:0]] <= 1'b1;
          end
        end
      end
      // Update the candidates row by row
      for (int r = 0; r < MAX_LAYERS; r++) begin
        logic [ANC_SLOTS-1:0] row;
        row = cand_r[r];
        for (int b = 0; b < BANKS; b++) begin
          if (i_node_valid[b] && i_node_defect[b]
              && i_node_addr[b][NODE_W-1:ANC_W] == LAYER_W'(r)) begin
            row[i_node_addr[b][ANC_W-1:0]] = 1'b1;
          end
        end
        // A node in the cluster of B never grows again
        if (i_res_fire && phase_r == PHASE_QUERY) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (i_res_lane[lane] && i_res_query[lane] && i_res_root[lane] == BOUNDARY_NODE
                && i_res_node[lane][NODE_W-1:ANC_W] == LAYER_W'(r)) begin
              row[i_res_node[lane][ANC_W-1:0]] = 1'b0;
            end
          end
        end
        if (read_advance && int'(read_row_r) == r) begin
          row = (row | cand_set_same) & ~cand_clear_same;
        end
        if (read_advance && int'(read_row_r) == r + 1) begin
          row = row | cand_set_down;
        end
        if (read_advance && int'(read_row_r) + 1 == r) begin
          row = row | cand_set_up;
        end
        cand_r[r] <= row;
      end
    end
  end

  // Roots of odd capped clusters from the last activity pass, kept by the peeling engine
  assign o_anchor = anchor_r;
  assign o_done   = (phase_r == PHASE_DONE);
  assign o_capped = capped_r;
  assign o_busy   = (phase_r != PHASE_IDLE);
  assign o_passes = passes_r;

  // Assertions
`ifndef SYNTHESIS
  a_launch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> phase_r == PHASE_IDLE)
  else $error("growth engine launched while busy");

  a_result_query_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_res_fire && (i_res_query & i_res_lane) != '0 |-> phase_r == PHASE_QUERY)
  else $error("activity result outside the query phase");

  a_reports_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && phase_r != PHASE_QUERY |-> report_lane[0])
  else $error("report group without a first lane");

  a_phase_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      group_limit_r == (phase_r == PHASE_QUERY || phase_r == PHASE_LIMIT)
      && grow_r == (phase_r == PHASE_GROW))
  else $error("decoded phase flags out of step with the phase");

  a_first_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PHASE_IDLE |-> first_pass_r == (passes_r == '0))
  else $error("first pass flag out of step with the pass count");

  a_step_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PHASE_GROW |-> step_r != '0)
  else $error("growth pass with a step of zero");

  a_limit_scan_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_advance && read_limit_r |-> !post_load)
  else $error("step limit scan wrote or reported");

  a_limit_rows_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_load && group_limit && phase_r == PHASE_QUERY |-> (LAYER_W + 1)'(group_row) + 2
      <= result_row_r)
  else $error("limit scan read row %0d before the activity of the row above was final", group_row);
`endif

endmodule

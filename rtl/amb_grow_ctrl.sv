// Growth engine control

module amb_grow_ctrl
  import amb_pkg::DIST_W, amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::MAX_DISTANCE, amb_pkg::MAX_ANC;
  import amb_pkg::SLOT_COUNT, amb_pkg::SPACE_SLOTS;
  import amb_pkg::WEIGHT_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::BOUNDARY_NODE;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::window_shape_t, amb_pkg::geom_shape_t;
  import amb_pkg::joined_t, amb_pkg::cal_row_t, amb_pkg::cal_rows_t;
#(
    parameter  stab_type_e  TYPE     = TYPE_X,
    parameter  int unsigned LANES    = amb_pkg::LANES,
    localparam int unsigned BANKS    = 4,
    localparam int unsigned PASS_W   = 16,
    localparam int unsigned STEP_MAX = (1 << WEIGHT_W) - 1
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic          [    DIST_W-1:0]                             i_distance,
    input  cal_rows_t                                                  i_weights,
    input  logic                                                       i_flush,
    input  logic                                                       i_bitmap_clear,
    input  logic                                                       i_launch,
    input  logic                                                       i_restart,
    input  window_shape_t                                              i_shape,
    // Nodes written by the load
    input  logic          [     BANKS-1:0]                             i_node_valid,
    input  logic          [     BANKS-1:0][     NODE_W-1:0]            i_node_addr,
    input  logic          [     BANKS-1:0]                             i_node_defect,
    input  logic          [     BANKS-1:0]                             i_node_zero,
    input  logic          [     BANKS-1:0]                             i_zero_add_valid,
    input  logic          [     BANKS-1:0][     NODE_W-1:0]            i_zero_add_node,
    // Defect replay ahead of a second pass
    input  logic                                                       i_replay_start,
    output logic          [     BANKS-1:0]                             o_replay_valid,
    output logic          [     BANKS-1:0][     NODE_W-1:0]            o_replay_node,
    output logic                                                       o_replay_busy,
    // Root table requests and results
    output logic                                                       o_req_valid,
    input  logic                                                       i_req_ready,
    output logic          [     LANES-1:0]                             o_req_lane,
    output logic          [     LANES-1:0]                             o_req_query,
    output logic          [     LANES-1:0][     NODE_W-1:0]            o_req_u,
    output logic          [     LANES-1:0][     NODE_W-1:0]            o_req_v,
    output logic          [     LANES-1:0][     SLOT_W-1:0]            o_req_slot,
    input  logic                                                       i_res_fire,
    input  logic          [     LANES-1:0]                             i_res_lane,
    input  logic          [     LANES-1:0]                             i_res_query,
    input  logic          [     LANES-1:0][     NODE_W-1:0]            i_res_node,
    input  logic          [     LANES-1:0]                             i_res_active,
    input  logic          [     LANES-1:0]                             i_res_capped_odd,
    input  logic          [     LANES-1:0][     NODE_W-1:0]            i_res_root,
    input  joined_t       [     LANES-1:0]                             i_res_joined,
    output logic          [MAX_LAYERS-1:0][  ANC_SLOTS-1:0]            o_anchor,
    // Scan state to the pipeline
    output geom_shape_t                                                o_geom,
    output logic          [   LAYER_W-1:0]                             o_first_layer,
    output logic          [   LAYER_W-1:0]                             o_top_layer,
    output logic                                                       o_bottom_open,
    output logic                                                       o_top_open,
    output logic          [MAX_LAYERS-1:0][  ANC_SLOTS-1:0]            o_front,
    output logic                                                       o_scan_start,
    output logic          [  WEIGHT_W-1:0]                             o_step,
    // Group offer
    output logic                                                       o_group_valid,
    input  logic                                                       i_group_take,
    output logic          [   LAYER_W-1:0]                             o_group_row,
    output logic          [     LANES-1:0]                             o_group_lane,
    output logic          [     LANES-1:0][      ANC_W-1:0]            o_group_anc,
    output cal_row_t      [     LANES-1:0]                             o_group_weight,
    output logic                                                       o_group_zero,
    output logic                                                       o_group_limit,
    output logic                                                       o_group_grow,
    output logic                                                       o_group_first,
    // Retired groups, in group order
    input  logic                                                       i_retire_valid,
    input  logic                                                       i_retire_zero,
    input  logic                                                       i_retire_limit,
    input  logic          [   LAYER_W-1:0]                             i_retire_row,
    input  logic          [     LANES-1:0]                             i_retire_lane,
    input  logic          [     LANES-1:0][      ANC_W-1:0]            i_retire_anc,
    input  logic          [     LANES-1:0][ SLOT_COUNT-1:0]            i_retire_report,
    input  logic          [     LANES-1:0]                             i_retire_settled,
    input  logic          [     LANES-1:0][ SLOT_COUNT-1:0]            i_retire_boundary,
    input  logic          [     LANES-1:0][SPACE_SLOTS-1:0][ANC_W-1:0] i_retire_far,
    input  logic          [     LANES-1:0][   STEP_MAX-1:0]            i_retire_limit_mask,
    input  logic                                                       i_pipe_idle,
    // Union requests of the pipeline
    input  logic                                                       i_union_valid,
    output logic                                                       o_union_ready,
    input  logic          [     LANES-1:0]                             i_union_lane,
    input  logic          [     LANES-1:0][     NODE_W-1:0]            i_union_u,
    input  logic          [     LANES-1:0][     NODE_W-1:0]            i_union_v,
    input  logic          [     LANES-1:0][     SLOT_W-1:0]            i_union_slot,
    // Status
    output logic                                                       o_done,
    output logic                                                       o_capped,
    output logic                                                       o_busy,
    output logic          [    PASS_W-1:0]                             o_passes
);

  localparam int unsigned GROUP_COUNT_W = 16;

  typedef enum logic [2:0] {
    PHASE_IDLE  = 3'd0,
    PHASE_ZERO  = 3'd1,
    PHASE_QUERY = 3'd2,
    PHASE_GROW  = 3'd3,
    PHASE_DONE  = 3'd4,
    PHASE_LIMIT = 3'd5
  } phase_e;

  typedef enum logic [1:0] {
    SCAN_ZERO  = 2'd0,
    SCAN_QUERY = 2'd1,
    SCAN_GROW  = 2'd2
  } scan_e;

  // Phase and shape
  logic          [       DIST_W-1:0]                distance_r;
  phase_e                                           phase_r;
  phase_e                                           phase_nxt;
  window_shape_t                                    shape_r;
  logic          [   MAX_LAYERS-1:0]                window_rows_r;
  logic          [      LAYER_W-1:0]                first_layer;
  logic          [      LAYER_W-1:0]                top_layer;
  logic                                             capped_r;
  logic          [GROUP_COUNT_W-1:0]                queries_sent_r;
  logic          [GROUP_COUNT_W-1:0]                queries_back_r;
  logic                                             scan_start;
  scan_e                                            scan_kind;
  scan_e                                            scan_kind_r;
  logic                                             grow_start;
  logic          [       PASS_W-1:0]                passes_r;

  // Unions of the pass and the nodes they make queried again
  logic          [GROUP_COUNT_W-1:0]                unions_sent_r;
  logic          [GROUP_COUNT_W-1:0]                unions_back_r;
  logic                                             union_result;
  logic                                             query_result;
  logic                                             joined_active_r;
  logic                                             joined_inactive_r;
  logic                                             joined_active_now;
  logic                                             joined_inactive_now;
  logic                                             settle;
  logic          [              1:0]                joined_seen_r;
  logic                                             joined_changed;
  logic                                             query_restart;
  logic                                             query_open;
  logic                                             query_started_r;
  logic                                             growth_scan_r;
  logic                                             front_final;
  logic                                             any_fresh;
  logic                                             any_front;
  logic                                             any_back;
  logic                                             requery_none;
  logic                                             front_any;

  // Step of the pass
  logic          [     WEIGHT_W-1:0]                step;
  logic                                             limit_stage_valid;

  // Bitmaps
  logic          [   MAX_LAYERS-1:0][ANC_SLOTS-1:0] scan_rows;
  logic          [   MAX_LAYERS-1:0]                scan_rows_busy;
  logic          [   MAX_LAYERS-1:0][ANC_SLOTS-1:0] new_rows;
  logic          [   MAX_LAYERS-1:0]                new_rows_busy;
  logic          [   MAX_LAYERS-1:0][ANC_SLOTS-1:0] slot_rows;
  logic          [    ANC_SLOTS-1:0]                anc_mask;
  logic          [    ANC_SLOTS-1:0]                anc_mask_r;
  geom_shape_t                                      geom_shape;

  // Scan output
  logic                                             scan_valid;
  logic          [      LAYER_W-1:0]                scan_row;
  logic          [        LANES-1:0]                scan_lane;
  logic          [        LANES-1:0][    ANC_W-1:0] scan_anc;
  logic          [        LANES-1:0][ANC_SLOTS-1:0] scan_anc_hot;
  cal_row_t      [        LANES-1:0]                scan_weight;
  logic                                             scan_take;
  logic                                             scan_busy;

  // Limit scan of the newly active nodes, which follows the activity results
  logic                                             limit_on;
  logic                                             limit_valid;
  logic          [      LAYER_W-1:0]                limit_row;
  logic          [        LANES-1:0]                limit_lane;
  logic          [        LANES-1:0][    ANC_W-1:0] limit_anc;
  logic          [        LANES-1:0][ANC_SLOTS-1:0] limit_anc_hot;
  cal_row_t      [        LANES-1:0]                limit_weight;
  logic                                             limit_take;
  logic                                             limit_busy;
  logic                                             limit_rows_done;
  logic                                             query_entry;
  logic                                             query_exit;
  logic                                             launch;
  logic                                             limit_idle;
  logic                                             query_done;

  // Group offered to the read stage
  logic                                             group_limit;
  logic                                             group_limit_r;
  logic                                             grow_r;
  logic                                             first_pass_r;
  logic                                             group_valid;
  logic          [      LAYER_W-1:0]                group_row;
  logic          [        LANES-1:0]                group_lane;
  logic          [        LANES-1:0][    ANC_W-1:0] group_anc;
  logic                                             pipe_empty;

  // Roots of the results for the bitmaps
  logic          [        LANES-1:0][   NODE_W-1:0] res_root;
  logic          [        LANES-1:0]                res_root_valid;
  logic          [        LANES-1:0]                res_boundary;

  // Rows and ancillas of the window
  // A window with no layers of this type (a final window at round 0) scans no row.
  assign first_layer = shape_r.bottom_open ? LAYER_W'(1) : LAYER_W'(0);
  assign top_layer   = (shape_r.layers == '0) ? '0 : shape_r.layers - LAYER_W'(1);

  always_comb begin
    for (int a = 0; a < ANC_SLOTS; a++) begin
      anc_mask[a] = (ANC_W'(a) < geom_shape.anc_count);
    end
  end

  // Copy the ancilla mask into a register, because it gates every bit of the scanned rows
  // The shape changes only while the instance is disabled, and a window launches at least two
  // cycles after a distance change (a_distance_settled), so the copy is current when the first
  // scan reads its rows (a_anc_mask_current).
  always_ff @(posedge i_clk) begin
    anc_mask_r <= anc_mask;
  end

  amb_grow_iter #(
      .LANES(LANES)
  ) u_iter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (scan_start || query_restart),
      .i_stop   (i_flush),
      .i_wait   (1'b0),
      .i_rows   (scan_rows),
      .i_busy   (scan_rows_busy),
      .i_take   (scan_take),
      .o_valid  (scan_valid),
      .o_row    (scan_row),
      .o_lane   (scan_lane),
      .o_anc    (scan_anc),
      .o_anc_hot(scan_anc_hot),
      .o_busy   (scan_busy)
  );

  // Phase events
  assign launch = i_launch && phase_r == PHASE_IDLE;
  assign query_entry = (phase_r == PHASE_ZERO || phase_r == PHASE_GROW) && !scan_busy && pipe_empty;
  assign query_exit = phase_r == PHASE_QUERY && phase_nxt != PHASE_QUERY;

  amb_grow_limit #(
      .LANES(LANES)
  ) u_limit (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (i_flush),
      .i_launch           (launch),
      .i_query_phase      (phase_r == PHASE_QUERY),
      .i_limit_phase      (phase_r == PHASE_LIMIT),
      .i_query_entry      (query_entry),
      .i_query_done       (query_done),
      .i_front_final      (front_final),
      .i_grow_start       (grow_start),
      .i_stop_scan        (phase_r == PHASE_DONE),
      .i_res_fire         (i_res_fire),
      .i_res_lane         (i_res_lane),
      .i_res_query        (i_res_query),
      .i_res_row          (i_res_node[0][NODE_W-1:ANC_W]),
      .i_rows             (new_rows),
      .i_busy             (new_rows_busy),
      .i_take             (limit_take),
      .o_valid            (limit_valid),
      .o_row              (limit_row),
      .o_lane             (limit_lane),
      .o_anc              (limit_anc),
      .o_anc_hot          (limit_anc_hot),
      .o_on               (limit_on),
      .o_idle             (limit_idle),
      .o_busy             (limit_busy),
      .o_rows_done        (limit_rows_done),
      .i_retire_valid     (i_retire_valid),
      .i_retire_zero      (i_retire_zero),
      .i_retire_lane      (i_retire_lane),
      .i_retire_limit_mask(i_retire_limit_mask),
      .o_stage_valid      (limit_stage_valid),
      .o_step             (step)
  );

  // Hold the roots' rows inside the bitmaps
  // B and any row past the window's rows take row 0 and set no anchor, so the anchor index is
  // defined.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      res_root_valid[lane] = i_res_root[lane][NODE_W-1:ANC_W] < LAYER_W'(MAX_LAYERS);
      res_root[lane] = res_root_valid[lane] ? i_res_root[lane]
          : {LAYER_W'(0), i_res_root[lane][ANC_W-1:0]};
      res_boundary[lane] = (i_res_root[lane] == BOUNDARY_NODE);
    end
  end

  amb_grow_bitmaps #(
      .LANES(LANES)
  ) u_bitmaps (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (i_flush),
      .i_bitmap_clear   (i_bitmap_clear),
      .i_node_valid     (i_node_valid),
      .i_node_addr      (i_node_addr),
      .i_node_defect    (i_node_defect),
      .i_node_zero      (i_node_zero),
      .i_zero_add_valid (i_zero_add_valid),
      .i_zero_add_node  (i_zero_add_node),
      .i_replay_start   (i_replay_start),
      .o_replay_valid   (o_replay_valid),
      .o_replay_node    (o_replay_node),
      .o_replay_busy    (o_replay_busy),
      .i_launch         (launch),
      .i_restart        (launch && i_restart),
      .i_query_phase    (phase_r == PHASE_QUERY),
      .i_query_entry    (query_entry),
      .i_query_exit     (query_exit),
      .i_settle         (settle),
      .i_joined_active  (joined_active_r),
      .i_joined_inactive(joined_inactive_r),
      .i_res_fire       (i_res_fire),
      .i_res_lane       (i_res_lane),
      .i_res_query      (i_res_query),
      .i_res_node       (i_res_node),
      .i_res_active     (i_res_active),
      .i_res_capped_odd (i_res_capped_odd),
      .i_res_root       (res_root),
      .i_res_root_valid (res_root_valid),
      .i_res_boundary   (res_boundary),
      .i_retire_valid   (i_retire_valid),
      .i_retire_zero    (i_retire_zero),
      .i_retire_limit   (i_retire_limit),
      .i_retire_row     (i_retire_row),
      .i_retire_lane    (i_retire_lane),
      .i_retire_anc     (i_retire_anc),
      .i_retire_report  (i_retire_report),
      .i_retire_settled (i_retire_settled),
      .i_retire_boundary(i_retire_boundary),
      .i_retire_far     (i_retire_far),
      .i_window_rows    (window_rows_r),
      .i_anc_mask       (anc_mask_r),
      .i_scan_zero      (scan_kind_r == SCAN_ZERO),
      .i_scan_query     (scan_kind_r == SCAN_QUERY),
      .i_group_limit    (group_limit),
      .o_scan_rows      (scan_rows),
      .o_scan_busy      (scan_rows_busy),
      .o_new_rows       (new_rows),
      .o_new_busy       (new_rows_busy),
      .o_slot_rows      (slot_rows),
      .o_anchor         (o_anchor),
      .o_any_fresh      (any_fresh),
      .o_any_front      (any_front),
      .o_any_back       (any_back),
      .o_front_any      (front_any)
  );

  // Offer the limit scan's groups to the read stage during and after the activity queries
  assign group_limit = group_limit_r;
  assign group_valid = group_limit ? limit_valid : scan_valid && phase_r != PHASE_QUERY;
  assign group_row   = group_limit ? limit_row : scan_row;
  assign group_lane  = group_limit ? limit_lane : scan_lane;
  assign group_anc   = group_limit ? limit_anc : scan_anc;

  // Look up the weight rows of both scans' groups, and select between them last
  // The lookup starts from the scans' one-hot registers, so neither the phase select nor the
  // fanout of the ancilla numbers lies on the path into the read stage.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      scan_weight[lane]  = '0;
      limit_weight[lane] = '0;
      for (int a = 0; a < MAX_ANC; a++) begin
        scan_weight[lane]  = scan_weight[lane] | (scan_anc_hot[lane][a] ? i_weights[a] : '0);
        limit_weight[lane] = limit_weight[lane] | (limit_anc_hot[lane][a] ? i_weights[a] : '0);
      end
    end
  end

  assign o_group_weight = group_limit ? limit_weight : scan_weight;

  assign o_group_valid = group_valid;
  assign o_group_row = group_row;
  assign o_group_lane = group_lane;
  assign o_group_anc = group_anc;
  assign o_group_zero = (phase_r == PHASE_ZERO);
  assign o_group_limit = group_limit;
  assign o_group_grow = grow_r;
  assign o_group_first = first_pass_r;

  assign scan_take = (scan_kind_r == SCAN_QUERY) ? scan_valid && i_req_ready && query_open
      : i_group_take && !group_limit;
  assign limit_take = i_group_take && group_limit;

  // Register the distance ahead of the shape lookup
  // Synthesis then keeps this shape register apart from the graph store's and places it beside
  // the scans that it feeds. The distance changes only while the instance is disabled, so the
  // extra cycle is never seen by a window (a_distance_settled).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      distance_r <= DIST_W'(MAX_DISTANCE);
    end else begin
      distance_r <= i_distance;
    end
  end

  // Scan state of the pipeline
  amb_geom_shape #(
      .TYPE(TYPE)
  ) u_shape (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_distance  (distance_r),
      .o_shape     (geom_shape),
      .o_data_count(),
      .o_row0_mask (),
      .o_col0_mask ()
  );

  assign o_geom        = geom_shape;
  assign o_first_layer = first_layer;
  assign o_top_layer   = top_layer;
  assign o_bottom_open = shape_r.bottom_open;
  assign o_top_open    = shape_r.top_open;
  assign o_front       = slot_rows;
  assign o_scan_start  = (scan_start && scan_kind == SCAN_ZERO) || grow_start;
  assign o_step        = step;

  // Root table requests: queries straight from the scan, unions from the pipeline
  assign o_union_ready = i_req_ready && phase_r != PHASE_QUERY;

  always_comb begin
    if (phase_r == PHASE_QUERY) begin
      o_req_valid = scan_valid && scan_kind_r == SCAN_QUERY && query_open;
      o_req_lane  = scan_lane;
      o_req_query = scan_lane;
      o_req_v     = '0;
      o_req_slot  = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        o_req_u[lane] = {scan_row, scan_anc[lane]};
      end
    end else begin
      o_req_valid = i_union_valid;
      o_req_lane  = i_union_lane;
      o_req_query = '0;
      o_req_u     = i_union_u;
      o_req_v     = i_union_v;
      o_req_slot  = i_union_slot;
    end
  end

  assign pipe_empty = i_pipe_idle && !limit_stage_valid;
  assign query_done = query_started_r && !(scan_kind_r == SCAN_QUERY && scan_busy)
      && queries_sent_r == queries_back_r;

  // Classes of the clusters that the unions of the pass joined, with the result of this cycle
  assign union_result = i_res_fire && (i_res_query & i_res_lane) == '0;
  assign query_result = i_res_fire && (i_res_query & i_res_lane) != '0;
  always_comb begin
    joined_active_now   = joined_active_r;
    joined_inactive_now = joined_inactive_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (union_result && i_res_lane[lane] && i_res_joined[lane].active) begin
        joined_active_now = 1'b1;
      end
      if (union_result && i_res_lane[lane] && i_res_joined[lane].inactive) begin
        joined_inactive_now = 1'b1;
      end
    end
  end

  // Settle once every union of the pass has its result, which the queries must follow
  // Settle waits for the cycle after the last result, so the scan's first row and the classes
  // joined come from registers and not from the root table's result port.
  assign settle = phase_r == PHASE_QUERY && !query_started_r && unions_sent_r == unions_back_r;

  // Scan the rows to query while the unions drain, and start the scan again after each change of
  // the classes joined, which are the only input of its rows that a union can change
  // The first group then waits at the scan output and leaves in the cycle after the settle, when
  // a change in the settle cycle has already cleared it. The settle itself is not decoded into
  // the request, which keeps the union counters off the root table's request path.
  assign joined_changed = {joined_active_r, joined_inactive_r} != joined_seen_r;
  assign query_restart = phase_r == PHASE_QUERY && scan_kind_r == SCAN_QUERY && !query_started_r
      && joined_changed;
  assign query_open = query_started_r;

  // The last activity result is in, so the frontier of the next pass is known
  assign front_final = query_started_r && !(scan_kind_r == SCAN_QUERY && scan_busy)
      && queries_sent_r == queries_back_r + GROUP_COUNT_W'(query_result);

  // Find whether any candidate needs a query: a new one, or one in a class of clusters that a union
  // joined
  assign requery_none = !any_fresh && !(joined_active_r && any_front)
      && !(joined_inactive_r && any_back);

  // Phase sequence: zero-weight fusion, then activity, step limit and growth in turn
  always_comb begin
    phase_nxt  = phase_r;
    scan_start = 1'b0;
    scan_kind  = scan_kind_r;
    grow_start = 1'b0;
    case (phase_r)
      PHASE_IDLE: begin
        if (i_launch) begin
          phase_nxt  = PHASE_ZERO;
          scan_start = 1'b1;
          scan_kind  = SCAN_ZERO;
        end
      end
      // Start the query scan at once, and hold it before its first row until the unions settle
      PHASE_ZERO, PHASE_GROW: begin
        if (!scan_busy && pipe_empty) begin
          phase_nxt  = PHASE_QUERY;
          scan_start = 1'b1;
          scan_kind  = SCAN_QUERY;
        end
      end
      // Query the nodes that need it once the unions have settled, or grow again at once
      PHASE_QUERY: begin
        if (settle && requery_none) begin
          if (!any_front) begin
            phase_nxt = PHASE_DONE;
          end else begin
            phase_nxt  = PHASE_GROW;
            scan_start = 1'b1;
            scan_kind  = SCAN_GROW;
            grow_start = 1'b1;
          end
        end else if (front_final && pipe_empty && !front_any) begin
          phase_nxt = PHASE_DONE;
        end else if (front_final && limit_idle && pipe_empty) begin
          if (limit_on) begin
            phase_nxt = PHASE_LIMIT;
          end else begin
            phase_nxt  = PHASE_GROW;
            scan_start = !growth_scan_r;
            scan_kind  = SCAN_GROW;
            grow_start = 1'b1;
          end
        end else if (front_final) begin
          // Let the running limit scan finish over the rows that the last results made final
          if (!limit_idle) begin
            phase_nxt = PHASE_LIMIT;
          end
          if (!growth_scan_r) begin
            scan_start = 1'b1;
            scan_kind  = SCAN_GROW;
          end
        end
      end
      // Start the growth scan behind the limit scan, so that its first group waits ready
      PHASE_LIMIT: begin
        if (!front_any && pipe_empty) begin
          phase_nxt = PHASE_DONE;
        end else if (limit_idle && pipe_empty && (limit_rows_done || !limit_on)) begin
          phase_nxt  = PHASE_GROW;
          scan_start = !growth_scan_r;
          scan_kind  = SCAN_GROW;
          grow_start = 1'b1;
        end else if (!growth_scan_r) begin
          scan_start = 1'b1;
          scan_kind  = SCAN_GROW;
        end
      end
      default: phase_nxt = PHASE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r           <= PHASE_IDLE;
      scan_kind_r       <= SCAN_ZERO;
      capped_r          <= 1'b0;
      queries_sent_r    <= '0;
      queries_back_r    <= '0;
      unions_sent_r     <= '0;
      unions_back_r     <= '0;
      joined_active_r   <= 1'b0;
      joined_inactive_r <= 1'b0;
      query_started_r   <= 1'b0;
      growth_scan_r     <= 1'b0;
      joined_seen_r     <= '0;
    end else begin
      joined_seen_r <= {joined_active_r, joined_inactive_r};
      phase_r <= phase_nxt;
      if (scan_start) begin
        scan_kind_r <= scan_kind;
      end

      // Capped odd clusters are inactive, so they are all queried again when a union joins one
      if (launch) begin
        capped_r <= 1'b0;
      end else if (settle && joined_inactive_r) begin
        capped_r <= 1'b0;
      end else if (query_result && (i_res_capped_odd & i_res_lane) != '0) begin
        capped_r <= 1'b1;
      end

      if (phase_r == PHASE_QUERY && o_req_valid && i_req_ready) begin
        queries_sent_r <= queries_sent_r + 1'b1;
      end
      if (query_result) begin
        queries_back_r <= queries_back_r + 1'b1;
      end
      if (i_union_valid && o_union_ready) begin
        unions_sent_r <= unions_sent_r + 1'b1;
      end
      if (union_result) begin
        unions_back_r <= unions_back_r + 1'b1;
      end

      // Collect the classes joined from the start of the growth scan to the next settle
      if (launch || grow_start) begin
        joined_active_r   <= 1'b0;
        joined_inactive_r <= 1'b0;
      end else begin
        joined_active_r   <= joined_active_now;
        joined_inactive_r <= joined_inactive_now;
      end

      if (query_entry) begin
        query_started_r <= 1'b0;
        growth_scan_r   <= 1'b0;
      end else begin
        if (settle) begin
          query_started_r <= 1'b1;
        end
        if (scan_start && scan_kind == SCAN_GROW) begin
          growth_scan_r <= 1'b1;
        end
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
      if (launch) begin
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
    end else if (launch) begin
      passes_r <= '0;
    end else if (grow_start && passes_r != '1) begin
      passes_r <= passes_r + 1'b1;
    end
  end

  // Mark the window's rows at the launch, so the scans see a register and not the layer compares
  always_ff @(posedge i_clk) begin
    if (launch) begin
      shape_r <= i_shape;
      for (int r = 0; r < MAX_LAYERS; r++) begin
        window_rows_r[r] <= LAYER_W'(r) < i_shape.layers
            && (LAYER_W'(r) != '0 || !i_shape.bottom_open);
      end
    end
  end

  assign o_done   = (phase_r == PHASE_DONE);
  assign o_capped = capped_r;
  assign o_busy   = (phase_r != PHASE_IDLE);
  assign o_passes = passes_r;

  // Assertions
`ifndef SYNTHESIS
  a_launch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_launch |-> phase_r == PHASE_IDLE)
  else $error("growth engine launched while busy");

  // No bitmap is written or read while the late clear is pending
  a_bitmap_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bitmap_clear |-> phase_r == PHASE_IDLE && !i_launch && i_node_valid == '0 && !i_res_fire
      && !i_retire_valid && !i_union_valid && i_pipe_idle && !scan_busy && !limit_busy)
  else $error("growth engine bitmap written or read in the cycle of its clear");

  a_query_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      query_entry == (phase_r != PHASE_QUERY && phase_nxt == PHASE_QUERY))
  else $error("query phase entry decoded apart from the phase sequence");

  a_distance_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch |-> distance_r == i_distance && $past(
      distance_r
  ) == i_distance)
  else $error("window launched within two cycles of a distance change");

  a_bitmap_clear_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> i_bitmap_clear)
  else $error("growth engine bitmaps not cleared after a flush");

  a_union_outside_query :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_union_valid |-> phase_r != PHASE_QUERY)
  else $error("union request during the activity queries");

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PHASE_GROW |-> step != '0)
  else $error("growth pass with a step of zero");

  // A query follows every union of the pass, and asks only for a node that may have changed
  a_query_after_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) query_result |-> query_started_r)
  else $error("activity result before the unions of the pass settled");

  a_union_before_queries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      union_result |-> phase_r != PHASE_LIMIT && !(phase_r == PHASE_QUERY && query_started_r))
  else $error("union result after the activity queries started");

  // The limit scan's row bound takes the row of lane 0
  for (genvar lane = 1; lane < LANES; lane++) begin : g_result_row_assertions
    a_query_one_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        query_result && i_res_lane[lane] |-> i_res_lane[0]
        && i_res_node[lane][NODE_W-1:ANC_W] == i_res_node[0][NODE_W-1:ANC_W])
    else $error("activity result of lane %0d in another row than lane 0", lane);
  end

  a_limit_scan_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_GROW || phase_r == PHASE_IDLE |-> limit_idle)
  else $error("limit scan still running in the growth phase");

  a_anc_mask_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r != PHASE_IDLE |-> anc_mask_r == anc_mask)
  else $error("ancilla slot mask register out of step with the code shape during a window");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_weight_assertions
    a_group_weight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        group_valid && group_anc[lane] < ANC_W'(MAX_ANC) |->
        o_group_weight[lane] == i_weights[group_anc[lane]])
    else $error("weight row of lane %0d out of step with its ancilla", lane);
  end

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_take |-> group_valid)
  else $error("pipeline took a group that was not offered");

`endif

endmodule

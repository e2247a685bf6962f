// Growth candidate and frontier bitmaps

module amb_grow_bitmaps
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W;
  import amb_pkg::SLOT_COUNT, amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_DOWN, amb_pkg::SLOT_UP;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS;
#(
    parameter  int unsigned LANES = amb_pkg::LANES,
    localparam int unsigned BANKS = 4
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_flush,
    input  logic                                              i_bitmap_clear,
    // Nodes written by the load
    input  logic [     BANKS-1:0]                             i_node_valid,
    input  logic [     BANKS-1:0][     NODE_W-1:0]            i_node_addr,
    input  logic [     BANKS-1:0]                             i_node_defect,
    input  logic [     BANKS-1:0]                             i_node_zero,
    // Nodes that a mark gives a slot of weight 0 in the second pass
    input  logic [     BANKS-1:0]                             i_zero_add_valid,
    input  logic [     BANKS-1:0][     NODE_W-1:0]            i_zero_add_node,
    // Defect replay to the root table and forest ahead of a second pass
    input  logic                                              i_replay_start,
    output logic [     BANKS-1:0]                             o_replay_valid,
    output logic [     BANKS-1:0][     NODE_W-1:0]            o_replay_node,
    output logic                                              o_replay_busy,
    // Phase of the control part
    input  logic                                              i_launch,
    input  logic                                              i_restart,
    input  logic                                              i_query_phase,
    input  logic                                              i_query_entry,
    input  logic                                              i_query_exit,
    input  logic                                              i_settle,
    input  logic                                              i_joined_active,
    input  logic                                              i_joined_inactive,
    // Activity results
    input  logic                                              i_res_fire,
    input  logic [     LANES-1:0]                             i_res_lane,
    input  logic [     LANES-1:0]                             i_res_query,
    input  logic [     LANES-1:0][     NODE_W-1:0]            i_res_node,
    input  logic [     LANES-1:0]                             i_res_active,
    input  logic [     LANES-1:0]                             i_res_capped_odd,
    // Roots with their rows held inside the bitmaps, where the root is valid
    input  logic [     LANES-1:0][     NODE_W-1:0]            i_res_root,
    input  logic [     LANES-1:0]                             i_res_root_valid,
    input  logic [     LANES-1:0]                             i_res_boundary,
    // Retired groups, in group order
    input  logic                                              i_retire_valid,
    input  logic                                              i_retire_zero,
    input  logic                                              i_retire_limit,
    input  logic [   LAYER_W-1:0]                             i_retire_row,
    input  logic [     LANES-1:0]                             i_retire_lane,
    input  logic [     LANES-1:0][      ANC_W-1:0]            i_retire_anc,
    input  logic [     LANES-1:0][ SLOT_COUNT-1:0]            i_retire_report,
    input  logic [     LANES-1:0]                             i_retire_settled,
    input  logic [     LANES-1:0][ SLOT_COUNT-1:0]            i_retire_boundary,
    input  logic [     LANES-1:0][SPACE_SLOTS-1:0][ANC_W-1:0] i_retire_far,
    // Rows of the window and the scans over them
    input  logic [MAX_LAYERS-1:0]                             i_window_rows,
    input  logic [ ANC_SLOTS-1:0]                             i_anc_mask,
    input  logic                                              i_scan_zero,
    input  logic                                              i_scan_query,
    input  logic                                              i_group_limit,
    output logic [MAX_LAYERS-1:0][  ANC_SLOTS-1:0]            o_scan_rows,
    output logic [MAX_LAYERS-1:0]                             o_scan_busy,
    output logic [MAX_LAYERS-1:0][  ANC_SLOTS-1:0]            o_new_rows,
    output logic [MAX_LAYERS-1:0]                             o_new_busy,
    output logic [MAX_LAYERS-1:0][  ANC_SLOTS-1:0]            o_slot_rows,
    output logic [MAX_LAYERS-1:0][  ANC_SLOTS-1:0]            o_anchor,
    output logic                                              o_any_fresh,
    output logic                                              o_any_front,
    output logic                                              o_any_back,
    output logic                                              o_front_any
);

  logic                                 group_limit;
  logic                                 query_result;
  logic [     BANKS-1:0]                node_in_range;
  logic [     BANKS-1:0][  LAYER_W-1:0] node_row;
  logic [     LANES-1:0]                res_in_range;
  logic [     LANES-1:0][  LAYER_W-1:0] res_row;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] zero_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] defect_r;
  logic [     BANKS-1:0]                zero_add_in_range;
  logic [     BANKS-1:0][  LAYER_W-1:0] zero_add_row;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] cand_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] front_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] last_front_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] fresh_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] requery_rows;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] anchor_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] slot_rows;
  logic [ ANC_SLOTS-1:0]                anc_mask;
  logic [ ANC_SLOTS-1:0]                cand_set_same;
  logic [ ANC_SLOTS-1:0]                cand_clear_same;
  logic [ ANC_SLOTS-1:0]                cand_set_down;
  logic [ ANC_SLOTS-1:0]                cand_set_up;

  assign group_limit  = i_group_limit;
  assign anc_mask     = i_anc_mask;
  assign query_result = i_res_fire && (i_res_query & i_res_lane) != '0;

  // Hold every row index inside the bitmaps
  // A row past the window's rows writes no bit, as before, and takes row 0 so that the index is
  // defined.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      node_in_range[b] = i_node_addr[b][NODE_W-1:ANC_W] < LAYER_W'(MAX_LAYERS);
      node_row[b]      = node_in_range[b] ? i_node_addr[b][NODE_W-1:ANC_W] : '0;
    end
    for (int b = 0; b < BANKS; b++) begin
      zero_add_in_range[b] = i_zero_add_node[b][NODE_W-1:ANC_W] < LAYER_W'(MAX_LAYERS);
      zero_add_row[b]      = zero_add_in_range[b] ? i_zero_add_node[b][NODE_W-1:ANC_W] : '0;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      res_in_range[lane] = i_res_node[lane][NODE_W-1:ANC_W] < LAYER_W'(MAX_LAYERS);
      res_row[lane]      = res_in_range[lane] ? i_res_node[lane][NODE_W-1:ANC_W] : '0;
    end
  end

  // Rows of each scan, and the growing nodes as the slot lookup sees them
  always_comb begin
    for (int r = 0; r < MAX_LAYERS; r++) begin
      logic [ANC_SLOTS-1:0] row;
      requery_rows[r] = cand_r[r] & (fresh_r[r] | ({ANC_SLOTS{i_joined_active}} & last_front_r[r])
          | ({ANC_SLOTS{i_joined_inactive}} & ~last_front_r[r]));
      if (i_scan_zero) begin
        row = zero_r[r];
      end else if (i_scan_query) begin
        row = requery_rows[r];
      end else begin
        row = front_r[r];
      end
      o_scan_rows[r] = i_window_rows[r] ? (row & anc_mask) : '0;
      o_new_rows[r]  = i_window_rows[r] ? (front_r[r] & ~last_front_r[r] & anc_mask) : '0;
    end
  end

  // Find the busy rows of each scan before its selects
  // The scan kind and the joined classes each drive every bit of the rows, so they select only
  // after each bitmap's own reduction, to keep their buffer trees off the path into the scans.
  always_comb begin
    for (int r = 0; r < MAX_LAYERS; r++) begin
      logic [ANC_SLOTS-1:0] live;
      logic                 zero_busy;
      logic                 fresh_busy;
      logic                 front_busy;
      logic                 back_busy;
      logic                 query_busy;
      live = i_window_rows[r] ? anc_mask : '0;
      zero_busy = |(zero_r[r] & live);
      fresh_busy = |(cand_r[r] & fresh_r[r] & live);
      front_busy = |(cand_r[r] & last_front_r[r] & live);
      back_busy = |(cand_r[r] & ~last_front_r[r] & live);
      query_busy = fresh_busy || (i_joined_active && front_busy)
          || (i_joined_inactive && back_busy);
      if (i_scan_zero) begin
        o_scan_busy[r] = zero_busy;
      end else if (i_scan_query) begin
        o_scan_busy[r] = query_busy;
      end else begin
        o_scan_busy[r] = |(front_r[r] & live);
      end
      o_new_busy[r] = |(front_r[r] & ~last_front_r[r] & live);
    end
  end

  always_comb begin
    for (int r = 0; r < MAX_LAYERS; r++) begin
      slot_rows[r] = group_limit ? (front_r[r] | last_front_r[r]) : front_r[r];
    end
  end

  assign o_slot_rows = slot_rows;

  // Find whether any candidate needs a query: a new one, or one in a class of clusters that a union
  // joined. A union joins only clusters of its own class, so the others keep their activity.
  always_comb begin
    logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] fresh;
    logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] front;
    logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] back;
    for (int r = 0; r < MAX_LAYERS; r++) begin
      fresh[r] = cand_r[r] & fresh_r[r];
      front[r] = cand_r[r] & last_front_r[r];
      back[r]  = cand_r[r] & ~last_front_r[r];
    end
    o_any_fresh = (fresh != '0);
    o_any_front = (front != '0);
    o_any_back  = (back != '0);
  end

  // Frontier of the next pass, with the activity results of this cycle
  assign o_front_any = (front_r != '0) || (query_result && (i_res_active & i_res_lane) != '0);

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
      own                     = '0;
      own[i_retire_anc[lane]] = 1'b1;
      lane_set                = '0;
      if (i_retire_lane[lane] && !i_retire_limit) begin
        if (i_retire_zero && i_retire_report[lane] != '0) begin
          cand_set_same = cand_set_same | own;
        end
        if (!i_retire_zero && i_retire_settled[lane]) begin
          cand_clear_same = cand_clear_same | (own & ~set_later);
        end
        for (int s = 0; s < SPACE_SLOTS; s++) begin
          if (i_retire_report[lane][s] && !i_retire_boundary[lane][s]) begin
            lane_set[i_retire_far[lane][s]] = 1'b1;
          end
        end
        if (i_retire_report[lane][SLOT_DOWN] && !i_retire_boundary[lane][SLOT_DOWN]) begin
          cand_set_down[i_retire_anc[lane]] = 1'b1;
        end
        if (i_retire_report[lane][SLOT_UP] && !i_retire_boundary[lane][SLOT_UP]) begin
          cand_set_up[i_retire_anc[lane]] = 1'b1;
        end
      end
      cand_set_same = cand_set_same | lane_set;
      set_later     = set_later | lane_set;
    end
  end

  // Bitmaps
  // They take the clear a cycle after the flush or reset, which is safe because nothing writes
  // or reads them in that cycle (a_bitmap_clear_quiet).
  always_ff @(posedge i_clk) begin
    if (i_bitmap_clear) begin
      zero_r       <= '0;
      defect_r     <= '0;
      cand_r       <= '0;
      fresh_r      <= '0;
      front_r      <= '0;
      last_front_r <= '0;
      anchor_r     <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_node_valid[b] && i_node_zero[b] && node_in_range[b]) begin
          zero_r[node_row[b]][i_node_addr[b][ANC_W-1:0]] <= 1'b1;
        end
        if (i_zero_add_valid[b] && zero_add_in_range[b]) begin
          zero_r[zero_add_row[b]][i_zero_add_node[b][ANC_W-1:0]] <= 1'b1;
        end
        if (i_node_valid[b] && i_node_defect[b] && node_in_range[b]) begin
          defect_r[node_row[b]][i_node_addr[b][ANC_W-1:0]] <= 1'b1;
        end
      end
      if (i_launch) begin
        anchor_r <= '0;
      end
      if (i_query_entry) begin
        last_front_r <= front_r;
      end

      // Start a second pass from the defects of the load
      if (i_restart) begin
        front_r      <= '0;
        last_front_r <= '0;
      end

      // Keep the activity of every candidate that no joined class covers. A node joined in this
      // pass is fresh, and an active node that a union may have changed is queried again.
      if (i_settle) begin
        for (int r = 0; r < MAX_LAYERS; r++) begin
          front_r[r] <= i_joined_active ? '0 : (front_r[r] & cand_r[r] & ~fresh_r[r]);
        end
        if (i_joined_inactive) begin
          anchor_r <= '0;
        end
      end
      if (i_res_fire && i_query_phase) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_res_lane[lane] && i_res_query[lane] && i_res_active[lane]) begin
            if (res_in_range[lane]) begin
              front_r[res_row[lane]][i_res_node[lane][ANC_W-1:0]] <= 1'b1;
            end
          end
          if (i_res_lane[lane] && i_res_query[lane] && i_res_capped_odd[lane]
              && i_res_root_valid[lane]) begin
            anchor_r[i_res_root[lane][NODE_W-1:ANC_W]][i_res_root[lane][ANC_W-1:0]] <= 1'b1;
          end
        end
      end
      // Update the candidates row by row, and mark those that join as fresh
      for (int r = 0; r < MAX_LAYERS; r++) begin
        logic [ANC_SLOTS-1:0] row;
        logic [ANC_SLOTS-1:0] fresh;
        row   = i_restart ? defect_r[r] : cand_r[r];
        fresh = i_restart ? defect_r[r] : fresh_r[r];
        for (int b = 0; b < BANKS; b++) begin
          if (i_node_valid[b] && i_node_defect[b]
              && i_node_addr[b][NODE_W-1:ANC_W] == LAYER_W'(r)) begin
            row[i_node_addr[b][ANC_W-1:0]]   = 1'b1;
            fresh[i_node_addr[b][ANC_W-1:0]] = 1'b1;
          end
        end
        // A node in the cluster of B never grows again
        if (i_res_fire && i_query_phase) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (i_res_lane[lane] && i_res_query[lane] && i_res_boundary[lane]
                && i_res_node[lane][NODE_W-1:ANC_W] == LAYER_W'(r)) begin
              row[i_res_node[lane][ANC_W-1:0]] = 1'b0;
            end
          end
        end
        if (i_retire_valid && int'(i_retire_row) == r) begin
          row   = (row | cand_set_same) & ~cand_clear_same;
          fresh = fresh | cand_set_same;
        end
        if (i_retire_valid && int'(i_retire_row) == r + 1) begin
          row   = row | cand_set_down;
          fresh = fresh | cand_set_down;
        end
        if (i_retire_valid && int'(i_retire_row) + 1 == r) begin
          row   = row | cand_set_up;
          fresh = fresh | cand_set_up;
        end
        if (i_query_exit) begin
          fresh = '0;
        end
        cand_r[r]  <= row;
        fresh_r[r] <= fresh;
      end
    end
  end

  // Roots of odd capped clusters from the last activity pass, kept by the peeling engine
  assign o_anchor = anchor_r;

  amb_grow_restore u_replay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_start(i_replay_start),
      .i_rows (defect_r),
      .o_valid(o_replay_valid),
      .o_node (o_replay_node),
      .o_busy (o_replay_busy)
  );

  // Assertions
`ifndef SYNTHESIS
  // A query follows every union of the pass, and asks only for a node that may have changed
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_assertions
    a_requeried_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        query_result && i_res_lane[lane] |->
        requery_rows[i_res_node[lane][NODE_W-1:ANC_W]][i_res_node[lane][ANC_W-1:0]])
    else
      $error(
          "activity query for node %0d, whose activity no union of the pass changed",
          i_res_node[lane]
      );
  end

  // Every node and anchor that the bitmaps take lies inside their rows
  for (genvar lane = 0; lane < LANES; lane++) begin : g_range_assertions
    a_result_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        query_result && i_res_lane[lane] |-> res_in_range[lane]
        && (!i_res_capped_odd[lane] || i_res_root_valid[lane]))
    else $error("activity result of lane %0d outside the bitmap rows", lane);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_load_assertions
    a_load_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_node_valid[b] |-> node_in_range[b])
    else $error("load of bank %0d writes a node outside the bitmap rows", b);
  end

  // A second pass starts from an idle engine, with nothing else changing the candidates
  a_restart_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart |-> i_launch && i_node_valid == '0 && !i_res_fire && !i_retire_valid
      && !o_replay_busy)
  else $error("second pass started while the bitmaps were still changing");

  a_zero_add_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero_add_valid != '0 |-> (i_zero_add_valid & ~zero_add_in_range) == '0)
  else $error("zero set addition outside the bitmap rows");

  a_result_query_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) query_result |-> i_query_phase)
  else $error("activity result outside the query phase");
`endif

endmodule

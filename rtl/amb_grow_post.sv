// Growth engine write and report stage

module amb_grow_post
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::SLOT_COUNT, amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_BOUND, amb_pkg::SLOT_BOUND_SECOND;
  import amb_pkg::WEIGHT_W, amb_pkg::COUNT_W;
  import amb_pkg::node_entry_t, amb_pkg::cal_row_t;
#(
    parameter  int unsigned LANES    = amb_pkg::LANES,
    parameter  int unsigned DEPTH    = 4,
    localparam int unsigned INDEX_W  = $clog2(DEPTH),
    localparam int unsigned SCAN_W   = 4,
    localparam int unsigned STEP_MAX = (1 << WEIGHT_W) - 1
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_flush,
    input  logic        [WEIGHT_W-1:0]                               i_step,
    input  logic                                                     i_pass,
    input  logic                                                     i_marked,
    input  logic        [WEIGHT_W-1:0]                               i_corr_weight,
    input  logic                                                     i_mark_second,
    // Group of the read stage
    input  logic                                                     i_advance,
    output logic                                                     o_free,
    output logic                                                     o_idle,
    input  logic        [ INDEX_W-1:0]                               i_index,
    input  logic        [  SCAN_W-1:0]                               i_scan,
    input  logic                                                     i_zero,
    input  logic                                                     i_limit,
    input  logic                                                     i_first,
    input  logic        [ LAYER_W-1:0]                               i_row,
    input  logic        [   LANES-1:0]                               i_lane,
    input  logic        [   LANES-1:0][     NODE_W-1:0]              i_node,
    input  cal_row_t    [   LANES-1:0]                               i_weight,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0]              i_exists,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0]              i_boundary,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0]              i_front,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0]              i_below,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0]              i_peer,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0][ NODE_W-1:0] i_other,
    input  node_entry_t [   LANES-1:0]                               i_own,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0][COUNT_W-1:0] i_far_count,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0]              i_far_fused,
    // Group held for forwarding
    output logic                                                     o_valid,
    output logic        [ INDEX_W-1:0]                               o_index,
    output logic                                                     o_writes,
    output logic        [   LANES-1:0]                               o_lane,
    output logic        [   LANES-1:0][ SLOT_COUNT-1:0]              o_edge,
    output logic        [   LANES-1:0][ SLOT_COUNT-1:0][ NODE_W-1:0] o_other,
    // Node store writes
    output logic                                                     o_write_valid,
    output logic        [   LANES-1:0]                               o_write_lane,
    output logic        [   LANES-1:0][     NODE_W-1:0]              o_write_node,
    output node_entry_t [   LANES-1:0]                               o_write_entry,
    input  logic        [   LANES-1:0]                               i_write_grant,
    // Union requests
    output logic                                                     o_union_valid,
    input  logic                                                     i_union_ready,
    output logic        [   LANES-1:0]                               o_union_lane,
    output logic        [   LANES-1:0][     NODE_W-1:0]              o_union_u,
    output logic        [   LANES-1:0][     NODE_W-1:0]              o_union_v,
    output logic        [   LANES-1:0][     SLOT_W-1:0]              o_union_slot,
    // Retired group
    output logic                                                     o_retire_valid,
    output logic                                                     o_retire_zero,
    output logic                                                     o_retire_limit,
    output logic        [ LAYER_W-1:0]                               o_retire_row,
    output logic        [   LANES-1:0]                               o_retire_lane,
    output logic        [   LANES-1:0][      ANC_W-1:0]              o_retire_anc,
    output logic        [   LANES-1:0][ SLOT_COUNT-1:0]              o_retire_report,
    output logic        [   LANES-1:0]                               o_retire_settled,
    output logic        [   LANES-1:0][ SLOT_COUNT-1:0]              o_retire_boundary,
    output logic        [   LANES-1:0][SPACE_SLOTS-1:0][  ANC_W-1:0] o_retire_far,
    output logic        [   LANES-1:0][   STEP_MAX-1:0]              o_retire_limit_mask
);

  localparam int unsigned REPORTS = LANES * SLOT_COUNT;
  localparam int unsigned LEVELS = LANES + 1;
  localparam int unsigned REPORT_DEPTH = 1 << $clog2(4 * LANES);
  localparam int unsigned QUEUE_W = $clog2(REPORT_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_W + 1;

  // Compute
  logic        [        LANES-1:0][ SLOT_COUNT-1:0][COUNT_W-1:0] far_count;
  logic        [        LANES-1:0][ SLOT_COUNT-1:0]              far_fused;
  node_entry_t [        LANES-1:0]                               new_entry;
  logic        [        LANES-1:0][ SLOT_COUNT-1:0]              new_report;
  logic        [        LANES-1:0]                               new_settled;
  logic        [        LANES-1:0][   STEP_MAX-1:0]              new_limit;
  logic        [        LANES-1:0]                               new_second;

  // Retire record
  logic                                                          retire_valid_r;
  logic                                                          retire_zero_r;
  logic                                                          retire_limit_r;
  logic        [      LAYER_W-1:0]                               retire_row_r;
  logic        [        LANES-1:0]                               retire_lane_r;
  logic        [        LANES-1:0][      ANC_W-1:0]              retire_anc_r;
  logic        [        LANES-1:0][ SLOT_COUNT-1:0]              retire_report_r;
  logic        [        LANES-1:0]                               retire_settled_r;
  logic        [        LANES-1:0][ SLOT_COUNT-1:0]              retire_boundary_r;
  logic        [        LANES-1:0][SPACE_SLOTS-1:0][  ANC_W-1:0] retire_far_r;
  logic        [        LANES-1:0][   STEP_MAX-1:0]              retire_limit_mask_r;

  // Write and report stage
  logic                                                          post_load;
  logic                                                          post_valid_r;
  logic        [        LANES-1:0]                               post_write_r;
  logic        [        LANES-1:0][     NODE_W-1:0]              post_node_r;
  node_entry_t [        LANES-1:0]                               post_entry_r;
  logic        [        LANES-1:0]                               post_second_r;
  logic        [        LANES-1:0][ SLOT_COUNT-1:0][ NODE_W-1:0] post_other_r;
  logic        [      INDEX_W-1:0]                               post_index_r;
  logic        [       SCAN_W-1:0]                               post_scan_r;
  logic                                                          post_writes_r;
  logic        [        LANES-1:0]                               post_lane_r;
  logic        [        LANES-1:0][ SLOT_COUNT-1:0]              post_edge_r;
  logic        [      REPORTS-1:0]                               report_r;
  logic        [      REPORTS-1:0]                               report_left;
  logic        [        LANES-1:0]                               report_lane;
  logic        [        LANES-1:0][    REPORTS-1:0]              report_pick;
  logic        [      REPORTS-1:0][       LEVELS:0]              report_below;
  logic        [         LEVELS:0]                               report_total;
  logic                                                          post_free;
  logic                                                          push;
  logic        [        LANES-1:0][     NODE_W-1:0]              push_u;
  logic        [        LANES-1:0][     NODE_W-1:0]              push_v;
  logic        [        LANES-1:0][     SLOT_W-1:0]              push_slot;
  logic        [QUEUE_COUNT_W-1:0]                               push_count;

  // Report queue
  logic        [ REPORT_DEPTH-1:0][     NODE_W-1:0]              queue_u_r;
  logic        [ REPORT_DEPTH-1:0][     NODE_W-1:0]              queue_v_r;
  logic        [ REPORT_DEPTH-1:0][     SLOT_W-1:0]              queue_slot_r;
  logic        [ REPORT_DEPTH-1:0][     SCAN_W-1:0]              queue_scan_r;
  logic        [      QUEUE_W-1:0]                               queue_head_r;
  logic        [      QUEUE_W-1:0]                               queue_tail_r;
  logic        [QUEUE_COUNT_W-1:0]                               queue_count_r;
  logic                                                          queue_space;
  logic                                                          pop;
  logic        [QUEUE_COUNT_W-1:0]                               pop_count;

  // Far end of every slot, with no count or fusion before the first pass
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        far_count[lane][s] = i_far_count[lane][s];
        far_fused[lane][s] = i_far_fused[lane][s];
        if (i_boundary[lane][s] || (i_limit && i_first)) begin
          far_count[lane][s] = '0;
          far_fused[lane][s] = 1'b0;
        end
      end
    end
  end

  // Grow every unfused slot by the step and find the edges that fuse
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    amb_grow_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_check      (i_advance && i_lane[lane]),
        .i_zero       (i_zero),
        .i_limit      (i_limit),
        .i_step       (i_step),
        .i_pass       (i_pass),
        .i_marked     (i_marked),
        .i_corr_weight(i_corr_weight),
        .i_own        (i_own[lane]),
        .i_weight     (i_weight[lane]),
        .i_exists     (i_exists[lane]),
        .i_boundary   (i_boundary[lane]),
        .i_front      (i_front[lane]),
        .i_below      (i_below[lane]),
        .i_peer       (i_peer[lane]),
        .i_far_count  (far_count[lane]),
        .i_far_fused  (far_fused[lane]),
        .o_entry      (new_entry[lane]),
        .o_report     (new_report[lane]),
        .o_settled    (new_settled[lane]),
        .o_limit      (new_limit[lane]),
        .o_second     (new_second[lane])
    );
  end

  // Retire the group a cycle after it computes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= i_advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      retire_zero_r       <= i_zero;
      retire_limit_r      <= i_limit;
      retire_row_r        <= i_row;
      retire_lane_r       <= i_lane;
      retire_report_r     <= new_report;
      retire_settled_r    <= new_settled;
      retire_boundary_r   <= i_boundary;
      retire_limit_mask_r <= new_limit;
      for (int lane = 0; lane < LANES; lane++) begin
        retire_anc_r[lane] <= i_node[lane][ANC_W-1:0];
        for (int s = 0; s < SPACE_SLOTS; s++) begin
          retire_far_r[lane][s] <= i_other[lane][s][ANC_W-1:0];
        end
      end
    end
  end

  assign o_retire_valid = retire_valid_r;
  assign o_retire_zero = retire_zero_r;
  assign o_retire_limit = retire_limit_r;
  assign o_retire_row = retire_row_r;
  assign o_retire_lane = retire_lane_r;
  assign o_retire_anc = retire_anc_r;
  assign o_retire_report = retire_report_r;
  assign o_retire_settled = retire_settled_r;
  assign o_retire_boundary = retire_boundary_r;
  assign o_retire_far = retire_far_r;
  assign o_retire_limit_mask = retire_limit_mask_r;

  // Write stage, which hands its reports to the report queue
  assign push = post_valid_r && report_r != '0 && queue_space;
  assign post_free = !post_valid_r || ((post_write_r & ~i_write_grant) == '0 && report_left == '0
      && (report_r == '0 || queue_space));
  assign post_load = i_advance && !i_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      post_valid_r <= 1'b0;
      post_write_r <= '0;
      report_r     <= '0;
    end else if (post_load) begin
      post_valid_r <= 1'b1;
      post_write_r <= i_zero ? '0 : i_lane;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int s = 0; s < SLOT_COUNT; s++) begin
          report_r[lane*SLOT_COUNT+s] <= i_lane[lane] && new_report[lane][s];
        end
      end
    end else begin
      post_write_r <= post_write_r & ~i_write_grant;
      if (push) begin
        report_r <= report_left;
      end
      if (post_free) begin
        post_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (post_load) begin
      post_node_r   <= i_node;
      post_entry_r  <= new_entry;
      post_second_r <= new_second;
      post_other_r  <= i_other;
      post_index_r  <= i_index;
      post_scan_r   <= i_scan;
      post_writes_r <= !i_zero;
      post_lane_r   <= i_lane;
      post_edge_r   <= i_exists & ~i_boundary;
    end
  end

  assign o_free        = post_free;
  assign o_idle        = !post_valid_r && !retire_valid_r && queue_count_r == '0;
  assign o_valid       = post_valid_r;
  assign o_index       = post_index_r;
  assign o_writes      = post_writes_r;
  assign o_lane        = post_lane_r;
  assign o_edge        = post_edge_r;
  assign o_other       = post_other_r;
  assign o_write_valid = post_valid_r;
  assign o_write_lane  = post_write_r;
  assign o_write_node  = post_node_r;
  assign o_write_entry = post_entry_r;

  // Count the pending reports below each position, saturated past LANES
  // The counts are thermometer codes (bit k set for at least k reports), merged by a prefix scan,
  // so the picks stay a few gates deep for any number of lanes.
  always_comb begin
    logic [REPORTS-1:0][LEVELS:0] count;
    logic [REPORTS-1:0][LEVELS:0] step;
    for (int j = 0; j < REPORTS; j++) begin
      count[j]    = '0;
      count[j][0] = 1'b1;
      count[j][1] = report_r[j];
    end
    for (int span = 1; span < REPORTS; span = 2 * span) begin
      step = count;
      for (int j = span; j < REPORTS; j++) begin
        for (int k = 1; k <= LEVELS; k++) begin
          step[j][k] = 1'b0;
          for (int i = 0; i <= k; i++) begin
            step[j][k] = step[j][k] | (count[j][i] & count[j-span][k-i]);
          end
        end
      end
      count = step;
    end
    report_below[0]    = '0;
    report_below[0][0] = 1'b1;
    for (int j = 1; j < REPORTS; j++) begin
      report_below[j] = count[j-1];
    end
    report_total = count[REPORTS-1];
  end

  // Take the lowest pending reports, up to one a lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      report_lane[lane] = report_total[lane+1];
      for (int j = 0; j < REPORTS; j++) begin
        report_pick[lane][j] = report_r[j] && report_below[j][lane] && !report_below[j][lane+1];
      end
    end
    for (int j = 0; j < REPORTS; j++) begin
      report_left[j] = report_r[j] && report_below[j][LANES];
    end
  end

  // Form the picked reports
  // Each pick is one-hot or empty, so the fields are OR-ed over the report positions.
  always_comb begin
    push_u     = '0;
    push_v     = '0;
    push_slot  = '0;
    push_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      push_count = push_count + QUEUE_COUNT_W'(report_lane[lane]);
      for (int source = 0; source < LANES; source++) begin
        for (int slot = 0; slot < SLOT_COUNT; slot++) begin
          if (report_pick[lane][source*SLOT_COUNT+slot]) begin
            push_u[lane] = push_u[lane] | post_node_r[source];
            push_v[lane] = push_v[lane] | post_other_r[source][slot];
            if (slot == int'(SLOT_BOUND) && i_mark_second && post_second_r[source]) begin
              push_slot[lane] = push_slot[lane] | SLOT_BOUND_SECOND;
            end else begin
              push_slot[lane] = push_slot[lane] | SLOT_W'(slot);
            end
          end
        end
      end
    end
  end

  // Report queue
  // Reports of several groups share one request to the root table, whose cost per request
  // hardly depends on its number of lanes. The queue keeps the canonical order.
  assign queue_space = queue_count_r <= QUEUE_COUNT_W'(REPORT_DEPTH - LANES);

  always_comb begin
    pop_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [QUEUE_W-1:0] slot;
      slot               = queue_head_r + QUEUE_W'(lane);
      o_union_lane[lane] = queue_count_r > QUEUE_COUNT_W'(lane);
      o_union_u[lane]    = o_union_lane[lane] ? queue_u_r[slot] : '0;
      o_union_v[lane]    = o_union_lane[lane] ? queue_v_r[slot] : '0;
      o_union_slot[lane] = o_union_lane[lane] ? queue_slot_r[slot] : '0;
      if (o_union_lane[lane]) begin
        pop_count = pop_count + 1'b1;
      end
    end
    o_union_valid = (queue_count_r != '0);
    pop           = o_union_valid && i_union_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      if (push) begin
        queue_tail_r <= queue_tail_r + QUEUE_W'(push_count);
      end
      if (pop) begin
        queue_head_r <= queue_head_r + QUEUE_W'(pop_count);
      end
      queue_count_r <= queue_count_r + (push ? push_count : '0) - (pop ? pop_count : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (push && report_lane[lane]) begin
        queue_u_r[queue_tail_r+QUEUE_W'(lane)]    <= push_u[lane];
        queue_v_r[queue_tail_r+QUEUE_W'(lane)]    <= push_v[lane];
        queue_slot_r[queue_tail_r+QUEUE_W'(lane)] <= push_slot[lane];
        queue_scan_r[queue_tail_r+QUEUE_W'(lane)] <= post_scan_r;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic                     order_valid_r;
  logic [       SCAN_W-1:0] order_scan_r;
  logic [NODE_W+SLOT_W-1:0] order_last_r;
  logic [       SCAN_W-1:0] order_scan_next;
  logic [NODE_W+SLOT_W-1:0] order_next;
  logic                     order_ok;

  // Reports of one scan reach the root table in ascending (reporting node, slot), one per edge
  always_comb begin
    logic seen;
    seen            = order_valid_r;
    order_scan_next = order_scan_r;
    order_next      = order_last_r;
    order_ok        = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [SCAN_W-1:0] scan;
      logic [SLOT_W-1:0] rank;
      scan = queue_scan_r[queue_head_r+QUEUE_W'(lane)];

      // Rank the second boundary qubit's code as BOUND
      rank = (o_union_slot[lane] == SLOT_BOUND_SECOND) ? SLOT_W'(SLOT_BOUND) : o_union_slot[lane];
      if (o_union_lane[lane]) begin
        if (seen && scan == order_scan_next && {o_union_u[lane], rank} <= order_next) begin
          order_ok = 1'b0;
        end
        order_scan_next = scan;
        order_next      = {o_union_u[lane], rank};
        seen            = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      order_valid_r <= 1'b0;
    end else if (pop) begin
      order_valid_r <= 1'b1;
      order_scan_r  <= order_scan_next;
      order_last_r  <= order_next;
    end
  end

  a_report_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> order_ok)
  else $error("union request out of the canonical report order");

  a_queue_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r <= QUEUE_COUNT_W'(REPORT_DEPTH))
  else $error("report queue holds more than its depth");

  a_reports_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> report_lane[0] && (report_left == '0 || report_lane[LANES-1]))
  else $error("report picks are not packed from lane 0");

  a_limit_scan_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance && i_limit |-> !post_load)
  else $error("step limit scan wrote or reported");
`endif

endmodule

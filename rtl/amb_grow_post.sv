// Growth engine write and report stage

module amb_grow_post
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::SLOT_COUNT, amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_DOWN, amb_pkg::SLOT_UP;
  import amb_pkg::WEIGHT_W, amb_pkg::COUNT_W;
  import amb_pkg::node_entry_t, amb_pkg::NODE_ENTRY_W, amb_pkg::cal_row_t;
#(
    parameter  int unsigned LANES    = amb_pkg::LANES,
    localparam int unsigned READS    = SLOT_COUNT + 1,
    localparam int unsigned ENTRY_W  = NODE_ENTRY_W,
    localparam int unsigned STEP_MAX = (1 << WEIGHT_W) - 1
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_flush,
    input  logic        [WEIGHT_W-1:0]                               i_step,
    // Group of the read stage
    input  logic                                                     i_advance,
    output logic                                                     o_free,
    output logic                                                     o_idle,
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
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0][  LANES-1:0] i_peer,
    input  logic        [   LANES-1:0][ SLOT_COUNT-1:0][ NODE_W-1:0] i_other,
    input  logic        [   LANES-1:0][      READS-1:0][ENTRY_W-1:0] i_data,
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

  localparam int unsigned OWN = SLOT_COUNT;
  localparam int unsigned REPORTS = LANES * SLOT_COUNT;
  localparam int unsigned FUSED_LSB = 0;
  localparam int unsigned COUNT_LSB = SLOT_COUNT;

  function automatic logic [SLOT_W-1:0] opposite(int slot);
    if (slot < SPACE_SLOTS) begin
      return SLOT_W'(SPACE_SLOTS - 1 - slot);
    end
    return (slot == int'(SLOT_DOWN)) ? SLOT_UP : SLOT_DOWN;
  endfunction

  // Compute
  logic        [  LANES-1:0][SLOT_COUNT-1:0][COUNT_W-1:0] far_count;
  logic        [  LANES-1:0][SLOT_COUNT-1:0]              far_fused;
  node_entry_t [  LANES-1:0]                              new_entry;
  logic        [  LANES-1:0][SLOT_COUNT-1:0]              new_report;
  logic        [  LANES-1:0]                              new_settled;
  logic        [  LANES-1:0][  STEP_MAX-1:0]              new_limit;

  // Write and report stage
  logic                                                   post_load;
  logic                                                   post_valid_r;
  logic        [  LANES-1:0]                              post_write_r;
  logic        [  LANES-1:0][    NODE_W-1:0]              post_node_r;
  node_entry_t [  LANES-1:0]                              post_entry_r;
  logic        [  LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] post_other_r;
  logic        [REPORTS-1:0]                              report_r;
  logic        [REPORTS-1:0]                              report_left;
  logic        [  LANES-1:0]                              report_lane;
  logic        [  LANES-1:0][   REPORTS-1:0]              report_pick;
  logic                                                   post_free;

  // Far end of every slot, with no count or fusion before the first pass
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < SLOT_COUNT; s++) begin
        logic [SLOT_W-1:0] far_slot;
        far_slot           = opposite(s);
        far_count[lane][s] = i_data[lane][s][COUNT_LSB+COUNT_W*int'(far_slot)+:COUNT_W];
        far_fused[lane][s] = i_data[lane][s][FUSED_LSB+int'(far_slot)];
        if (i_boundary[lane][s] || (i_limit && i_first)) begin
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
        peer[s] = (i_peer[lane][s] != '0);
      end
    end

    amb_grow_lane u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_check    (i_advance && i_lane[lane]),
        .i_zero     (i_zero),
        .i_limit    (i_limit),
        .i_step     (i_step),
        .i_own      (node_entry_t'(i_data[lane][OWN])),
        .i_weight   (i_weight[lane]),
        .i_exists   (i_exists[lane]),
        .i_boundary (i_boundary[lane]),
        .i_front    (i_front[lane]),
        .i_below    (i_below[lane]),
        .i_peer     (peer),
        .i_far_count(far_count[lane]),
        .i_far_fused(far_fused[lane]),
        .o_entry    (new_entry[lane]),
        .o_report   (new_report[lane]),
        .o_settled  (new_settled[lane]),
        .o_limit    (new_limit[lane])
    );
  end

  // Retire the group as it leaves the read stage
  assign o_retire_valid      = i_advance;
  assign o_retire_zero       = i_zero;
  assign o_retire_limit      = i_limit;
  assign o_retire_row        = i_row;
  assign o_retire_lane       = i_lane;
  assign o_retire_report     = new_report;
  assign o_retire_settled    = new_settled;
  assign o_retire_boundary   = i_boundary;
  assign o_retire_limit_mask = new_limit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_retire_anc[lane] = i_node[lane][ANC_W-1:0];
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        o_retire_far[lane][s] = i_other[lane][s][ANC_W-1:0];
      end
    end
  end

  // Write and report stage
  assign post_free = !post_valid_r || ((post_write_r & ~i_write_grant) == '0 && report_left == '0
      && (report_r == '0 || i_union_ready));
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
      if (o_union_valid && i_union_ready) begin
        report_r <= report_left;
      end
      if (post_free) begin
        post_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (post_load) begin
      post_node_r  <= i_node;
      post_entry_r <= new_entry;
      post_other_r <= i_other;
    end
  end

  assign o_free        = post_free;
  assign o_idle        = !post_valid_r;
  assign o_write_valid = post_valid_r;
  assign o_write_lane  = post_write_r;
  assign o_write_node  = post_node_r;
  assign o_write_entry = post_entry_r;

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

  // Union requests from the reports
  // Each pick is one-hot or empty, so the request fields are OR-ed over the report positions.
  always_comb begin
    o_union_valid = post_valid_r && (report_r != '0);
    o_union_lane  = report_lane;
    o_union_u     = '0;
    o_union_v     = '0;
    o_union_slot  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int source = 0; source < LANES; source++) begin
        for (int slot = 0; slot < SLOT_COUNT; slot++) begin
          if (report_pick[lane][source*SLOT_COUNT+slot]) begin
            o_union_u[lane]    = o_union_u[lane] | post_node_r[source];
            o_union_v[lane]    = o_union_v[lane] | post_other_r[source][slot];
            o_union_slot[lane] = o_union_slot[lane] | SLOT_W'(slot);
          end
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_reports_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_union_valid |-> report_lane[0])
  else $error("report group without a first lane");

  a_limit_scan_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance && i_limit |-> !post_load)
  else $error("step limit scan wrote or reported");
`endif

endmodule

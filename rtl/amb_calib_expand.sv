// Expanded weights of one stabilizer type

module amb_calib_expand
  import amb_pkg::*;
#(
    parameter  stab_type_e  TYPE          = TYPE_X,
    localparam int unsigned EXPAND_LANES  = 2,
    localparam int unsigned EXPAND_LANE_W = $clog2(EXPAND_LANES),
    localparam int unsigned GROUPS        = MAX_ANC / EXPAND_LANES,
    localparam int unsigned GROUP_W       = $clog2(GROUPS),
    localparam int unsigned ENTRY_W       = $clog2(CAL_TIME_ENTRIES),
    localparam int unsigned PAD_SIZE      = 1 << DATA_W
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic      [          DIST_W-1:0]               i_distance,
    input  logic                                           i_flush,
    input  logic                                           i_issue,
    input  logic      [         GROUP_W-1:0]               i_group,
    input  logic      [        MAX_DATA-1:0][WEIGHT_W-1:0] i_data_weight,
    input  logic      [CAL_TIME_ENTRIES-1:0][WEIGHT_W-1:0] i_time_weight,
    output cal_rows_t                                      o_rows,
    output logic                                           o_done
);

  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  // Geometry stage
  geom_shape_t                                                   shape;
  geom_pos_t                                                     group_pos;
  geom_pos_t   [EXPAND_LANES-1:0]                                pos;
  logic        [EXPAND_LANES-1:0][      ANC_W-1:0]               anc;
  logic        [EXPAND_LANES-1:0]                                anc_valid;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0]               slot_exists;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0][  DATA_W-1:0] corner_data;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0]               corner_bound;
  logic        [EXPAND_LANES-1:0][    ENTRY_W-1:0]               entry;

  // Lookup stage
  logic                                                          look_valid_r;
  logic        [     GROUP_W-1:0]                                look_group_r;
  logic        [EXPAND_LANES-1:0]                                look_anc_valid_r;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0]               look_exists_r;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0]               look_bound_r;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0][  DATA_W-1:0] look_corner_r;
  logic        [EXPAND_LANES-1:0][    ENTRY_W-1:0]               look_entry_r;
  logic        [    PAD_SIZE-1:0][   WEIGHT_W-1:0]               data_padded;
  logic        [    PAD_SIZE-1:0][   WEIGHT_W-1:0]               time_padded;

  // Write stage
  logic                                                          write_valid_r;
  logic        [     GROUP_W-1:0]                                write_group_r;
  logic        [EXPAND_LANES-1:0]                                write_anc_valid_r;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0]               write_exists_r;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0]               write_bound_r;
  logic        [EXPAND_LANES-1:0][SPACE_SLOTS-1:0][WEIGHT_W-1:0] write_corner_r;
  logic        [EXPAND_LANES-1:0][   WEIGHT_W-1:0]               write_time_r;
  cal_row_t    [EXPAND_LANES-1:0]                                row;
  cal_rows_t                                                     rows_r;

  amb_geom_shape #(
      .TYPE(TYPE)
  ) u_shape (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_distance  (i_distance),
      .o_shape     (shape),
      .o_data_count(),
      .o_row0_mask (),
      .o_col0_mask ()
  );

  amb_geom_locate u_locate (
      .i_width(shape.width),
      .i_anc  (anc[0]),
      .o_pos  (group_pos)
  );

  // Place the group once and step along the lanes
  always_comb begin
    geom_pos_t step;
    step   = group_pos;
    pos[0] = step;
    for (int l = 1; l < EXPAND_LANES; l++) begin
      step   = geom_step(step, shape.width);
      pos[l] = step;
    end
  end

  for (genvar lane = 0; lane < EXPAND_LANES; lane++) begin : g_lane
    assign anc[lane] = {i_group, EXPAND_LANE_W'(lane)};

    amb_geom_anc #(
        .TYPE(TYPE)
    ) u_anc (
        .i_shape       (shape),
        .i_anc         (anc[lane]),
        .i_pos         (pos[lane]),
        .o_anc_valid   (anc_valid[lane]),
        .o_slot_exists (slot_exists[lane]),
        .o_slot_anc    (),
        .o_corner_valid(),
        .o_corner_data (corner_data[lane]),
        .o_corner_bound(corner_bound[lane]),
        .o_bound_exists(),
        .o_bound_canon ()
    );

    // Z ancillas follow the X ancillas in the time entries
    if (TYPE == TYPE_X) begin : g_entry_x
      assign entry[lane] = ENTRY_W'(anc[lane]);
    end else begin : g_entry_z
      assign entry[lane] = ENTRY_W'(anc[lane]) + ENTRY_W'(shape.anc_count);
    end
  end

  // Register the geometry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      look_valid_r <= 1'b0;
    end else begin
      look_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    look_group_r     <= i_group;
    look_anc_valid_r <= anc_valid;
    look_exists_r    <= slot_exists;
    look_bound_r     <= corner_bound;
    look_corner_r    <= corner_data;
    look_entry_r     <= entry;
  end

  // Pad the tables to every value an index can take. A corner off the grid reads a pad entry,
  // which the slot's existence bit masks later.
  assign data_padded = {{((PAD_SIZE - MAX_DATA) * WEIGHT_W) {1'b0}}, i_data_weight};
  assign time_padded = {{((PAD_SIZE - CAL_TIME_ENTRIES) * WEIGHT_W) {1'b0}}, i_time_weight};

  // Look up the corner and time weights
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= look_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    write_group_r     <= look_group_r;
    write_anc_valid_r <= look_anc_valid_r;
    write_exists_r    <= look_exists_r;
    write_bound_r     <= look_bound_r;
    for (int l = 0; l < EXPAND_LANES; l++) begin
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        write_corner_r[l][s] <= data_padded[look_corner_r[l][s]];
      end
      write_time_r[l] <= time_padded[look_entry_r[l]];
    end
  end

  // Assemble the rows
  always_comb begin
    for (int l = 0; l < EXPAND_LANES; l++) begin
      logic [WEIGHT_W-1:0] canonical;
      logic [WEIGHT_W-1:0] second;
      canonical = '0;
      second    = '0;

      // The lowest corner is the lowest data index, the highest corner the other qubit
      for (int s = SPACE_SLOTS - 1; s >= 0; s--) begin
        if (write_bound_r[l][s]) begin
          canonical = write_corner_r[l][s];
        end
      end
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        if (write_bound_r[l][s]) begin
          second = write_corner_r[l][s];
        end
      end

      row[l] = '0;
      if (write_anc_valid_r[l]) begin
        for (int s = 0; s < SPACE_SLOTS; s++) begin
          row[l].slot[s] = write_exists_r[l][s] ? write_corner_r[l][s] : '0;
        end
        row[l].slot[SLOT_BOUND] = canonical;
        row[l].second           = second;
        row[l].slot[SLOT_DOWN]  = write_time_r[l];
        row[l].slot[SLOT_UP]    = write_time_r[l];
      end
    end
  end

  // Write the rows of the group
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int l = 0; l < EXPAND_LANES; l++) begin
        if (write_valid_r && write_group_r == GROUP_W'(g)) begin
          rows_r[g*EXPAND_LANES+l] <= row[l];
        end
      end
    end
  end

  assign o_rows = rows_r;
  assign o_done = write_valid_r && write_group_r == LAST_GROUP;

  // Assertions
`ifndef SYNTHESIS
  a_group_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_group <= LAST_GROUP)
  else $error("expansion group %0d out of range", i_group);

  a_groups_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r && !i_flush && write_group_r != LAST_GROUP |=> write_valid_r
      && write_group_r == $past(
      write_group_r
  ) + 1'b1)
  else $error("expansion groups written out of order");

  for (genvar lane = 0; lane < EXPAND_LANES; lane++) begin : g_lane_checks
    a_bound_pair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_valid_r && write_anc_valid_r[lane] |-> $countones(
        write_bound_r[lane]
    ) <= 2)
    else $error("ancilla with more than two boundary qubits");
  end
`endif

endmodule

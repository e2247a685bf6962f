// Growth engine read stage

module amb_grow_read
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_COUNT;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::MAX_ANC;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::geom_shape_t;
  import amb_pkg::node_entry_t, amb_pkg::NODE_ENTRY_W, amb_pkg::cal_row_t, amb_pkg::cal_rows_t;
#(
    parameter  stab_type_e  TYPE    = TYPE_X,
    parameter  int unsigned LANES   = amb_pkg::LANES,
    localparam int unsigned BANKS   = 4,
    localparam int unsigned PORTS   = 2,
    localparam int unsigned BANK_W  = 2,
    localparam int unsigned READS   = SLOT_COUNT + 1,
    localparam int unsigned ENTRY_W = NODE_ENTRY_W
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_flush,
    input  cal_rows_t                                                 i_weights,
    // Scan state
    input  geom_shape_t                                               i_geom,
    input  logic        [   LAYER_W-1:0]                              i_first_layer,
    input  logic        [   LAYER_W-1:0]                              i_top_layer,
    input  logic                                                      i_bottom_open,
    input  logic                                                      i_top_open,
    input  logic        [MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              i_front,
    input  logic                                                      i_scan_start,
    // Group offer
    input  logic                                                      i_group_valid,
    output logic                                                      o_group_take,
    input  logic        [   LAYER_W-1:0]                              i_group_row,
    input  logic        [     LANES-1:0]                              i_group_lane,
    input  logic        [     LANES-1:0][     ANC_W-1:0]              i_group_anc,
    input  logic                                                      i_group_zero,
    input  logic                                                      i_group_limit,
    input  logic                                                      i_group_grow,
    input  logic                                                      i_group_first,
    // Node store reads
    output logic                                                      o_read_valid,
    output logic        [     LANES-1:0][     READS-1:0]              o_read_need,
    output logic        [     LANES-1:0][     READS-1:0][ NODE_W-1:0] o_read_node,
    input  logic        [     LANES-1:0][     READS-1:0]              i_read_grant,
    input  logic        [     LANES-1:0][     READS-1:0][ BANK_W-1:0] i_read_bank,
    input  logic        [     LANES-1:0][     READS-1:0]              i_read_port,
    input  logic        [     BANKS-1:0][     PORTS-1:0][ENTRY_W-1:0] i_acc_rdata,
    // Entries of the write stage
    input  node_entry_t [     LANES-1:0]                              i_write_entry,
    // Group handed to the write stage
    input  logic                                                      i_post_free,
    output logic                                                      o_advance,
    output logic                                                      o_idle,
    output logic                                                      o_zero,
    output logic                                                      o_limit,
    output logic                                                      o_first,
    output logic        [   LAYER_W-1:0]                              o_row,
    output logic        [     LANES-1:0]                              o_lane,
    output logic        [     LANES-1:0][    NODE_W-1:0]              o_node,
    output cal_row_t    [     LANES-1:0]                              o_weight,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]              o_exists,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]              o_boundary,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]              o_front,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0]              o_below,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] o_peer,
    output logic        [     LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] o_other,
    output logic        [     LANES-1:0][     READS-1:0][ENTRY_W-1:0] o_data
);

  localparam int unsigned OWN = SLOT_COUNT;

  // Slots of the scanned group
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              slot_exists;
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              slot_boundary;
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              slot_front;
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              slot_below;
  logic     [  LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] slot_node;
  logic     [  LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] slot_peer;
  logic     [  LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] slot_forward;
  logic     [  LANES-1:0][     READS-1:0]              read_want;
  logic                                                last_valid_r;

  // Read stage
  logic                                                read_valid_r;
  logic                                                read_zero_r;
  logic                                                read_limit_r;
  logic                                                read_first_r;
  logic     [LAYER_W-1:0]                              read_row_r;
  logic     [  LANES-1:0]                              read_lane_r;
  logic     [  LANES-1:0][    NODE_W-1:0]              read_node_r;
  cal_row_t [  LANES-1:0]                              read_weight_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              read_exists_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              read_boundary_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              read_front_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0]              read_below_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] read_peer_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0][  LANES-1:0] read_forward_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0][ NODE_W-1:0] read_other_r;
  logic     [  LANES-1:0][     READS-1:0]              read_need_r;
  logic     [  LANES-1:0][     READS-1:0]              read_wait_r;
  logic     [  LANES-1:0][     READS-1:0][ BANK_W-1:0] read_bank_r;
  logic     [  LANES-1:0][     READS-1:0]              read_port_r;
  logic     [  LANES-1:0][     READS-1:0][ENTRY_W-1:0] read_data_r;
  logic                                                read_complete;
  logic                                                read_fresh_r;
  logic     [  LANES-1:0][SLOT_COUNT-1:0][ENTRY_W-1:0] forward_data;
  logic                                                read_advance;
  logic                                                read_load;

  amb_grow_slots #(
      .TYPE (TYPE),
      .LANES(LANES)
  ) u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_shape        (i_geom),
      .i_grow         (i_group_grow),
      .i_limit        (i_group_limit),
      .i_first_pass   (i_group_first),
      .i_first_layer  (i_first_layer),
      .i_top_layer    (i_top_layer),
      .i_bottom_open  (i_bottom_open),
      .i_top_open     (i_top_open),
      .i_front        (i_front),
      .i_row          (i_group_row),
      .i_lane         (i_group_valid ? i_group_lane : '0),
      .i_anc          (i_group_anc),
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
  assign read_advance  = read_complete && i_post_free;
  assign read_load     = i_group_valid && (!read_valid_r || read_advance);
  assign o_group_take  = read_load;

  // Node store reads, own node last
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < READS; k++) begin
        o_read_node[lane][k] = (k == OWN) ? read_node_r[lane] : read_other_r[lane][k];
      end
    end
  end

  assign o_read_valid = read_valid_r;
  assign o_read_need  = read_need_r;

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
      read_need_r <= read_need_r & ~i_read_grant;
      read_wait_r <= i_read_grant;
    end
  end


  // Remember that the last group loaded belongs to this growth scan
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_scan_start) begin
      last_valid_r <= 1'b0;
    end else if (read_load) begin
      last_valid_r <= i_group_grow;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_load) begin
      read_zero_r     <= i_group_zero;
      read_limit_r    <= i_group_limit;
      read_first_r    <= i_group_first;
      read_row_r      <= i_group_row;
      read_lane_r     <= i_group_lane;
      read_exists_r   <= slot_exists;
      read_boundary_r <= slot_boundary;
      read_front_r    <= slot_front;
      read_below_r    <= slot_below;
      read_peer_r     <= slot_peer;
      read_forward_r  <= slot_forward;
      read_other_r    <= slot_node;
      for (int lane = 0; lane < LANES; lane++) begin
        read_node_r[lane] <= {i_group_row, i_group_anc[lane]};
        read_weight_r[lane] <= (i_group_anc[lane] < ANC_W'(MAX_ANC)) ? i_weights[i_group_anc[lane]] : '0;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < READS; k++) begin
        if (i_read_grant[lane][k]) begin
          read_bank_r[lane][k] <= i_read_bank[lane][k];
          read_port_r[lane][k] <= i_read_port[lane][k];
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
            forward_data[lane][s] = forward_data[lane][s] | i_write_entry[p];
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

  // Group to the write stage
  assign o_advance  = read_advance;
  assign o_idle     = !read_valid_r;
  assign o_zero     = read_zero_r;
  assign o_limit    = read_limit_r;
  assign o_first    = read_first_r;
  assign o_row      = read_row_r;
  assign o_lane     = read_lane_r;
  assign o_node     = read_node_r;
  assign o_weight   = read_weight_r;
  assign o_exists   = read_exists_r;
  assign o_boundary = read_boundary_r;
  assign o_front    = read_front_r;
  assign o_below    = read_below_r;
  assign o_peer     = read_peer_r;
  assign o_other    = read_other_r;
  assign o_data     = read_data_r;

endmodule

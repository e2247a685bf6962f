// Growth engine

module amb_grow
  import amb_pkg::DIST_W, amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::SLOT_COUNT, amb_pkg::SPACE_SLOTS, amb_pkg::WEIGHT_W, amb_pkg::COUNT_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::NODE_COUNT;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::window_shape_t, amb_pkg::geom_shape_t;
  import amb_pkg::node_entry_t, amb_pkg::NODE_ENTRY_W, amb_pkg::cal_row_t, amb_pkg::cal_rows_t;
  import amb_pkg::joined_t;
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
    input  logic                                                           i_bitmap_clear,
    input  logic                                                           i_launch,
    input  logic                                                           i_restart,
    input  window_shape_t                                                  i_shape,
    // Second pass: the pass in progress, whether marks count, and W_c
    input  logic                                                           i_pass,
    input  logic                                                           i_marked,
    input  logic          [  WEIGHT_W-1:0]                                 i_corr_weight,
    // Report BOUND fusions set by the second boundary qubit with their own code
    input  logic                                                           i_mark_second,
    // Nodes written by the load
    input  logic          [     BANKS-1:0]                                 i_node_valid,
    input  logic          [     BANKS-1:0][   NODE_W-1:0]                  i_node_addr,
    input  logic          [     BANKS-1:0]                                 i_node_defect,
    input  logic          [     BANKS-1:0]                                 i_node_zero,
    input  logic          [     BANKS-1:0]                                 i_zero_add_valid,
    input  logic          [     BANKS-1:0][   NODE_W-1:0]                  i_zero_add_node,
    // Defect replay to the root table and forest ahead of a second pass
    input  logic                                                           i_replay_start,
    output logic          [     BANKS-1:0]                                 o_replay_valid,
    output logic          [     BANKS-1:0][   NODE_W-1:0]                  o_replay_node,
    output logic                                                           o_replay_busy,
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
    input  joined_t       [     LANES-1:0]                                 i_res_joined,
    output logic          [MAX_LAYERS-1:0][ANC_SLOTS-1:0]                  o_anchor,
    // Status
    output logic                                                           o_done,
    output logic                                                           o_capped,
    output logic                                                           o_busy,
    output logic          [    PASS_W-1:0]                                 o_passes
);

  localparam int unsigned READS = SLOT_COUNT + 1;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned STEP_MAX = (1 << WEIGHT_W) - 1;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned ISSUE = 2;
  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned SCAN_W = 4;

  // Scan state
  geom_shape_t                                                            geom_shape;
  logic        [   LAYER_W-1:0]                                           first_layer;
  logic        [   LAYER_W-1:0]                                           top_layer;
  logic                                                                   bottom_open;
  logic                                                                   top_open;
  logic        [MAX_LAYERS-1:0][  ANC_SLOTS-1:0]                          front;
  logic                                                                   scan_start;
  logic        [  WEIGHT_W-1:0]                                           step;

  // Group offer
  logic                                                                   group_valid;
  logic                                                                   group_take;
  logic        [   LAYER_W-1:0]                                           group_row;
  logic        [     LANES-1:0]                                           group_lane;
  logic        [     LANES-1:0][      ANC_W-1:0]                          group_anc;
  cal_row_t    [     LANES-1:0]                                           group_weight;
  logic                                                                   group_zero;
  logic                                                                   group_limit;
  logic                                                                   group_grow;
  logic                                                                   group_first;

  // Retired groups
  logic                                                                   retire_valid;
  logic                                                                   retire_zero;
  logic                                                                   retire_limit;
  logic        [   LAYER_W-1:0]                                           retire_row;
  logic        [     LANES-1:0]                                           retire_lane;
  logic        [     LANES-1:0][      ANC_W-1:0]                          retire_anc;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          retire_report;
  logic        [     LANES-1:0]                                           retire_settled;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          retire_boundary;
  logic        [     LANES-1:0][SPACE_SLOTS-1:0][  ANC_W-1:0]             retire_far;
  logic        [     LANES-1:0][   STEP_MAX-1:0]                          retire_limit_mask;
  logic                                                                   read_idle;
  logic                                                                   post_idle;
  logic                                                                   pipe_idle;

  // Union requests
  logic                                                                   union_valid;
  logic                                                                   union_ready;
  logic        [     LANES-1:0]                                           union_lane;
  logic        [     LANES-1:0][     NODE_W-1:0]                          union_u;
  logic        [     LANES-1:0][     NODE_W-1:0]                          union_v;
  logic        [     LANES-1:0][     SLOT_W-1:0]                          union_slot;

  // Oldest group of the read stage to the write stage
  logic                                                                   read_advance;
  logic        [   INDEX_W-1:0]                                           read_index;
  logic        [    SCAN_W-1:0]                                           read_scan;
  logic                                                                   read_zero;
  logic                                                                   read_limit;
  logic                                                                   read_first;
  logic        [   LAYER_W-1:0]                                           read_row;
  logic        [     LANES-1:0]                                           read_lane;
  logic        [     LANES-1:0][     NODE_W-1:0]                          read_node;
  cal_row_t    [     LANES-1:0]                                           read_weight;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          read_exists;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          read_boundary;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          read_front;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          read_below;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          read_peer;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0][ NODE_W-1:0]             read_other;
  node_entry_t [     LANES-1:0]                                           read_own;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0][COUNT_W-1:0]             read_far_count;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          read_far_fused;

  // Group of the write stage
  logic                                                                   post_free;
  logic                                                                   post_valid;
  logic        [   INDEX_W-1:0]                                           post_index;
  logic                                                                   post_writes;
  logic        [     LANES-1:0]                                           post_lane;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0]                          post_edge;
  logic        [     LANES-1:0][ SLOT_COUNT-1:0][ NODE_W-1:0]             post_other;

  // Node store ports
  logic        [     ISSUE-1:0]                                           read_valid;
  logic        [     ISSUE-1:0][      LANES-1:0][  READS-1:0]             read_need;
  logic        [     ISSUE-1:0][      LANES-1:0][  READS-1:0][NODE_W-1:0] read_addr;
  logic        [     ISSUE-1:0][      LANES-1:0][  READS-1:0]             read_grant;
  logic        [     ISSUE-1:0][      LANES-1:0][  READS-1:0][BANK_W-1:0] read_grant_bank;
  logic        [     ISSUE-1:0][      LANES-1:0][  READS-1:0]             read_grant_port;
  logic                                                                   write_valid;
  logic        [     LANES-1:0]                                           write_lane;
  logic        [     LANES-1:0][     NODE_W-1:0]                          write_node;
  node_entry_t [     LANES-1:0]                                           write_entry;
  logic        [     LANES-1:0]                                           write_grant;

  assign pipe_idle = read_idle && post_idle;

  amb_grow_ctrl #(
      .TYPE (TYPE),
      .LANES(LANES)
  ) u_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_distance         (i_distance),
      .i_weights          (i_weights),
      .i_flush            (i_flush),
      .i_bitmap_clear     (i_bitmap_clear),
      .i_launch           (i_launch),
      .i_restart          (i_restart),
      .i_shape            (i_shape),
      .i_node_valid       (i_node_valid),
      .i_node_addr        (i_node_addr),
      .i_node_defect      (i_node_defect),
      .i_node_zero        (i_node_zero),
      .i_zero_add_valid   (i_zero_add_valid),
      .i_zero_add_node    (i_zero_add_node),
      .i_replay_start     (i_replay_start),
      .o_replay_valid     (o_replay_valid),
      .o_replay_node      (o_replay_node),
      .o_replay_busy      (o_replay_busy),
      .o_req_valid        (o_req_valid),
      .i_req_ready        (i_req_ready),
      .o_req_lane         (o_req_lane),
      .o_req_query        (o_req_query),
      .o_req_u            (o_req_u),
      .o_req_v            (o_req_v),
      .o_req_slot         (o_req_slot),
      .i_res_fire         (i_res_fire),
      .i_res_lane         (i_res_lane),
      .i_res_query        (i_res_query),
      .i_res_node         (i_res_node),
      .i_res_active       (i_res_active),
      .i_res_capped_odd   (i_res_capped_odd),
      .i_res_root         (i_res_root),
      .i_res_joined       (i_res_joined),
      .o_anchor           (o_anchor),
      .o_geom             (geom_shape),
      .o_first_layer      (first_layer),
      .o_top_layer        (top_layer),
      .o_bottom_open      (bottom_open),
      .o_top_open         (top_open),
      .o_front            (front),
      .o_scan_start       (scan_start),
      .o_step             (step),
      .o_group_valid      (group_valid),
      .i_group_take       (group_take),
      .o_group_row        (group_row),
      .o_group_lane       (group_lane),
      .o_group_anc        (group_anc),
      .o_group_weight     (group_weight),
      .o_group_zero       (group_zero),
      .o_group_limit      (group_limit),
      .o_group_grow       (group_grow),
      .o_group_first      (group_first),
      .i_retire_valid     (retire_valid),
      .i_retire_zero      (retire_zero),
      .i_retire_limit     (retire_limit),
      .i_retire_row       (retire_row),
      .i_retire_lane      (retire_lane),
      .i_retire_anc       (retire_anc),
      .i_retire_report    (retire_report),
      .i_retire_settled   (retire_settled),
      .i_retire_boundary  (retire_boundary),
      .i_retire_far       (retire_far),
      .i_retire_limit_mask(retire_limit_mask),
      .i_pipe_idle        (pipe_idle),
      .i_union_valid      (union_valid),
      .o_union_ready      (union_ready),
      .i_union_lane       (union_lane),
      .i_union_u          (union_u),
      .i_union_v          (union_v),
      .i_union_slot       (union_slot),
      .o_done             (o_done),
      .o_capped           (o_capped),
      .o_busy             (o_busy),
      .o_passes           (o_passes)
  );

  amb_grow_read #(
      .TYPE (TYPE),
      .LANES(LANES),
      .DEPTH(DEPTH),
      .ISSUE(ISSUE)
  ) u_read (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_geom        (geom_shape),
      .i_first_layer (first_layer),
      .i_top_layer   (top_layer),
      .i_bottom_open (bottom_open),
      .i_top_open    (top_open),
      .i_front       (front),
      .i_scan_start  (scan_start),
      .i_group_valid (group_valid),
      .o_group_take  (group_take),
      .i_group_row   (group_row),
      .i_group_lane  (group_lane),
      .i_group_anc   (group_anc),
      .i_group_weight(group_weight),
      .i_group_zero  (group_zero),
      .i_group_limit (group_limit),
      .i_group_grow  (group_grow),
      .i_group_first (group_first),
      .o_read_valid  (read_valid),
      .o_read_need   (read_need),
      .o_read_node   (read_addr),
      .i_read_grant  (read_grant),
      .i_read_bank   (read_grant_bank),
      .i_read_port   (read_grant_port),
      .i_acc_rdata   (i_acc_rdata),
      .i_post_valid  (post_valid),
      .i_post_free   (post_free),
      .i_post_index  (post_index),
      .i_post_writes (post_writes),
      .i_post_lane   (post_lane),
      .i_post_node   (write_node),
      .i_post_edge   (post_edge),
      .i_post_other  (post_other),
      .i_post_entry  (write_entry),
      .o_advance     (read_advance),
      .o_idle        (read_idle),
      .o_index       (read_index),
      .o_scan        (read_scan),
      .o_zero        (read_zero),
      .o_limit       (read_limit),
      .o_first       (read_first),
      .o_row         (read_row),
      .o_lane        (read_lane),
      .o_node        (read_node),
      .o_weight      (read_weight),
      .o_exists      (read_exists),
      .o_boundary    (read_boundary),
      .o_front       (read_front),
      .o_below       (read_below),
      .o_peer        (read_peer),
      .o_other       (read_other),
      .o_own         (read_own),
      .o_far_count   (read_far_count),
      .o_far_fused   (read_far_fused)
  );

  amb_grow_post #(
      .LANES(LANES),
      .DEPTH(DEPTH)
  ) u_post (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_flush            (i_flush),
      .i_step             (step),
      .i_pass             (i_pass),
      .i_marked           (i_marked),
      .i_corr_weight      (i_corr_weight),
      .i_mark_second      (i_mark_second),
      .i_advance          (read_advance),
      .o_free             (post_free),
      .o_idle             (post_idle),
      .i_index            (read_index),
      .i_scan             (read_scan),
      .i_zero             (read_zero),
      .i_limit            (read_limit),
      .i_first            (read_first),
      .i_row              (read_row),
      .i_lane             (read_lane),
      .i_node             (read_node),
      .i_weight           (read_weight),
      .i_exists           (read_exists),
      .i_boundary         (read_boundary),
      .i_front            (read_front),
      .i_below            (read_below),
      .i_peer             (read_peer),
      .i_other            (read_other),
      .i_own              (read_own),
      .i_far_count        (read_far_count),
      .i_far_fused        (read_far_fused),
      .o_valid            (post_valid),
      .o_index            (post_index),
      .o_writes           (post_writes),
      .o_lane             (post_lane),
      .o_edge             (post_edge),
      .o_other            (post_other),
      .o_write_valid      (write_valid),
      .o_write_lane       (write_lane),
      .o_write_node       (write_node),
      .o_write_entry      (write_entry),
      .i_write_grant      (write_grant),
      .o_union_valid      (union_valid),
      .i_union_ready      (union_ready),
      .o_union_lane       (union_lane),
      .o_union_u          (union_u),
      .o_union_v          (union_v),
      .o_union_slot       (union_slot),
      .o_retire_valid     (retire_valid),
      .o_retire_zero      (retire_zero),
      .o_retire_limit     (retire_limit),
      .o_retire_row       (retire_row),
      .o_retire_lane      (retire_lane),
      .o_retire_anc       (retire_anc),
      .o_retire_report    (retire_report),
      .o_retire_settled   (retire_settled),
      .o_retire_boundary  (retire_boundary),
      .o_retire_far       (retire_far),
      .o_retire_limit_mask(retire_limit_mask)
  );

  // Node store ports, writes ahead of reads
  amb_grow_ports #(
      .LANES (LANES),
      .GROUPS(ISSUE)
  ) u_ports (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write_valid(write_valid),
      .i_write_lane (write_lane),
      .i_write_node (write_node),
      .i_write_entry(write_entry),
      .o_write_grant(write_grant),
      .i_read_valid (read_valid),
      .i_read_need  (read_need),
      .i_read_node  (read_addr),
      .o_read_grant (read_grant),
      .o_read_bank  (read_grant_bank),
      .o_read_port  (read_grant_port),
      .o_acc_en     (o_acc_en),
      .o_acc_we     (o_acc_we),
      .o_acc_word   (o_acc_word),
      .o_acc_wdata  (o_acc_wdata)
  );

endmodule

// Peeling engine

module amb_peel
  import amb_pkg::DIST_W, amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::DATA_W, amb_pkg::SLOT_COUNT, amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_BOUND;
  import amb_pkg::SLOT_DOWN, amb_pkg::SLOT_UP, amb_pkg::EPOCH_W, amb_pkg::MAX_LAYERS;
  import amb_pkg::ANC_SLOTS, amb_pkg::NODE_COUNT, amb_pkg::BOUNDARY_NODE;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X, amb_pkg::window_shape_t, amb_pkg::correction_t;
  import amb_pkg::CORR_SPACE, amb_pkg::CORR_TIME;
#(
    parameter  stab_type_e  TYPE        = TYPE_X,
    parameter  int unsigned LANES       = amb_pkg::LANES,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_WORDS  = NODE_COUNT / BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic          [     DIST_W-1:0]                i_distance,
    input  logic          [    EPOCH_W-1:0]                i_epoch,
    input  logic                                           i_flush,
    input  logic                                           i_launch,
    input  window_shape_t                                  i_shape,
    // Maintenance, only while idle
    input  logic                                           i_clear_valid,
    input  logic          [BANK_ADDR_W-1:0]                i_clear_word,
    input  logic                                           i_scrub_valid,
    input  logic          [BANK_ADDR_W-1:0]                i_scrub_word,
    input  logic          [    EPOCH_W-1:0]                i_scrub_epoch,
    input  logic          [      BANKS-1:0]                i_set_valid,
    input  logic          [      BANKS-1:0][   NODE_W-1:0] i_set_node,
    // Tree edges from the root table
    input  logic                                           i_tree_valid,
    output logic                                           o_tree_ready,
    input  logic          [      LANES-1:0]                i_tree_lane,
    input  logic          [      LANES-1:0][   NODE_W-1:0] i_tree_node,
    input  logic          [      LANES-1:0][   SLOT_W-1:0] i_tree_slot,
    input  logic          [      LANES-1:0][   NODE_W-1:0] i_tree_other,
    // Start once growth has ended and every tree edge is in
    input  logic                                           i_start,
    input  logic          [ MAX_LAYERS-1:0][ANC_SLOTS-1:0] i_anchor,
    // Corrections
    output logic                                           o_corr_valid,
    input  logic                                           i_corr_ready,
    output correction_t                                    o_corr,
    output logic                                           o_done,
    output logic                                           o_build_idle
);

  localparam int unsigned PORTS = 2;
  localparam int unsigned DEGREE_W = 3;
  localparam int unsigned SCAN_LANES = 2;
  localparam int unsigned QUEUE_WORDS = NODE_COUNT;
  localparam int unsigned QUEUE_ADDR_W = $clog2(QUEUE_WORDS);
  localparam int unsigned TREE_FIFO_DEPTH = 4;
  localparam int unsigned CORR_FIFO_DEPTH = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // Count one more use of a bank port
  function automatic logic [BANKS-1:0][1:0] count_use(logic [BANKS-1:0][1:0] used,
                                                      logic [BANK_W-1:0] bank);
    logic [BANKS-1:0][1:0] result;
    result = used;
    for (int b = 0; b < BANKS; b++) begin
      if (BANK_W'(b) == bank) begin
        result[b] = used[b] + 1'b1;
      end
    end
    return result;
  endfunction

  typedef struct packed {
    logic [EPOCH_W-1:0]  epoch;
    logic [DEGREE_W-1:0] degree;
    logic [SLOT_W-1:0]   slots;
    logic                defect;
  } forest_t;
  localparam int unsigned FOREST_W = $bits(forest_t);

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [SLOT_W-1:0] slot;
    logic              defect;
  } leaf_t;
  localparam int unsigned LEAF_W = $bits(leaf_t);

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [SLOT_W-1:0] slot;
    logic [NODE_W-1:0] other;
  } edge_t;

  typedef struct packed {
    logic              valid;
    logic [NODE_W-1:0] node;
    forest_t           data;
  } update_t;

  typedef enum logic [2:0] {
    PEEL_IDLE   = 3'd0,
    PEEL_BUILD  = 3'd1,
    PEEL_SCAN   = 3'd2,
    PEEL_LEAVES = 3'd3,
    PEEL_FLUSH  = 3'd4
  } peel_phase_e;

  function automatic logic [SLOT_W-1:0] opposite(logic [SLOT_W-1:0] slot);
    if (slot < SLOT_W'(SPACE_SLOTS)) begin
      return SLOT_W'(SPACE_SLOTS - 1) - slot;
    end
    return (slot == SLOT_DOWN) ? SLOT_UP : SLOT_DOWN;
  endfunction

  function automatic forest_t default_forest(logic [EPOCH_W-1:0] epoch, logic defect);
    forest_t entry;
    entry.epoch  = epoch;
    entry.degree = '0;
    entry.slots  = '0;
    entry.defect = defect;
    return entry;
  endfunction

  // Newest value of a node: this cycle's and last cycle's writes over the read data
  function automatic forest_t newest(logic [NODE_W-1:0] node, forest_t read, update_t [3:0] writes);
    forest_t result;
    result = read;
    for (int k = 3; k >= 0; k--) begin
      if (writes[k].valid && writes[k].node == node) begin
        result = writes[k].data;
      end
    end
    return result;
  endfunction

  // Forest RAM ports
  logic        [       BANKS-1:0][       PORTS-1:0]                  ram_en;
  logic        [       BANKS-1:0][       PORTS-1:0]                  ram_we;
  logic        [       BANKS-1:0][       PORTS-1:0][BANK_ADDR_W-1:0] ram_addr;
  logic        [       BANKS-1:0][       PORTS-1:0][   FOREST_W-1:0] ram_wdata;
  logic        [       BANKS-1:0][       PORTS-1:0][   FOREST_W-1:0] ram_rdata;
  forest_t     [       BANKS-1:0][       PORTS-1:0]                  ram_entry;

  peel_phase_e                                                       phase_r;
  logic                                                              leaf_fresh_r;
  leaf_t                                                             leaf_hold_r;
  logic        [     LAYER_W-1:0]                                    first_layer;
  logic        [     LAYER_W-1:0]                                    top_layer;
  logic        [  MAX_LAYERS-1:0][   ANC_SLOTS-1:0]                  member_r;
  logic        [  MAX_LAYERS-1:0][   ANC_SLOTS-1:0]                  peeled_r;

  // Tree edge FIFO and build pipeline
  logic                                                              tree_fifo_valid;
  logic                                                              tree_fifo_take;
  logic        [       LANES-1:0]                                    tree_fifo_lane;
  edge_t       [       LANES-1:0]                                    tree_fifo_edge;
  edge_t       [       LANES-1:0]                                    tree_in;
  logic        [       LANES-1:0]                                    tree_done_r;
  logic        [       LANES-1:0]                                    tree_left;
  logic        [      LANE_W-1:0]                                    tree_pick;
  logic                                                              tree_pick_valid;
  edge_t                                                             tree_picked;
  logic        [             1:0]                                    build_grant_port;
  logic                                                              peel_read;
  logic                                                              peel_grant_port;
  logic                                                              build_read;
  logic                                                              build_wait_r;
  logic                                                              build_modify_r;
  edge_t                                                             build_edge_wait_r;
  edge_t                                                             build_edge_modify_r;
  logic        [             1:0][      BANK_W-1:0]                  build_bank_r;
  logic        [             1:0]                                    build_port_r;
  forest_t     [             1:0]                                    build_data_r;
  update_t     [             1:0]                                    write_now;
  update_t     [             1:0]                                    write_last_r;
  update_t     [             1:0]                                    write_older_r;
  update_t     [             3:0]                                    recent;

  // Scan
  logic                                                              scan_start;
  logic                                                              scan_valid;
  logic        [     LAYER_W-1:0]                                    scan_row;
  logic        [  SCAN_LANES-1:0]                                    scan_lane;
  logic        [  SCAN_LANES-1:0][       ANC_W-1:0]                  scan_anc;
  logic                                                              scan_busy;
  logic                                                              scan_take;
  logic                                                              scan_wait_r;
  logic                                                              scan_check_r;
  logic        [  SCAN_LANES-1:0]                                    scan_lane_wait_r;
  logic        [  SCAN_LANES-1:0]                                    scan_lane_check_r;
  logic        [  SCAN_LANES-1:0][      NODE_W-1:0]                  scan_node_wait_r;
  logic        [  SCAN_LANES-1:0][      NODE_W-1:0]                  scan_node_check_r;
  forest_t     [  SCAN_LANES-1:0]                                    scan_data_r;

  // Leaf queue
  logic        [QUEUE_ADDR_W-1:0]                                    queue_head_r;
  logic        [QUEUE_ADDR_W-1:0]                                    queue_tail_r;
  logic        [  QUEUE_ADDR_W:0]                                    queue_count_r;
  logic        [  SCAN_LANES-1:0]                                    push_valid;
  leaf_t       [  SCAN_LANES-1:0]                                    push_leaf;
  logic                                                              pop;
  logic        [      LEAF_W-1:0]                                    queue_rdata;
  logic        [       PORTS-1:0]                                    queue_en;
  logic        [       PORTS-1:0]                                    queue_we;
  logic        [       PORTS-1:0][QUEUE_ADDR_W-1:0]                  queue_addr;
  logic        [       PORTS-1:0][      LEAF_W-1:0]                  queue_wdata;

  // Peel pipeline
  logic                                                              leaf_valid_r;
  leaf_t                                                             leaf;
  logic                                                              leaf_live;
  logic                                                              leaf_blocked;
  logic                                                              leaf_take;
  logic        [      NODE_W-1:0]                                    leaf_other;
  logic                                                              leaf_to_boundary;
  correction_t                                                       leaf_corr;
  logic                                                              peel_wait_r;
  logic                                                              peel_modify_r;
  logic        [      SLOT_W-1:0]                                    peel_slot_wait_r;
  logic                                                              peel_defect_wait_r;
  logic                                                              top_open_r;
  logic        [      SLOT_W-1:0]                                    peel_slot_modify_r;
  logic                                                              peel_defect_modify_r;
  logic        [      NODE_W-1:0]                                    peel_other_wait_r;
  logic        [      NODE_W-1:0]                                    peel_other_modify_r;
  logic        [      BANK_W-1:0]                                    peel_bank_r;
  logic                                                              peel_port_r;
  forest_t                                                           peel_data_r;
  forest_t                                                           peel_new;

  // Geometry of the leaf
  logic        [ SPACE_SLOTS-1:0][       ANC_W-1:0]                  geom_anc;
  logic        [ SPACE_SLOTS-1:0][      DATA_W-1:0]                  geom_data;
  logic        [      DATA_W-1:0]                                    geom_canon;

  // Scrub pipeline
  logic                                                              scrub_read_r;
  logic                                                              scrub_check_r;
  logic        [ BANK_ADDR_W-1:0]                                    scrub_word_read_r;
  logic        [ BANK_ADDR_W-1:0]                                    scrub_word_check_r;
  logic        [     EPOCH_W-1:0]                                    scrub_epoch_read_r;
  logic        [     EPOCH_W-1:0]                                    scrub_epoch_check_r;
  forest_t     [       BANKS-1:0]                                    scrub_entry_r;

  // Corrections
  logic                                                              corr_push;
  logic                                                              corr_ready;
  logic                                                              corr_fifo_valid;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    amb_ram_2p #(
        .WORDS(BANK_WORDS),
        .WIDTH(FOREST_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_a_en   (ram_en[bank][0]),
        .i_a_we   (ram_we[bank][0]),
        .i_a_addr (ram_addr[bank][0]),
        .i_a_wdata(ram_wdata[bank][0]),
        .i_a_wmask({FOREST_W{1'b1}}),
        .o_a_rdata(ram_rdata[bank][0]),
        .i_b_en   (ram_en[bank][1]),
        .i_b_we   (ram_we[bank][1]),
        .i_b_addr (ram_addr[bank][1]),
        .i_b_wdata(ram_wdata[bank][1]),
        .i_b_wmask({FOREST_W{1'b1}}),
        .o_b_rdata(ram_rdata[bank][1])
    );
  end

  amb_ram_2p #(
      .WORDS(QUEUE_WORDS),
      .WIDTH(LEAF_W)
  ) u_queue (
      .i_clk    (i_clk),
      .i_a_en   (queue_en[0]),
      .i_a_we   (queue_we[0]),
      .i_a_addr (queue_addr[0]),
      .i_a_wdata(queue_wdata[0]),
      .i_a_wmask({LEAF_W{1'b1}}),
      .o_a_rdata(),
      .i_b_en   (queue_en[1]),
      .i_b_we   (queue_we[1]),
      .i_b_addr (queue_addr[1]),
      .i_b_wdata(queue_wdata[1]),
      .i_b_wmask({LEAF_W{1'b1}}),
      .o_b_rdata(queue_rdata)
  );

  amb_geom #(
      .TYPE(TYPE)
  ) u_geom (
      .i_distance     (i_distance),
      .i_anc          (leaf.node[ANC_W-1:0]),
      .o_anc_count    (),
      .o_data_count   (),
      .o_anc_valid    (),
      .o_plaq_row     (),
      .o_plaq_col     (),
      .o_support_valid(),
      .o_support      (),
      .o_slot_exists  (),
      .o_slot_anc     (geom_anc),
      .o_slot_data    (geom_data),
      .o_bound_valid  (),
      .o_bound_data   (),
      .o_bound_exists (),
      .o_bound_canon  (geom_canon),
      .o_row0_mask    (),
      .o_col0_mask    ()
  );

  amb_fifo #(
      .WIDTH(LANES * (1 + $bits(edge_t))),
      .DEPTH(TREE_FIFO_DEPTH)
  ) u_tree_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_tree_valid),
      .o_ready(o_tree_ready),
      .i_data ({i_tree_lane, tree_in}),
      .o_valid(tree_fifo_valid),
      .i_ready(tree_fifo_take),
      .o_data ({tree_fifo_lane, tree_fifo_edge}),
      .o_count()
  );

  amb_fifo #(
      .WIDTH($bits(correction_t)),
      .DEPTH(CORR_FIFO_DEPTH)
  ) u_corr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(corr_push),
      .o_ready(corr_ready),
      .i_data (leaf_corr),
      .o_valid(corr_fifo_valid),
      .i_ready(i_corr_ready),
      .o_data (o_corr),
      .o_count()
  );

  assign o_corr_valid = corr_fifo_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tree_in[lane] = '{
          node: i_tree_node[lane],
          slot: i_tree_slot[lane],
          other: i_tree_other[lane]
      };
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        ram_entry[b][p] = ram_rdata[b][p];
        if (ram_entry[b][p].epoch != i_epoch) begin
          ram_entry[b][p] = default_forest(i_epoch, 1'b0);
        end
      end
    end
  end

  // Build: one tree edge a cycle, lanes of a FIFO entry in order
  always_comb begin
    tree_left       = tree_fifo_valid ? (tree_fifo_lane & ~tree_done_r) : '0;
    tree_pick       = '0;
    tree_pick_valid = 1'b0;
    tree_picked     = tree_fifo_edge[0];
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (tree_left[lane]) begin
        tree_pick       = LANE_W'(lane);
        tree_pick_valid = 1'b1;
        tree_picked     = tree_fifo_edge[lane];
      end
    end
  end

  // Writes of the two cycles before a modify stage were not seen by its read
  assign recent = {write_older_r, write_last_r};

  // Forest port use: build or peel writes, then reads
  always_comb begin
    logic    [ BANKS-1:0][1:0] used;
    logic    [BANK_W-1:0]      bank;
    forest_t                   node_data;
    forest_t                   other_data;
    logic    [BANK_W-1:0]      other_bank;
    bank             = '0;
    other_bank       = '0;
    node_data        = '0;
    other_data       = '0;
    ram_en           = '0;
    ram_we           = '0;
    ram_addr         = '0;
    ram_wdata        = '0;
    write_now        = '0;
    build_read       = 1'b0;
    leaf_take        = 1'b0;
    corr_push        = 1'b0;
    push_valid       = '0;
    push_leaf        = '0;
    peel_new         = '0;
    build_grant_port = '0;
    peel_read        = 1'b0;
    peel_grant_port  = 1'b0;
    used             = '0;

    if (i_clear_valid) begin
      for (int b = 0; b < BANKS; b++) begin
        ram_en[b]       = '1;
        ram_we[b]       = '1;
        ram_addr[b][0]  = i_clear_word;
        ram_addr[b][1]  = i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2);
        ram_wdata[b][0] = default_forest(i_epoch, 1'b0);
        ram_wdata[b][1] = default_forest(i_epoch, 1'b0);
      end
    end else if (i_scrub_valid || scrub_check_r || (|i_set_valid)) begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_set_valid[b]) begin
          ram_en[b][0]    = 1'b1;
          ram_we[b][0]    = 1'b1;
          ram_addr[b][0]  = BANK_ADDR_W'(i_set_node[b] >> BANK_W);
          ram_wdata[b][0] = default_forest(i_epoch, 1'b1);
        end else if (scrub_check_r && (scrub_entry_r[b].epoch != i_epoch || scrub_epoch_check_r != i_epoch)) begin
          ram_en[b][0]    = 1'b1;
          ram_we[b][0]    = 1'b1;
          ram_addr[b][0]  = scrub_word_check_r;
          ram_wdata[b][0] = default_forest(i_epoch, 1'b0);
        end
        if (i_scrub_valid) begin
          ram_en[b][1]   = 1'b1;
          ram_addr[b][1] = i_scrub_word;
        end
      end
    end else begin
      // Modify stage of a tree edge: both ends gain the edge
      if (build_modify_r) begin
        node_data        = newest(build_edge_modify_r.node, build_data_r[0], recent);
        node_data.epoch  = i_epoch;
        node_data.degree = node_data.degree + 1'b1;
        node_data.slots  = node_data.slots ^ build_edge_modify_r.slot;
        write_now[0]     = '{valid: 1'b1, node: build_edge_modify_r.node, data: node_data};
        if (build_edge_modify_r.other != BOUNDARY_NODE) begin
          other_data        = newest(build_edge_modify_r.other, build_data_r[1], recent);
          other_data.epoch  = i_epoch;
          other_data.degree = other_data.degree + 1'b1;
          other_data.slots  = other_data.slots ^ opposite(build_edge_modify_r.slot);
          write_now[1]      = '{valid: 1'b1, node: build_edge_modify_r.other, data: other_data};
        end
      end

      // Modify stage of a peel: the far end loses the edge and takes the defect
      if (peel_modify_r && peel_other_modify_r != BOUNDARY_NODE) begin
        peel_new        = newest(peel_other_modify_r, peel_data_r, recent);
        peel_new.epoch  = i_epoch;
        peel_new.degree = peel_new.degree - 1'b1;
        peel_new.slots  = peel_new.slots ^ opposite(peel_slot_modify_r);
        peel_new.defect = peel_new.defect ^ peel_defect_modify_r;
        write_now[0]    = '{valid: 1'b1, node: peel_other_modify_r, data: peel_new};
        if (peel_new.degree == DEGREE_W'(1)) begin
          push_valid[0] = 1'b1;
          push_leaf[0] = '{
              node: peel_other_modify_r,
              slot: peel_new.slots,
              defect: peel_new.defect
          };
        end
      end

      for (int k = 0; k < 2; k++) begin
        bank = write_now[k].node[BANK_W-1:0];
        if (write_now[k].valid) begin
          ram_en[bank][used[bank][0]]    = 1'b1;
          ram_we[bank][used[bank][0]]    = 1'b1;
          ram_addr[bank][used[bank][0]]  = BANK_ADDR_W'(write_now[k].node >> BANK_W);
          ram_wdata[bank][used[bank][0]] = write_now[k].data;
          used                           = count_use(used, bank);
        end
      end

      // Read both ends of the next tree edge when two ports are free
      if (phase_r == PEEL_BUILD && tree_pick_valid) begin
        bank       = tree_picked.node[BANK_W-1:0];
        other_bank = tree_picked.other[BANK_W-1:0];
        if (tree_picked.other == BOUNDARY_NODE) begin
          if (used[bank] < 2'(PORTS)) begin
            build_read = 1'b1;
          end
        end else if ((bank == other_bank) ? (used[bank] == '0)
                     : (used[bank] < 2'(PORTS) && used[other_bank] < 2'(PORTS))) begin
          build_read = 1'b1;
        end
        if (build_read) begin
          ram_en[bank][used[bank][0]]   = 1'b1;
          ram_addr[bank][used[bank][0]] = BANK_ADDR_W'(tree_picked.node >> BANK_W);
          build_grant_port[0]           = used[bank][0];
          used                          = count_use(used, bank);
          if (tree_picked.other != BOUNDARY_NODE) begin
            ram_en[other_bank][used[other_bank][0]]   = 1'b1;
            ram_addr[other_bank][used[other_bank][0]] = BANK_ADDR_W'(tree_picked.other >> BANK_W);
            build_grant_port[1]                       = used[other_bank][0];
            used                                      = count_use(used, other_bank);
          end
        end
      end

      // Scan reads, two lanes always fit the two ports of a bank
      if (phase_r == PEEL_SCAN && scan_valid) begin
        for (int lane = 0; lane < SCAN_LANES; lane++) begin
          bank = scan_anc[lane][BANK_W-1:0];
          if (scan_lane[lane]) begin
            ram_en[bank][used[bank][0]]   = 1'b1;
            ram_addr[bank][used[bank][0]] = BANK_ADDR_W'({scan_row, scan_anc[lane]} >> BANK_W);
            used                          = count_use(used, bank);
          end
        end
      end

      // Leaves found by the scan
      if (scan_check_r) begin
        for (int lane = 0; lane < SCAN_LANES; lane++) begin
          if (scan_lane_check_r[lane] && scan_data_r[lane].degree == DEGREE_W'(1)) begin
            push_valid[lane] = 1'b1;
            push_leaf[lane] = '{
                node: scan_node_check_r[lane],
                slot: scan_data_r[lane].slots,
                defect: scan_data_r[lane].defect
            };
          end
        end
      end

      // Peel the leaf: emit its correction and read the far end
      if (leaf_valid_r && !leaf_blocked) begin
        bank = leaf_other[BANK_W-1:0];
        if (!leaf_live) begin
          leaf_take = 1'b1;
        end else if ((!leaf.defect || corr_ready)
                     && (leaf_to_boundary || used[bank] < 2'(PORTS))) begin
          leaf_take = 1'b1;
          corr_push = leaf.defect;
          if (!leaf_to_boundary) begin
            ram_en[bank][used[bank][0]]   = 1'b1;
            ram_addr[bank][used[bank][0]] = BANK_ADDR_W'(leaf_other >> BANK_W);
            peel_read                     = 1'b1;
            peel_grant_port               = used[bank][0];
            used                          = count_use(used, bank);
          end
        end
      end
    end
  end

  // Port of each read, for the data capture
  always_ff @(posedge i_clk) begin
    if (build_read) begin
      build_bank_r[0] <= tree_picked.node[BANK_W-1:0];
      build_bank_r[1] <= tree_picked.other[BANK_W-1:0];
      build_port_r    <= build_grant_port;
    end
    if (peel_read) begin
      peel_bank_r <= leaf_other[BANK_W-1:0];
      peel_port_r <= peel_grant_port;
    end
  end

  // Build pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      build_wait_r   <= 1'b0;
      build_modify_r <= 1'b0;
      tree_done_r    <= '0;
      write_last_r   <= '0;
      write_older_r  <= '0;
    end else begin
      build_wait_r   <= build_read;
      build_modify_r <= build_wait_r;
      write_last_r   <= write_now;
      write_older_r  <= write_last_r;
      if (tree_fifo_take) begin
        tree_done_r <= '0;
      end else if (build_read) begin
        tree_done_r[tree_pick] <= 1'b1;
      end
    end
  end

  assign tree_fifo_take = tree_fifo_valid
      && ((tree_left == '0) || (build_read && ((tree_left & ~(LANES'(1) << tree_pick)) == '0)));

  always_ff @(posedge i_clk) begin
    if (build_read) begin
      build_edge_wait_r <= tree_picked;
    end
    build_edge_modify_r <= build_edge_wait_r;
    if (build_wait_r) begin
      build_data_r[0] <= ram_entry[build_bank_r[0]][build_port_r[0]];
      build_data_r[1] <= ram_entry[build_bank_r[1]][build_port_r[1]];
    end
  end

  // Members of the forest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      member_r <= '0;
      peeled_r <= '0;
    end else begin
      if (build_read) begin
        member_r[tree_picked.node[NODE_W-1:ANC_W]][tree_picked.node[ANC_W-1:0]] <= 1'b1;
        if (tree_picked.other != BOUNDARY_NODE) begin
          member_r[tree_picked.other[NODE_W-1:ANC_W]][tree_picked.other[ANC_W-1:0]] <= 1'b1;
        end
      end
      if (leaf_take && leaf_live) begin
        peeled_r[leaf.node[NODE_W-1:ANC_W]][leaf.node[ANC_W-1:0]] <= 1'b1;
      end
      if (write_now[0].valid && peel_modify_r && peel_new.degree == '0) begin
        peeled_r[peel_other_modify_r[NODE_W-1:ANC_W]][peel_other_modify_r[ANC_W-1:0]] <= 1'b1;
      end
    end
  end

  // Scan the forest members for leaves
  amb_grow_iter #(
      .LANES(SCAN_LANES)
  ) u_scan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(scan_start),
      .i_stop (i_flush),
      .i_rows (member_r),
      .i_take (scan_take),
      .o_valid(scan_valid),
      .o_row  (scan_row),
      .o_lane (scan_lane),
      .o_anc  (scan_anc),
      .o_busy (scan_busy)
  );

  assign scan_take = (phase_r == PEEL_SCAN) && scan_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      scan_wait_r  <= 1'b0;
      scan_check_r <= 1'b0;
    end else begin
      scan_wait_r  <= scan_take;
      scan_check_r <= scan_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [1:0] seen[BANKS];
    if (scan_take) begin
      scan_lane_wait_r <= scan_lane;
      for (int lane = 0; lane < SCAN_LANES; lane++) begin
        scan_node_wait_r[lane] <= {scan_row, scan_anc[lane]};
      end
    end
    scan_lane_check_r <= scan_lane_wait_r;
    scan_node_check_r <= scan_node_wait_r;
    if (scan_wait_r) begin
      // Scan reads took the ports in lane order, so a second read of a bank is on port B
      for (int b = 0; b < BANKS; b++) begin
        seen[b] = '0;
      end
      for (int lane = 0; lane < SCAN_LANES; lane++) begin
        logic [BANK_W-1:0] bank;
        bank = scan_node_wait_r[lane][BANK_W-1:0];
        scan_data_r[lane] <= ram_entry[bank][seen[bank][0]];
        seen[bank] = seen[bank] + 1'b1;
      end
    end
  end

  // Leaf queue in RAM: pushes on port A, pops on port B
  always_comb begin
    logic [QUEUE_ADDR_W-1:0] tail;
    queue_en    = '0;
    queue_we    = '0;
    queue_addr  = '0;
    queue_wdata = '0;
    tail        = queue_tail_r;
    for (int k = 0; k < SCAN_LANES; k++) begin
      if (push_valid[k]) begin
        queue_en[k]    = 1'b1;
        queue_we[k]    = 1'b1;
        queue_addr[k]  = tail;
        queue_wdata[k] = push_leaf[k];
        tail           = (tail == QUEUE_ADDR_W'(QUEUE_WORDS - 1)) ? '0 : tail + 1'b1;
      end
    end
    pop = (phase_r == PEEL_LEAVES) && (queue_count_r != '0) && !push_valid[1]
        && (!leaf_valid_r || leaf_take);
    if (pop) begin
      queue_en[1]   = 1'b1;
      queue_addr[1] = queue_head_r;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [  QUEUE_ADDR_W:0] count;
    logic [QUEUE_ADDR_W-1:0] tail;
    if (!i_rst_n || i_flush) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
      leaf_valid_r  <= 1'b0;
    end else begin
      count = queue_count_r;
      tail  = queue_tail_r;
      for (int k = 0; k < SCAN_LANES; k++) begin
        if (push_valid[k]) begin
          count = count + 1'b1;
          tail  = (tail == QUEUE_ADDR_W'(QUEUE_WORDS - 1)) ? '0 : tail + 1'b1;
        end
      end
      if (pop) begin
        count = count - 1'b1;
        queue_head_r <= (queue_head_r == QUEUE_ADDR_W'(QUEUE_WORDS - 1)) ? '0 : queue_head_r + 1'b1;
      end
      queue_count_r <= count;
      queue_tail_r  <= tail;
      if (pop) begin
        leaf_valid_r <= 1'b1;
      end else if (leaf_take) begin
        leaf_valid_r <= 1'b0;
      end
    end
  end

  // Hold the popped leaf until it is taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaf_fresh_r <= 1'b0;
    end else begin
      leaf_fresh_r <= pop;
    end
    if (leaf_fresh_r) begin
      leaf_hold_r <= queue_rdata;
    end
  end

  assign leaf = leaf_fresh_r ? leaf_t'(queue_rdata) : leaf_hold_r;
  // The root of an odd capped cluster stays, as B does, so the cut side is the one without it
  assign leaf_live = !peeled_r[leaf.node[NODE_W-1:ANC_W]][leaf.node[ANC_W-1:0]]
      && !i_anchor[leaf.node[NODE_W-1:ANC_W]][leaf.node[ANC_W-1:0]];

  // A leaf whose own entry is still being updated by an earlier peel waits for that write
  assign leaf_blocked = (peel_wait_r && peel_other_wait_r == leaf.node)
      || (peel_modify_r && peel_other_modify_r == leaf.node);

  // Far end and correction of the leaf edge
  always_comb begin
    logic [LAYER_W-1:0] layer;
    logic [  ANC_W-1:0] a;
    layer      = leaf.node[NODE_W-1:ANC_W];
    a          = leaf.node[ANC_W-1:0];
    leaf_other = BOUNDARY_NODE;
    leaf_corr  = '{kind: CORR_SPACE, layer: layer, index: '0};
    if (leaf.slot < SLOT_W'(SPACE_SLOTS)) begin
      leaf_other      = {layer, geom_anc[leaf.slot[1:0]]};
      leaf_corr.index = geom_data[leaf.slot[1:0]];
    end else if (leaf.slot == SLOT_BOUND) begin
      leaf_corr.index = geom_canon;
    end else if (leaf.slot == SLOT_DOWN) begin
      leaf_corr = '{kind: CORR_TIME, layer: layer - LAYER_W'(1), index: DATA_W'(a)};
      if (layer > first_layer) begin
        leaf_other = {layer - LAYER_W'(1), a};
      end
    end else begin
      leaf_corr = '{kind: CORR_TIME, layer: layer, index: DATA_W'(a)};
      if (layer < top_layer) begin
        leaf_other = {layer + LAYER_W'(1), a};
      end
    end
  end

  assign leaf_to_boundary = (leaf_other == BOUNDARY_NODE);

  // Peel pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      peel_wait_r   <= 1'b0;
      peel_modify_r <= 1'b0;
    end else begin
      peel_wait_r   <= peel_read;
      peel_modify_r <= peel_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    peel_slot_wait_r     <= leaf.slot;
    peel_defect_wait_r   <= leaf.defect;
    peel_other_wait_r    <= leaf_other;
    peel_slot_modify_r   <= peel_slot_wait_r;
    peel_defect_modify_r <= peel_defect_wait_r;
    peel_other_modify_r  <= peel_other_wait_r;
    if (peel_wait_r) begin
      peel_data_r <= ram_entry[peel_bank_r][peel_port_r];
    end
  end

  // Scrub pipeline: read, capture, rewrite if stale
  // A word scrubbed for an earlier window is rewritten whatever its tag, because a tag equal to
  // the current one can then only be left from 2^EPOCH_W windows before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_read_r  <= 1'b0;
      scrub_check_r <= 1'b0;
    end else begin
      scrub_read_r  <= i_scrub_valid;
      scrub_check_r <= scrub_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scrub_word_read_r   <= i_scrub_word;
    scrub_word_check_r  <= scrub_word_read_r;
    scrub_epoch_read_r  <= i_scrub_epoch;
    scrub_epoch_check_r <= scrub_epoch_read_r;
    if (scrub_read_r) begin
      for (int b = 0; b < BANKS; b++) begin
        scrub_entry_r[b] <= ram_rdata[b][1];
      end
    end
  end

  // Phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      phase_r    <= PEEL_IDLE;
      scan_start <= 1'b0;
      o_done     <= 1'b0;
    end else begin
      scan_start <= 1'b0;
      o_done     <= 1'b0;
      case (phase_r)
        PEEL_IDLE: begin
          if (i_launch) begin
            phase_r <= PEEL_BUILD;
          end
        end
        PEEL_BUILD: begin
          if (i_start) begin
            phase_r    <= PEEL_SCAN;
            scan_start <= 1'b1;
          end
        end
        PEEL_SCAN: begin
          if (!scan_start && !scan_busy && !scan_wait_r && !scan_check_r) begin
            phase_r <= PEEL_LEAVES;
          end
        end
        PEEL_LEAVES: begin
          if (queue_count_r == '0 && !leaf_valid_r && !peel_wait_r && !peel_modify_r) begin
            phase_r <= PEEL_FLUSH;
          end
        end
        default: begin
          if (!corr_fifo_valid) begin
            phase_r <= PEEL_IDLE;
            o_done  <= 1'b1;
          end
        end
      endcase
    end
  end

  // A tree edge exists only where its slot does, so the open ends need no flags here
  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      first_layer <= i_shape.bottom_open ? LAYER_W'(1) : LAYER_W'(0);
      top_layer   <= i_shape.layers - LAYER_W'(1);
      top_open_r  <= i_shape.top_open;
    end
  end

  assign o_build_idle = !tree_fifo_valid && !build_wait_r && !build_modify_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_when_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> phase_r == PEEL_BUILD && o_build_idle)
  else $error("peeling started with tree edges still arriving");

  a_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_count_r <= (QUEUE_ADDR_W + 1)'(QUEUE_WORDS))
  else $error("leaf queue overflow");

  a_degree_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_now[0].valid |-> !$isunknown(
      write_now[0].data
  ))
  else $error("forest write of unknown data");

  a_top_edge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leaf_take && leaf_live && leaf.slot == SLOT_UP && leaf.node[NODE_W-1:ANC_W] == top_layer
      |-> top_open_r)
  else $error("tree edge above a closed top layer");

  a_leaf_degree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now[0].valid && build_modify_r |-> write_now[0].data.degree != '0)
  else $error("forest degree wrapped");
`endif

endmodule

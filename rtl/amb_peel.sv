// Peeling engine

module amb_peel
  import amb_pkg::DIST_W, amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::SLOT_UP;
  import amb_pkg::TAG_W, amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::NODE_COUNT;
  import amb_pkg::BOUNDARY_NODE, amb_pkg::stab_type_e, amb_pkg::TYPE_X;
  import amb_pkg::window_shape_t, amb_pkg::correction_t;
  import amb_peel_pkg::PEEL_BANKS, amb_peel_pkg::PEEL_BANK_W, amb_peel_pkg::PEEL_PORTS;
  import amb_peel_pkg::DEGREE_W, amb_peel_pkg::FOREST_W, amb_peel_pkg::forest_t;
  import amb_peel_pkg::forest_write_t, amb_peel_pkg::node_map_t;
  import amb_peel_pkg::opposite, amb_peel_pkg::default_forest, amb_peel_pkg::current_forest;
  import amb_peel_pkg::newest, amb_peel_pkg::node_bit;
#(
    parameter  stab_type_e  TYPE        = TYPE_X,
    parameter  int unsigned LANES       = amb_pkg::LANES,
    localparam int unsigned BANKS       = PEEL_BANKS,
    localparam int unsigned BANK_WORDS  = NODE_COUNT / BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS)
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic          [     DIST_W-1:0]                i_distance,
    input  logic          [      TAG_W-1:0]                i_epoch,
    input  logic                                           i_flush,
    input  logic                                           i_bitmap_clear,
    input  logic                                           i_launch,
    input  window_shape_t                                  i_shape,
    // Maintenance, only while idle
    input  logic                                           i_clear_valid,
    input  logic          [BANK_ADDR_W-1:0]                i_clear_word,
    input  logic                                           i_scrub_valid,
    input  logic          [BANK_ADDR_W-1:0]                i_scrub_word,
    input  logic          [      TAG_W-1:0]                i_scrub_epoch,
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

  localparam int unsigned PORTS = PEEL_PORTS;
  localparam int unsigned CORR_FIFO_DEPTH = 4;
  localparam int unsigned BANK_W = PEEL_BANK_W;
  localparam int unsigned READ_PORT = 1;
  localparam int unsigned WRITE_PORT = 0;
  localparam int unsigned OFFERS = 2;
  localparam int unsigned CANDS = BANKS * OFFERS;
  localparam int unsigned CAND_W = $clog2(CANDS);

  typedef enum logic [2:0] {
    PEEL_IDLE   = 3'd0,
    PEEL_BUILD  = 3'd1,
    PEEL_SCAN   = 3'd2,
    PEEL_LEAVES = 3'd3,
    PEEL_FLUSH  = 3'd4
  } peel_phase_e;

  // Forest RAM ports
  logic          [      BANKS-1:0][ PORTS-1:0]                  ram_en;
  logic          [      BANKS-1:0][ PORTS-1:0]                  ram_we;
  logic          [      BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] ram_addr;
  forest_t       [      BANKS-1:0][ PORTS-1:0]                  ram_wdata;
  forest_t       [      BANKS-1:0][ PORTS-1:0]                  ram_rdata;
  logic                                                         maintain;

  peel_phase_e                                                  phase_r;
  logic          [    LAYER_W-1:0]                              first_layer;
  logic          [    LAYER_W-1:0]                              top_layer;
  logic                                                         top_open_r;
  node_map_t                                                    leaf_map;
  node_map_t                                                    peeled_r;

  // Build
  logic          [      BANKS-1:0][ PORTS-1:0]                  build_en;
  logic          [      BANKS-1:0][ PORTS-1:0]                  build_we;
  logic          [      BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] build_addr;
  forest_t       [      BANKS-1:0][ PORTS-1:0]                  build_wdata;
  logic                                                         build_idle;

  // Scan
  logic                                                         scan_start;
  logic          [      BANKS-1:0]                              scan_busy;
  logic          [      BANKS-1:0][ PORTS-1:0]                  scan_read_en;
  logic          [      BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] scan_read_word;
  logic          [      BANKS-1:0][ PORTS-1:0]                  scan_push_valid;
  logic          [      BANKS-1:0][ PORTS-1:0][     NODE_W-1:0] scan_push_node;
  logic          [      BANKS-1:0][ PORTS-1:0][     SLOT_W-1:0] scan_push_slot;
  logic          [      BANKS-1:0][ PORTS-1:0]                  scan_push_defect;

  // Leaf lanes, one per bank of the leaf
  logic          [      BANKS-1:0][       1:0]                  push_valid;
  logic          [      BANKS-1:0][       1:0][     NODE_W-1:0] push_node;
  logic          [      BANKS-1:0][       1:0][     SLOT_W-1:0] push_slot;
  logic          [      BANKS-1:0][       1:0]                  push_defect;
  logic                                                         pop_enable;
  logic                                                         peeling;
  logic          [      BANKS-1:0][OFFERS-1:0]                  offer_valid;
  logic          [      BANKS-1:0][OFFERS-1:0]                  offer_take;
  logic          [      BANKS-1:0][OFFERS-1:0][     NODE_W-1:0] offer_node;
  logic          [      BANKS-1:0][OFFERS-1:0][     SLOT_W-1:0] offer_slot;
  logic          [      BANKS-1:0][OFFERS-1:0]                  offer_defect;
  logic          [      BANKS-1:0][OFFERS-1:0][     NODE_W-1:0] offer_other;
  correction_t   [      BANKS-1:0][OFFERS-1:0]                  offer_corr;
  logic          [      BANKS-1:0][OFFERS-1:0]                  offer_anchor;
  logic          [      BANKS-1:0]                              lane_empty;

  // Candidates, the first offer of every lane ahead of the second
  logic          [      CANDS-1:0]                              req_valid;
  logic          [      CANDS-1:0]                              req_take;
  logic          [      CANDS-1:0][NODE_W-1:0]                  req_node;
  logic          [      CANDS-1:0][SLOT_W-1:0]                  req_slot;
  logic          [      CANDS-1:0]                              req_defect;
  logic          [      CANDS-1:0][NODE_W-1:0]                  req_other;
  correction_t   [      CANDS-1:0]                              req_corr;
  logic          [      CANDS-1:0]                              req_anchor;

  // Peel arbitration
  logic          [      CANDS-1:0]                              req_live;
  logic          [      CANDS-1:0]                              req_blocked;
  logic          [      CANDS-1:0]                              req_boundary;
  logic          [      CANDS-1:0]                              req_ready;
  logic          [      CANDS-1:0]                              req_peel;
  logic          [      BANKS-1:0]                              read_found;
  logic          [      BANKS-1:0][CAND_W-1:0]                  read_lane;
  logic          [      BANKS-1:0]                              read_grant;

  // Peel pipeline, one per bank of the far end
  logic          [      BANKS-1:0]                              wait_valid_r;
  logic          [      BANKS-1:0][NODE_W-1:0]                  wait_other_r;
  logic          [      BANKS-1:0][SLOT_W-1:0]                  wait_slot_r;
  logic          [      BANKS-1:0]                              wait_defect_r;
  logic          [      BANKS-1:0]                              modify_valid_r;
  logic          [      BANKS-1:0][NODE_W-1:0]                  modify_other_r;
  logic          [      BANKS-1:0][SLOT_W-1:0]                  modify_slot_r;
  logic          [      BANKS-1:0]                              modify_defect_r;
  forest_t       [      BANKS-1:0]                              modify_data_r;
  forest_t       [      BANKS-1:0]                              peel_new;
  forest_write_t [      BANKS-1:0]                              peel_write;
  forest_write_t [      BANKS-1:0]                              peel_last_r;
  forest_write_t [      BANKS-1:0]                              peel_older_r;

  // Scrub pipeline
  logic                                                         scrub_read_r;
  logic                                                         scrub_check_r;
  logic          [BANK_ADDR_W-1:0]                              scrub_word_read_r;
  logic          [BANK_ADDR_W-1:0]                              scrub_word_check_r;
  logic          [      TAG_W-1:0]                              scrub_epoch_read_r;
  logic          [      TAG_W-1:0]                              scrub_epoch_check_r;
  forest_t       [      BANKS-1:0]                              scrub_entry_r;

  // Corrections
  logic          [      BANKS-1:0]                              corr_push;
  correction_t   [      BANKS-1:0]                              corr_data;
  logic          [      BANKS-1:0]                              corr_ready;
  logic                                                         corr_busy;

  // Build each bank from a macro although it is below the flop limit, because a flop array
  // with two write ports costs far more area than one 512-word macro
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    amb_ram_2p #(
        .WORDS(BANK_WORDS),
        .WIDTH(FOREST_W),
        .MACRO(1'b1)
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

    amb_peel_lane #(
        .TYPE(TYPE)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_distance   (i_distance),
        .i_first_layer(first_layer),
        .i_top_layer  (top_layer),
        .i_anchor     (i_anchor),
        .i_push_valid (push_valid[bank]),
        .i_push_node  (push_node[bank]),
        .i_push_slot  (push_slot[bank]),
        .i_push_defect(push_defect[bank]),
        .i_pop_enable (pop_enable),
        .i_peeling    (peeling),
        .o_req_valid  (offer_valid[bank]),
        .i_req_take   (offer_take[bank]),
        .o_req_node   (offer_node[bank]),
        .o_req_slot   (offer_slot[bank]),
        .o_req_defect (offer_defect[bank]),
        .o_req_other  (offer_other[bank]),
        .o_req_corr   (offer_corr[bank]),
        .o_req_anchor (offer_anchor[bank]),
        .o_empty      (lane_empty[bank])
    );

    amb_peel_scan #(
        .BANK(bank)
    ) u_scan (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (i_flush),
        .i_start      (scan_start),
        .i_enable     (phase_r == PEEL_SCAN),
        .i_epoch      (i_epoch),
        .i_leaves     (leaf_map),
        .o_read_en    (scan_read_en[bank]),
        .o_read_word  (scan_read_word[bank]),
        .i_read_data  (ram_rdata[bank]),
        .o_push_valid (scan_push_valid[bank]),
        .o_push_node  (scan_push_node[bank]),
        .o_push_slot  (scan_push_slot[bank]),
        .o_push_defect(scan_push_defect[bank]),
        .o_busy       (scan_busy[bank])
    );
  end

  amb_peel_build #(
      .LANES(LANES)
  ) u_build (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_bitmap_clear(i_bitmap_clear),
      .i_epoch       (i_epoch),
      .i_enable      (phase_r == PEEL_BUILD && !maintain),
      .i_tree_valid  (i_tree_valid),
      .o_tree_ready  (o_tree_ready),
      .i_tree_lane   (i_tree_lane),
      .i_tree_node   (i_tree_node),
      .i_tree_slot   (i_tree_slot),
      .i_tree_other  (i_tree_other),
      .o_ram_en      (build_en),
      .o_ram_we      (build_we),
      .o_ram_addr    (build_addr),
      .o_ram_wdata   (build_wdata),
      .i_ram_rdata   (ram_rdata),
      .o_leaves      (leaf_map),
      .o_idle        (build_idle)
  );

  amb_peel_corr #(
      .LANES(BANKS),
      .DEPTH(CORR_FIFO_DEPTH)
  ) u_corr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(corr_push),
      .o_ready(corr_ready),
      .i_corr (corr_data),
      .o_valid(o_corr_valid),
      .i_ready(i_corr_ready),
      .o_corr (o_corr),
      .o_busy (corr_busy)
  );

  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      req_valid[c]  = offer_valid[c%BANKS][c/BANKS];
      req_node[c]   = offer_node[c%BANKS][c/BANKS];
      req_slot[c]   = offer_slot[c%BANKS][c/BANKS];
      req_defect[c] = offer_defect[c%BANKS][c/BANKS];
      req_other[c]  = offer_other[c%BANKS][c/BANKS];
      req_corr[c]   = offer_corr[c%BANKS][c/BANKS];
      req_anchor[c] = offer_anchor[c%BANKS][c/BANKS];
    end
  end

  // Pick the read of each bank from the requests alone, so that the address does not wait for
  // the leaf checks. A candidate that then loses its checks leaves the port idle for a cycle.
  always_comb begin
    read_found = '0;
    read_lane  = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int lane = CANDS - 1; lane >= 0; lane--) begin
        if (req_valid[lane] && !req_boundary[lane] && req_other[lane][BANK_W-1:0] == BANK_W'(b)) begin
          read_found[b] = 1'b1;
          read_lane[b]  = CAND_W'(lane);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      req_boundary[c] = (req_other[c] == BOUNDARY_NODE);
    end
  end

  // Check each leaf request
  always_comb begin
    for (int c = 0; c < CANDS; c++) begin
      logic granted;
      // The root of an odd capped cluster stays, as B does, so the cut side is the one without it
      req_live[c] = !node_bit(peeled_r, req_node[c]) && !req_anchor[c];

      // A leaf whose own entry is still being updated by an earlier peel waits for that write
      req_blocked[c] = (wait_valid_r[c%BANKS] && wait_other_r[c%BANKS] == req_node[c])
          || (modify_valid_r[c%BANKS] && modify_other_r[c%BANKS] == req_node[c]);

      // The two ends of a lone edge must not both peel it in one cycle
      for (int other = 0; other < c; other++) begin
        if (req_valid[other] && req_other[other] == req_node[c]) begin
          req_blocked[c] = 1'b1;
        end
      end

      granted = req_boundary[c] || (read_found[req_other[c][BANK_W-1:0]]
          && read_lane[req_other[c][BANK_W-1:0]] == CAND_W'(c));
      req_ready[c] = !req_blocked[c] && (!req_defect[c] || corr_ready[c%BANKS]) && granted;
    end

    // Peel at most one live leaf of a lane a cycle, the first offer first, and drop any dead one
    for (int lane = 0; lane < BANKS; lane++) begin
      req_peel[lane] = peeling && req_valid[lane] && req_live[lane] && req_ready[lane];
      req_peel[lane+BANKS] = peeling && req_valid[lane+BANKS] && req_live[lane+BANKS]
          && req_ready[lane+BANKS] && !req_peel[lane];
      corr_push[lane] = (req_peel[lane] && req_defect[lane])
          || (req_peel[lane+BANKS] && req_defect[lane+BANKS]);
      corr_data[lane] = req_peel[lane] ? req_corr[lane] : req_corr[lane+BANKS];
    end
    for (int c = 0; c < CANDS; c++) begin
      req_take[c]                  = req_peel[c] || (peeling && req_valid[c] && !req_live[c]);
      offer_take[c%BANKS][c/BANKS] = req_take[c];
    end
    for (int b = 0; b < BANKS; b++) begin
      read_grant[b] = read_found[b] && req_peel[read_lane[b]];
    end
  end

  // Modify stage of a peel: the far end loses the edge and takes the defect
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      forest_write_t [3:0] recent;
      recent = '0;
      recent[1] = peel_older_r[b];
      recent[0] = peel_last_r[b];
      peel_new[b] = newest(modify_other_r[b], current_forest(modify_data_r[b], i_epoch), recent);
      peel_new[b].epoch = i_epoch;
      peel_new[b].degree = peel_new[b].degree - 1'b1;
      peel_new[b].slots = peel_new[b].slots ^ opposite(modify_slot_r[b]);
      peel_new[b].defect = peel_new[b].defect ^ modify_defect_r[b];
      peel_write[b] = '{valid: modify_valid_r[b], node: modify_other_r[b], data: peel_new[b]};
    end
  end

  // Leaf pushes: the scan on both ports, peels on the first
  always_comb begin
    push_valid  = scan_push_valid;
    push_node   = scan_push_node;
    push_slot   = scan_push_slot;
    push_defect = scan_push_defect;
    for (int b = 0; b < BANKS; b++) begin
      if (modify_valid_r[b] && peel_new[b].degree == DEGREE_W'(1)) begin
        push_valid[b][0]  = 1'b1;
        push_node[b][0]   = modify_other_r[b];
        push_slot[b][0]   = peel_new[b].slots;
        push_defect[b][0] = peel_new[b].defect;
      end
    end
  end

  // Fill the lanes' requests while the scan runs, and peel once it has ended
  assign pop_enable = (phase_r == PEEL_SCAN) || (phase_r == PEEL_LEAVES);
  assign peeling    = (phase_r == PEEL_LEAVES);

  assign maintain   = i_clear_valid || i_scrub_valid || scrub_check_r || (|i_set_valid);

  // Forest ports: maintenance, then peels, else the build and scan
  always_comb begin
    ram_en    = '0;
    ram_we    = '0;
    ram_addr  = '0;
    ram_wdata = '0;

    if (i_clear_valid) begin
      for (int b = 0; b < BANKS; b++) begin
        ram_en[b]       = '1;
        ram_we[b]       = '1;
        ram_addr[b][0]  = i_clear_word;
        ram_addr[b][1]  = i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2);
        ram_wdata[b][0] = default_forest(i_epoch, 1'b0);
        ram_wdata[b][1] = default_forest(i_epoch, 1'b0);
      end
    end else if (maintain) begin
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
    end else if (phase_r == PEEL_LEAVES) begin
      for (int b = 0; b < BANKS; b++) begin
        if (peel_write[b].valid) begin
          ram_en[b][WRITE_PORT]    = 1'b1;
          ram_we[b][WRITE_PORT]    = 1'b1;
          ram_addr[b][WRITE_PORT]  = BANK_ADDR_W'(peel_write[b].node >> BANK_W);
          ram_wdata[b][WRITE_PORT] = peel_write[b].data;
        end
        if (read_found[b]) begin
          ram_en[b][READ_PORT]   = 1'b1;
          ram_addr[b][READ_PORT] = BANK_ADDR_W'(req_other[read_lane[b]] >> BANK_W);
        end
      end
    end else begin
      ram_en    = build_en;
      ram_we    = build_we;
      ram_addr  = build_addr;
      ram_wdata = build_wdata;

      // Scan reads on both ports of each bank
      for (int b = 0; b < BANKS; b++) begin
        for (int p = 0; p < PORTS; p++) begin
          if (scan_read_en[b][p]) begin
            ram_en[b][p]   = 1'b1;
            ram_addr[b][p] = scan_read_word[b][p];
          end
        end
      end
    end
  end

  // Track the peeled nodes
  always_ff @(posedge i_clk) begin
    if (i_bitmap_clear) begin
      peeled_r <= '0;
    end else begin
      for (int c = 0; c < CANDS; c++) begin
        if (req_peel[c]) begin
          peeled_r[req_node[c][NODE_W-1:ANC_W]][req_node[c][ANC_W-1:0]] <= 1'b1;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        if (modify_valid_r[b] && peel_new[b].degree == '0) begin
          peeled_r[modify_other_r[b][NODE_W-1:ANC_W]][modify_other_r[b][ANC_W-1:0]] <= 1'b1;
        end
      end
    end
  end

  // Peel pipeline registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wait_valid_r   <= '0;
      modify_valid_r <= '0;
      peel_last_r    <= '0;
      peel_older_r   <= '0;
    end else begin
      wait_valid_r   <= read_grant;
      modify_valid_r <= wait_valid_r;
      peel_last_r    <= peel_write;
      peel_older_r   <= peel_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (read_grant[b]) begin
        wait_other_r[b]  <= req_other[read_lane[b]];
        wait_slot_r[b]   <= req_slot[read_lane[b]];
        wait_defect_r[b] <= req_defect[read_lane[b]];
      end
      modify_other_r[b]  <= wait_other_r[b];
      modify_slot_r[b]   <= wait_slot_r[b];
      modify_defect_r[b] <= wait_defect_r[b];
      if (wait_valid_r[b]) begin
        modify_data_r[b] <= ram_rdata[b][READ_PORT];
      end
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
          if (!scan_start && scan_busy == '0) begin
            phase_r <= PEEL_LEAVES;
          end
        end
        PEEL_LEAVES: begin
          if ((&lane_empty) && wait_valid_r == '0 && modify_valid_r == '0) begin
            if (corr_busy) begin
              phase_r <= PEEL_FLUSH;
            end else begin
              phase_r <= PEEL_IDLE;
              o_done  <= 1'b1;
            end
          end
        end
        default: begin
          if (!corr_busy) begin
            phase_r <= PEEL_IDLE;
            o_done  <= 1'b1;
          end
        end
      endcase
    end
  end

  // A tree edge exists only where its slot does, so the open ends need no flags here.
  // A type with no layer in the final window takes layer 0 as its top to avoid a wrapped count.
  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      first_layer <= i_shape.bottom_open ? LAYER_W'(1) : LAYER_W'(0);
      top_layer   <= (i_shape.layers == '0) ? '0 : i_shape.layers - LAYER_W'(1);
      top_open_r  <= i_shape.top_open;
    end
  end

  assign o_build_idle = build_idle;

  // Assertions
`ifndef SYNTHESIS
  // No node is peeled, and no peeled flag is read, while the late clear is pending
  a_bitmap_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bitmap_clear |-> phase_r == PEEL_IDLE && !i_start && req_valid == '0 && modify_valid_r == '0)
  else $error("peeled flags written or read in the cycle of their clear");

  a_start_when_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> phase_r == PEEL_BUILD && o_build_idle)
  else $error("peeling started with tree edges still arriving");

  // Maintenance takes every port, so it must never meet a build or a peel
  a_maintain_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maintain |-> build_idle && (phase_r == PEEL_IDLE || phase_r == PEEL_FLUSH))
  else $error("forest maintenance during a build or peel");

  a_top_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_launch
  ) |-> top_layer < LAYER_W'(MAX_LAYERS))
  else $error("top layer %0d outside the window", top_layer);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_checks
    a_peel_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) peel_write[bank].valid |-> !$isunknown(
        peel_write[bank].data
    ))
    else $error("forest write of unknown data");

    a_peel_degree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        peel_write[bank].valid |-> peel_write[bank].data.degree != '1)
    else $error("forest degree wrapped");

    a_lane_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!offer_valid[bank][0] || offer_node[bank][0][BANK_W-1:0] == BANK_W'(bank))
        && (!offer_valid[bank][1] || offer_node[bank][1][BANK_W-1:0] == BANK_W'(bank)))
    else $error("leaf queued in the lane of another bank");

    a_far_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wait_valid_r[bank] |-> wait_other_r[bank][BANK_W-1:0] == BANK_W'(bank))
    else $error("peel read on the wrong bank");

  end

  for (genvar cand = 0; cand < CANDS; cand++) begin : g_cand_checks
    a_top_edge_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req_peel[cand] && req_slot[cand] == SLOT_UP
        && req_node[cand][NODE_W-1:ANC_W] == top_layer |-> top_open_r)
    else $error("tree edge above a closed top layer");
  end
`endif

endmodule

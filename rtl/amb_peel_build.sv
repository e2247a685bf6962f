// Peeling forest build

module amb_peel_build
  import amb_pkg::TAG_W, amb_pkg::NODE_W, amb_pkg::SLOT_W, amb_pkg::ANC_W;
  import amb_pkg::NODE_COUNT, amb_pkg::BOUNDARY_NODE;
  import amb_peel_pkg::PEEL_BANKS, amb_peel_pkg::PEEL_BANK_W, amb_peel_pkg::PEEL_PORTS;
  import amb_peel_pkg::DEGREE_W, amb_peel_pkg::forest_t, amb_peel_pkg::tree_edge_t;
  import amb_peel_pkg::forest_write_t, amb_peel_pkg::node_map_t;
  import amb_peel_pkg::opposite, amb_peel_pkg::current_forest, amb_peel_pkg::newest;
#(
    parameter  int unsigned LANES       = amb_pkg::LANES,
    localparam int unsigned BANKS       = PEEL_BANKS,
    localparam int unsigned PORTS       = PEEL_PORTS,
    localparam int unsigned BANK_ADDR_W = $clog2(NODE_COUNT / BANKS)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_flush,
    input  logic                                               i_bitmap_clear,
    input  logic      [TAG_W-1:0]                              i_epoch,
    // Read the next tree edge
    input  logic                                               i_enable,
    // Tree edges from the root table
    input  logic                                               i_tree_valid,
    output logic                                               o_tree_ready,
    input  logic      [LANES-1:0]                              i_tree_lane,
    input  logic      [LANES-1:0][NODE_W-1:0]                  i_tree_node,
    input  logic      [LANES-1:0][SLOT_W-1:0]                  i_tree_slot,
    input  logic      [LANES-1:0][NODE_W-1:0]                  i_tree_other,
    // Forest ports wanted, and the read data
    output logic      [BANKS-1:0][ PORTS-1:0]                  o_ram_en,
    output logic      [BANKS-1:0][ PORTS-1:0]                  o_ram_we,
    output logic      [BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] o_ram_addr,
    output forest_t   [BANKS-1:0][ PORTS-1:0]                  o_ram_wdata,
    input  forest_t   [BANKS-1:0][ PORTS-1:0]                  i_ram_rdata,
    // Nodes of tree degree one
    output node_map_t                                          o_leaves,
    output logic                                               o_idle
);

  localparam int unsigned TREE_FIFO_DEPTH = 4;
  localparam int unsigned BANK_W = PEEL_BANK_W;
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

  // Tree edge FIFO
  logic                                   fifo_valid;
  logic                                   fifo_take;
  logic          [ LANES-1:0]             fifo_lane;
  tree_edge_t    [ LANES-1:0]             fifo_edge;
  tree_edge_t    [ LANES-1:0]             tree_in;
  logic          [ LANES-1:0]             done_r;
  logic          [ LANES-1:0]             left;
  logic          [LANE_W-1:0]             pick;
  logic                                   pick_valid;
  tree_edge_t                             picked;

  // Read, wait and modify stages
  logic          [       1:0]             grant_port;
  logic                                   read;
  logic                                   wait_r;
  logic                                   modify_r;
  tree_edge_t                             edge_wait_r;
  tree_edge_t                             edge_modify_r;
  logic          [       1:0][BANK_W-1:0] bank_r;
  logic          [       1:0]             port_r;
  forest_t       [       1:0]             data_r;
  forest_write_t [       1:0]             write;
  forest_write_t [       1:0]             last_r;
  forest_write_t [       1:0]             older_r;
  node_map_t                              leaf_map_r;

  amb_fifo #(
      .WIDTH(LANES * (1 + $bits(tree_edge_t))),
      .DEPTH(TREE_FIFO_DEPTH)
  ) u_tree_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_tree_valid),
      .o_ready(o_tree_ready),
      .i_data ({i_tree_lane, tree_in}),
      .o_valid(fifo_valid),
      .i_ready(fifo_take),
      .o_data ({fifo_lane, fifo_edge}),
      .o_count()
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tree_in[lane] = '{
          node: i_tree_node[lane],
          slot: i_tree_slot[lane],
          other: i_tree_other[lane]
      };
    end
  end

  // Take one tree edge a cycle, the lanes of a FIFO entry in order
  always_comb begin
    left       = fifo_valid ? (fifo_lane & ~done_r) : '0;
    pick       = '0;
    pick_valid = 1'b0;
    picked     = fifo_edge[0];
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (left[lane]) begin
        pick       = LANE_W'(lane);
        pick_valid = 1'b1;
        picked     = fifo_edge[lane];
      end
    end
  end

  // Modify stage: both ends gain the edge
  always_comb begin
    forest_t node_data;
    forest_t other_data;
    node_data  = '0;
    other_data = '0;
    write      = '0;
    if (modify_r) begin
      node_data = newest(edge_modify_r.node, current_forest(data_r[0], i_epoch), {older_r, last_r});
      node_data.epoch = i_epoch;
      node_data.degree = node_data.degree + 1'b1;
      node_data.slots = node_data.slots ^ edge_modify_r.slot;
      write[0] = '{valid: 1'b1, node: edge_modify_r.node, data: node_data};
      if (edge_modify_r.other != BOUNDARY_NODE) begin
        other_data =
            newest(edge_modify_r.other, current_forest(data_r[1], i_epoch), {older_r, last_r});
        other_data.epoch = i_epoch;
        other_data.degree = other_data.degree + 1'b1;
        other_data.slots = other_data.slots ^ opposite(edge_modify_r.slot);
        write[1] = '{valid: 1'b1, node: edge_modify_r.other, data: other_data};
      end
    end
  end

  // Ports: the two writes first, then both reads of the next edge when enough ports are free
  always_comb begin
    logic [ BANKS-1:0][1:0] used;
    logic [BANK_W-1:0]      bank;
    logic [BANK_W-1:0]      other_bank;
    o_ram_en    = '0;
    o_ram_we    = '0;
    o_ram_addr  = '0;
    o_ram_wdata = '0;
    read        = 1'b0;
    grant_port  = '0;
    used        = '0;

    for (int k = 0; k < 2; k++) begin
      bank = write[k].node[BANK_W-1:0];
      if (write[k].valid) begin
        o_ram_en[bank][used[bank][0]]    = 1'b1;
        o_ram_we[bank][used[bank][0]]    = 1'b1;
        o_ram_addr[bank][used[bank][0]]  = BANK_ADDR_W'(write[k].node >> BANK_W);
        o_ram_wdata[bank][used[bank][0]] = write[k].data;
        used                             = count_use(used, bank);
      end
    end

    bank       = picked.node[BANK_W-1:0];
    other_bank = picked.other[BANK_W-1:0];
    if (i_enable && pick_valid) begin
      if (picked.other == BOUNDARY_NODE) begin
        read = (used[bank] < 2'(PORTS));
      end else if (bank == other_bank) begin
        read = (used[bank] == '0);
      end else begin
        read = (used[bank] < 2'(PORTS)) && (used[other_bank] < 2'(PORTS));
      end
    end
    if (read) begin
      o_ram_en[bank][used[bank][0]]   = 1'b1;
      o_ram_addr[bank][used[bank][0]] = BANK_ADDR_W'(picked.node >> BANK_W);
      grant_port[0]                   = used[bank][0];
      used                            = count_use(used, bank);
      if (picked.other != BOUNDARY_NODE) begin
        o_ram_en[other_bank][used[other_bank][0]]   = 1'b1;
        o_ram_addr[other_bank][used[other_bank][0]] = BANK_ADDR_W'(picked.other >> BANK_W);
        grant_port[1]                               = used[other_bank][0];
        used                                        = count_use(used, other_bank);
      end
    end
  end

  assign fifo_take = fifo_valid
      && ((left == '0) || (read && ((left & ~(LANES'(1) << pick)) == '0)));

  // Pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wait_r   <= 1'b0;
      modify_r <= 1'b0;
      done_r   <= '0;
      last_r   <= '0;
      older_r  <= '0;
    end else begin
      wait_r   <= read;
      modify_r <= wait_r;
      last_r   <= write;
      older_r  <= last_r;
      if (fifo_take) begin
        done_r <= '0;
      end else if (read) begin
        done_r[pick] <= 1'b1;
      end
    end
  end

  // Capture the read data through the port mux alone, because the forest is a macro
  always_ff @(posedge i_clk) begin
    if (read) begin
      edge_wait_r <= picked;
      bank_r[0]   <= picked.node[BANK_W-1:0];
      bank_r[1]   <= picked.other[BANK_W-1:0];
      port_r      <= grant_port;
    end
    edge_modify_r <= edge_wait_r;
    if (wait_r) begin
      data_r[0] <= i_ram_rdata[bank_r[0]][port_r[0]];
      data_r[1] <= i_ram_rdata[bank_r[1]][port_r[1]];
    end
  end

  // Track the nodes of degree one
  always_ff @(posedge i_clk) begin
    if (i_bitmap_clear) begin
      leaf_map_r <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (write[k].valid) begin
          leaf_map_r[write[k].node[NODE_W-1:ANC_W]][write[k].node[ANC_W-1:0]] <=
              (write[k].data.degree == DEGREE_W'(1));
        end
      end
    end
  end

  assign o_leaves = leaf_map_r;
  assign o_idle   = !fifo_valid && !wait_r && !modify_r;

  // Assertions
`ifndef SYNTHESIS
  a_bitmap_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bitmap_clear |-> !modify_r && !i_tree_valid)
  else $error("leaf map written in the cycle of its clear");

  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write[0].valid |-> !$isunknown(
      write[0].data
  ))
  else $error("forest write of unknown data");

  a_degree_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write[0].valid |-> write[0].data.degree != '0)
  else $error("forest degree wrapped");
`endif

endmodule

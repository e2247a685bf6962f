// Peeling leaf scan of one bank

module amb_peel_scan
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::NODE_COUNT;
#(
    parameter  int unsigned BANK        = 0,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_W      = 2,
    localparam int unsigned BANK_ADDR_W = $clog2(NODE_COUNT / BANKS),
    localparam int unsigned PORTS       = 2
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_flush,
    input  logic                                   i_start,
    input  logic                                   i_enable,
    input  logic [MAX_LAYERS-1:0][  ANC_SLOTS-1:0] i_leaves,
    // Forest reads, one per port
    output logic [     PORTS-1:0]                  o_read_en,
    output logic [     PORTS-1:0][BANK_ADDR_W-1:0] o_read_word,
    input  logic [     PORTS-1:0]                  i_read_leaf,
    input  logic [     PORTS-1:0][     SLOT_W-1:0] i_read_slot,
    input  logic [     PORTS-1:0]                  i_read_defect,
    // Leaves found
    output logic [     PORTS-1:0]                  o_push_valid,
    output logic [     PORTS-1:0][     NODE_W-1:0] o_push_node,
    output logic [     PORTS-1:0][     SLOT_W-1:0] o_push_slot,
    output logic [     PORTS-1:0]                  o_push_defect,
    output logic                                   o_busy
);

  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] rows;
  logic                                 valid;
  logic [   LAYER_W-1:0]                row;
  logic [     PORTS-1:0]                lane;
  logic [     PORTS-1:0][    ANC_W-1:0] anc;
  logic                                 iter_busy;
  logic                                 take;
  logic                                 read_r;
  logic                                 wait_r;
  logic                                 check_r;
  logic [     PORTS-1:0]                lane_read_r;
  logic [     PORTS-1:0]                lane_wait_r;
  logic [     PORTS-1:0]                lane_check_r;
  logic [     PORTS-1:0][   NODE_W-1:0] node_read_r;
  logic [     PORTS-1:0][   NODE_W-1:0] node_wait_r;
  logic [     PORTS-1:0][   NODE_W-1:0] node_check_r;
  logic [     PORTS-1:0]                leaf_r;
  logic [     PORTS-1:0][   SLOT_W-1:0] slot_r;
  logic [     PORTS-1:0]                defect_r;

  // Keep the nodes of this bank
  always_comb begin
    for (int r = 0; r < MAX_LAYERS; r++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        rows[r][a] = i_leaves[r][a] && (a % BANKS == BANK);
      end
    end
  end

  amb_grow_iter #(
      .LANES(PORTS)
  ) u_iter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_stop (i_flush),
      .i_rows (rows),
      .i_take (take),
      .o_valid(valid),
      .o_row  (row),
      .o_lane (lane),
      .o_anc  (anc),
      .o_busy (iter_busy)
  );

  assign take = i_enable && valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_r  <= 1'b0;
      wait_r  <= 1'b0;
      check_r <= 1'b0;
    end else begin
      read_r  <= take;
      wait_r  <= read_r;
      check_r <= wait_r;
    end
  end

  // Register the position before the forest read, because the bit search is deep
  always_ff @(posedge i_clk) begin
    if (take) begin
      lane_read_r <= lane;
      for (int port = 0; port < PORTS; port++) begin
        node_read_r[port] <= {row, anc[port]};
      end
    end
    lane_wait_r  <= lane_read_r;
    node_wait_r  <= node_read_r;
    lane_check_r <= lane_wait_r;
    node_check_r <= node_wait_r;
    if (wait_r) begin
      leaf_r   <= i_read_leaf;
      slot_r   <= i_read_slot;
      defect_r <= i_read_defect;
    end
  end

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      o_read_en[port]     = read_r && lane_read_r[port];
      o_read_word[port]   = BANK_ADDR_W'(node_read_r[port] >> BANK_W);
      o_push_valid[port]  = check_r && lane_check_r[port] && leaf_r[port];
      o_push_node[port]   = node_check_r[port];
      o_push_slot[port]   = slot_r[port];
      o_push_defect[port] = defect_r[port];
    end
  end

  assign o_busy = i_start || iter_busy || read_r || wait_r || check_r;

  // Assertions
`ifndef SYNTHESIS
  a_own_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_r && lane_read_r[0] |-> node_read_r[0][BANK_W-1:0] == BANK_W'(BANK))
  else $error("leaf scan read a node of another bank");
`endif

endmodule

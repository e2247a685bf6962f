// Peeling leaf scan of one bank

module amb_peel_scan
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::SLOT_W, amb_pkg::TAG_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::NODE_COUNT;
  import amb_peel_pkg::PEEL_BANKS, amb_peel_pkg::PEEL_BANK_W, amb_peel_pkg::PEEL_PORTS;
  import amb_peel_pkg::DEGREE_W, amb_peel_pkg::forest_t;
#(
    parameter  int unsigned BANK        = 0,
    localparam int unsigned BANKS       = PEEL_BANKS,
    localparam int unsigned BANK_W      = PEEL_BANK_W,
    localparam int unsigned BANK_ADDR_W = $clog2(NODE_COUNT / BANKS),
    localparam int unsigned PORTS       = PEEL_PORTS
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_flush,
    input  logic                                      i_start,
    input  logic                                      i_enable,
    input  logic    [     TAG_W-1:0]                  i_epoch,
    input  logic    [MAX_LAYERS-1:0][  ANC_SLOTS-1:0] i_leaves,
    // Forest reads, one per port
    output logic    [     PORTS-1:0]                  o_read_en,
    output logic    [     PORTS-1:0][BANK_ADDR_W-1:0] o_read_word,
    input  forest_t [     PORTS-1:0]                  i_read_data,
    // Leaves found
    output logic    [     PORTS-1:0]                  o_push_valid,
    output logic    [     PORTS-1:0][     NODE_W-1:0] o_push_node,
    output logic    [     PORTS-1:0][     SLOT_W-1:0] o_push_slot,
    output logic    [     PORTS-1:0]                  o_push_defect,
    output logic                                      o_busy
);

  logic    [MAX_LAYERS-1:0][ANC_SLOTS-1:0] rows;
  logic    [MAX_LAYERS-1:0]                rows_busy;
  logic                                    valid;
  logic    [   LAYER_W-1:0]                row;
  logic    [     PORTS-1:0]                lane;
  logic    [     PORTS-1:0][    ANC_W-1:0] anc;
  logic                                    iter_busy;
  logic                                    take;
  logic                                    read_r;
  logic                                    wait_r;
  logic                                    check_r;
  logic    [     PORTS-1:0]                lane_read_r;
  logic    [     PORTS-1:0]                lane_wait_r;
  logic    [     PORTS-1:0]                lane_check_r;
  logic    [     PORTS-1:0][   NODE_W-1:0] node_read_r;
  logic    [     PORTS-1:0][   NODE_W-1:0] node_wait_r;
  logic    [     PORTS-1:0][   NODE_W-1:0] node_check_r;
  forest_t [     PORTS-1:0]                entry_r;
  logic    [     PORTS-1:0]                leaf;

  // Keep the nodes of this bank
  always_comb begin
    for (int r = 0; r < MAX_LAYERS; r++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        rows[r][a] = i_leaves[r][a] && (a % BANKS == BANK);
      end
      rows_busy[r] = |rows[r];
    end
  end

  amb_grow_iter #(
      .LANES(PORTS)
  ) u_iter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (i_start),
      .i_stop   (i_flush),
      .i_wait   (1'b0),
      .i_rows   (rows),
      .i_busy   (rows_busy),
      .i_take   (take),
      .o_valid  (valid),
      .o_row    (row),
      .o_lane   (lane),
      .o_anc    (anc),
      .o_anc_hot(),
      .o_busy   (iter_busy)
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
      entry_r <= i_read_data;
    end
  end

  // Check the tag after the capture, because the forest is a macro. A stale entry has
  // degree zero, so its slots and defect are never pushed.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      leaf[port] = (entry_r[port].epoch == i_epoch) && (entry_r[port].degree == DEGREE_W'(1));
      o_read_en[port] = read_r && lane_read_r[port];
      o_read_word[port] = BANK_ADDR_W'(node_read_r[port] >> BANK_W);
      o_push_valid[port] = check_r && lane_check_r[port] && leaf[port];
      o_push_node[port] = node_check_r[port];
      o_push_slot[port] = entry_r[port].slots;
      o_push_defect[port] = entry_r[port].defect;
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

// Mark writes into the node store

module amb_mark_write
  import amb_pkg::DIST_W, amb_pkg::LAYER_W, amb_pkg::ANC_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
  import amb_pkg::NODE_COUNT, amb_pkg::MAX_LAYERS, amb_pkg::SPACE_SLOTS, amb_pkg::SLOT_BOUND;
  import amb_pkg::mark_t, amb_pkg::mark_geom_t, amb_pkg::node_entry_t, amb_pkg::NODE_ENTRY_W;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X;
#(
    parameter  stab_type_e  TYPE        = TYPE_X,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_W      = 2,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned BANK_WORDS  = NODE_COUNT / BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam int unsigned ENTRY_W     = NODE_ENTRY_W
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_flush,
    input  logic  [DIST_W-1:0]                              i_distance,
    input  logic                                            i_apply,
    // Mark list
    input  logic                                            i_pending,
    output logic                                            o_fetch,
    input  mark_t                                           i_mark,
    // Node store, reads on port 0 and writes on port 1 of each bank
    output logic  [ BANKS-1:0][ PORTS-1:0]                  o_acc_en,
    output logic  [ BANKS-1:0][ PORTS-1:0]                  o_acc_we,
    output logic  [ BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] o_acc_word,
    output logic  [ BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] o_acc_wdata,
    input  logic  [ BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] i_acc_rdata,
    // Nodes written
    output logic  [ BANKS-1:0]                              o_node_valid,
    output logic  [ BANKS-1:0][NODE_W-1:0]                  o_node_addr,
    output logic                                            o_idle
);

  localparam int unsigned BIT_W = SPACE_SLOTS + 2;
  localparam int unsigned SECOND_BIT = SPACE_SLOTS + 1;

  // Mark at the list output
  logic                                  mark_valid_r;
  mark_geom_t                            geom;
  logic                                  consume;

  // Issue stage
  logic                                  issue_valid_r;
  logic                                  issue_split_r;
  logic        [LAYER_W-1:0]             issue_layer_r;
  mark_geom_t                            issue_geom_r;
  logic        [        1:0][BANK_W-1:0] issue_bank;
  logic        [        1:0][ BIT_W-1:0] issue_bit;
  logic        [        1:0]             issue_node;
  logic                                  same_bank;
  logic                                  issue_done;
  logic                                  issue_free;

  // Reads per bank
  logic        [  BANKS-1:0]             read_en;
  logic        [  BANKS-1:0][ ANC_W-1:0] read_anc;
  logic        [  BANKS-1:0][ BIT_W-1:0] read_bit;
  logic        [  BANKS-1:0]             read_valid_r;
  logic        [  BANKS-1:0][ ANC_W-1:0] read_anc_r;
  logic        [  BANKS-1:0][ BIT_W-1:0] read_bit_r;
  logic        [LAYER_W-1:0]             read_layer_r;

  // Writes per bank, and the writes of the cycle before for forwarding
  node_entry_t [  BANKS-1:0]             merged;
  logic        [  BANKS-1:0]             write_valid_r;
  logic        [  BANKS-1:0][NODE_W-1:0] write_node_r;
  node_entry_t [  BANKS-1:0]             write_entry_r;
  logic        [  BANKS-1:0]             past_valid_r;
  logic        [  BANKS-1:0][NODE_W-1:0] past_node_r;
  node_entry_t [  BANKS-1:0]             past_entry_r;

  amb_mark_geom #(
      .TYPE(TYPE)
  ) u_geom (
      .i_distance(i_distance),
      .i_qubit   (i_mark.qubit),
      .o_geom    (geom)
  );

  // Read the next mark once the one at the list output moves on
  assign consume = mark_valid_r && issue_free;
  assign o_fetch = i_apply && i_pending && (!mark_valid_r || consume);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mark_valid_r <= 1'b0;
    end else begin
      mark_valid_r <= o_fetch || (mark_valid_r && !consume);
    end
  end

  // Split the mark into its nodes. Two nodes on one bank take two cycles on its read port.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      issue_bank[k] = issue_geom_r.anc[k][BANK_W-1:0];
      issue_bit[k]  = BIT_W'(1) << issue_geom_r.slot[k];
    end
    if (!issue_geom_r.pair && issue_geom_r.second) begin
      issue_bit[0] = BIT_W'(1) << SECOND_BIT;
    end
    same_bank     = issue_geom_r.pair && (issue_bank[0] == issue_bank[1]);
    issue_node[0] = issue_valid_r && !issue_split_r;
    issue_node[1] = issue_valid_r && issue_geom_r.pair && (issue_split_r || !same_bank);
    issue_done    = issue_valid_r && (!same_bank || issue_split_r);
    issue_free    = !issue_valid_r || issue_done;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_valid_r <= 1'b0;
      issue_split_r <= 1'b0;
    end else begin
      issue_split_r <= issue_valid_r && !issue_done;
      if (issue_free) begin
        issue_valid_r <= consume;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (consume) begin
      issue_layer_r <= i_mark.layer;
      issue_geom_r  <= geom;
    end
  end

  // Route the nodes to their banks
  always_comb begin
    read_en  = '0;
    read_anc = '0;
    read_bit = '0;
    for (int k = 0; k < 2; k++) begin
      if (issue_node[k]) begin
        read_en[issue_bank[k]]  = 1'b1;
        read_anc[issue_bank[k]] = issue_geom_r.anc[k];
        read_bit[issue_bank[k]] = issue_bit[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_valid_r  <= '0;
      write_valid_r <= '0;
      past_valid_r  <= '0;
    end else begin
      read_valid_r  <= read_en;
      write_valid_r <= read_valid_r;
      past_valid_r  <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_anc_r    <= read_anc;
    read_bit_r    <= read_bit;
    read_layer_r  <= issue_layer_r;
    write_entry_r <= merged;
    past_node_r   <= write_node_r;
    past_entry_r  <= write_entry_r;
    for (int b = 0; b < BANKS; b++) begin
      write_node_r[b] <= {read_layer_r, read_anc_r[b]};
    end
  end

  // Set the mark bit on the newest copy of the node
  // A write in the cycle of the read, or in the cycle after, is missing from the read data, so
  // the entry of such a write replaces it. This keeps two marks on one node back to back.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [NODE_W-1:0] node;
      node      = {read_layer_r, read_anc_r[b]};
      merged[b] = i_acc_rdata[b][0];
      if (write_valid_r[b] && write_node_r[b] == node) begin
        merged[b] = write_entry_r[b];
      end else if (past_valid_r[b] && past_node_r[b] == node) begin
        merged[b] = past_entry_r[b];
      end
      {merged[b].mark2, merged[b].mark} = {merged[b].mark2, merged[b].mark} | read_bit_r[b];
    end
  end

  // Drive the node store ports
  always_comb begin
    o_acc_en    = '0;
    o_acc_we    = '0;
    o_acc_word  = '0;
    o_acc_wdata = '0;
    for (int b = 0; b < BANKS; b++) begin
      o_acc_en[b][0]    = read_en[b] && !i_flush;
      o_acc_word[b][0]  = {issue_layer_r, read_anc[b][ANC_W-1:BANK_W]};
      o_acc_en[b][1]    = write_valid_r[b] && !i_flush;
      o_acc_we[b][1]    = 1'b1;
      o_acc_word[b][1]  = BANK_ADDR_W'(write_node_r[b] >> BANK_W);
      o_acc_wdata[b][1] = write_entry_r[b];
    end
  end

  assign o_node_valid = write_valid_r;
  assign o_node_addr = write_node_r;
  assign o_idle = !mark_valid_r && !issue_valid_r && read_valid_r == '0 && write_valid_r == '0;

  // Assertions
`ifndef SYNTHESIS
  a_fetch_applying :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fetch |-> i_apply)
  else $error("mark read from the list before the growth of the pass ended");

  a_geom_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> issue_geom_r.pair || issue_geom_r.slot[0] == SLOT_W'(SLOT_BOUND))
  else $error("mark on qubit without a node at distance %0d", i_distance);

  a_node_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r |-> issue_layer_r < LAYER_W'(MAX_LAYERS))
  else $error("mark on layer %0d", issue_layer_r);

  a_pair_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_node[0] && issue_node[1] |-> issue_bank[0] != issue_bank[1])
  else $error("two mark reads on one bank port");

  a_split_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_split_r |-> issue_valid_r && same_bank)
  else $error("mark split without two nodes on one bank");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_assert_bank
    a_read_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid_r[bank] |-> !$isunknown(
        merged[bank]
    ))
    else $error("mark merged from unknown node store data on bank %0d", bank);
  end
`endif

endmodule

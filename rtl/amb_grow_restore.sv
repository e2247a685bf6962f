// Defect replay for a second pass

module amb_grow_restore
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS;
#(
    localparam int unsigned BANKS      = 4,
    localparam int unsigned BANK_W     = 2,
    localparam int unsigned BANK_SLOTS = ANC_SLOTS / BANKS,
    localparam int unsigned SLOT_W     = ANC_W - BANK_W
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_start,
    input  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] i_rows,
    output logic [     BANKS-1:0]                o_valid,
    output logic [     BANKS-1:0][   NODE_W-1:0] o_node,
    output logic                                 o_busy
);

  logic [BANKS-1:0][MAX_LAYERS-1:0][BANK_SLOTS-1:0] bank_rows;
  logic [BANKS-1:0]                                 running_r;
  logic [BANKS-1:0][   LAYER_W-1:0]                 row_r;
  logic [BANKS-1:0][BANK_SLOTS-1:0]                 taken_r;
  logic [BANKS-1:0][MAX_LAYERS-1:0]                 row_after;
  logic [BANKS-1:0]                                 next_found;
  logic [BANKS-1:0][   LAYER_W-1:0]                 next_row;
  logic [BANKS-1:0][BANK_SLOTS-1:0]                 pending;
  logic [BANKS-1:0][BANK_SLOTS-1:0]                 pick;
  logic [BANKS-1:0]                                 pick_valid;
  logic [BANKS-1:0][    SLOT_W-1:0]                 pick_slot;
  logic [BANKS-1:0]                                 row_last;
  logic [BANKS-1:0]                                 valid_r;
  logic [BANKS-1:0][    NODE_W-1:0]                 node_r;

  // Split each row by bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < MAX_LAYERS; r++) begin
        for (int s = 0; s < BANK_SLOTS; s++) begin
          bank_rows[b][r][s] = i_rows[r][s*BANKS+b];
        end
      end
    end
  end

  // Walk every bank on its own, so that a window takes as many cycles as its busiest bank has
  // defects rather than the sum over the rows of each row's busiest bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin

      // Find the next row after the current one with a defect in this bank
      for (int r = 0; r < MAX_LAYERS; r++) begin
        row_after[b][r] = (bank_rows[b][r] != '0) && (!running_r[b] || LAYER_W'(r) > row_r[b]);
      end
      next_found[b] = 1'b0;
      next_row[b]   = '0;
      for (int r = MAX_LAYERS - 1; r >= 0; r--) begin
        if (row_after[b][r]) begin
          next_found[b] = 1'b1;
          next_row[b]   = LAYER_W'(r);
        end
      end

      // Pick the lowest defect left in the current row, which is selected by compare so that no
      // index can fall past the rows
      pending[b] = '0;
      for (int r = 0; r < MAX_LAYERS; r++) begin
        if (running_r[b] && row_r[b] == LAYER_W'(r)) begin
          pending[b] = bank_rows[b][r] & ~taken_r[b];
        end
      end
      pick[b]       = '0;
      pick_valid[b] = 1'b0;
      pick_slot[b]  = '0;
      for (int s = BANK_SLOTS - 1; s >= 0; s--) begin
        if (pending[b][s]) begin
          pick_valid[b] = 1'b1;
          pick_slot[b]  = SLOT_W'(s);
        end
      end
      if (pick_valid[b]) begin
        pick[b][pick_slot[b]] = 1'b1;
      end
      row_last[b] = (pending[b] & ~pick[b]) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      running_r <= '0;
      row_r     <= '0;
      taken_r   <= '0;
      valid_r   <= '0;
    end else begin
      valid_r <= pick_valid;

      // Start each bank at its lowest row, and end it after its last row that holds a defect
      for (int b = 0; b < BANKS; b++) begin
        if (i_start) begin
          running_r[b] <= next_found[b];
          row_r[b]     <= next_row[b];
          taken_r[b]   <= '0;
        end else if (running_r[b]) begin
          if (!row_last[b]) begin
            taken_r[b] <= taken_r[b] | pick[b];
          end else if (next_found[b]) begin
            row_r[b]   <= next_row[b];
            taken_r[b] <= '0;
          end else begin
            running_r[b] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      node_r[b] <= {row_r[b], pick_slot[b], BANK_W'(b)};
    end
  end

  assign o_valid = valid_r;
  assign o_node  = node_r;
  assign o_busy  = running_r != '0 || valid_r != '0;

  // Assertions
`ifndef SYNTHESIS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_assertions
    a_bank_of_node :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[b] |-> o_node[b][BANK_W-1:0] == BANK_W'(b))
    else $error("defect replay of bank %0d names a node of another bank", b);

    // The map holds still while a replay runs, so every replayed node is one of its defects
    a_replay_defect :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_valid[b] |-> i_rows[o_node[b][NODE_W-1:ANC_W]][o_node[b][ANC_W-1:0]])
    else $error("defect replay of bank %0d names node %0d, which holds no defect", b, o_node[b]);
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("defect replay started while busy");
`endif

endmodule

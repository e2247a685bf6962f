// Defect replay for a second pass

module amb_grow_restore
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::NODE_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS;
#(
    localparam int unsigned BANKS  = 4,
    localparam int unsigned BANK_W = 2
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

  logic                              running_r;
  logic [   LAYER_W-1:0]             row_r;
  logic [ ANC_SLOTS-1:0]             taken_r;
  logic [MAX_LAYERS-1:0]             row_any;
  logic [MAX_LAYERS-1:0]             row_after;
  logic                              next_found;
  logic [   LAYER_W-1:0]             next_row;
  logic [ ANC_SLOTS-1:0]             pending;
  logic [ ANC_SLOTS-1:0]             pick;
  logic [     BANKS-1:0]             pick_valid;
  logic [     BANKS-1:0][ ANC_W-1:0] pick_anc;
  logic                              row_last;
  logic [     BANKS-1:0]             valid_r;
  logic [     BANKS-1:0][NODE_W-1:0] node_r;

  // Find the rows that hold a defect
  always_comb begin
    for (int r = 0; r < MAX_LAYERS; r++) begin
      row_any[r]   = (i_rows[r] != '0);
      row_after[r] = row_any[r] && (!running_r || LAYER_W'(r) > row_r);
    end
  end

  // Take the lowest such row after the current one
  always_comb begin
    next_found = 1'b0;
    next_row   = '0;
    for (int r = MAX_LAYERS - 1; r >= 0; r--) begin
      if (row_after[r]) begin
        next_found = 1'b1;
        next_row   = LAYER_W'(r);
      end
    end
  end

  // Pick the lowest defect of each bank in the current row, which is selected by compare so that
  // no index can fall past the rows
  always_comb begin
    pending = '0;
    for (int r = 0; r < MAX_LAYERS; r++) begin
      if (running_r && row_r == LAYER_W'(r)) begin
        pending = i_rows[r] & ~taken_r;
      end
    end
    pick       = '0;
    pick_valid = '0;
    pick_anc   = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int a = ANC_SLOTS - BANKS + b; a >= 0; a -= BANKS) begin
        if (pending[a]) begin
          pick_valid[b] = 1'b1;
          pick_anc[b]   = ANC_W'(a);
        end
      end
      if (pick_valid[b]) begin
        pick[pick_anc[b]] = 1'b1;
      end
    end
    row_last = (pending & ~pick) == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      running_r <= 1'b0;
      row_r     <= '0;
      taken_r   <= '0;
      valid_r   <= '0;
    end else begin
      valid_r <= pick_valid;

      // Start at the lowest row, and end after the last row that holds a defect
      if (i_start) begin
        running_r <= next_found;
        row_r     <= next_row;
        taken_r   <= '0;
      end else if (running_r) begin
        if (!row_last) begin
          taken_r <= taken_r | pick;
        end else if (next_found) begin
          row_r   <= next_row;
          taken_r <= '0;
        end else begin
          running_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      node_r[b] <= {row_r, pick_anc[b]};
    end
  end

  assign o_valid = valid_r;
  assign o_node  = node_r;
  assign o_busy  = running_r || valid_r != '0;

  // Assertions
`ifndef SYNTHESIS
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_assertions
    a_bank_of_node :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid[b] |-> o_node[b][BANK_W-1:0] == BANK_W'(b))
    else $error("defect replay of bank %0d names a node of another bank", b);
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("defect replay started while busy");
`endif

endmodule

// Frontier bitmap scan

module amb_grow_iter
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::LAYER_W, amb_pkg::ANC_W;
#(
    parameter int unsigned LANES = amb_pkg::LANES
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_stop,
    input  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] i_rows,
    input  logic                                 i_take,
    output logic                                 o_valid,
    output logic [   LAYER_W-1:0]                o_row,
    output logic [     LANES-1:0]                o_lane,
    output logic [     LANES-1:0][    ANC_W-1:0] o_anc,
    output logic                                 o_busy
);

  logic                  starting_r;
  logic                  active_r;
  logic [   LAYER_W-1:0] row_r;
  logic [ ANC_SLOTS-1:0] mask_r;
  logic [ ANC_SLOTS-1:0] mask_left;
  logic [MAX_LAYERS-1:0] row_busy;
  logic [   LAYER_W-1:0] next_row;
  logic                  next_found;

  // Rows with work after the current one
  always_comb begin
    next_row   = '0;
    next_found = 1'b0;
    for (int r = MAX_LAYERS - 1; r >= 0; r--) begin
      row_busy[r] = |i_rows[r];
      if (row_busy[r] && (starting_r || LAYER_W'(r) > row_r)) begin
        next_row   = LAYER_W'(r);
        next_found = 1'b1;
      end
    end
  end

  // Take the lowest set bits of the current row, one per lane
  always_comb begin
    logic [ANC_SLOTS-1:0] mask;
    mask   = mask_r;
    o_lane = '0;
    o_anc  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int a = ANC_SLOTS - 1; a >= 0; a--) begin
        if (mask[a]) begin
          o_anc[lane] = ANC_W'(a);
        end
      end
      o_lane[lane] = (mask != '0);
      mask         = mask & (mask - 1'b1);
    end
    mask_left = mask;
  end

  assign o_valid = active_r && (mask_r != '0);
  assign o_row   = row_r;
  assign o_busy  = starting_r || active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      starting_r <= 1'b0;
      active_r   <= 1'b0;
    end else if (i_start) begin
      starting_r <= 1'b1;
      active_r   <= 1'b0;
    end else if (starting_r || (active_r && i_take && mask_left == '0)) begin
      starting_r <= 1'b0;
      active_r   <= next_found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (starting_r || (active_r && i_take && mask_left == '0)) begin
      row_r  <= next_row;
      mask_r <= i_rows[next_row];
    end else if (active_r && i_take) begin
      mask_r <= mask_left;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("bitmap scan taken with no group");

  a_row_ascends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) active_r && $past(
      active_r
  ) |-> row_r >= $past(
      row_r
  ))
  else $error("bitmap scan went back a row");
`endif

endmodule

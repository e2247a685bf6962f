// Frontier bitmap scan

module amb_grow_iter
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::LAYER_W, amb_pkg::ANC_W;
#(
    parameter  int unsigned LANES  = amb_pkg::LANES,
    localparam int unsigned RANK_W = $clog2(LANES + 1)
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

  logic                              starting_r;
  logic                              active_r;
  logic [   LAYER_W-1:0]             row_r;
  logic [ ANC_SLOTS-1:0]             mask_r;
  logic [ ANC_SLOTS-1:0]             mask_left;
  logic [ ANC_SLOTS-1:0][RANK_W-1:0] rank_below;
  logic [MAX_LAYERS-1:0]             row_busy;
  logic [   LAYER_W-1:0]             next_row;
  logic                              next_found;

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

  // Count the set bits below each slot, saturated at LANES
  // A prefix count replaces LANES chained find-lowest-bit steps over the row.
  always_comb begin
    logic [ANC_SLOTS-1:0][RANK_W-1:0] count;
    logic [ANC_SLOTS-1:0][RANK_W-1:0] step;
    logic [     RANK_W:0]             sum;
    for (int a = 0; a < ANC_SLOTS; a++) begin
      count[a] = RANK_W'(mask_r[a]);
    end
    for (int span = 1; span < ANC_SLOTS; span = 2 * span) begin
      step = count;
      for (int a = span; a < ANC_SLOTS; a++) begin
        sum     = {1'b0, count[a]} + {1'b0, count[a-span]};
        step[a] = (sum > (RANK_W + 1)'(LANES)) ? RANK_W'(LANES) : sum[RANK_W-1:0];
      end
      count = step;
    end
    rank_below[0] = '0;
    for (int a = 1; a < ANC_SLOTS; a++) begin
      rank_below[a] = count[a-1];
    end
  end

  // Take the lowest set bits of the current row, one per lane
  always_comb begin
    o_lane    = '0;
    o_anc     = '0;
    mask_left = '0;
    for (int a = 0; a < ANC_SLOTS; a++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (mask_r[a] && rank_below[a] == RANK_W'(lane)) begin
          o_lane[lane] = 1'b1;
          o_anc[lane]  = o_anc[lane] | ANC_W'(a);
        end
      end
      mask_left[a] = mask_r[a] && rank_below[a] == RANK_W'(LANES);
    end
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

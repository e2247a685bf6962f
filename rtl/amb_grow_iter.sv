// Frontier bitmap scan

module amb_grow_iter
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::LAYER_W, amb_pkg::ANC_W;
#(
    parameter  int unsigned LANES  = amb_pkg::LANES,
    localparam int unsigned LEVELS = LANES + 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_stop,
    input  logic                                 i_wait,
    input  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] i_rows,
    input  logic [MAX_LAYERS-1:0]                i_busy,
    input  logic                                 i_take,
    output logic                                 o_valid,
    output logic [   LAYER_W-1:0]                o_row,
    output logic [     LANES-1:0]                o_lane,
    output logic [     LANES-1:0][    ANC_W-1:0] o_anc,
    output logic [     LANES-1:0][ANC_SLOTS-1:0] o_anc_hot,
    output logic                                 o_busy
);

  logic                                 starting_r;
  logic                                 active_r;
  logic                                 waiting_r;
  logic                                 resume;
  logic [   LAYER_W-1:0]                row_r;
  logic [ ANC_SLOTS-1:0]                mask_r;
  logic [ ANC_SLOTS-1:0]                mask_left;
  logic [ ANC_SLOTS-1:0][     LEVELS:0] below;
  logic [      LEVELS:0]                row_total;
  logic [MAX_LAYERS-1:0]                row_busy;
  logic [   LAYER_W-1:0]                next_row;
  logic [ ANC_SLOTS-1:0]                next_mask;
  logic                                 start_row;
  logic [ ANC_SLOTS-1:0]                mask_taken;
  logic [ ANC_SLOTS-1:0]                mask_kept;
  logic                                 next_found;
  logic [ ANC_SLOTS-1:0][     LEVELS:0] row_count;
  logic [     LANES-1:0]                group_lane;
  logic [     LANES-1:0][    ANC_W-1:0] group_anc;
  logic [     LANES-1:0][ANC_SLOTS-1:0] group_hot;
  logic                                 group_load;
  logic                                 out_valid_r;
  logic [   LAYER_W-1:0]                out_row_r;
  logic [     LANES-1:0]                out_lane_r;
  logic [     LANES-1:0][    ANC_W-1:0] out_anc_r;
  logic [     LANES-1:0][ANC_SLOTS-1:0] out_anc_hot_r;

  // Count the set bits of a row up to each slot, saturated past LANES
  // The counts are thermometer codes (bit k set for at least k bits), which merge in two gate
  // levels where a binary count needs an adder. The extra level tells a last group apart.
  function automatic logic [ANC_SLOTS-1:0][LEVELS:0] count_upto(logic [ANC_SLOTS-1:0] mask);
    logic [ANC_SLOTS-1:0][LEVELS:0] count;
    logic [ANC_SLOTS-1:0][LEVELS:0] step;
    for (int a = 0; a < ANC_SLOTS; a++) begin
      count[a]    = '0;
      count[a][0] = 1'b1;
      count[a][1] = mask[a];
    end
    for (int span = 1; span < ANC_SLOTS; span = 2 * span) begin
      step = count;
      for (int a = span; a < ANC_SLOTS; a++) begin
        for (int k = 1; k <= LEVELS; k++) begin
          step[a][k] = 1'b0;
          for (int i = 0; i <= k; i++) begin
            step[a][k] = step[a][k] | (count[a][i] & count[a-span][k-i]);
          end
        end
      end
      count = step;
    end
    return count;
  endfunction

  function automatic logic [ANC_SLOTS-1:0][LEVELS:0] count_below(
      logic [ANC_SLOTS-1:0][LEVELS:0] count);
    logic [ANC_SLOTS-1:0][LEVELS:0] result;
    result[0]    = '0;
    result[0][0] = 1'b1;
    for (int a = 1; a < ANC_SLOTS; a++) begin
      result[a] = count[a-1];
    end
    return result;
  endfunction

  // Rows with work after the current one
  // The rows' busy flags come from the caller, which forms them ahead of its own row select.
  always_comb begin
    next_row   = '0;
    next_mask  = '0;
    next_found = 1'b0;
    for (int r = MAX_LAYERS - 1; r >= 0; r--) begin
      row_busy[r] = i_busy[r];
      if (row_busy[r] && (starting_r || LAYER_W'(r) > row_r)) begin
        next_row   = LAYER_W'(r);
        next_mask  = i_rows[r];
        next_found = 1'b1;
      end
    end
  end

  assign row_count = count_upto(mask_r);
  assign below     = count_below(row_count);
  assign row_total = row_count[ANC_SLOTS-1];

  // Take the lowest set bits of the current row, one per lane
  always_comb begin
    group_lane = '0;
    group_anc  = '0;
    group_hot  = '0;
    mask_left  = '0;
    for (int a = 0; a < ANC_SLOTS; a++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (mask_r[a] && below[a][lane] && !below[a][lane+1]) begin
          group_lane[lane]   = 1'b1;
          group_anc[lane]    = group_anc[lane] | ANC_W'(a);
          group_hot[lane][a] = 1'b1;
        end
      end
      mask_left[a] = mask_r[a] && below[a][LANES];
    end
  end

  // Hold the group in its own register so that the geometry lookup starts from a flop.
  // The next row is read a cycle before its first group is taken. That is safe because during
  // a scan only bits of nodes already taken can change.
  assign group_load = active_r && (!out_valid_r || i_take);

  assign o_valid    = out_valid_r;
  assign o_row      = out_row_r;
  assign o_lane     = out_lane_r;
  assign o_anc      = out_anc_r;
  assign o_anc_hot  = out_anc_hot_r;
  assign o_busy     = starting_r || active_r || waiting_r || out_valid_r;

  // Wait past the last row with work while i_wait is high, because rows above it may still gain
  // work, and go on from the next row that does
  assign resume = waiting_r && next_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop) begin
      starting_r <= 1'b0;
      active_r   <= 1'b0;
      waiting_r  <= 1'b0;
    end else if (i_start) begin
      starting_r <= 1'b1;
      active_r   <= 1'b0;
      waiting_r  <= 1'b0;
    end else if (starting_r) begin
      starting_r <= i_wait && !next_found;
      active_r   <= next_found;
    end else if (group_load && !row_total[LEVELS]) begin
      active_r  <= next_found;
      waiting_r <= i_wait && !next_found;
    end else if (waiting_r) begin
      active_r  <= next_found;
      waiting_r <= i_wait && !next_found;
    end
  end

  // Move to the next row once a group takes the rest of this one, and past the part that it took
  // The take selects last, because it comes late from the root table's ready.
  assign start_row  = starting_r || resume;
  assign mask_taken = (row_total[LEVELS] && !start_row) ? mask_left : next_mask;
  assign mask_kept  = start_row ? next_mask : mask_r;

  always_ff @(posedge i_clk) begin
    if (start_row || (group_load && !row_total[LEVELS] && (next_found || !i_wait))) begin
      row_r <= next_row;
    end
    mask_r <= group_load ? mask_taken : mask_kept;
  end

  // Output group
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_stop || i_start) begin
      out_valid_r <= 1'b0;
    end else if (group_load) begin
      out_valid_r <= 1'b1;
    end else if (i_take) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (group_load) begin
      out_row_r  <= row_r;
      out_lane_r <= group_lane;
      out_anc_r  <= group_anc;
      for (int lane = 0; lane < LANES; lane++) begin
        out_anc_hot_r[lane]    <= group_hot[lane];
        out_anc_hot_r[lane][0] <= group_hot[lane][0] || !group_lane[lane];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  function automatic logic [LANES-1:0][ANC_SLOTS-1:0] anc_decode(logic [LANES-1:0][ANC_W-1:0] anc);
    logic [LANES-1:0][ANC_SLOTS-1:0] hot;
    hot = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      hot[lane][anc[lane]] = 1'b1;
    end
    return hot;
  endfunction

  function automatic logic [MAX_LAYERS-1:0] busy_of(logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] rows);
    logic [MAX_LAYERS-1:0] busy;
    for (int r = 0; r < MAX_LAYERS; r++) begin
      busy[r] = |rows[r];
    end
    return busy;
  endfunction

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("bitmap scan taken with no group");

  a_last_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> row_total[LEVELS] == (
      mask_left != '0))
  else $error("bitmap scan miscounted the bits left in its row");

  a_group_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(
      {o_row, o_lane, o_anc}
  ))
  else $error("bitmap scan offered an unknown group");

  a_group_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_anc_hot == anc_decode(
      o_anc
  ))
  else $error("bitmap scan one-hot ancillas out of step with the ancillas");

  a_busy_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      starting_r || active_r || waiting_r |-> i_busy == busy_of(
      i_rows
  ))
  else $error("bitmap scan given busy flags that do not match its rows");

  a_group_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_lane[0])
  else $error("bitmap scan offered a group without its first lane");

  a_row_ascends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) active_r && $past(
      active_r
  ) |-> row_r >= $past(
      row_r
  ))
  else $error("bitmap scan went back a row");
`endif

endmodule

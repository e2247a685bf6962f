// Code shape of one stabilizer type

module amb_geom_shape
  import amb_pkg::*;
#(
    parameter stab_type_e TYPE = TYPE_X
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic        [  DIST_W-1:0] i_distance,
    output geom_shape_t                o_shape,
    output logic        [  DATA_W-1:0] o_data_count,
    output logic        [MAX_DATA-1:0] o_row0_mask,
    output logic        [MAX_DATA-1:0] o_col0_mask
);

  localparam int unsigned DISTANCES = (MAX_DISTANCE - MIN_DISTANCE) / 2 + 1;

  /* verilator coverage_off */
  function automatic geom_shape_t shape_of(int unsigned d);
    geom_shape_t shape;
    shape.distance  = DIST_W'(d);
    shape.width     = GEOM_COL_W'((TYPE == TYPE_X) ? (d - 1) / 2 : (d + 1) / 2);
    shape.last_row  = GEOM_ROW_W'((TYPE == TYPE_X) ? d : d - 2);
    shape.anc_count = ANC_W'((d * d - 1) / 2);
    return shape;
  endfunction

  function automatic logic [MAX_DATA-1:0] column_mask(int unsigned d);
    logic [MAX_DATA-1:0] mask;
    mask = '0;
    for (int unsigned k = 0; k < d; k++) begin
      mask[k*d] = 1'b1;
    end
    return mask;
  endfunction
  /* verilator coverage_on */

  geom_shape_t shape_r;
  geom_shape_t shape_nxt;

  // Decode the five legal distances, anything else gives an empty code
  always_comb begin
    shape_nxt = '0;
    for (int unsigned k = 0; k < DISTANCES; k++) begin
      if (i_distance == DIST_W'(MIN_DISTANCE + 2 * k)) begin
        shape_nxt = shape_of(MIN_DISTANCE + 2 * k);
      end
    end
  end

  // Register the shape, which changes only while the instance is disabled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shape_r <= shape_of(MAX_DISTANCE);
    end else begin
      shape_r <= shape_nxt;
    end
  end

  // Data qubit count and logical operator supports
  always_comb begin
    o_data_count = '0;
    o_row0_mask  = '0;
    o_col0_mask  = '0;
    for (int unsigned k = 0; k < DISTANCES; k++) begin
      if (shape_r.distance == DIST_W'(MIN_DISTANCE + 2 * k)) begin
        o_data_count = DATA_W'((MIN_DISTANCE + 2 * k) * (MIN_DISTANCE + 2 * k));
        o_row0_mask  = MAX_DATA'((1 << (MIN_DISTANCE + 2 * k)) - 1);
        o_col0_mask  = column_mask(MIN_DISTANCE + 2 * k);
      end
    end
  end

  assign o_shape = shape_r;

  // Assertions
`ifndef SYNTHESIS
  a_shape_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(shape_r))
  else $error("code shape is unknown");
`endif

endmodule

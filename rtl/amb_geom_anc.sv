// Slots and data qubits of an ancilla

module amb_geom_anc
  import amb_pkg::*;
#(
    parameter stab_type_e TYPE = TYPE_X
) (
    input  geom_shape_t                               i_shape,
    input  logic        [      ANC_W-1:0]             i_anc,
    input  geom_pos_t                                 i_pos,
    output logic                                      o_anc_valid,
    output logic        [SPACE_SLOTS-1:0]             o_slot_exists,
    output logic        [SPACE_SLOTS-1:0][ ANC_W-1:0] o_slot_anc,
    output logic        [SPACE_SLOTS-1:0]             o_corner_valid,
    output logic        [SPACE_SLOTS-1:0][DATA_W-1:0] o_corner_data,
    output logic        [SPACE_SLOTS-1:0]             o_corner_bound,
    output logic                                      o_bound_exists,
    output logic        [     DATA_W-1:0]             o_bound_canon
);

  localparam int unsigned NW = 0;
  localparam int unsigned NE = 1;
  localparam int unsigned SW = 2;
  localparam int unsigned SE = 3;

  logic              odd_plaquette_row;
  logic              first;
  logic              last;
  logic              top;
  logic              bottom;
  logic              left_open;
  logic              right_open;
  logic [ ANC_W-1:0] width;
  logic [ ANC_W-1:0] left_step;
  logic [ ANC_W-1:0] right_step;
  logic [DATA_W-1:0] half_row;
  logic [DATA_W-1:0] corner_nw;
  logic [DATA_W-1:0] distance;

  // Place the ancilla in its row. X rows are plaquette rows 0 to d, Z rows start at plaquette
  // row 1, so the parity of the plaquette row flips between the types.
  assign odd_plaquette_row = (TYPE == TYPE_X) ? i_pos.row[0] : !i_pos.row[0];
  assign first             = (i_pos.column == '0);
  assign last              = (i_pos.column == i_shape.width - 1'b1);
  assign top               = (i_pos.row == '0);
  assign bottom            = (i_pos.row == i_shape.last_row);
  assign left_open         = !(odd_plaquette_row && first);
  assign right_open        = !(!odd_plaquette_row && last);
  assign o_anc_valid       = (i_anc < i_shape.anc_count);

  // Diagonal neighbours sit one row width away, shifted by the row parity
  assign width             = ANC_W'(i_shape.width);
  assign left_step         = ANC_W'(odd_plaquette_row);
  assign right_step        = ANC_W'(!odd_plaquette_row);

  assign o_slot_anc[NW]    = i_anc - width - left_step;
  assign o_slot_anc[NE]    = i_anc - width + right_step;
  assign o_slot_anc[SW]    = i_anc + width - left_step;
  assign o_slot_anc[SE]    = i_anc + width + right_step;

  assign o_slot_exists[NW] = !top && left_open;
  assign o_slot_exists[NE] = !top && right_open;
  assign o_slot_exists[SW] = !bottom && left_open;
  assign o_slot_exists[SE] = !bottom && right_open;

  // Find the north-west corner from the ancilla index. The sums wrap for a corner off the grid,
  // whose valid bit is then low.
  assign half_row          = DATA_W'(i_pos.row >> 1);
  assign distance          = DATA_W'(i_shape.distance);
  always_comb begin
    if (TYPE == TYPE_X) begin
      corner_nw = (DATA_W'(i_anc) - DATA_W'(width) + half_row) << 1;
    end else begin
      corner_nw = ((DATA_W'(i_anc) - half_row) << 1) - DATA_W'(1);
    end
  end

  assign o_corner_data[NW] = corner_nw;
  assign o_corner_data[NE] = corner_nw + DATA_W'(1);
  assign o_corner_data[SW] = corner_nw + distance;
  assign o_corner_data[SE] = corner_nw + distance + DATA_W'(1);

  // X plaquettes lose corners at the top and bottom, Z plaquettes at the sides, and the other
  // two sides hold the boundary qubits
  always_comb begin
    if (TYPE == TYPE_X) begin
      o_corner_valid = {!bottom, !bottom, !top, !top};
      o_corner_bound = {!right_open, !left_open, !right_open, !left_open};
    end else begin
      o_corner_valid = {right_open, left_open, right_open, left_open};
      o_corner_bound = {bottom, bottom, top, top};
    end
    o_corner_bound = o_corner_bound & o_corner_valid;
  end

  // Take the lowest boundary qubit as the canonical one
  always_comb begin
    o_bound_canon = '0;
    for (int k = SPACE_SLOTS - 1; k >= 0; k--) begin
      if (o_corner_bound[k]) begin
        o_bound_canon = o_corner_data[k];
      end
    end
  end

  assign o_bound_exists = (o_corner_bound != '0);

endmodule

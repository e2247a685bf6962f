// Rotated surface-code geometry

module amb_geom
  import amb_pkg::*;
#(
    parameter  stab_type_e  TYPE      = TYPE_X,
    localparam int unsigned COORD_W   = DIST_W,
    localparam int unsigned BOUND_MAX = 2
) (
    input  logic [     DIST_W-1:0]             i_distance,
    input  logic [      ANC_W-1:0]             i_anc,
    output logic [      ANC_W-1:0]             o_anc_count,
    output logic [     DATA_W-1:0]             o_data_count,
    output logic                               o_anc_valid,
    output logic [    COORD_W-1:0]             o_plaq_row,
    output logic [    COORD_W-1:0]             o_plaq_col,
    output logic [SPACE_SLOTS-1:0]             o_support_valid,
    output logic [SPACE_SLOTS-1:0][DATA_W-1:0] o_support,
    output logic [SPACE_SLOTS-1:0]             o_slot_exists,
    output logic [SPACE_SLOTS-1:0][ ANC_W-1:0] o_slot_anc,
    output logic [SPACE_SLOTS-1:0][DATA_W-1:0] o_slot_data,
    output logic [  BOUND_MAX-1:0]             o_bound_valid,
    output logic [  BOUND_MAX-1:0][DATA_W-1:0] o_bound_data,
    output logic                               o_bound_exists,
    output logic [     DATA_W-1:0]             o_bound_canon,
    output logic [   MAX_DATA-1:0]             o_row0_mask,
    output logic [   MAX_DATA-1:0]             o_col0_mask
);

  localparam int unsigned DISTANCES = (MAX_DISTANCE - MIN_DISTANCE) / 2 + 1;
  localparam int unsigned DIST_INDEX_W = $clog2(DISTANCES);
  localparam int unsigned TABLE_ROWS = 1 << DIST_INDEX_W;
  localparam int unsigned PLAQ_SIDE = MAX_DISTANCE + 1;
  localparam int unsigned PLAQUETTES = PLAQ_SIDE * PLAQ_SIDE;
  localparam int unsigned POSITION_W = $clog2(PLAQUETTES + 1);
  localparam logic [POSITION_W-1:0] POSITION_NONE = '1;
  localparam int NONE = -1;

  // The table builders run only at elaboration, so they are kept out of line coverage
  /* verilator coverage_off */

  // Distance of a table row
  function automatic int distance_of(int row);
    return MIN_DISTANCE + 2 * row;
  endfunction

  // Whether plaquette (i, j) carries a stabilizer of this type
  function automatic bit carries(int d, int i, int j);
    bit bulk_i;
    bit bulk_j;
    bit even;
    bulk_i = (i >= 1) && (i <= d - 1);
    bulk_j = (j >= 1) && (j <= d - 1);
    even   = ((i + j) % 2) == 0;
    if (bulk_i && bulk_j) begin
      return (TYPE == TYPE_X) ? even : !even;
    end
    if (TYPE == TYPE_X) begin
      return (i == 0 || i == d) && bulk_j && even;
    end
    return (j == 0 || j == d) && bulk_i && !even;
  endfunction

  // Number the plaquettes of this type in raster order
  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][POSITION_W-1:0] build_position();
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][POSITION_W-1:0] table_out;
    int                                                   count;
    int                                                   d;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      d     = (row < DISTANCES) ? distance_of(row) : NONE;
      count = 0;
      for (int a = 0; a < ANC_SLOTS; a++) begin
        table_out[row][a] = POSITION_NONE;
      end
      for (int i = 0; i <= d; i++) begin
        for (int j = 0; j <= d; j++) begin
          if (carries(d, i, j)) begin
            table_out[row][count] = POSITION_W'(i * PLAQ_SIDE + j);
            count++;
          end
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TABLE_ROWS-1:0][PLAQUETTES-1:0][ANC_W:0] build_index();
    logic [TABLE_ROWS-1:0][PLAQUETTES-1:0][ANC_W:0] table_out;
    int                                             count;
    int                                             d;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      d     = (row < DISTANCES) ? distance_of(row) : NONE;
      count = 0;
      for (int position = 0; position < PLAQUETTES; position++) begin
        table_out[row][position] = '0;
      end
      for (int i = 0; i <= d; i++) begin
        for (int j = 0; j <= d; j++) begin
          if (carries(d, i, j)) begin
            table_out[row][i*PLAQ_SIDE+j] = {1'b1, ANC_W'(count)};
            count++;
          end
        end
      end
    end
    return table_out;
  endfunction

  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][POSITION_W-1:0] POSITION = build_position();
  localparam logic [TABLE_ROWS-1:0][PLAQUETTES-1:0][ANC_W:0] INDEX_AT = build_index();

  // Raster position of ancilla a, or NONE
  function automatic int plaquette_of(int row, int a);
    if (POSITION[row][a] == POSITION_NONE) begin
      return NONE;
    end
    return int'(POSITION[row][a]);
  endfunction

  // Ancilla index of the stabilizer at plaquette (i, j), or NONE
  function automatic int ancilla_at(int row, int i, int j);
    int d;
    d = distance_of(row);
    if (i < 0 || j < 0 || i > d || j > d || !INDEX_AT[row][i*PLAQ_SIDE+j][ANC_W]) begin
      return NONE;
    end
    return int'(INDEX_AT[row][i*PLAQ_SIDE+j][ANC_W-1:0]);
  endfunction

  // Data index at corner k of plaquette (i, j), or NONE
  function automatic int corner_qubit(int d, int i, int j, int k);
    int row;
    int column;
    row    = i - 1 + k / 2;
    column = j - 1 + k % 2;
    if (row < 0 || column < 0 || row >= d || column >= d) begin
      return NONE;
    end
    return row * d + column;
  endfunction

  // Number of stabilizers of this type that contain data qubit q
  function automatic int stabilizers_on(int d, int q);
    int count;
    count = 0;
    for (int k = 0; k < SPACE_SLOTS; k++) begin
      if (carries(d, q / d + k / 2, q % d + k % 2)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Data qubit at corner k of ancilla a, or NONE
  function automatic int support_qubit(int row, int a, int k);
    int position;
    position = plaquette_of(row, a);
    if (position == NONE) begin
      return NONE;
    end
    return corner_qubit(distance_of(row), position / PLAQ_SIDE, position % PLAQ_SIDE, k);
  endfunction

  // Neighbour ancilla across space slot k of ancilla a, or NONE
  function automatic int slot_neighbour(int row, int a, int k);
    int position;
    position = plaquette_of(row, a);
    if (position == NONE) begin
      return NONE;
    end
    return ancilla_at(
        row, position / PLAQ_SIDE - 1 + 2 * (k / 2), position % PLAQ_SIDE - 1 + 2 * (k % 2)
    );
  endfunction

  // Boundary qubit number n of ancilla a in ascending data index, or NONE
  function automatic int boundary_qubit(int row, int a, int n);
    int q;
    int found;
    found = 0;
    for (int k = 0; k < SPACE_SLOTS; k++) begin
      q = support_qubit(row, a, k);
      if (q != NONE && stabilizers_on(distance_of(row), q) == 1) begin
        if (found == n) begin
          return q;
        end
        found++;
      end
    end
    return NONE;
  endfunction

  // Build the per-ancilla tables
  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][COORD_W-1:0] build_plaquette(
      bit want_row);
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][COORD_W-1:0] table_out;
    int                                                position;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        position          = plaquette_of(row, a);
        table_out[row][a] = '0;
        if (position != NONE) begin
          table_out[row][a] = want_row ? COORD_W'(position / PLAQ_SIDE)
                                       : COORD_W'(position % PLAQ_SIDE);
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0][DATA_W-1:0] build_support();
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0][DATA_W-1:0] table_out;
    int                                                                q;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        for (int k = 0; k < SPACE_SLOTS; k++) begin
          q                    = support_qubit(row, a, k);
          table_out[row][a][k] = '0;
          if (q != NONE) begin
            table_out[row][a][k] = DATA_W'(q);
          end
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0][ANC_W-1:0] build_neighbour();
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0][ANC_W-1:0] table_out;
    int                                                               other;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        for (int k = 0; k < SPACE_SLOTS; k++) begin
          other                = slot_neighbour(row, a, k);
          table_out[row][a][k] = '0;
          if (other != NONE) begin
            table_out[row][a][k] = ANC_W'(other);
          end
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][BOUND_MAX-1:0][DATA_W-1:0] build_bound();
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][BOUND_MAX-1:0][DATA_W-1:0] table_out;
    int                                                              q;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        for (int n = 0; n < BOUND_MAX; n++) begin
          q                    = boundary_qubit(row, a, n);
          table_out[row][a][n] = '0;
          if (q != NONE) begin
            table_out[row][a][n] = DATA_W'(q);
          end
        end
      end
    end
    return table_out;
  endfunction

  // Build the presence bits of the per-ancilla tables
  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0] build_support_valid();
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0] table_out;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        for (int k = 0; k < SPACE_SLOTS; k++) begin
          table_out[row][a][k] = (support_qubit(row, a, k) != NONE);
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0] build_slot_exists();
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0] table_out;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        for (int k = 0; k < SPACE_SLOTS; k++) begin
          table_out[row][a][k] = (slot_neighbour(row, a, k) != NONE);
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][BOUND_MAX-1:0] build_bound_valid();
    logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][BOUND_MAX-1:0] table_out;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        for (int n = 0; n < BOUND_MAX; n++) begin
          table_out[row][a][n] = (boundary_qubit(row, a, n) != NONE);
        end
      end
    end
    return table_out;
  endfunction

  // Build the per-distance tables
  function automatic logic [TABLE_ROWS-1:0][MAX_DATA-1:0] build_logical(bit want_row);
    logic [TABLE_ROWS-1:0][MAX_DATA-1:0] table_out;
    int                                  d;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      d              = (row < DISTANCES) ? distance_of(row) : 0;
      table_out[row] = '0;
      for (int k = 0; k < d; k++) begin
        if (want_row) begin
          table_out[row][k] = 1'b1;
        end else begin
          table_out[row][k*d] = 1'b1;
        end
      end
    end
    return table_out;
  endfunction

  function automatic logic [TABLE_ROWS-1:0][DATA_W-1:0] build_count(bit want_data);
    logic [TABLE_ROWS-1:0][DATA_W-1:0] table_out;
    int                                d;
    for (int row = 0; row < TABLE_ROWS; row++) begin
      d              = (row < DISTANCES) ? distance_of(row) : 0;
      table_out[row] = want_data ? DATA_W'(d * d) : DATA_W'((d * d - 1) / 2);
    end
    return table_out;
  endfunction

  /* verilator coverage_on */

  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][COORD_W-1:0] PLAQ_ROW = build_plaquette(1'b1);
  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][COORD_W-1:0] PLAQ_COL = build_plaquette(1'b0);
  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0][DATA_W-1:0]
      SUPPORT = build_support();
  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0]
      SUPPORT_VALID = build_support_valid();
  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0][ANC_W-1:0]
      NEIGHBOUR = build_neighbour();
  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][SPACE_SLOTS-1:0]
      SLOT_EXISTS = build_slot_exists();
  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][BOUND_MAX-1:0][DATA_W-1:0] BOUND = build_bound();
  localparam logic [TABLE_ROWS-1:0][ANC_SLOTS-1:0][BOUND_MAX-1:0] BOUND_VALID = build_bound_valid();
  localparam logic [TABLE_ROWS-1:0][MAX_DATA-1:0] ROW0 = build_logical(1'b1);
  localparam logic [TABLE_ROWS-1:0][MAX_DATA-1:0] COL0 = build_logical(1'b0);
  localparam logic [TABLE_ROWS-1:0][DATA_W-1:0] ANC_COUNT = build_count(1'b0);
  localparam logic [TABLE_ROWS-1:0][DATA_W-1:0] DATA_COUNT = build_count(1'b1);

  logic                    distance_ok;
  logic [DIST_INDEX_W-1:0] table_row;

  // Map odd distances 3 to 11 onto table rows
  assign distance_ok = i_distance[0] && (i_distance >= DIST_W'(MIN_DISTANCE))
      && (i_distance <= DIST_W'(MAX_DISTANCE));
  assign table_row = DIST_INDEX_W'((i_distance - DIST_W'(MIN_DISTANCE)) >> 1);

  always_comb begin
    o_anc_count     = '0;
    o_data_count    = '0;
    o_anc_valid     = 1'b0;
    o_plaq_row      = '0;
    o_plaq_col      = '0;
    o_support       = '0;
    o_support_valid = '0;
    o_slot_anc      = '0;
    o_slot_exists   = '0;
    o_bound_data    = '0;
    o_bound_valid   = '0;
    o_row0_mask     = '0;
    o_col0_mask     = '0;
    if (distance_ok) begin
      o_anc_count     = ANC_W'(ANC_COUNT[table_row]);
      o_data_count    = DATA_COUNT[table_row];
      o_anc_valid     = (DATA_W'(i_anc) < ANC_COUNT[table_row]);
      o_plaq_row      = PLAQ_ROW[table_row][i_anc];
      o_plaq_col      = PLAQ_COL[table_row][i_anc];
      o_support       = SUPPORT[table_row][i_anc];
      o_support_valid = SUPPORT_VALID[table_row][i_anc];
      o_slot_anc      = NEIGHBOUR[table_row][i_anc];
      o_slot_exists   = SLOT_EXISTS[table_row][i_anc];
      o_bound_data    = BOUND[table_row][i_anc];
      o_bound_valid   = BOUND_VALID[table_row][i_anc];
      o_row0_mask     = ROW0[table_row];
      o_col0_mask     = COL0[table_row];
    end
  end

  assign o_slot_data    = o_support;
  assign o_bound_exists = o_bound_valid[0];
  assign o_bound_canon  = o_bound_data[0];

endmodule

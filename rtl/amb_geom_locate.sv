// Row and column of an ancilla

module amb_geom_locate
  import amb_pkg::ANC_W, amb_pkg::GEOM_ROW_W, amb_pkg::GEOM_COL_W;
  import amb_pkg::geom_pos_t;
(
    input  logic      [GEOM_COL_W-1:0] i_width,
    input  logic      [     ANC_W-1:0] i_anc,
    output geom_pos_t                  o_pos
);

  localparam int unsigned RECIP_SHIFT = 8;
  localparam int unsigned PRODUCT_W = ANC_W + RECIP_SHIFT;

  logic [    ANC_W-1:0] row;
  logic [    ANC_W-1:0] row_start;
  logic [PRODUCT_W-1:0] anc_wide;

  assign anc_wide = PRODUCT_W'(i_anc);

  // Divide by the row width as a product with its rounded-up reciprocal, which is exact for
  // every 6-bit index at the widths that occur. The empty code of an illegal distance takes the
  // widest row and has no valid ancilla.
  always_comb begin
    case (i_width)
      GEOM_COL_W'(1): row = i_anc;
      GEOM_COL_W'(2): row = i_anc >> 1;
      GEOM_COL_W'(3): row = ANC_W'((anc_wide * PRODUCT_W'(86)) >> RECIP_SHIFT);
      GEOM_COL_W'(4): row = i_anc >> 2;
      GEOM_COL_W'(5): row = ANC_W'((anc_wide * PRODUCT_W'(52)) >> RECIP_SHIFT);
      default:        row = ANC_W'((anc_wide * PRODUCT_W'(43)) >> RECIP_SHIFT);
    endcase
  end

  // Take the first ancilla of the row off the index
  always_comb begin
    case (i_width)
      GEOM_COL_W'(1): row_start = row;
      GEOM_COL_W'(2): row_start = row << 1;
      GEOM_COL_W'(3): row_start = (row << 1) + row;
      GEOM_COL_W'(4): row_start = row << 2;
      GEOM_COL_W'(5): row_start = (row << 2) + row;
      default:        row_start = (row << 2) + (row << 1);
    endcase
  end

  assign o_pos.row    = GEOM_ROW_W'(row);
  assign o_pos.column = GEOM_COL_W'(i_anc - row_start);

endmodule

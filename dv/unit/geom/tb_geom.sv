// Geometry unit testbench

module tb_geom;
  import amb_pkg::*;

  localparam int unsigned TYPES = 2;
  localparam int unsigned BOUND_MAX = 2;
  localparam int unsigned DISTANCES = (MAX_DISTANCE - MIN_DISTANCE) / 2 + 1;
  localparam int unsigned ENTRIES = DISTANCES * TYPES * ANC_SLOTS;
  localparam int unsigned WATCHDOG_CYCLES = ENTRIES + 1_000;

  logic                                      clk = 1'b0;
  logic                                      rst_n = 1'b0;
  logic        [     DIST_W-1:0]             distance;
  logic        [      ANC_W-1:0]             anc;

  geom_shape_t                               shape        [TYPES];
  geom_pos_t                                 pos          [TYPES];
  logic        [     DATA_W-1:0]             data_count   [TYPES];
  logic                                      anc_valid    [TYPES];
  logic        [SPACE_SLOTS-1:0]             slot_exists  [TYPES];
  logic        [SPACE_SLOTS-1:0][ ANC_W-1:0] slot_anc     [TYPES];
  logic        [SPACE_SLOTS-1:0]             corner_valid [TYPES];
  logic        [SPACE_SLOTS-1:0][DATA_W-1:0] corner_data  [TYPES];
  logic        [SPACE_SLOTS-1:0]             corner_bound [TYPES];
  logic                                      bound_exists [TYPES];
  logic        [     DATA_W-1:0]             bound_canon  [TYPES];
  logic        [   MAX_DATA-1:0]             row0_mask    [TYPES];
  logic        [   MAX_DATA-1:0]             col0_mask    [TYPES];

  int                                        errors = 0;
  int                                        checks = 0;
  int                                        cycles = 0;

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    amb_geom_shape #(
        .TYPE(stab_type_e'(t))
    ) u_shape (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_distance  (distance),
        .o_shape     (shape[t]),
        .o_data_count(data_count[t]),
        .o_row0_mask (row0_mask[t]),
        .o_col0_mask (col0_mask[t])
    );

    amb_geom_locate u_locate (
        .i_width(shape[t].width),
        .i_anc  (anc),
        .o_pos  (pos[t])
    );

    amb_geom_anc #(
        .TYPE(stab_type_e'(t))
    ) u_anc (
        .i_shape       (shape[t]),
        .i_anc         (anc),
        .i_pos         (pos[t]),
        .o_anc_valid   (anc_valid[t]),
        .o_slot_exists (slot_exists[t]),
        .o_slot_anc    (slot_anc[t]),
        .o_corner_valid(corner_valid[t]),
        .o_corner_data (corner_data[t]),
        .o_corner_bound(corner_bound[t]),
        .o_bound_exists(bound_exists[t]),
        .o_bound_canon (bound_canon[t])
    );
  end

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic compare(string what, int seen, int expected, int d, int t, int a);
    checks++;
    if (seen != expected) begin
      errors++;
      $error("d %0d type %0d ancilla %0d: %s is %0d, expected %0d", d, t, a, what, seen, expected);
    end
  endtask

  initial begin
    int                       handle;
    int                       fields;
    int                       d;
    int                       t;
    int                       a;
    int                       valid;
    int                       n_anc;
    int                       n_data;
    int                       row;
    int                       column;
    int                       support_count;
    int                       expect_support      [SPACE_SLOTS];
    int                       slot_bits;
    int                       expect_neighbour    [SPACE_SLOTS];
    int                       expect_qubit        [SPACE_SLOTS];
    int                       bound_count;
    int                       expect_bound        [  BOUND_MAX];
    int                       expect_bound_exists;
    int                       canon;
    logic      [MAX_DATA-1:0] row0;
    logic      [MAX_DATA-1:0] col0;
    int                       found;
    int                       entries;
    string                    vectors;
    geom_pos_t                previous;
    geom_pos_t                step;
    logic                     has_previous;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "geom_vectors.txt";
    end
    handle = $fopen(vectors, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", vectors);
      $fatal(1, "no vectors");
    end
    $display("geom: checking against %s", vectors);

    entries      = 0;
    has_previous = 1'b0;
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d",
          d,
          t,
          a,
          valid,
          n_anc,
          n_data,
          row,
          column,
          support_count
      );
      if (fields != 9) begin
        break;
      end
      for (int k = 0; k < SPACE_SLOTS; k++) begin
        void'($fscanf(handle, "%d", expect_support[k]));
      end
      void'($fscanf(handle, "%d", slot_bits));
      for (int k = 0; k < SPACE_SLOTS; k++) begin
        void'($fscanf(handle, "%d", expect_neighbour[k]));
      end
      for (int k = 0; k < SPACE_SLOTS; k++) begin
        void'($fscanf(handle, "%d", expect_qubit[k]));
      end
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %h %h",
          bound_count,
          expect_bound[0],
          expect_bound[1],
          expect_bound_exists,
          canon,
          row0,
          col0
      );

      // Refuse a short line or an entry out of order
      if (fields != 7 || a != entries % ANC_SLOTS || t != (entries / ANC_SLOTS) % TYPES
          || d != MIN_DISTANCE + 2 * (entries / (ANC_SLOTS * TYPES))) begin
        $display("FAIL: vector entry %0d malformed (d %0d type %0d ancilla %0d)", entries, d, t, a);
        $fatal(1, "bad vectors");
      end

      // Apply the entry, and give the registered shape a cycle after a new distance
      @(negedge clk);
      rst_n    = 1'b1;
      distance = DIST_W'(d);
      anc      = ANC_W'(a);
      @(posedge clk);
      #1;
      entries++;

      compare("ancilla count", int'(shape[t].anc_count), n_anc, d, t, a);
      compare("data count", int'(data_count[t]), n_data, d, t, a);
      compare("distance", int'(shape[t].distance), d, d, t, a);
      compare("ancilla valid", int'(anc_valid[t]), valid, d, t, a);
      checks++;
      if (row0_mask[t] !== row0 || col0_mask[t] !== col0) begin
        errors++;
        $error("d %0d type %0d: logical masks %h %h, expected %h %h", d, t, row0_mask[t],
               col0_mask[t], row0, col0);
      end
      if (valid == 0) begin
        has_previous = 1'b0;
        continue;
      end

      compare("row", int'(pos[t].row), row, d, t, a);
      compare("column", int'(pos[t].column), column, d, t, a);

      // Step from the previous ancilla's expected position, as a walk in raster order does
      if (has_previous) begin
        step = geom_step(previous, shape[t].width);
        compare("row after a step", int'(step.row), row, d, t, a);
        compare("column after a step", int'(step.column), column, d, t, a);
      end
      previous.row    = GEOM_ROW_W'(row);
      previous.column = GEOM_COL_W'(column);
      has_previous    = 1'b1;

      // Support in corner order, which is ascending data index
      found           = 0;
      for (int k = 0; k < SPACE_SLOTS; k++) begin
        if (corner_valid[t][k]) begin
          if (found < SPACE_SLOTS) begin
            compare($sformatf("support qubit %0d", found), int'(corner_data[t][k]),
                    expect_support[found], d, t, a);
          end
          found++;
        end
      end
      compare("support size", found, support_count, d, t, a);

      for (int k = 0; k < SPACE_SLOTS; k++) begin
        compare($sformatf("slot %0d exists", k), int'(slot_exists[t][k]), (slot_bits >> k) & 1, d,
                t, a);
        if ((slot_bits >> k) & 1) begin
          compare($sformatf("slot %0d neighbour", k), int'(slot_anc[t][k]), expect_neighbour[k], d,
                  t, a);
          compare($sformatf("slot %0d qubit", k), int'(corner_data[t][k]), expect_qubit[k], d, t,
                  a);
          compare($sformatf("slot %0d corner valid", k), int'(corner_valid[t][k]), 1, d, t, a);
        end
      end

      // Boundary qubits in ascending data index
      found = 0;
      for (int k = 0; k < SPACE_SLOTS; k++) begin
        if (corner_bound[t][k]) begin
          if (found < BOUND_MAX) begin
            compare($sformatf("boundary qubit %0d", found), int'(corner_data[t][k]),
                    expect_bound[found], d, t, a);
          end
          found++;
        end
      end
      compare("boundary count", found, bound_count, d, t, a);
      compare("boundary slot exists", int'(bound_exists[t]), expect_bound_exists, d, t, a);
      if (expect_bound_exists != 0) begin
        compare("canonical boundary qubit", int'(bound_canon[t]), canon, d, t, a);
      end

      if (a == 0) begin
        $display("geom: d %0d type %0d, %0d checks, %0d errors", d, t, checks, errors);
      end
    end
    $fclose(handle);

    if (entries != ENTRIES) begin
      errors++;
      $error("read %0d entries, expected %0d", entries, ENTRIES);
    end
    if (errors == 0) begin
      $display("PASS: %0d entries, %0d checks", entries, checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
